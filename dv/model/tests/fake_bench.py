import os
import shutil

from lrp_model import regmap as rm
from lrp_model.casefiles import Observations, load_case_json, parse_shots, read_lines
from lrp_model.check import Log
from lrp_model.check import shot_gates
from lrp_model.histstore import match_applied, read_faults
from lrp_model.readback import ReadModel, irq_status_at, is_lf_hold, setup_of
from lrp_model.replay import Replay
from lrp_model.sequencer import LFSR_SEED, Limiter, frame_slots

PROCESSING = 16600
RESET_HIGH = 5


class Bench:
    def __init__(self, case_dir):
        self.case_dir = case_dir
        self.case = load_case_json(case_dir)
        self.ops = read_lines(os.path.join(case_dir, "apb.txt"))
        self.writes = []
        self.reads = []  # (cycle, addr)
        self.syncs = []
        self.triggers = []
        self.resets = [(0, RESET_HIGH)]
        self.frames = []  # per epoch list of dicts

    def start_epoch(self, release):
        self.release = release
        self.shadow = rm.Shadow()
        self.committed = None
        self.enable_at = None
        self.commit_at = None
        self.interleave_b = False
        self.state = LFSR_SEED
        self.limiter = Limiter(release)
        self.epoch_frames = []
        self.scheduled = None
        self.cap = 1024

    def next_boundary(self):
        if self.committed is None or self.enable_at is None:
            return None
        if not self.epoch_frames:
            return max(self.enable_at, self.commit_at, self.release + rm.INIT_SWEEP_CYCLES) + 4
        # a boundary scheduled while ENABLE was clear comes once it is set again
        if len(self.epoch_frames) >= 2:
            previous = self.epoch_frames[-2]
            return max(self.scheduled, previous["done"] + 2, self.enable_at + 4)
        return max(self.scheduled, self.enable_at + 4)

    def start_frame(self, cycle):
        bank = self.committed
        use_b = False
        if bank.mode == 2:
            use_b = self.interleave_b
            self.interleave_b = not self.interleave_b
        profile = bank.profile_b if use_b else bank.profile_a
        slots, self.scheduled, self.state = frame_slots(cycle, profile, self.state)
        fired = []
        for slot in slots:
            self.limiter.cap = self.cap
            if self.limiter.permits(slot):
                self.limiter.fire(slot)
                fired.append(slot)
        close = slots[-1] + profile.spad_off + profile.tdc_bound
        self.syncs.append(cycle)
        self.triggers.extend(fired)
        frame = {"boundary": cycle, "done": close + PROCESSING, "number": len(self.epoch_frames)}
        self.epoch_frames.append(frame)

    def advance(self, until):
        """Runs the block's own events up to (not including) cycle `until`."""
        while True:
            boundary = self.next_boundary()
            if boundary is None or boundary >= until or boundary >= self.stop_at:
                return
            self.start_frame(boundary)

    def trailers_by(self, cycle):
        return sum(1 for f in self.epoch_frames if f["done"] < cycle)

    def run(self):
        cycle = RESET_HIGH + 1
        self.stop_at = float("inf")
        self.start_epoch(RESET_HIGH + 2)
        all_frames = [self.epoch_frames]
        pending_sync_delta = None
        for fields in self.ops:
            op = fields[0]
            if op in ("W", "WE", "R", "RE"):
                addr = int(fields[1], 16)
                data = int(fields[2], 16) if len(fields) > 2 else 0
                length = 9 if op == "W" and addr == rm.COMMIT and data & 1 else 1
                if pending_sync_delta is not None:
                    horizon = cycle
                    while not [s for s in self.syncs if s > cycle]:
                        horizon += 1000
                        self.advance(horizon)
                        if horizon > cycle + 10 ** 7:
                            raise RuntimeError("WAITSYNC never satisfied")
                    later = [s for s in self.syncs if s > cycle]
                    done = later[0] + pending_sync_delta
                    pending_sync_delta = None
                else:
                    done = cycle + length
                self.advance(done)
                if op in ("W", "WE"):
                    strobe = int(fields[3], 16) if len(fields) > 3 else 0xF
                    err = self.shadow.access_error(addr, data, strobe) or self.shadow.write(addr, data)
                    self.writes.append((done, addr, data, int(err)))
                    if not err:
                        self.apply_write(done, addr, data)
                else:
                    self.reads.append((done, addr))
                cycle = done + 1
            elif op == "I":
                cycle += int(fields[1])
            elif op == "WAITF":
                need = int(fields[1])
                while self.trailers_by(cycle) < need:
                    self.advance(cycle + 1000)
                    cycle += 1000
                    if cycle > 10 ** 8:
                        raise RuntimeError("WAITF never satisfied")
            elif op == "WAITSYNC":
                pending_sync_delta = int(fields[1])
            elif op == "WAITID":
                target = int(fields[1], 16)
                while not self.epoch_frames or self.epoch_frames[-1].get("id_ready", 0) and False:
                    break
                cycle = self.wait_id(cycle, target)
            elif op == "RESET":
                self.stop_at = cycle
                self.advance(cycle)
                self.epoch_frames[:] = [f for f in self.epoch_frames if f["boundary"] < cycle]
                self.syncs = [c for c in self.syncs if c < cycle]
                self.triggers = [c for c in self.triggers if c < cycle]
                high = cycle + int(fields[1])
                self.resets.append((cycle, high))
                self.start_epoch(high + 2)
                self.stop_at = float("inf")
                all_frames.append(self.epoch_frames)
                cycle = high + 1
            elif op == "END":
                self.advance(cycle + 1)
                break
        self.frames = all_frames
        return self

    def wait_id(self, cycle, target):
        for _ in range(100000):
            self.advance(cycle + 64)
            cycle += 64
            if self.syncs and self.committed is not None and self.committed.cfg_id == target and \
                    any(s < cycle for s in self.syncs if s > self.committed_at):
                return cycle
        raise RuntimeError("WAITID never satisfied")

    def apply_write(self, cycle, addr, data):
        if addr == rm.COMMIT and data & 1:
            bank = self.shadow.bank()
            reason, _ = rm.validate(bank)
            if reason == 0:
                last = self.committed.cfg_id if self.committed else 0
                bank.cfg_id = rm.next_config_id(getattr(self, "last_id", 0), last, set())
                self.last_id = bank.cfg_id
                self.committed = bank
                self.committed_at = cycle
                self.commit_at = self.commit_at or cycle
                self.interleave_b = False
        elif addr == rm.CTRL:
            if data & 1:
                self.enable_at = cycle
            else:
                self.advance(cycle + 1)
                self.enable_at = None
        elif addr == rm.SAFETY_CAP:
            self.cap = data & 0x7FF

    def write_obs(self):
        obs = os.path.join(self.case_dir, "obs")
        os.makedirs(obs, exist_ok=True)
        with open(os.path.join(obs, "writes.txt"), "w") as handle:
            for cycle, addr, data, err in self.writes:
                handle.write(f"{cycle} {addr:03x} {data:08x} {err}\n")
        with open(os.path.join(obs, "sync.txt"), "w") as handle:
            handle.writelines(f"{c}\n" for c in self.syncs)
        with open(os.path.join(obs, "trig.txt"), "w") as handle:
            handle.writelines(f"{c}\n" for c in self.triggers)
        with open(os.path.join(obs, "resets.txt"), "w") as handle:
            handle.writelines(f"{low} {high}\n" for low, high in self.resets)
        for name in ("gate.txt", "reads.txt", "records.txt", "irq.txt", "axi.txt", "mem.txt", "tdc_withheld.txt"):
            open(os.path.join(obs, name), "w").close()
        self.write_faults(obs)
        # the TDC model holds back the S-block events of every channel whose gate stays closed
        withheld = []
        for epoch in self.replay().epochs:
            for frame in epoch.frames:
                for shot in frame.shots:
                    gates = shot_gates(frame, shot)
                    withheld += [(epoch.index, frame.number, shot["ordinal"], channel, time)
                                 for channel, time in shot["presented"] if not gates >> channel & 1]
        with open(os.path.join(obs, "tdc_withheld.txt"), "w") as handle:
            handle.writelines(" ".join(str(v) for v in line) + "\n" for line in withheld)
        self.withheld = withheld
        # expected content from the model on these boundaries and triggers
        replay = self.replay()
        records = []
        gates = []
        for epoch in replay.epochs:
            for frame in epoch.frames:
                words = frame.records + [frame.trailer]
                for index, word in enumerate(words if frame.done is not None else []):
                    records.append((frame.done - len(words) + 1 + index, word, index == len(words) - 1))
                for shot in frame.shots:
                    gates.append((shot["trigger"] + frame.profile.spad_on, shot_gates(frame, shot)))
                    gates.append((shot["trigger"] + frame.profile.spad_off, 0))
        memory = {}
        for dma_pass in replay.dma_passes:
            for address, value in zip(dma_pass["addresses"], dma_pass["values"]):
                if address is not None:
                    for byte in range(dma_pass["esize"]):
                        memory[address + byte] = value >> (8 * byte) & 0xFF
        with open(os.path.join(obs, "mem.txt"), "w") as handle:
            for address in sorted(memory):
                handle.write(f"{address:08x} {memory[address]:02x}\n")
        with open(os.path.join(obs, "axi.txt"), "w") as handle:
            handle.writelines(bus_log(replay))
        with open(os.path.join(obs, "records.txt"), "w") as handle:
            for cycle, word, last in sorted(records):
                handle.write(f"{cycle} {word:016x}{' L' if last else ''}\n")
        with open(os.path.join(obs, "gate.txt"), "w") as handle:
            for cycle, value in sorted(gates):
                handle.write(f"{cycle} {value:016x}\n")
        reads = []
        for epoch in replay.epochs:
            model = ReadModel(replay, epoch)
            hold = None
            for cycle, addr in self.reads:
                if not epoch.high <= cycle < epoch.end:
                    continue
                if addr not in rm.ALL_REGS:
                    reads.append((cycle, addr, 0, 1))
                    continue
                setup = setup_of(cycle)
                value = model.value_at(addr, cycle)
                if addr == rm.LF_NUMBER:
                    done = model.done_frames(setup)
                    hold = done[-1] if done else None
                if is_lf_hold(addr):
                    value = model.lf_set(hold)[addr]
                if value is None:
                    value = replay.shadow_at(epoch, cycle).read_static(addr)
                if addr == rm.STATUS:
                    value = model.status_at(setup)[0]
                if addr == rm.IRQ_STATUS:
                    value = irq_status_at(epoch, model.events, setup)[0]
                if addr == rm.DMA_STATUS:
                    value = model.dma_status_at(setup)[0]
                if addr == rm.ECC_STATUS:
                    value = model.ecc_status_at(setup)[0]
                if addr in (rm.ECC_CE_COUNT, rm.ECC_UE_COUNT):
                    value = model.ecc_count_at("CE" if addr == rm.ECC_CE_COUNT else "UE", setup)[1]
                if addr == rm.ECC_UE_CAPTURE:
                    value = model.capture_at(setup) or 0
                if addr == rm.ECC_INJECT:
                    value = model.inject_at(setup)[0]
                if value is None:
                    value = 0
                reads.append((cycle, addr, value, 0))
        with open(os.path.join(obs, "reads.txt"), "w") as handle:
            for cycle, addr, value, err in reads:
                handle.write(f"{cycle} {addr:03x} {value:08x} {err}\n")


    def write_faults(self, obs):
        """Applies every fault whose anchor comes, at its anchor plus its offset, as the testbench does."""
        path = os.path.join(obs, "faults.txt")
        faults = read_faults(os.path.join(self.case_dir, "faults.txt"))
        if not faults:
            if os.path.exists(path):
                os.remove(path)
            return
        lines = []
        for fault in faults:
            if fault.epoch >= len(self.frames):
                continue
            low, high = self.resets[fault.epoch]
            end = self.resets[fault.epoch + 1][0] if fault.epoch + 1 < len(self.resets) else float("inf")
            frames = [f for f in self.frames[fault.epoch] if f["boundary"] < end]
            if fault.anchor == "release":
                anchor = high + 2
            elif fault.anchor == "sync":
                anchor = frames[fault.index]["boundary"] if fault.index < len(frames) else None
            else:
                done = sorted(f["done"] for f in frames if f["done"] < end)
                anchor = done[fault.index] if fault.index < len(done) else None
            if anchor is not None:
                lines.append((anchor + fault.offset, fault.fields()))
        with open(path, "w") as handle:
            handle.writelines(f"{cycle} {fields}\n" for cycle, fields in lines)

    def replay(self):
        faults = read_faults(os.path.join(self.case_dir, "faults.txt"))
        obs = Observations(self.case_dir)
        replay = Replay(obs, parse_shots(os.path.join(self.case_dir, "shots.txt")), self.case, Log("bench"),
                        faults=faults)
        for epoch, frames in zip(replay.epochs, self.frames):
            epoch.observed_frames = [[(f["done"], 0)] for f in frames if f["done"] < epoch.end]
        match_applied(faults, obs.faults_applied, replay.epochs, replay.log)
        self.log = replay.log
        for epoch, frames in zip(replay.epochs, self.frames):
            replay.configure(epoch)
            replay.sequence(epoch)
            replay.attribute(epoch)
            replay.process(epoch)
        replay.plan_dma()
        return replay


def run(case_dir):
    bench = Bench(case_dir).run()
    bench.write_obs()
    return bench


def pass_bursts(dma_pass):
    """Beats of one pass as the DMA forms them, grouped into bursts of up to 16 consecutive lines
    within a 4 KB page: lists of (line, data, strobe)."""
    esize = dma_pass["esize"]
    beats = []
    previous = None
    for address, value in zip(dma_pass["addresses"], dma_pass["values"]):
        if address is None:
            continue
        line, offset = address & ~0xF, address & 0xF
        if previous is None or address != previous + esize or line != beats[-1][0]:
            beats.append([line, 0, 0])
        beats[-1][1] |= value << (8 * offset)
        beats[-1][2] |= ((1 << esize) - 1) << offset
        previous = address
    bursts = []
    for line, data, strobe in beats:
        last = bursts[-1][-1][0] if bursts else None
        if last is not None and line == last + 16 and line % 4096 and len(bursts[-1]) < 16:
            bursts[-1].append((line, data, strobe))
        else:
            bursts.append([(line, data, strobe)])
    return bursts


def bus_log(replay):
    """AW and W lines of every pass of the model, each burst stamped with its frame's close."""
    frames = {(f.epoch, f.number): f for e in replay.epochs for f in e.frames}
    lines = []
    for dma_pass in replay.dma_passes:
        cycle = frames[(dma_pass["epoch"], dma_pass["frame"])].close
        for burst in pass_bursts(dma_pass):
            lines.append(f"AW {cycle} {burst[0][0]:08x} {len(burst) - 1}\n")
            for index, (_, data, strobe) in enumerate(burst):
                lines.append(f"W {cycle} {data:032x} {strobe:04x} {int(index == len(burst) - 1)}\n")
    return lines


def mutate(source, target, name, edit):
    """A copy of a case folder with the observation file name changed by edit, for checks that
    must fail."""
    shutil.copytree(source, target)
    path = os.path.join(target, "obs", name)
    with open(path) as handle:
        lines = handle.read().splitlines()
    edit(lines)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return target
