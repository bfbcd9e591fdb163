// Shot sequencer with frame boundaries, dithered slots, laser trigger and SPAD gates.
module lrp_shot
  import lrp_pkg::*;
#(
    parameter int unsigned WindowCycles = SafetyWindowCycles,
    parameter int unsigned RingDepth = SafetyRingDepth
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               enable_next_i,
    input  logic                               cfg_valid_i,
    input  logic                               init_done_i,
    input  buffer_state_e [    NumBuffers-1:0] buffer_state_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the buffer that becomes FREE is read
    input  frame_done_t                        frame_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  channel_mask_t                      first_gates_next_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the sequencing fields are read
    input  snapshot_t                          next_snapshot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [SafetyCapWidth-1:0] safety_cap_i,
    output logic                               laser_trig_o,
    output logic          [   NumChannels-1:0] spad_gate_o,
    output logic                               frame_sync_o,
    output logic                               boundary_o,
    output logic                               zoom_boundary_o,      // copy of boundary_o
    output buffer_t                            boundary_buffer_o,
    output logic                               held_o,
    output logic                               shot_push_o,
    output shot_ctx_t                          shot_ctx_o,
    output logic                               shot_close_o,
    output logic                               frame_close_valid_o,
    output frame_close_t                       frame_close_o,
    output shot_counts_t                       shot_counts_o
);
  `include "lrp_assert.svh"

  localparam int unsigned IntervalWidth = PeriodWidth + 1;
  localparam int unsigned SpanWidth = DitherWidth + 1;  // 2 * amplitude + 1
  localparam int unsigned ProductWidth = LfsrWidth + SpanWidth;
  localparam int unsigned CloseWidth = CycleFieldWidth + 1;

  typedef logic [IntervalWidth-1:0] interval_t;
  typedef logic [SpanWidth-1:0] span_t;
  typedef logic [LfsrWidth-1:0] lfsr_t;
  typedef logic [CycleFieldWidth-1:0] cycles_t;
  typedef logic [CloseWidth-1:0] close_t;
  typedef logic [NumShifts-1:0] level_t;  // bit s: slot index is a multiple of 2**s

  // What the sequencer keeps of the frame's snapshot
  typedef struct packed {
    shot_count_t            shots;
    logic [PeriodWidth-1:0] period_cyc;
    logic                   dither_enable;
    logic [DitherWidth-1:0] dither_amplitude;
    channel_mask_t          channel_mask;
    cycles_t                spad_on_cyc;
    cycles_t                spad_off_cyc;
    cycles_t                tdc_bound_cyc;
    close_t                 close_cyc;         // spad_off + tdc_bound
    shot_count_t            last_index;        // shots - 1
    cfg_id_t                cfg_id;
    shift_table_t           shifts;
  } frame_cfg_t;

  // BOUNDARY
  // No frame is scheduled and a boundary may start in this cycle. It is clear in the first
  // cycle after reset, so no boundary can leave while the rest of the block is in reset.
  logic candidate_q;
  logic candidate_d;
  logic start_next;
  logic free_next;
  logic boundary_q;
  logic boundary_d;
  logic zoom_boundary_q;
  logic held_q;
  logic held_d;
  logic boundary;
  buffer_t next_buffer_q;
  buffer_t frame_buffer_q;
  buffer_t slot_buffer;
  frame_cfg_t snapshot_cfg;
  close_t snapshot_close;
  frame_cfg_t frame_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the frame counters read the registered copy
  frame_cfg_t frame_now;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOTS
  logic slot_q;  // a later slot of the running frame falls in this cycle
  logic slot;
  logic slot_d;
  logic permit;
  logic permit_next;
  logic trigger_q;
  logic trigger_d;
  logic trigger;
  logic running_q;
  shot_count_t slot_index_q;
  shot_count_t slot_index_now;
  logic last_now;
  logic last_q;
  logic fired_q;
  logic fired_now;
  logic last_flag_now;
  shift_counts_t fired_count_q;
  shift_counts_t fired_count_now;
  level_t missed_q;  // bit s: a slot with index a multiple of 2**s was refused
  level_t missed_now;
  level_t fired_bits;

  // SLOT SELECTION
  level_t next_level_q;  // level of slot_index_q, the next slot of the frame
  level_t slot_level;
  level_t shot_level_q;  // level of the latest slot
  level_t gate_level;
  channel_mask_t shot_select;
  channel_mask_t next_select;

  // DITHER AND SCHEDULE
  lfsr_t lfsr_q;
  lfsr_t lfsr_step;
  span_t span;
  logic [ProductWidth-1:0] product;
  span_t dither_q;  // (s * (2A + 1)) >> 16, from 0 to 2A
  interval_t base_q;  // period less the amplitude
  logic pending_q;  // first cycle after a slot
  interval_t remaining_q;  // cycles from the next one to the cycle before the next slot
  interval_t ahead_q;  // age of the next cycle, counted from the latest slot
  interval_t ahead_now;
  logic due;

  // GATES AND CLOSES
  logic closing_q;
  logic closing_now;
  logic close_due;
  logic gate_d;
  channel_mask_t first_gates;
  channel_mask_t gates_d;
  channel_mask_t gates_q;
  logic shot_close_q;
  logic frame_close_q;
  frame_close_t frame_close_data_q;
  shot_counts_t shot_counts_q;

  // Level of the slot after index n: n + 1 is a multiple of 2**s when the low s bits of n are all
  // ones, so no add is needed.
  function automatic level_t level_after(shot_count_t index);
    level_t level;
    level[0] = 1'b1;
    for (int s = 1; s < NumShifts; s++) begin
      level[s] = level[s-1] && index[s-1];
    end
    return level;
  endfunction

  // BOUNDARY
  assign snapshot_close = close_t'(next_snapshot_i.profile.spad_off_cyc) +
      close_t'(next_snapshot_i.profile.tdc_bound_cyc);
  assign snapshot_cfg = '{
          shots: next_snapshot_i.profile.shots,
          period_cyc: next_snapshot_i.profile.period_cyc,
          dither_enable: next_snapshot_i.profile.dither_enable,
          dither_amplitude: next_snapshot_i.profile.dither_amplitude,
          channel_mask: next_snapshot_i.profile.channel_mask,
          spad_on_cyc: next_snapshot_i.profile.spad_on_cyc,
          spad_off_cyc: next_snapshot_i.profile.spad_off_cyc,
          tdc_bound_cyc: next_snapshot_i.profile.tdc_bound_cyc,
          close_cyc: snapshot_close,
          last_index: next_snapshot_i.profile.shots - 1'b1,
          cfg_id: next_snapshot_i.cfg_id,
          shifts: next_snapshot_i.shifts
      };

  // Every pin is a flop, so the boundary and each slot are decided one cycle ahead. ENABLE and
  // FREE come with their values for the next cycle. CFG_VALID and INIT_DONE only ever rise, so
  // taking them one cycle late can only delay the first boundary by that cycle.
  assign start_next = enable_next_i && cfg_valid_i && init_done_i;
  assign free_next = buffer_state_i[next_buffer_q] == BufferFree ||
      (frame_done_i.valid && frame_done_i.buffer == next_buffer_q);
  assign boundary_d = candidate_d && start_next && free_next;
  assign held_d = candidate_d && start_next && !free_next;
  assign boundary = boundary_q;

  // Slot 0 reads the snapshot, later slots the frame copy
  assign frame_now = candidate_q ? snapshot_cfg : frame_q;
  assign slot_buffer = candidate_q ? next_buffer_q : frame_buffer_q;
  assign slot_index_now = candidate_q ? '0 : slot_index_q;
  assign last_now = candidate_q ? (snapshot_cfg.shots == shot_count_t'(1)) :
      (slot_index_q == frame_q.last_index);

  // SLOTS
  assign slot = boundary || slot_q;
  assign slot_d = boundary_d || (due && !last_flag_now);
  assign trigger_d = slot_d && permit_next;
  assign trigger = trigger_q;
  assign fired_now = slot ? trigger : fired_q;
  assign last_flag_now = slot ? last_now : last_q;

  // SHOT COUNTS PER SHIFT
  // Slot 0 is a multiple of every power of two. The level of a later slot was registered at the
  // slot before it, because slot_index_q holds its index only from the cycle after that slot.
  assign slot_level = candidate_q ? '1 : next_level_q;
  assign fired_bits = trigger ? slot_level : '0;
  assign missed_now = (boundary ? '0 : missed_q) | ((slot && !trigger) ? slot_level : '0);

  always_comb begin
    for (int s = 0; s < NumShifts; s++) begin
      fired_count_now[s] = (boundary ? '0 : fired_count_q[s]) + shot_count_t'(fired_bits[s]);
    end
  end

  lrp_safety #(
      .WindowCycles(WindowCycles),
      .RingDepth   (RingDepth)
  ) u_safety (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cap_i        (safety_cap_i),
      .fire_i       (trigger),
      .permit_o     (permit),
      .permit_next_o(permit_next)
  );

  // DITHER
  // One multiply per slot, registered. The cycle after the slot decides a two-cycle interval from
  // its two terms and loads the down counter for longer ones, so no add feeds a compare.
  assign lfsr_step = (lfsr_q >> 1) ^ (lfsr_q[0] ? LfsrTaps : '0);
  assign span = {frame_now.dither_amplitude, 1'b1};
  assign product = lfsr_step * span;

  // SCHEDULE
  assign ahead_now = slot ? interval_t'(1) : ahead_q;
  assign due = running_q && !slot && (pending_q ?
      (base_q == interval_t'(2)) && (dither_q == '0) : (remaining_q == '0));

  always_comb begin
    candidate_d = candidate_q;
    if (boundary) begin
      candidate_d = 1'b0;
    end else if ((due && last_flag_now) || !running_q) begin
      candidate_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q    <= 1'b0;
      boundary_q     <= 1'b0;
      held_q         <= 1'b0;
      trigger_q      <= 1'b0;
      slot_q         <= 1'b0;
      running_q      <= 1'b0;
      next_buffer_q  <= '0;
      frame_buffer_q <= '0;
      frame_q        <= '0;
      slot_index_q   <= '0;
      last_q         <= 1'b0;
      fired_q        <= 1'b0;
      fired_count_q  <= '0;
      missed_q       <= '0;
      next_level_q   <= '1;
      shot_level_q   <= '1;
      lfsr_q         <= LfsrSeed;
      dither_q       <= '0;
      base_q         <= '0;
      pending_q      <= 1'b0;
      remaining_q    <= '0;
      ahead_q        <= '0;
    end else begin
      candidate_q <= candidate_d;
      boundary_q  <= boundary_d;
      held_q      <= held_d;
      trigger_q   <= trigger_d;
      pending_q   <= slot;
      slot_q      <= due && !last_flag_now;
      if (boundary) begin
        running_q      <= 1'b1;
        next_buffer_q  <= ~next_buffer_q;
        frame_buffer_q <= next_buffer_q;
        frame_q        <= snapshot_cfg;
      end else if (due && last_flag_now) begin
        running_q <= 1'b0;
      end
      // The waiting sequencer reads the next snapshot, so no gate may follow from the old slot
      if (due && last_flag_now) begin
        fired_q <= 1'b0;
      end
      if (slot) begin
        slot_index_q <= slot_index_now + 1'b1;
        last_q <= last_now;
        fired_q <= trigger;
        fired_count_q <= fired_count_now;
        missed_q <= missed_now;
        next_level_q <= level_after(slot_index_now);
        shot_level_q <= slot_level;
        lfsr_q <= lfsr_step;
        dither_q <= frame_now.dither_enable ? span_t'(product >> LfsrWidth) : '0;
        base_q        <= frame_now.dither_enable ?
            interval_t'(frame_now.period_cyc) - interval_t'(frame_now.dither_amplitude) :
            interval_t'(frame_now.period_cyc);
      end
      if (pending_q) begin
        remaining_q <= base_q + interval_t'(dither_q) - interval_t'(3);
      end else if (running_q) begin
        remaining_q <= remaining_q - 1'b1;
      end
      if (slot || running_q) begin
        ahead_q <= ahead_now + 1'b1;
      end
    end
  end

  // ZOOM BOUNDARY
  // The zoom tracks get their own copy of the boundary register, because their apply feeds the
  // auto windows of the snapshot written in the same cycle. Behind the shared register and its
  // wide fan-out that path had too little slack. The keep stops synthesis joining the copies.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zoom_boundary_q <= 1'b0;
    end else begin
      zoom_boundary_q <= boundary_d;
    end
  end

  // GATES AND CLOSES
  // The close of a slot comes before the next slot, so one counter serves both.
  assign closing_now = slot || closing_q;
  assign close_due = slot ?
      (frame_now.spad_off_cyc == cycles_t'(1)) && (frame_now.tdc_bound_cyc == '0) :
      closing_q && (ahead_q == interval_t'(frame_q.close_cyc));
  assign gate_d = fired_now && (ahead_now >= interval_t'(frame_now.spad_on_cyc)) &&
      (ahead_now < interval_t'(frame_now.spad_off_cyc));

  // CHANNEL SELECTION
  // A channel opens its gate only in slots whose level covers its shift. Slot 0 selects every
  // channel, so the frame copy's shifts are read only from the cycle after the boundary.
  assign gate_level = candidate_q ? '1 : slot_q ? next_level_q : shot_level_q;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      shot_select[c] = gate_level[frame_q.shifts[c]];
      next_select[c] = next_level_q[frame_q.shifts[c]];
    end
  end

  // A trigger in the next cycle opens its gates in that cycle when spad_on is 0. For slot 0 the
  // mask comes from the register file, which already accounts for a commit completing now.
  assign first_gates = boundary_d ? first_gates_next_i :
      (frame_now.spad_on_cyc == '0) ? frame_now.channel_mask & next_select : '0;
  assign gates_d = (gate_d ? frame_now.channel_mask & shot_select : '0) |
      (trigger_d ? first_gates : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q          <= 1'b0;
      gates_q            <= '0;
      shot_close_q       <= 1'b0;
      frame_close_q      <= 1'b0;
      frame_close_data_q <= '0;
      shot_counts_q      <= '0;
    end else begin
      closing_q     <= closing_now && !close_due;
      gates_q       <= gates_d;
      shot_close_q  <= close_due && fired_now;
      frame_close_q <= close_due && last_flag_now;
      if (close_due && last_flag_now) begin
        frame_close_data_q <= '{
            buffer: slot_buffer,
            shots: '{fired: fired_count_now, complete: ~missed_now}
        };
      end
      shot_counts_q <= '{fired: fired_bits, suppressed: slot && !trigger, buffer: slot_buffer};
    end
  end

  // OUTPUTS
  assign laser_trig_o = trigger_q;
  assign spad_gate_o = gates_q;
  assign frame_sync_o = boundary_q;
  assign boundary_o = boundary_q;
  assign zoom_boundary_o = zoom_boundary_q;
  assign boundary_buffer_o = next_buffer_q;
  assign held_o = held_q;
  assign shot_push_o = trigger;
  assign shot_ctx_o = '{
          buffer: slot_buffer,
          cfg_id: frame_now.cfg_id,
          shot_index: slot_index_now
      };
  assign shot_close_o = shot_close_q;
  assign frame_close_valid_o = frame_close_q;
  assign frame_close_o = frame_close_data_q;
  assign shot_counts_o = shot_counts_q;

  // ASSERTIONS
  `LRP_ASSERT(SlotOnlyWhenRunning, slot_q |-> running_q && !candidate_q, clk_i, rst_ni)
  `LRP_ASSERT(CandidateNotRunning, candidate_q |-> !running_q, clk_i, rst_ni)
  `LRP_ASSERT(ShotsNonZero, boundary |-> next_snapshot_i.profile.shots != '0, clk_i, rst_ni)
  `LRP_ASSERT(IntervalAtLeastTwo, pending_q |-> base_q >= interval_t'(2), clk_i, rst_ni)
  `LRP_ASSERT(CloseBeforeNextSlot,
              pending_q |-> base_q + interval_t'(dither_q) > interval_t'(frame_q.close_cyc), clk_i,
              rst_ni)
  `LRP_ASSERT(SlotAfterClose, slot |-> !closing_q, clk_i, rst_ni)
  `LRP_ASSERT(
      GateOrderValid,
      boundary |-> next_snapshot_i.profile.spad_on_cyc < next_snapshot_i.profile.spad_off_cyc,
      clk_i, rst_ni)
  `LRP_ASSERT(QuietWhileHeld, held_o |-> !laser_trig_o && (spad_gate_o == '0), clk_i, rst_ni)
  `LRP_ASSERT(BoundaryNotHeld, !(boundary_o && held_o), clk_i, rst_ni)
  `LRP_ASSERT(LfsrNonZero, lfsr_q != '0, clk_i, rst_ni)
  `LRP_ASSERT(PushIsTrigger, shot_push_o == laser_trig_o, clk_i, rst_ni)
  `LRP_ASSERT(TriggerPermitted, laser_trig_o |-> permit && slot, clk_i, rst_ni)
  `LRP_ASSERT(ZoomBoundaryCopy, zoom_boundary_o == boundary_o, clk_i, rst_ni)
  `LRP_ASSERT(BoundaryWaited, boundary_o |-> candidate_q, clk_i, rst_ni)
  `LRP_ASSERT(BoundaryOnFree, boundary_o |-> buffer_state_i[next_buffer_q] == BufferFree, clk_i,
              rst_ni)
  `LRP_ASSERT(GatesOnlyAfterFire, spad_gate_o != '0 |-> fired_now, clk_i, rst_ni)
  `LRP_ASSERT(FrameCloseCountsFired,
              frame_close_valid_o |-> frame_close_o.shots.fired[0] <= slot_index_q, clk_i, rst_ni)
  `LRP_ASSERT(SlotLevelMatchesIndex, slot_q |-> next_level_q == level_after(slot_index_q - 1'b1),
              clk_i, rst_ni)
  `LRP_ASSERT(FiredBitsNested, shot_counts_o.fired != '0 |-> shot_counts_o.fired[0], clk_i, rst_ni)
  for (genvar s = 1; s < NumShifts; s++) begin : gen_shift_checks
    `LRP_ASSERT(CountsNested,
                frame_close_valid_o |->
                frame_close_o.shots.fired[s] <= frame_close_o.shots.fired[s-1] &&
                (!frame_close_o.shots.complete[s-1] || frame_close_o.shots.complete[s]),
                clk_i, rst_ni)
  end
  `LRP_ASSERT_KNOWN(TriggerKnown, laser_trig_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(FrameSyncKnown, frame_sync_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(GatesKnown, spad_gate_o, clk_i, rst_ni)

endmodule
