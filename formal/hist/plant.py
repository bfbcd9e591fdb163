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
    # A merge into the entry one stage ahead drops the increment of lane 3.
    "merge_lost_lane": [
        ("lrp_hist_bank.sv",
         "      for (int unsigned lane = 0; lane < RowLanes; lane++) begin\n"
         "        decode_d.increments[lane] = issue_q.increments[lane] + pick_q.increments[lane];\n",
         "      for (int unsigned lane = 0; lane < RowLanes - 1; lane++) begin\n"
         "        decode_d.increments[lane] = issue_q.increments[lane] + pick_q.increments[lane];\n"),
    ],
    # An entry two stages behind its row takes the row written a cycle earlier, not the one in
    # the write register.
    "stale_forward": [
        ("lrp_hist_bank.sv",
         "      add_d.base = row_counts_t'(write_q.word[EccDataWidth-1:0]);\n",
         "      add_d.base = written_q;\n"),
    ],
    # An entry three stages behind its row takes the RAM's read, which misses that write.
    "forward_ignored": [
        ("lrp_hist_bank.sv",
         "      add_d.base = written_q;\n",
         "      add_d.base = row_counts_t'(decoded_data);\n"),
    ],
    # The update path adds to the row as read, without its correction.
    "bank_correction_dropped": [
        ("lrp_hist_bank.sv",
         "      add_d.base = row_counts_t'(decoded_data);\n",
         "      add_d.base = row_counts_t'(read_data_i[decode_q.buffer][EccDataWidth-1:0]);\n"),
    ],
    # The readout delivers its rows as read, without their correction.
    "readout_correction_dropped": [
        ("lrp_hist_readout.sv",
         "        held_q[decode_set][lane] <= decode_data[lane][EccDataWidth-1:CountWidth];\n",
         "        held_q[decode_set][lane] <= decode_word_q[lane][EccDataWidth-1:CountWidth];\n"),
        ("lrp_hist_readout.sv",
         "        default: decode_beat.counts[lane] = decode_data[lane][CountWidth-1:0];\n",
         "        default: decode_beat.counts[lane] = decode_word_q[lane][CountWidth-1:0];\n"),
    ],
}


def run_checks(folder, args):
    job = os.path.join(folder, "formal", "hist")
    checks = [plant_bugs.Check("proof", *plant_bugs.prove(folder, job, "lrp_hist.sby", args.task,
                                                          args.timeout, (job,)))]
    bench = plant_bugs.testbench(["-F", os.path.join(job, "sim.f"), "--top",
                                  "tb_lrp_hist_formal", "--seed", str(args.seed),
                                  f"+seed={args.seed}"],
                                 os.path.join(folder, "sim"), args.timeout,
                                 "tb_lrp_hist_formal", CYCLE_PS, scopes=(r"u_harness\.\w+",),
                                 fail_line=False)
    checks.append(plant_bugs.Check("testbench", *bench))
    return checks


def options(parser):
    parser.add_argument("--task", default="prove")
    parser.add_argument("--seed", type=int, default=1)


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "formal/hist"), run_checks, needed=("proof", "testbench"),
                             summary="caught by both", options=options))
