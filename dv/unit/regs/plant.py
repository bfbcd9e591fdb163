#!/usr/bin/env python3
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                "scripts"))
import plant_bugs

SEEDS = (1, 2)

# Deliberate test bugs of adaptive shot counts, of the packed dump registers and of the ECC
# registers, each a list of (file under rtl, text, replacement)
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
         "in_range(word, RegAdaptStateB, word_addr_t'(StateWords)) ||\n",
         "")],
    "old_version": [
        ("lrp_regs_pkg.sv",
         "localparam word_t BlockId = 32'h4C52_5015;",
         "localparam word_t BlockId = 32'h4C52_5014;")],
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
    # Packed histogram dumps
    "format_from_points": [
        ("lrp_regs_dma.sv",
         "if (sel_stream_q == StreamHist) begin\n            format_d",
         "if (1'b1) begin\n            format_d")],
    "format_read_on_points": [
        ("lrp_regs_dma.sv",
         "read_data_o[DescFormatBit] = (sel_stream_q == StreamHist) ? format_q : DumpRaw;",
         "read_data_o[DescFormatBit] = format_q;")],
    "format_on_point_loads": [
        ("lrp_regs_dma.sv",
         "load_format_q <= (dma_stream_e'(wdata_i[0]) == StreamHist) ? format_q : DumpRaw;",
         "load_format_q <= format_q;")],
    "format_not_copied": [
        ("lrp_regs_dma.sv", "desc_o.format = load_format_q;", "desc_o.format = format_q;")],
    "align_reason_dropped": [
        ("lrp_regs_dma.sv",
         "load_reason_q[load_result_i.stream] <= load_result_i.refused ? load_result_i.reason",
         "load_reason_q[load_result_i.stream] <= load_result_i.refused\n"
         "          && load_result_i.reason != DmaReasonPackedAlign ? load_result_i.reason")],
    "align_no_interrupt": [
        ("lrp_regs.sv",
         "irq_events[IrqDmaRefused] = load_result_valid_i && load_result_i.refused;",
         "irq_events[IrqDmaRefused] = load_result_valid_i && load_result_i.refused\n"
         "        && load_result_i.reason <= DmaReasonModTarget;")],
    "cut_status_clear_wins": [
        ("lrp_regs_dma.sv",
         "dump_cut_q <= (dump_cut_q && !dump_cut_clear) || dump_cut_i;",
         "dump_cut_q <= (dump_cut_q || dump_cut_i) && !dump_cut_clear;")],
    "cut_cleared_with_error": [
        ("lrp_regs_dma.sv",
         "&& wdata_i[DumpCutBit];",
         "&& wdata_i[0];")],
    "cut_without_valid": [
        ("lrp_regs.sv",
         "assign dump_cut = frame_done_i.valid && frame_done_i.dump_cut;",
         "assign dump_cut = frame_done_i.dump_cut;")],
    "cut_from_every_dump": [
        ("lrp_regs.sv",
         "assign dump_cut = frame_done_i.valid && frame_done_i.dump_cut;",
         "assign dump_cut = frame_done_i.valid && frame_done_i.dump_written;")],
    "cut_one_cycle_late": [
        ("lrp_regs_dma.sv",
         "dump_cut_q <= (dump_cut_q && !dump_cut_clear) || dump_cut_i;",
         "dump_cut_late_q <= dump_cut_i;\n"
         "      dump_cut_q <= (dump_cut_q && !dump_cut_clear) || dump_cut_late_q;"),
        ("lrp_regs_dma.sv",
         "  logic                                            dump_cut_clear;\n",
         "  logic                                            dump_cut_clear;\n"
         "  logic dump_cut_late_q = 1'b0;\n")],
    "dump_set_every_frame": [
        ("lrp_regs_counters.sv",
         "if (frame_done_i.valid && frame_done_i.dump_written) begin",
         "if (frame_done_i.valid) begin")],
    "dump_number_of_last_frame": [
        ("lrp_regs_counters.sv",
         "dump_d.number = snapshots_i[frame_done_i.buffer].frame_number;",
         "dump_d.number = latched_q.number;")],
    "dump_format_from_cut": [
        ("lrp_regs_counters.sv",
         "dump_d.format = frame_done_i.dump_format;",
         "dump_d.format = dump_format_e'(frame_done_i.dump_cut);")],
    "dump_error_from_cut": [
        ("lrp_regs_counters.sv",
         "dump_d.dma_error = frame_done_i.dma_error;",
         "dump_d.dma_error = frame_done_i.dump_cut;")],
    "dump_valid_bit_missing": [
        ("lrp_regs_counters.sv",
         "read_data_o[11] = dump_q.valid;",
         "read_data_o[11] = 1'b0;")],
    "dump_length_13_bits": [
        ("lrp_regs_counters.sv",
         "RegLdLength: read_data_o[DumpLengthWidth-1:0] = dump_q.length;",
         "RegLdLength: read_data_o[12:0] = dump_q.length[12:0];")],
    "dump_shifts_of_last_frame": [
        ("lrp_regs_counters.sv",
         "read_data_o = state_word(dump_q.shifts, j);",
         "read_data_o = state_word(latched_q.shifts, j);")],
    "lf_shifts_not_held": [
        ("lrp_regs_counters.sv",
         "read_data_o = state_word(hold_q.shifts, j);",
         "read_data_o = state_word(latched_q.shifts, j);")],
    "lf_shifts_other_buffer": [
        ("lrp_regs_counters.sv",
         "latched_d.shifts = snapshots_i[frame_done_i.buffer].shifts;",
         "latched_d.shifts = snapshots_i[~frame_done_i.buffer].shifts;")],
    "shift_word_index": [
        ("lrp_regs_pkg.sv",
         "word[StateFieldWidth*k+:ShiftWidth] = shifts[ChannelsPerStateWord*index+k];",
         "word[StateFieldWidth*k+:ShiftWidth] = shifts[index+k];")],
    "dump_hole_answers": [
        ("lrp_regs_pkg.sv",
         "RegAgeHigherPoints, RegLdNumber, RegLdInfo, RegLdLength: begin",
         "RegAgeHigherPoints, RegLdNumber, RegLdInfo, RegLdLength, RegLdLength + 10'd1: begin")],
    "lf_shifts_missing": [
        ("lrp_regs_pkg.sv",
         "in_range(word, RegLfShifts, word_addr_t'(StateWords)) ||\n",
         "")],
    # ECC registers
    "ecc_flag_not_cleared": [
        ("lrp_regs_counters.sv",
         "flags_d[b].ue = (flags_q[b].ue && !start) ||",
         "flags_d[b].ue = flags_q[b].ue ||")],
    "ecc_frame_count_wraps": [
        ("lrp_regs_counters.sv",
         "sum.ecc_ue = add_saturating_ecc(frame_q[b].ecc_ue, ecc_events_q.ue[b]);",
         "sum.ecc_ue = frame_q[b].ecc_ue + ecc_frame_count_t'(ecc_events_q.ue[b]);")],
    "ecc_lf_halves_swapped": [
        ("lrp_regs_counters.sv",
         "read_data_o = {hold_q.counters.ecc_ue, hold_q.counters.ecc_ce};",
         "read_data_o = {hold_q.counters.ecc_ce, hold_q.counters.ecc_ue};")],
    "ecc_ue_count_buffer_0_only": [
        ("lrp_regs_counters.sv",
         "assign ecc_ue_step = {1'b0, ecc_events_q.ue[0]} + {1'b0, ecc_events_q.ue[1]};",
         "assign ecc_ue_step = {1'b0, ecc_events_q.ue[0]};")],
    "ecc_ce_count_not_cleared": [
        ("lrp_regs_counters.sv",
         "ecc_ce_count_q <= clear ? counter_t'(ecc_ce_step) : add_saturating(",
         "ecc_ce_count_q <= add_saturating(")],
    "ecc_ue_mask_not_held": [
        ("lrp_regs_counters.sv",
         "RegLfUeMaskHi: read_data_o = hold_q.ue_mask[63:32];",
         "RegLfUeMaskHi: read_data_o = latched_q.ue_mask[63:32];")],
    "ecc_lf_mask_other_buffer": [
        ("lrp_regs_counters.sv",
         "latched_d.ue_mask = ecc_ue_flags_i[frame_done_i.buffer];",
         "latched_d.ue_mask = ecc_ue_flags_i[~frame_done_i.buffer];")],
    "ecc_ld_mask_of_last_frame": [
        ("lrp_regs_counters.sv",
         "dump_d.ue_mask = ecc_ue_flags_i[frame_done_i.buffer];",
         "dump_d.ue_mask = latched_q.ue_mask;")],
    "ecc_status_clear_wins": [
        ("lrp_regs.sv",
         "ecc_status_q <= (ecc_status_q & ~ecc_clear) | ecc_events;",
         "ecc_status_q <= (ecc_status_q | ecc_events) & ~ecc_clear;")],
    "ecc_capture_overwritten": [
        ("lrp_regs.sv", "if (capture_q.valid && !ue_kept) begin", "if (capture_q.valid) begin")],
    "ecc_capture_not_masked": [
        ("lrp_regs.sv",
         "if (ecc_status_q[EccStatusUe]) begin\n          local_read_data = capture_word",
         "if (1'b1) begin\n          local_read_data = capture_word")],
    "ecc_irq_ue_from_ce": [
        ("lrp_regs.sv",
         "irq_events[IrqEccUe] = ecc_events[EccStatusUe];",
         "irq_events[IrqEccUe] = ecc_events[EccStatusCe];")],
    "ecc_fire_beats_write": [
        ("lrp_regs.sv",
         "if (write_ok && word_q == RegEccInject) begin\n        inject_q <= inject_of(wdata_q);\n"
         "      end else if (ecc_inject_fired_i) begin\n        inject_q.armed <= 1'b0;\n      end",
         "if (write_ok && word_q == RegEccInject) begin\n        inject_q <= inject_of(wdata_q);\n"
         "      end\n      if (ecc_inject_fired_i) begin\n        inject_q.armed <= 1'b0;\n      end")],
    "ecc_fire_keeps_armed": [
        ("lrp_regs.sv", "inject_q.armed <= 1'b0;", "inject_q.armed <= inject_q.armed;")],
    "ecc_fired_not_reported": [
        ("lrp_regs.sv",
         "ecc_events[EccStatusInjectFired] = ecc_inject_fired_i;",
         "ecc_events[EccStatusInjectFired] = 1'b0;")],
    "ecc_inject_bank_shifted": [
        ("lrp_regs_pkg.sv", "inject.bank = word[19:16];", "inject.bank = word[20:17];")],
    "ecc_inject_hole_answers": [
        ("lrp_regs_pkg.sv",
         "RegEccStatus, RegEccInject: begin",
         "RegEccStatus, RegEccInject, RegEccInject + 10'd1: begin")],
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
