#!/usr/bin/env python3
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import plant_bugs

SEEDS = (1, 2)

# Deliberate test bugs of adaptive shot counts, each a list of (file under rtl, text, replacement)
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


def run_checks(folder, args):
    # The testbench seed by seed, then the structural checks of the APB pins and the AUTO paths,
    # until one of them fails
    checks = []
    for seed in SEEDS:
        bench = plant_bugs.testbench(["-F", os.path.join(folder, "dv", "unit", "regs", "files.f"),
                                      "--top", "tb_lrp_regs", "--seed", str(seed),
                                      f"+seed={seed}"],
                                     folder, args.timeout, "tb_lrp_regs", error_lines=True)
        checks.append(plant_bugs.Check(f"testbench seed {seed}", *bench))
        if bench[0]:
            return checks
    pins = plant_bugs.yosys_checks("dv/unit/regs/pins.ys", folder, args.timeout)
    checks.append(plant_bugs.Check("pins", *pins))
    return checks


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "dv/common", "dv/unit/regs"), run_checks,
                             timeout=600))
