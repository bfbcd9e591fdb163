// Per-frame and global event counters with the last-frame and last-dump latches.
module lrp_regs_counters
  import lrp_pkg::*;
  import lrp_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  word_addr_t word_i,
    input  logic       write_i,
    input  word_addr_t read_word_i,
    input  logic       read_i,
    input  logic       clear_bit_i,
    output word_t      read_data_o,

    // FRAME EVENTS
    input logic                         boundary_i,
    input buffer_t                      boundary_buffer_i,
    input snapshot_t   [NumBuffers-1:0] snapshots_i,
    input logic                         held_i,
    input frame_done_t                  frame_done_i,

    // INCREMENTS
    input shot_counts_t                            shot_counts_i,
    input ingress_counts_t                         ingress_counts_i,
    input ingress_global_counts_t                  ingress_global_counts_i,
    input hist_counts_t           [NumBuffers-1:0] hist_counts_i,

    // ECC
    input  ecc_events_t                                   ecc_events_i,
    input  logic        [NumBuffers-1:0][NumChannels-1:0] ecc_ue_flags_i,
    output logic                                          ecc_ce_o,
    output logic                                          ecc_ue_o,

    output frame_flags_t [NumBuffers-1:0] frame_flags_o,
    output logic                          running_o
);
  `include "lrp_assert.svh"

  localparam int unsigned InFlightWidth = $clog2(NumBuffers + 1);

  // REGISTERED INCREMENTS
  logic                                boundary_q;
  buffer_t                             boundary_buffer_q;
  shot_counts_t                        shot_counts_q;
  ingress_counts_t                     ingress_counts_q;
  hist_counts_t    [   NumBuffers-1:0] hist_counts_q;
  ecc_events_t                         ecc_events_q;

  // PER-BUFFER STATE
  frame_counters_t [   NumBuffers-1:0] frame_d;
  frame_counters_t [   NumBuffers-1:0] frame_q;
  frame_flags_t    [   NumBuffers-1:0] flags_d;
  frame_flags_t    [   NumBuffers-1:0] flags_q;

  // LAST FRAME
  last_frame_t                         latched_d;
  last_frame_t                         latched_q;
  last_frame_t                         hold_d;
  last_frame_t                         hold_q;

  // LAST DUMP
  last_dump_t                          dump_d;
  last_dump_t                          dump_q;

  // GLOBAL COUNTERS
  counter_t                            frames_started_q;
  counter_t                            frames_done_q;
  counter_t                            held_cycles_q;
  counter_t                            unattributed_q;
  counter_t                            stray_markers_q;
  counter_t                            ecc_ce_count_q;
  counter_t                            ecc_ue_count_q;
  logic            [   EccStepWidth:0] ecc_ce_step;
  logic            [   EccStepWidth:0] ecc_ue_step;
  logic            [InFlightWidth-1:0] in_flight_d;
  logic            [InFlightWidth-1:0] in_flight_q;
  logic                                clear;
  logic                                hold_load;

  assign clear = write_i && word_i == RegCounterClear && clear_bit_i;
  assign hold_load = read_i && read_word_i == RegLfNumber;

  // INCREMENT REGISTERS
  // The increments come from the far side of the block, so they are registered before the
  // adders. The boundary is delayed with them, which keeps every increment in its frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= 1'b0;
      boundary_buffer_q <= '0;
      shot_counts_q <= '0;
      ingress_counts_q <= '0;
      hist_counts_q <= '0;
      ecc_events_q <= '0;
    end else begin
      boundary_q <= boundary_i;
      boundary_buffer_q <= boundary_buffer_i;
      shot_counts_q <= shot_counts_i;
      ingress_counts_q <= ingress_counts_i;
      hist_counts_q <= hist_counts_i;
      ecc_events_q <= ecc_events_i;
    end
  end

  // PER-BUFFER COUNTERS
  // A boundary restarts the buffer's counts, and an increment in that cycle already belongs to
  // the new frame (slot 0 fires in the boundary cycle). The restart selects after the adders to
  // keep the boundary off the carry chains.
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      frame_counters_t increment;
      frame_counters_t sum;
      logic start;
      logic shot_here;
      logic ingress_here;
      start = boundary_q && boundary_buffer_q == buffer_t'(b);
      shot_here = shot_counts_q.buffer == buffer_t'(b);
      ingress_here = ingress_counts_q.buffer == buffer_t'(b);

      for (int shift = 0; shift < NumShifts; shift++) begin
        increment.fired[shift] = shot_count_t'(shot_here && shot_counts_q.fired[shift]);
        sum.fired[shift] = add_saturating_shots(frame_q[b].fired[shift], increment.fired[shift][0]);
      end
      increment.suppressed = shot_count_t'(shot_here && shot_counts_q.suppressed);
      increment.accepted = ingress_here ? counter_t'(ingress_counts_q.accepted) : '0;
      increment.gated = ingress_here ? counter_t'(ingress_counts_q.gated) : '0;
      increment.out_of_window = ingress_here ? counter_t'(ingress_counts_q.out_of_window) : '0;
      increment.missed = counter_t'(ingress_here && ingress_counts_q.missed_marker);
      increment.dropped = counter_t'(hist_counts_q[b].dropped);
      increment.saturation_lost = counter_t'(hist_counts_q[b].saturation_lost);
      increment.ecc_ce = ecc_frame_count_t'(ecc_events_q.ce[b]);
      increment.ecc_ue = ecc_frame_count_t'(ecc_events_q.ue[b]);

      sum.suppressed = add_saturating_shots(frame_q[b].suppressed, increment.suppressed[0]);
      sum.accepted = add_saturating(frame_q[b].accepted, increment.accepted);
      sum.gated = add_saturating(frame_q[b].gated, increment.gated);
      sum.out_of_window = add_saturating(frame_q[b].out_of_window, increment.out_of_window);
      sum.missed = add_saturating(frame_q[b].missed, increment.missed);
      sum.dropped = add_saturating(frame_q[b].dropped, increment.dropped);
      sum.saturation_lost = add_saturating(frame_q[b].saturation_lost, increment.saturation_lost);
      sum.ecc_ce = add_saturating_ecc(frame_q[b].ecc_ce, ecc_events_q.ce[b]);
      sum.ecc_ue = add_saturating_ecc(frame_q[b].ecc_ue, ecc_events_q.ue[b]);
      frame_d[b] = start ? increment : sum;

    end
  end

  // FRAME FLAGS
  // The flags take the increments as they arrive, because they are one gate deep.
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      logic start;
      logic ingress_here;
      start = boundary_i && boundary_buffer_i == buffer_t'(b);
      ingress_here = ingress_counts_i.buffer == buffer_t'(b);

      flags_d[b].dropped = (flags_q[b].dropped && !start) || hist_counts_i[b].dropped != '0;
      flags_d[b].saturated = (flags_q[b].saturated && !start)
          || hist_counts_i[b].saturation_lost != '0;
      flags_d[b].ingress_error = (flags_q[b].ingress_error && !start)
          || (ingress_here && ingress_counts_i.missed_marker);
      flags_d[b].ue = (flags_q[b].ue && !start) || ecc_events_i.ue[b] != '0;
    end
  end

  // LAST FRAME LATCH AND HOLD
  // The latch takes the counts as they stand after the registered increments, which are the
  // counts of the increments before this cycle. Every increment of a frame lands before its
  // completion, and the next boundary on that buffer comes a cycle after it at the earliest.
  always_comb begin
    latched_d = latched_q;
    if (frame_done_i.valid) begin
      latched_d.number = snapshots_i[frame_done_i.buffer].frame_number;
      latched_d.cfg_id = snapshots_i[frame_done_i.buffer].cfg_id;
      latched_d.profile_b = snapshots_i[frame_done_i.buffer].profile_b;
      latched_d.buffer = frame_done_i.buffer;
      latched_d.dump = snapshots_i[frame_done_i.buffer].dump;
      latched_d.point_count = frame_done_i.point_count;
      latched_d.counters = frame_d[frame_done_i.buffer];
      latched_d.shifts = snapshots_i[frame_done_i.buffer].shifts;
      latched_d.ue_mask = ecc_ue_flags_i[frame_done_i.buffer];
    end
    hold_d = hold_load ? latched_q : hold_q;
  end

  // LAST DUMP LATCH
  // Only a frame that the histogram stream wrote replaces the set, and there is no hold set.
  always_comb begin
    dump_d = dump_q;
    if (frame_done_i.valid && frame_done_i.dump_written) begin
      dump_d.valid = 1'b1;
      dump_d.number = snapshots_i[frame_done_i.buffer].frame_number;
      dump_d.cfg_id = snapshots_i[frame_done_i.buffer].cfg_id;
      dump_d.format = frame_done_i.dump_format;
      dump_d.cut = frame_done_i.dump_cut;
      dump_d.dma_error = frame_done_i.dma_error;
      dump_d.length = frame_done_i.dump_length;
      dump_d.shifts = snapshots_i[frame_done_i.buffer].shifts;
      dump_d.ue_mask = ecc_ue_flags_i[frame_done_i.buffer];
    end
  end

  assign in_flight_d = in_flight_q + InFlightWidth'(boundary_i)
      - InFlightWidth'(frame_done_i.valid);

  // FRAME AND HELD COUNTS
  // The incremented counts are nets of their own, so the boundary, the completion and held_i
  // only select them. The two events fan out to every snapshot and latch bit, and held_i comes
  // late from the sequencer. As a carry in, each of them missed the timing margin.
  (* keep *)
  counter_t frames_started_next;
  (* keep *)
  counter_t frames_done_next;
  (* keep *)
  counter_t held_cycles_next;

  assign frames_started_next = add_saturating(frames_started_q, counter_t'(1));
  assign frames_done_next = add_saturating(frames_done_q, counter_t'(1));
  assign held_cycles_next = add_saturating(held_cycles_q, counter_t'(1));

  // ECC COUNTS
  // The CE and UE of both buffers add up, 32 at most in one cycle
  assign ecc_ce_step = {1'b0, ecc_events_q.ce[0]} + {1'b0, ecc_events_q.ce[1]};
  assign ecc_ue_step = {1'b0, ecc_events_q.ue[0]} + {1'b0, ecc_events_q.ue[1]};
  assign ecc_ce_o = ecc_ce_step != '0;
  assign ecc_ue_o = ecc_ue_step != '0;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      flags_q <= '0;
      latched_q <= '0;
      hold_q <= '0;
      dump_q <= '0;
      frames_started_q <= '0;
      frames_done_q <= '0;
      held_cycles_q <= '0;
      unattributed_q <= '0;
      stray_markers_q <= '0;
      ecc_ce_count_q <= '0;
      ecc_ue_count_q <= '0;
      in_flight_q <= '0;
    end else begin
      frame_q <= frame_d;
      flags_q <= flags_d;
      latched_q <= latched_d;
      hold_q <= hold_d;
      dump_q <= dump_d;
      if (boundary_i) begin
        frames_started_q <= frames_started_next;
      end
      if (frame_done_i.valid) begin
        frames_done_q <= frames_done_next;
      end
      if (clear) begin
        held_cycles_q <= counter_t'(held_i);
      end else if (held_i) begin
        held_cycles_q <= held_cycles_next;
      end
      unattributed_q <= clear ? counter_t'(ingress_global_counts_i.unattributed) : add_saturating(
          unattributed_q, counter_t'(ingress_global_counts_i.unattributed)
      );
      stray_markers_q <= clear ? counter_t'(ingress_global_counts_i.stray_marker) : add_saturating(
          stray_markers_q, counter_t'(ingress_global_counts_i.stray_marker)
      );
      ecc_ce_count_q <= clear ? counter_t'(ecc_ce_step) : add_saturating(
          ecc_ce_count_q, counter_t'(ecc_ce_step)
      );
      ecc_ue_count_q <= clear ? counter_t'(ecc_ue_step) : add_saturating(
          ecc_ue_count_q, counter_t'(ecc_ue_step)
      );
      in_flight_q <= in_flight_d;
    end
  end

  // READ DATA
  always_comb begin
    read_data_o = '0;
    unique case (read_word_i)
      RegFramesStarted: read_data_o = frames_started_q;
      RegFramesDone: read_data_o = frames_done_q;
      RegHeldCycles: read_data_o = held_cycles_q;
      RegUnattributed: read_data_o = unattributed_q;
      RegStrayMarkers: read_data_o = stray_markers_q;
      RegLfNumber: read_data_o = latched_q.number;
      RegLfInfo: begin
        read_data_o[CfgIdWidth-1:0] = hold_q.cfg_id;
        read_data_o[8] = hold_q.profile_b;
        read_data_o[9] = hold_q.buffer;
        read_data_o[10] = hold_q.dump;
        read_data_o[16+:PointCountWidth] = hold_q.point_count;
      end
      RegLfShots: read_data_o = {hold_q.counters.suppressed, hold_q.counters.fired[0]};
      RegLfAccepted: read_data_o = hold_q.counters.accepted;
      RegLfGated: read_data_o = hold_q.counters.gated;
      RegLfOutOfWindow: read_data_o = hold_q.counters.out_of_window;
      RegLfMissed: read_data_o = hold_q.counters.missed;
      RegLfDropped: read_data_o = hold_q.counters.dropped;
      RegLfSatLost: read_data_o = hold_q.counters.saturation_lost;
      RegLfEcc: read_data_o = {hold_q.counters.ecc_ue, hold_q.counters.ecc_ce};
      RegLfUeMaskLo: read_data_o = hold_q.ue_mask[31:0];
      RegLfUeMaskHi: read_data_o = hold_q.ue_mask[63:32];
      RegLdNumber: read_data_o = dump_q.number;
      RegLdInfo: begin
        read_data_o[CfgIdWidth-1:0] = dump_q.cfg_id;
        read_data_o[8] = dump_q.format;
        read_data_o[9] = dump_q.cut;
        read_data_o[10] = dump_q.dma_error;
        read_data_o[11] = dump_q.valid;
      end
      RegLdLength: read_data_o[DumpLengthWidth-1:0] = dump_q.length;
      RegLdUeMaskLo: read_data_o = dump_q.ue_mask[31:0];
      RegLdUeMaskHi: read_data_o = dump_q.ue_mask[63:32];
      RegEccCeCount: read_data_o = ecc_ce_count_q;
      RegEccUeCount: read_data_o = ecc_ue_count_q;
      default: read_data_o = '0;
    endcase
    for (int n = 0; n < LfShiftShotsWords; n++) begin
      if (read_word_i == RegLfShiftShots + word_addr_t'(n)) begin
        read_data_o = {hold_q.counters.fired[2*n+1], hold_q.counters.fired[2*n]};
      end
    end
    for (int j = 0; j < StateWords; j++) begin
      if (read_word_i == RegLfShifts + word_addr_t'(j)) begin
        read_data_o = state_word(hold_q.shifts, j);
      end
      if (read_word_i == RegLdShifts + word_addr_t'(j)) begin
        read_data_o = state_word(dump_q.shifts, j);
      end
    end
  end

  // LF_NUMBER reads the latched number itself, so the held copy of it has no reader
  logic unused_hold_number;
  assign unused_hold_number = ^hold_q.number;

  assign frame_flags_o = flags_q;
  assign running_o = in_flight_q != '0;

  // ASSERTIONS
  // A slot whose index is a multiple of 2^s is a multiple of every smaller power of two
  `LRP_ASSERT(ShiftFiredNested, (shot_counts_i.fired & (shot_counts_i.fired + 1'b1)) == '0, clk_i,
              rst_ni)
  `LRP_ASSERT(BoundaryNeedsFreeSlot, boundary_i |-> in_flight_q < InFlightWidth'(NumBuffers),
              clk_i, rst_ni)
  `LRP_ASSERT(DoneNeedsFrame, frame_done_i.valid |-> in_flight_q != '0, clk_i, rst_ni)
  `LRP_ASSERT(InFlightBounded, in_flight_q <= InFlightWidth'(NumBuffers), clk_i, rst_ni)
  `LRP_ASSERT(
      DumpWrittenNeedsDumpFrame,
      frame_done_i.valid && frame_done_i.dump_written |-> snapshots_i[frame_done_i.buffer].dump && snapshots_i[frame_done_i.buffer].dma_hist,
      clk_i, rst_ni)
  `LRP_ASSERT(
      CutNeedsPackedDump,
      frame_done_i.valid && frame_done_i.dump_cut |-> frame_done_i.dump_written && frame_done_i.dump_format == DumpPacked,
      clk_i, rst_ni)
  `LRP_ASSERT(
      EccStepBounded,
      ecc_ce_step <= (EccStepWidth + 1)'(NumBuffers * NumBanks) && ecc_ue_step <= (EccStepWidth + 1)'(NumBuffers * NumBanks),
      clk_i, rst_ni)
  `LRP_ASSERT(DoneNotAtBoundaryOfBuffer,
              frame_done_i.valid && boundary_i |-> frame_done_i.buffer != boundary_buffer_i, clk_i,
              rst_ni)

endmodule
