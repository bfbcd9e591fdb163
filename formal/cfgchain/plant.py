#!/usr/bin/env python3
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv",
                                "scripts"))
import plant_bugs

# Deliberate test bugs, each a list of (file under rtl, text, replacement)
BUGS = {
    "committed_id": [
        ("lrp_shot.sv",
         "          cfg_id: frame_now.cfg_id,\n",
         "          cfg_id: next_snapshot_i.cfg_id,\n"),
    ],
    "late_snapshot": [
        ("lrp_regs_bank.sv",
         "      snapshots_d[boundary_buffer_i] = next_snapshot;\n",
         ""),
        ("lrp_regs_bank.sv",
         "    dump_remaining_d = dump_remaining_q;\n    if (boundary_i) begin\n",
         "    dump_remaining_d = dump_remaining_q;\n"
         "    if (late_boundary_q) begin\n"
         "      snapshots_d[late_buffer_q] = next_snapshot;\n"
         "    end\n"
         "    if (boundary_i) begin\n"),
        ("lrp_regs_bank.sv",
         "  // An accepted commit restarts the alternation and the dump counts",
         "  logic late_boundary_q;\n"
         "  buffer_t late_buffer_q;\n"
         "  always_ff @(posedge clk_i or negedge rst_ni) begin\n"
         "    if (!rst_ni) begin\n"
         "      late_boundary_q <= 1'b0;\n"
         "      late_buffer_q <= '0;\n"
         "    end else begin\n"
         "      late_boundary_q <= boundary_i;\n"
         "      late_buffer_q <= boundary_buffer_i;\n"
         "    end\n"
         "  end\n\n"
         "  // An accepted commit restarts the alternation and the dump counts"),
    ],
    "first_gates": [
        ("lrp_regs_bank.sv",
         "  assign gate_profile = commit_accepted ? shadow_q.profile_a : next_profile;\n",
         "  assign gate_profile = next_profile;\n"),
    ],
    "lane_snapshot": [
        ("lrp_ingress.sv",
         "  assign lane_snapshot = snapshots_i[lane_buffer_q];\n",
         "  assign lane_snapshot = snapshots_i[boundary_buffer_i];\n"),
    ],
    "gate_shifts": [
        ("lrp_shot.sv",
         "      shot_select[c] = gate_level[frame_q.shifts[c]];\n"
         "      next_select[c] = next_level_q[frame_q.shifts[c]];\n",
         "      shot_select[c] = gate_level[next_snapshot_i.shifts[c]];\n"
         "      next_select[c] = next_level_q[next_snapshot_i.shifts[c]];\n"),
    ],
    "count_level": [
        ("lrp_shot.sv",
         "  assign fired_bits = trigger ? slot_level : '0;\n",
         "  assign fired_bits = trigger ? level_after(slot_index_now) : '0;\n"),
    ],
    "lane_selection": [
        ("lrp_ingress.sv",
         "      lane_slot_q <= tag_now.slot;\n",
         "      lane_slot_q <= '0;\n"),
    ],
}


def run_checks(folder, args):
    job = os.path.join(folder, "formal", "cfgchain")
    proof = plant_bugs.prove(folder, job, "lrp_cfgchain.sby", "prove", args.timeout)
    bench = plant_bugs.testbench(["-F", os.path.join(job, "sim.f"), "--top", "tb_lrp_cfgchain",
                                  "--seed", str(args.seed), f"+seed={args.seed}"],
                                 os.path.join(folder, "sim"), args.timeout, "tb_lrp_cfgchain")
    return [plant_bugs.Check("proof", *proof), plant_bugs.Check("testbench", *bench)]


def options(parser):
    parser.add_argument("--seed", type=int, default=1)


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "formal/cfgchain", "formal/common"), run_checks,
                             needed=("proof", "testbench"), summary="caught by both",
                             options=options))
