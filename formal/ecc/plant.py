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
    # Data bit 63 takes an unused column of weight 5. The code stays SEC-DED, so only the
    # reference check byte of the specification's matrix tells.
    "matrix_column": [
        ("lrp_ecc_matrix.svh", "    8'h57,\n", "    8'h7a,\n"),
    ],
    # Data bit 0 takes the column of data bit 1.
    "matrix_column_shared": [
        ("lrp_ecc_matrix.svh", "    8'h0b,\n    8'h07\n", "    8'h0b,\n    8'h0b\n"),
    ],
    # Data bits 56 to 63 are classified as corrected but never inverted.
    "dropped_correction": [
        ("lrp_ecc_dec.sv",
         "  assign data_o     = read_data ^ data_hit;\n",
         "  assign data_o     = read_data ^ {8'h00, data_hit[55:0]};\n"),
    ],
    # A nonzero even syndrome is taken for a corrected check bit.
    "even_class": [
        ("lrp_ecc_dec.sv",
         "    end else if ((data_hit != '0) || check_hit) begin\n",
         "    end else if ((data_hit != '0) || check_hit || !(^syndrome)) begin\n"),
    ],
}


def run_checks(folder, args):
    job = os.path.join(folder, "formal", "ecc")
    checks = [plant_bugs.Check("proof", *plant_bugs.prove(folder, job, "lrp_ecc.sby", "prove",
                                                          args.timeout, (job,)))]
    bench = plant_bugs.testbench(["-F", os.path.join(job, "sim.f"), "--top",
                                  "tb_lrp_ecc_formal", "--seed", str(args.seed),
                                  f"+seed={args.seed}"],
                                 os.path.join(folder, "sim"), args.timeout,
                                 "tb_lrp_ecc_formal", CYCLE_PS, scopes=(r"u_harness\.\w+",),
                                 fail_line=False)
    checks.append(plant_bugs.Check("testbench", *bench))
    return checks


def options(parser):
    parser.add_argument("--seed", type=int, default=1)


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "formal/ecc"), run_checks,
                             needed=("proof", "testbench"), summary="caught by both",
                             options=options))
