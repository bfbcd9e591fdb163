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
    # Apply the results of the frame one back, at the next boundary.
    "next_boundary": [
        ("lrp_adapt.sv",
         "            unique case (staged_q[boundary_buffer_i][c])\n",
         "            unique case (staged_q[~boundary_buffer_i][c])\n"),
    ],
    # Apply results staged under an ID older than the last seeding.
    "older_id": [
        ("lrp_adapt.sv",
         "staged_profile == 1'(p) && staged_current && ran == entry &&",
         "staged_profile == 1'(p) && ran == entry &&"),
    ],
    # Keep a buffer's results after its boundary, so a later boundary applies them again.
    "applied_twice": [
        ("lrp_adapt.sv",
         "        for (int c = 0; c < Channels; c++) begin\n"
         "          staged_q[boundary_buffer_i][c] <= ResultNone;\n"
         "        end\n",
         ""),
    ],
    # Seed only after reset, never on a new ID.
    "no_reseed": [
        ("lrp_adapt.sv",
         "  assign seed = !seeded_q || adapt_next_i.cfg_id != seed_id_q;\n",
         "  assign seed = !seeded_q;\n"),
    ],
    # Stage a result for a channel flagged by an uncorrectable error.
    "flagged_staged": [
        ("lrp_adapt.sv",
         " && item_in_range && !point_i.ue;\n",
         " && item_in_range;\n"),
    ],
    # Apply a result whose frame ran another shift than the entry.
    "stale_shift": [
        ("lrp_adapt.sv",
         "staged_profile == 1'(p) && staged_current && ran == entry &&",
         "staged_profile == 1'(p) && staged_current &&"),
    ],
}


def run_checks(folder, args):
    job = os.path.join(folder, "formal", "adapt")
    checks = [plant_bugs.Check(label, *plant_bugs.prove(folder, job, "lrp_adapt.sby", task,
                                                         args.timeout, (job,)))
              for label, task in (("proof", args.task), ("from reset", "bmc"))]

    # Only the harness's assertions count here, not its FAIL line of too few cases
    harness = plant_bugs.testbench(["-F", os.path.join(job, "sim.f"), "--top",
                                    "tb_lrp_adapt_formal", "--seed", str(args.seed),
                                    f"+seed={args.seed}"],
                                   os.path.join(folder, "sim"), args.timeout,
                                   "tb_lrp_adapt_formal", CYCLE_PS, scopes=(r"[\w.]+",),
                                   fail_line=False)
    checks.append(plant_bugs.Check("proof testbench", *harness))

    # The unit testbench on the model's vectors
    vectors = os.path.join(folder, "vectors")
    model = plant_bugs.run([sys.executable, "dv/unit/adapt/model.py", "--seed", str(args.seed),
                            "--out", vectors], folder, args.timeout)
    if model is None:
        unit = False, "model timed out"
    elif model.returncode != 0:
        unit = False, f"model failed (exit {model.returncode})"
    else:
        unit = plant_bugs.testbench(["-F", "dv/unit/adapt/files.f", "--top", "tb_lrp_adapt",
                                     "--seed", str(args.seed), f"+vectors={vectors}"],
                                    folder, args.timeout, "tb_lrp_adapt")
    checks.append(plant_bugs.Check("unit testbench", *unit))
    return checks


def options(parser):
    parser.add_argument("--task", default="prove_ch2")
    parser.add_argument("--seed", type=int, default=1)


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "formal/adapt", "dv/unit/adapt", "dv/common"),
                             run_checks, needed=("proof", "from reset", "proof testbench"),
                             summary="caught by the proof and its testbench", options=options))
