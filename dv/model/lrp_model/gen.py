import hashlib
import importlib.util
import json
import os
import sys
from dataclasses import replace

import numpy as np

from . import ecc
from . import regmap as rm
from .casefiles import write_shots
from .histstore import Fault, write_faults
from .regmap import Profile

CASES_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")
RELEASE_IDLE = rm.SAFETY_WINDOW + 100  # the refusal after reset release, with margin
TICKS_PER_CYCLE = 24
LANES = 4  # TDC events per cycle
TICK_LIMIT = 1 << 14  # times on the TDC ports


def seed_of(name):
    """Seed of a readable seed name: the first 8 bytes of its SHA-256, little endian."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def base_profile(**fields):
    """Coarse profile of 1,024 bins of 1 ns, 21 shots at 2.5 us with dither."""
    profile = Profile(bin_shift=3, shots=21, period_cyc=833, dither_amplitude=16, dither_enable=1,
                      channel_mask=(1 << 64) - 1, spad_on=2, spad_off=342, gate_start=0, gate_end=8192,
                      range_end=8192, tdc_bound=40, ambient_start=896, ambient_length=128, kernel=0,
                      threshold_k=64, nms_radius=2, miss_limit=2)
    return replace(profile, **fields)


def check_times(name, start, events):
    """Start and event times must fit the TDC's 14-bit time ports, which would otherwise wrap them."""
    wrong = [time for _, time in events if not 0 <= time < TICK_LIMIT]
    if not 0 <= start < TICK_LIMIT or wrong:
        raise ValueError(f"{name}: start {start} or event times {wrong[:4]} outside 0 to {TICK_LIMIT - 1}")


class Scene:
    """Per-shot photon statistics of one frame: ambient rate per tick and Poisson returns."""

    def __init__(self, ambient=0.0005, targets=None, sigma_ticks=8.0, channels=range(64), start_max=40,
                 dead_ticks=0):
        self.ambient = ambient
        self.targets = targets or {}  # channel -> [(delay_ticks, photons_per_shot)]
        self.sigma_ticks = sigma_ticks
        self.channels = list(channels)
        self.start_max = start_max
        self.dead_ticks = dead_ticks  # SPAD dead time after each detection, 0 for none

    def detected(self, delays):
        """Photons that find the SPAD live: each detection hides the next dead_ticks ticks."""
        kept = []
        for delay in sorted(delays):
            if not kept or delay > kept[-1] + self.dead_ticks:
                kept.append(delay)
        return kept

    def shot(self, rng, profile):
        start = int(rng.integers(0, self.start_max + 1))
        span = profile.gate_end - profile.gate_start
        events = []
        for channel in self.channels:
            count = rng.poisson(self.ambient * span) if self.ambient else 0
            delays = list(rng.integers(profile.gate_start, profile.gate_end, size=count))
            for delay, photons in self.targets.get(channel, []):
                hits = rng.poisson(photons)
                if self.sigma_ticks:
                    delays += list(np.rint(rng.normal(delay, self.sigma_ticks, size=hits)).astype(int))
                else:
                    delays += [int(delay)] * hits
            if self.dead_ticks:
                delays = self.detected(delays)
            for delay in delays:
                time = start + int(delay)
                if 0 <= time < (1 << 14):
                    events.append((channel, time))
        events.sort(key=lambda item: item[1])
        return start, events


class CaseBuilder:
    def __init__(self, name, seed_name):
        self.name = name
        self.seed_name = seed_name
        self.seed = seed_of(seed_name)
        self.rng = np.random.default_rng(self.seed)
        self.ops = []
        self.plusargs = {"marker_delay": 2, "tready_pct": 100, "max_cycles": 4000000}
        self.epochs = {0: {"shots": {}, "global": []}}
        self.epoch = 0
        self.targets = []
        self.range_modes = []
        self.scene_labels = {}  # frame number -> scene label, a mode of its own in the range targets
        self.zoom_targets = {}  # channel -> return delays in ticks that AUTO windows must hold
        self.cover = []
        self.trailers = 0
        self.notes = []
        self.shadow = rm.Shadow()
        self.faults = []  # faults.txt, applied by the testbench through the histogram backdoor

    # SCRIPT
    def write(self, addr, data):
        if self.shadow.write(addr, data & 0xFFFFFFFF):
            raise ValueError(f"{self.name}: write {addr:03x}={data:08x} would get pslverr")
        self.ops.append(f"W {addr:03x} {data & 0xFFFFFFFF:08x}")

    def write_error(self, addr, data, strobe=None):
        if not self.shadow.access_error(addr, data & 0xFFFFFFFF, 0xF if strobe is None else strobe):
            raise ValueError(f"{self.name}: write {addr:03x}={data:08x} would not get pslverr")
        tail = f" {strobe:x}" if strobe is not None else ""
        self.ops.append(f"WE {addr:03x} {data & 0xFFFFFFFF:08x}{tail}")

    def read(self, addr, data=0, mask=0):
        self.ops.append(f"R {addr:03x} {data & 0xFFFFFFFF:08x} {mask & 0xFFFFFFFF:08x}")

    def read_error(self, addr):
        self.ops.append(f"RE {addr:03x}")

    def idle(self, cycles):
        self.ops.append(f"I {int(cycles)}")

    def wait_frames(self, count):
        self.trailers = count
        self.ops.append(f"WAITF {count}")

    def wait_id(self, cfg_id):
        self.ops.append(f"WAITID {cfg_id:02x}")

    def wait_sync(self, delta):
        self.ops.append(f"WAITSYNC {int(delta)}")

    def ready(self, percent):
        """Chance in percent that the stream sink's tready is high in each cycle from here on."""
        self.ops.append(f"READY {int(percent)}")

    def mark(self, text):
        self.ops.append(f"MARK {text}")

    def reset(self, cycles):
        self.ops.append(f"RESET {cycles}")
        self.shadow = rm.Shadow()
        self.epoch += 1
        self.epochs[self.epoch] = {"shots": {}, "global": []}
        self.trailers = 0

    # FIRMWARE CALLS
    def program_profile(self, profile, which="A"):
        base = rm.PROFILE_A if which == "A" else rm.PROFILE_B
        for offset, word in profile.words().items():
            # the words added since release 1.1 are written only when they change, so scripts of cases
            # that never set them stay as they were
            if offset in (rm.SPATIAL, rm.WEIGHTS, rm.ADAPT, rm.MARKS) and self.shadow.regs[base + offset] == word:
                continue
            self.write(base + offset, word)

    def program_mode(self, mode, cols=8):
        self.write(rm.MODE, mode | rm.cols_field(cols) << 4)

    def program_kernel(self, index, taps, centre):
        self.write(rm.KERNEL_META + 4 * index, len(taps) | centre << 8)
        self.write(rm.CAL_ADDR, 1 << 8 | 16 * index)
        for tap in taps:
            self.write(rm.CAL_DATA, tap & 0xFF)

    def program_offsets(self, offsets):
        self.write(rm.CAL_ADDR, 0)
        for value in offsets:
            self.write(rm.CAL_DATA, value & 0xFFFF)

    def program_windows(self, table):
        self.write(rm.CAL_ADDR, 2 << 8)
        for channel in range(64):
            for valid, start in table[channel]:
                self.write(rm.CAL_DATA, valid << 31 | start)

    def program_shots(self, shifts):
        """SHOTS table, one shift per channel from channel 0."""
        self.write(rm.CAL_ADDR, rm.CAL_SHOTS << 8)
        for shift in shifts:
            self.write(rm.CAL_DATA, shift & 7)

    def commit(self, reason=None, cfg_id=None, profile_bit=0):
        """COMMIT write, then a COMMIT_STATUS read of what the script can know."""
        self.write(rm.COMMIT, 1)
        if reason is None:
            return
        model_reason, model_profile = rm.validate(self.shadow.bank())
        if (model_reason, model_profile) != (reason, profile_bit):
            raise ValueError(f"{self.name}: commit gives reason {model_reason} on profile {model_profile}, "
                             f"the case expects {reason} on {profile_bit}")
        data = reason | (reason != 0) << 4 | profile_bit << 5
        mask = 0x3F
        if cfg_id is not None:
            data |= cfg_id << 8
            mask |= 0xFF00
        self.read(rm.COMMIT_STATUS, data, mask)

    def enable(self, on=True):
        self.write(rm.CTRL, int(on))

    def startup(self):
        """Script start: identity read, then one safety window of idle before frames can fire."""
        self.read(rm.ID, rm.ID_VALUE, 0xFFFFFFFF)
        self.idle(RELEASE_IDLE)

    def read_last_frame(self):
        for addr in range(rm.LF_NUMBER, rm.LF_SAT_LOST + 4, 4):
            self.read(addr)
        for addr in (rm.FRAMES_STARTED, rm.FRAMES_DONE, rm.ACTIVE_ID, rm.UNATTRIBUTED, rm.STRAY_MARKERS,
                     rm.HELD_CYCLES, rm.IRQ_STATUS):
            self.read(addr)
        self.write(rm.IRQ_STATUS, 0x3FF)

    def read_shift_shots(self):
        """LF_SHIFT_SHOTS of the hold set, which the LF_NUMBER read of read_last_frame loads."""
        for n in range(4):
            self.read(rm.LF_SHIFT_SHOTS + 4 * n)

    def read_adapt_state(self, which="A"):
        base = rm.ADAPT_STATE_A if which == "A" else rm.ADAPT_STATE_B
        for j in range(8):
            self.read(base + 4 * j)

    def load_descriptors(self, stream, dims, mods=(), packed=False):
        """Stages and loads a stream table. dims: (offset, stride, size); mods: (target, param,
        subtract, displacement, count). Every entry is written, unused ones as zero."""
        for index in range(4):
            self.write(rm.DESC_SEL, stream | index << 1)
            offset, stride, size = dims[index] if index < len(dims) else (0, 0, 0)
            self.write(rm.DIM_OFFSET, offset)
            self.write(rm.DIM_STRIDE, stride)
            self.write(rm.DIM_SIZE, size)
            target, param, subtract, displacement, count = mods[index] if index < len(mods) else (0, 0, 0, 0, 0)
            self.write(rm.MOD_CTRL, target | param << 4 | subtract << 8 | count << 16)
            self.write(rm.MOD_DISP, displacement)
        self.write(rm.DESC_SEL, stream)
        self.write(rm.DESC_COUNT, len(dims) | len(mods) << 4 | int(packed) << 8)
        self.write(rm.DMA_LOAD, stream)

    def read_last_dump(self):
        """The last-dump set, which has no hold copy, and the LF_SHIFTS of the hold set."""
        for addr in [rm.LD_NUMBER, rm.LD_INFO, rm.LD_LENGTH] + [rm.LD_SHIFTS + 4 * j for j in range(8)]:
            self.read(addr)
        for j in range(8):
            self.read(rm.LF_SHIFTS + 4 * j)

    # FAULTS
    def plant(self, anchor, index, offset, kind, buffer, bank, row, a, b=-1):
        """A fault that the testbench applies `offset` cycles after the index-th anchor of the current
        epoch (a frame_sync_o pulse, an accepted trailer or the release cycle)."""
        fault = Fault(self.epoch, anchor, index, offset, kind, buffer, bank, row, a, b)
        fault.validate(self.name)
        self.faults.append(fault)
        return fault

    def flip_bin(self, anchor, index, offset, buffer, channel, bin_index, bit=None, second=-1):
        """A flip in the row that holds a bin. `bit` defaults to the bin's own lowest count bit."""
        bank, row, lane = ecc.locate(channel, bin_index)
        first = 16 * lane if bit is None else bit
        return self.plant(anchor, index, offset, "flip", buffer, bank, row, first, second)

    def fault_bin(self, anchor, index, offset, buffer, channel, bin_index, buffer_xor, row_xor):
        bank, row, _ = ecc.locate(channel, bin_index)
        return self.plant(anchor, index, offset, "fault", buffer, bank, row, buffer_xor, row_xor)

    def arm_injection(self, bank, row, bit_a, bit_b=0, double=False, any_row=False):
        self.write(rm.ECC_INJECT, bit_a | bit_b << 8 | int(double) << 15 | bank << 16 | row << 20
                   | int(any_row) << 30 | 1 << 31)

    def read_ecc(self):
        """ECC registers, the hold set's after a read_last_frame."""
        for addr in (rm.LF_ECC, rm.LF_UE_MASK_LO, rm.LF_UE_MASK_HI, rm.ECC_STATUS, rm.ECC_CE_COUNT,
                     rm.ECC_UE_COUNT, rm.ECC_UE_CAPTURE, rm.ECC_INJECT, rm.LD_UE_MASK_LO, rm.LD_UE_MASK_HI):
            self.read(addr)

    def finish(self):
        self.enable(False)
        self.idle(64)
        self.ops.append("END")

    # SHOTS
    def scene(self, frames, profile, scene, shots=None, label=None):
        """Events of every shot of `frames` under `profile` (gate, close and shot count)."""
        close = profile.spad_off + profile.tdc_bound
        capacity = 4 * (close - self.plusargs["marker_delay"])
        book = self.epochs[self.epoch]["shots"]
        for frame in frames:
            if label:
                self.scene_labels[frame] = label
            for ordinal in range(shots or profile.shots):
                start, events = scene.shot(self.rng, profile)
                check_times(self.name, start, events)
                if len(events) > capacity:
                    raise ValueError(f"{self.name}: {len(events)} events exceed the {capacity} a shot can carry")
                book[(frame, ordinal)] = {"start_time": start, "events": events, "close": close, "raw": []}

    def shot_events(self, frame, ordinal, start, events, close, raw=()):
        check_times(self.name, start, events)
        capacity = 4 * (close - self.plusargs["marker_delay"])
        if len(events) > capacity:
            raise ValueError(f"{self.name}: {len(events)} events exceed the {capacity} a shot can carry")
        self.epochs[self.epoch]["shots"][(frame, ordinal)] = {"start_time": start, "events": list(events),
                                                             "close": close, "raw": list(raw)}

    def deliberate(self, channels):
        """Events of `channels` in the shots of the current epoch that reach the block whatever the
        gates, for the block to gate. A shot that carries one goes out wholly as X lines at the cycles
        and lanes its S block gave, so the other events keep their cycles."""
        channels = set(channels)
        first = 1 + self.plusargs["marker_delay"]
        for entry in self.epochs[self.epoch]["shots"].values():
            if any(channel in channels for channel, _ in entry["events"]):
                lines = [("E", first + index // LANES, channel, time)
                         for index, (channel, time) in enumerate(entry["events"])]
                entry["raw"] = lines + entry["raw"]
                entry["events"] = []

    def write_out(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, "apb.txt"), "w") as handle:
            handle.write("\n".join(self.ops) + "\n")
        write_shots(os.path.join(out_dir, "shots.txt"), self.epochs)
        faults = os.path.join(out_dir, "faults.txt")
        if self.faults:
            write_faults(faults, self.faults)
        elif os.path.exists(faults):
            os.remove(faults)
        with open(os.path.join(out_dir, "plusargs.txt"), "w") as handle:
            for key, value in self.plusargs.items():
                handle.write(f"+{key}={value}\n")
        description = {"name": self.name, "seed_name": self.seed_name, "seed": self.seed,
                       "marker_delay": self.plusargs["marker_delay"], "plusargs": self.plusargs,
                       "targets": self.targets, "range_modes": self.range_modes,
                       "scene_labels": {str(frame): label for frame, label in self.scene_labels.items()},
                       "zoom_targets": {str(channel): row for channel, row in self.zoom_targets.items()},
                       "cover": self.cover, "notes": self.notes,
                       "generated_by": "lrp_model.gen"}
        with open(os.path.join(out_dir, "case.json"), "w") as handle:
            json.dump(description, handle, indent=1)


def load_definition(case_name):
    path = os.path.join(CASES_DIR, f"{case_name}.py")
    if not os.path.exists(path):
        raise SystemExit(f"no case definition {case_name}")
    # case definitions import one another, and their bytecode must not land in the source tree
    sys.dont_write_bytecode = True
    spec = importlib.util.spec_from_file_location(f"case_{case_name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def generate(case_name, out_dir):
    module = load_definition(case_name)
    builder = CaseBuilder(case_name, module.SEED)
    module.build(builder)
    builder.write_out(out_dir)
    return builder


def main(argv):
    if len(argv) != 3:
        print("usage: python3 -m lrp_model.gen <case_name> <out_dir>")
        return 2
    builder = generate(argv[1], argv[2])
    shots = sum(len(book["shots"]) for book in builder.epochs.values())
    entries = [entry for book in builder.epochs.values() for entry in book["shots"].values()]
    events = sum(len(entry["events"]) for entry in entries)
    lines = sum(1 for entry in entries for line in entry["raw"] if line[0] == "E")
    print(f"generated {argv[1]}: {len(builder.ops)} ops, {shots} shots, {events} events, {lines} X lines, seed "
          f"'{builder.seed_name}' = {builder.seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
