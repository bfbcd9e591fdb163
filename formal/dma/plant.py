#!/usr/bin/env python3
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv",
                                "scripts"))
import plant_bugs

CYCLE_PS = 3000  # testbench clock period

# Deliberate test bugs, each a list of (file under rtl, text, replacement)
BUGS = {
    # Make a load result wait for the next pass start when it arrives in the start cycle.
    "result_late": [
        ("lrp_out_table.sv",
         "  assign pending_o          = pending_q && !beat_fire;\n",
         "  assign pending_o          = pending_q && !beat_fire && !result_valid_q;\n"),
    ],
    # Let a pass start take a load one cycle before its result arrives.
    "result_early": [
        ("lrp_out_table.sv",
         "  assign pending_o          = pending_q && !beat_fire;\n",
         "  assign pending_o          = (pending_q || (checking_q && reason == DmaReasonNone))\n"
         "      && !beat_fire;\n"),
    ],
    # Keep a waiting table when a new load's first beat arrives in the start cycle.
    "beat_keeps_pending": [
        ("lrp_out_table.sv",
         "  assign pending_o          = pending_q && !beat_fire;\n",
         "  assign pending_o          = pending_q;\n"),
    ],
    # Take the format of the inactive table whether or not it waits.
    "format_inactive": [
        ("lrp_out_table.sv",
         "  assign start_format_o     = pending_o ? inactive_q.format : active_q.format;\n",
         "  assign start_format_o     = inactive_q.format;\n"),
    ],
    # Sample the base when the pass leaves idle rather than at its start.
    "base_at_idle": [
        ("lrp_out_agu.sv",
         "            pass_base_q     <= {start_base_q, 4'h0};\n",
         "            pass_base_q     <= base_i;\n"),
    ],
    # Go from the swap straight to the pass, so the generator keeps the old table's parameters.
    "fill_skipped": [
        ("lrp_out_agu.sv",
         "          start_swap_q <= 1'b0;\n          state_q      <= StateFill;\n",
         "          start_swap_q <= 1'b0;\n          state_q      <= StateLoad;\n"),
    ],
    # Decide on the swap when the pass leaves idle rather than at its start.
    "swap_at_idle": [
        ("lrp_out_agu.sv",
         "            state_q         <= start_swap_q ? StateSwap : StateLoad;\n",
         "            state_q         <= table_pending_i ? StateSwap : StateLoad;\n"),
    ],
}


def run_checks(folder, args):
    job = os.path.join(folder, "formal", "dma")
    caught, note = plant_bugs.prove(folder, job, "lrp_out_bind.sby", "bmc", args.timeout, (job,))
    checks = [plant_bugs.Check("proof", caught, f"bmc {note}")]

    # Only the harness's assertions count, not those inside the units
    harness = plant_bugs.testbench(["-F", os.path.join(job, "bind.f"), "--top",
                                    "tb_lrp_out_bind_formal", "--seed", str(args.seed),
                                    f"+seed={args.seed}"],
                                   os.path.join(folder, "sim"), args.timeout,
                                   "tb_lrp_out_bind_formal", CYCLE_PS,
                                   scopes=(r"u_harness\.\w+",), fail_line=False)
    checks.append(plant_bugs.Check("proof testbench", *harness))
    return checks


def options(parser):
    parser.add_argument("--seed", type=int, default=1)


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "formal/dma"), run_checks,
                             needed=("proof", "proof testbench"),
                             summary="caught by the binding proof and its testbench",
                             options=options))
