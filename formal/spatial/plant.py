#!/usr/bin/env python3
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv",
                                "scripts"))
import plant_bugs

CYCLE_PS = 3000  # testbench clock period

# Deliberate test bugs, each a list of (file under rtl, text, replacement). The harness names the
# ring's slots by their count, so a bug that changes the count changes it there too.
BUGS = {
    "slots_short": [
        ("lrp_spatial.sv",
         "  localparam int unsigned Slots = 2 * ColsLimit + 3;\n",
         "  localparam int unsigned Slots = 2 * ColsLimit + 2;\n"),
        ("lrp_spatial.sv",
         "RingHoldsNeighbourhood, Slots == 2 * ColsLimit + 3",
         "RingHoldsNeighbourhood, Slots == 2 * ColsLimit + 2"),
        ("../formal/spatial/lrp_spatial_formal.sv",
         "  localparam int unsigned Slots = 2 * ColsLimit + 3;\n",
         "  localparam int unsigned Slots = 2 * ColsLimit + 2;\n"),
    ],
    "previous_frame": [
        ("lrp_spatial.sv",
         "      in_slot_q    <= '0;\n      input_done_q <= 1'b0;\n",
         "      input_done_q <= 1'b0;\n"),
    ],
    "early_frame": [
        ("lrp_spatial.sv",
         "  logic modes_pop;\n",
         "  logic modes_pop;\n  logic out_done_q;\n"),
        ("lrp_spatial.sv",
         "  group_t out_group_q;\n  logic out_done_q;\n",
         "  group_t out_group_q;\n"),
        ("lrp_spatial.sv",
         "      in_ready_o = !ring_busy_q && !modes_full && out_ready_i;\n",
         "      in_ready_o = (!ring_busy_q || out_done_q) && !modes_full && out_ready_i;\n"),
    ],
    "next_group": [
        ("lrp_spatial.sv",
         "      .read_group_i  (GroupAddrWidth'(out_group_q)),\n",
         "      .read_group_i  (GroupAddrWidth'(out_group_q + 1'b1)),\n"),
    ],
}


def run_checks(folder, args):
    job = os.path.join(folder, "formal", "spatial")
    sources = (job, os.path.join(folder, "rtl"))
    checks = [plant_bugs.Check("proof", *plant_bugs.prove(folder, job, "lrp_spatial.sby",
                                                          args.task, args.timeout, sources))]
    if args.bmc:
        trace = plant_bugs.prove(folder, job, "lrp_spatial.sby", "bmc", args.timeout, sources)
        checks.append(plant_bugs.Check("from reset with 8 channels", *trace))

    # The harness's assertions first, then the unit's, then the watchdog
    bench = plant_bugs.testbench(["-F", os.path.join(job, "sim.f"), "--top",
                                  "tb_lrp_spatial_formal", "--seed", str(args.seed),
                                  f"+seed={args.seed}"],
                                 os.path.join(folder, "sim"), args.timeout,
                                 "tb_lrp_spatial_formal", CYCLE_PS,
                                 scopes=(r"u_harness\.\w+", r"[\w.]+"))
    checks.append(plant_bugs.Check("testbench", *bench))
    return checks


def options(parser):
    parser.add_argument("--task", default="prove_cols4")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bmc", action="store_true",
                        help="also run the bounded task from reset, for a trace")


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "formal/spatial"), run_checks,
                             needed=("proof", "testbench"), summary="caught by both",
                             options=options))
