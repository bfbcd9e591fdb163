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
    # Give a group one bit less than its largest count needs.
    "width_short": [
        ("lrp_out_compress.sv",
         "      if (value[i]) length = width_t'(i + 1);\n",
         "      if (value[i]) length = width_t'(i);\n"),
    ],
    # Leave the group's last word out of its OR.
    "or_without_last": [
        ("lrp_out_compress.sv",
         "        hold_or_q          <= slot_or_q | in_word_or;\n",
         "        hold_or_q          <= slot_or_q;\n"),
    ],
    # Start the next channel's block where the last one ended, not on a beat.
    "block_unaligned": [
        ("lrp_out_compress.sv",
         "        offset_q <= level_channel_end_q[Levels] ? '0 : offset_sum[OffsetBits-1:0];\n",
         "        offset_q <= offset_sum[OffsetBits-1:0];\n"),
    ],
    # Keep the bits of the last beat in the padding of a channel's block.
    "stale_padding": [
        ("lrp_out_compress.sv",
         "  assign open_base = flush_pending_q ? '0 : open_beat_q;\n",
         "  assign open_base = open_beat_q;\n"),
    ],
    # Count the header as three beats in the trailer's length.
    "length_short": [
        ("lrp_out_compress.sv",
         "DumpLengthWidth'(PackedHeaderBeats + 1);\n",
         "DumpLengthWidth'(PackedHeaderBeats);\n"),
    ],
    # Send the header beats in reverse order.
    "header_reversed": [
        ("lrp_out_compress.sv",
         "      if (header_left_q == HeaderLeftBits'(PackedHeaderBeats - b)) begin\n",
         "      if (header_left_q == HeaderLeftBits'(b + 1)) begin\n"),
    ],
    # Take the frame information with every word rather than with the first.
    "info_every_word": [
        ("lrp_out_compress.sv",
         "        info_q         <= info_i;\n      end\n",
         "      end\n      info_q <= info_i;\n"),
    ],
    # End a raw frame at each channel's last word.
    "raw_last_channel": [
        ("lrp_out_compress.sv",
         "      push_element.last   = in_frame_end_q;\n",
         "      push_element.last   = in_channel_end_q;\n"),
    ],
    # Report idle while elements still wait in the beat queue.
    "idle_queue": [
        ("lrp_out_compress.sv",
         "!flush_pending_q && !trailer_pending_q && queue_empty;\n",
         "!flush_pending_q && !trailer_pending_q;\n"),
    ],
}


# Job of each proof task, and the task that holds the property each bug breaks
JOBS = {"bmc_walk": "lrp_out_compress.sby", "bmc_elements": "lrp_out_compress_elements.sby"}
TASKS = {
    "header_reversed": "bmc_elements",
    "info_every_word": "bmc_elements",
    "raw_last_channel": "bmc_elements",
    "idle_queue": "bmc_elements",
}


def run_checks(folder, args):
    job = os.path.join(folder, "formal", "compress")
    task = args.task or TASKS.get(os.path.basename(folder), "bmc_walk")
    caught, note = plant_bugs.prove(folder, job, JOBS[task], task, args.timeout, (job,))
    checks = [plant_bugs.Check("proof", caught, f"{task} {note}")]

    # Only the harness's assertions count, not those inside the unit
    harness = plant_bugs.testbench(["-F", os.path.join(job, "sim.f"), "--top",
                                    "tb_lrp_out_compress_formal", "--seed", str(args.seed),
                                    f"+seed={args.seed}"],
                                   os.path.join(folder, "sim"), args.timeout,
                                   "tb_lrp_out_compress_formal", CYCLE_PS,
                                   scopes=(r"u_harness\.\w+",), fail_line=False)
    checks.append(plant_bugs.Check("proof testbench", *harness))
    return checks


def options(parser):
    parser.add_argument("--task", choices=sorted(JOBS),
                        help="one proof task for every bug, else each bug's own")
    parser.add_argument("--seed", type=int, default=1)


if __name__ == "__main__":
    sys.exit(plant_bugs.main(BUGS, ("rtl", "formal/compress"), run_checks,
                             needed=("proof", "proof testbench"),
                             summary="caught by the proof and its testbench", options=options))
