#!/usr/bin/env python3
"""Apply each deliberate test bug to a copy of the register file, then run its unit checks."""
import argparse
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
SEEDS = (1, 2)

# Each bug is a list of (file under rtl, text, replacement); every text must occur exactly once.
# These are deliberate test bugs of adaptive shot counts, applied to copies only.
BUGS = {
    "manual_unclamped": [
        ("lrp_regs_bank.sv",
         "? next_profile.shift_max : committed_q.shots_table[c];",
         "? committed_q.shots_table[c] : committed_q.shots_table[c];")],
    "auto_from_manual": [
        ("lrp_regs_bank.sv",
         "AdaptAuto:   next_shifts = auto_shifts_i;",
         "AdaptAuto:   next_shifts = manual_shifts;")],
    "off_from_auto": [
        ("lrp_regs_bank.sv",
         "default:     next_shifts = '0;",
         "default:     next_shifts = auto_shifts_i;")],
    "next_always_a": [
        ("lrp_regs_bank.sv", "profile_b: next_is_b_q,", "profile_b: 1'b0,")],
    "shift_max_swapped": [
        ("lrp_regs_bank.sv",
         "shift_max_a: committed_q.profile_a.shift_max,",
         "shift_max_a: committed_q.profile_b.shift_max,")],
    "shots_from_shadow": [
        ("lrp_regs_bank.sv",
         "shots_table: committed_q.shots_table",
         "shots_table: shadow_q.shots_table")],
    "id_of_running_frame": [
        ("lrp_regs_bank.sv",
         "cfg_id: committed_id_q,",
         "cfg_id: snapshots_q[active_buffer_q].cfg_id,")],
    "next_loops_back": [
        ("lrp_regs_bank.sv",
         "profile_b: next_is_b_q,",
         "profile_b: next_is_b_q ^ auto_shifts_i[0][0],")],
    "shots_index_stuck": [
        ("lrp_regs_bank.sv",
         "wdata_i[ShiftWidth-1:0];\n            cal_index_d = cal_index_t'(channel_next);",
         "wdata_i[ShiftWidth-1:0];")],
    "shots_read_narrow": [
        ("lrp_regs_bank.sv",
         "CalShots:   cal_read[ShiftWidth-1:0] =",
         "CalShots:   cal_read[ShiftWidth-2:0] =")],
    "conf_high_read": [
        ("lrp_regs_pkg.sv", "word[15:8] = profile.conf_high;", "word[14:8] = profile.conf_high;")],
    "int_high_write": [
        ("lrp_regs_pkg.sv",
         "result.int_high = data[31:16];",
         "result.int_high = data[30:15];")],
    "shift_max_write": [
        ("lrp_regs_pkg.sv", "result.shift_max = data[6:4];", "result.shift_max = data[5:3];")],
    "profile_words_14": [
        ("lrp_regs_pkg.sv",
         "&& {1'b0, word[ProfileIndexWidth-1:0]} < (ProfileIndexWidth + 1)'(ProfileWords);",
         "&& word[ProfileIndexWidth-1:0] < ProfileIndexWidth'(ProfileWords);")],
    "state_b_missing": [
        ("lrp_regs_pkg.sv",
         "in_range(word, RegAdaptStateA, word_addr_t'(StateWords)) ||\n"
         "        in_range(word, RegAdaptStateB, word_addr_t'(StateWords));",
         "in_range(word, RegAdaptStateA, word_addr_t'(StateWords));")],
    "old_version": [
        ("lrp_regs_pkg.sv",
         "localparam word_t BlockId = 32'h4C52_5013;",
         "localparam word_t BlockId = 32'h4C52_5012;")],
    "adapt_shots_strict": [
        ("lrp_regs_validate.sv",
         "&& profile[p].shots <= (FewestShots << profile[p].shift_max);",
         "&& profile[p].shots < (FewestShots << profile[p].shift_max);")],
    "marks_truncated": [
        ("lrp_regs_validate.sv",
         "(MarkWidth'(profile[p].int_high) < {profile[p].int_low, 2'b00}",
         "(profile[p].int_high < {profile[p].int_low[13:0], 2'b00}")],
    "adapt_3_accepted": [
        ("lrp_regs_validate.sv", "|| profile[p].adapt == adapt_e'(2'd3);", ";")],
    "spatial_adapt_auto_only": [
        ("lrp_regs_validate.sv",
         "profile[p].spatial && profile[p].adapt != AdaptOff;",
         "profile[p].spatial && profile[p].adapt == AdaptAuto;")],
    "conf_high_equal_fails": [
        ("lrp_regs_validate.sv",
         "|| profile[p].conf_high < profile[p].threshold_k);",
         "|| profile[p].conf_high <= profile[p].threshold_k);")],
    "marks_in_manual": [
        ("lrp_regs_validate.sv",
         "first_d[p].adapt_marks = profile[p].adapt == AdaptAuto",
         "first_d[p].adapt_marks = profile[p].adapt != AdaptOff")],
    "shift_shots_swapped": [
        ("lrp_regs_counters.sv",
         "read_data_o = {hold_q.counters.fired[2*n+1], hold_q.counters.fired[2*n]};",
         "read_data_o = {hold_q.counters.fired[2*n], hold_q.counters.fired[2*n+1]};")],
    "shift_shots_from_bit_0": [
        ("lrp_regs_counters.sv",
         "shot_count_t'(shot_here && shot_counts_q.fired[shift]);",
         "shot_count_t'(shot_here && shot_counts_q.fired[0]);")],
    "shift_shots_wrap": [
        ("lrp_regs_counters.sv",
         "sum.fired[shift] = add_saturating_shots(frame_q[b].fired[shift], "
         "increment.fired[shift][0]);",
         "sum.fired[shift] = frame_q[b].fired[shift] + increment.fired[shift];")],
    "shift_7_not_latched": [
        ("lrp_regs_counters.sv",
         "latched_d.counters = frame_d[frame_done_i.buffer];",
         "latched_d.counters = frame_d[frame_done_i.buffer];\n"
         "      latched_d.counters.fired[7] = frame_q[frame_done_i.buffer].fired[7];")],
    "state_word_index": [
        ("lrp_regs.sv",
         "ChannelsPerStateWord*int'(setup_word[StateIndexWidth-1:0])+k];",
         "int'(setup_word[StateIndexWidth-1:0])+k];")],
    "state_profile_a_only": [
        ("lrp_regs.sv",
         "state_read_data[StateFieldWidth*k+:ShiftWidth] = adapt_state_i[p][",
         "state_read_data[StateFieldWidth*k+:ShiftWidth] = adapt_state_i[0][")],
}


def plant(name, folder):
    shutil.rmtree(folder, ignore_errors=True)
    for part in ("rtl", os.path.join("dv", "common"), os.path.join("dv", "unit", "regs")):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part))
    for file, text, replacement in BUGS[name]:
        path = os.path.join(folder, "rtl", file)
        with open(path) as handle:
            source = handle.read()
        if source.count(text) != 1:
            raise SystemExit(f"{name}: the text to replace in {file} occurs "
                             f"{source.count(text)} times")
        with open(path, "w") as handle:
            handle.write(source.replace(text, replacement))


def simulate(folder, seed, timeout):
    """Return whether the testbench failed, and its first error."""
    files = os.path.join(folder, "dv", "unit", "regs", "files.f")
    command = os.environ["SIM"].split() + ["-F", files, "--top", "tb_lrp_regs", "--seed",
                                           str(seed), f"+seed={seed}"]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "timed out"
    log = result.stdout + result.stderr
    if "PASS tb_lrp_regs" in log and result.returncode == 0:
        return False, "PASS"
    errors = [line.strip() for line in log.splitlines() if line.startswith("ERROR")]
    failed = [line.strip() for line in log.splitlines() if line.startswith("FAIL")]
    if errors or failed:
        return True, (errors or failed)[0]
    return False, f"no verdict (exit {result.returncode})"


def check_pins(folder, timeout):
    """Return whether the structural checks of the APB pins and the AUTO paths failed."""
    try:
        script = os.path.join("dv", "unit", "regs", "pins.ys")
        result = subprocess.run(["yosys", "-q", "-s", script], cwd=folder, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "timed out"
    if result.returncode == 0:
        return False, "PASS"
    failed = [line for line in (result.stdout + result.stderr).splitlines()
              if "Assertion failed" in line]
    return bool(failed), failed[0] if failed else f"no verdict (exit {result.returncode})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("bugs", nargs="*", default=list(BUGS))
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    if not os.environ.get("SIM"):
        raise SystemExit("SIM, the simulator command, is not set")
    caught = 0
    for name in args.bugs:
        folder = os.path.abspath(os.path.join(args.build, name))
        plant(name, folder)
        start = time.time()
        found, note = False, ""
        for seed in SEEDS:
            found, note = simulate(folder, seed, args.timeout)
            if found:
                note = f"testbench seed {seed}: {note}"
                break
        if not found:
            found, note = check_pins(folder, args.timeout)
            note = f"testbench PASS; pins {note}"
        print(f"{name}: {'caught' if found else 'MISSED'} ({time.time() - start:.0f} s) {note}",
              flush=True)
        caught += found
    print(f"{caught} of {len(args.bugs)} caught")
    return 0 if caught == len(args.bugs) else 1


if __name__ == "__main__":
    sys.exit(main())
