// Frame, shot and tag bookkeeping on the pins between the register file, sequencer and ingress.
module lrp_cfgchain_check
  import lrp_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            boundary_i,
    input buffer_t                         boundary_buffer_i,
    input snapshot_t                       next_snapshot_i,
    input snapshot_t     [ NumBuffers-1:0] snapshots_i,
    input buffer_state_e [ NumBuffers-1:0] buffer_state_i,
    input logic                            laser_trig_i,
    input logic          [NumChannels-1:0] spad_gate_i,
    input shot_ctx_t                       shot_ctx_i,
    input shot_counts_t                    shot_counts_i,
    input logic                            frame_close_valid_i,
    input frame_close_t                    frame_close_i,
    input hist_update_t  [   NumLanes-1:0] updates_i,
    input logic                            close_valid_i,
    input frame_close_t                    close_i
);
  localparam int unsigned SinceWidth = PeriodWidth + 2;
  localparam int unsigned CloseWidth = CycleFieldWidth + 1;
  localparam int unsigned TagStages = 4;  // attribution to the lane outputs
  localparam int unsigned CloseStages = 6;  // sequencer close to the ingress close

  typedef logic [SinceWidth-1:0] since_t;
  typedef logic [CloseWidth-1:0] close_t;
  typedef logic [NumShifts-1:0] level_t;  // bit s: slot index is a multiple of 2**s

  // Frame phase of a buffer
  typedef enum logic [1:0] {
    PhaseIdle    = 2'd0,  // no boundary since reset
    PhaseRunning = 2'd1,  // boundary seen, sequencer close not yet
    PhaseClosing = 2'd2,  // sequencer close seen, ingress close not yet
    PhaseClosed  = 2'd3   // ingress close seen
  } phase_e;

  typedef struct packed {
    logic        valid;
    buffer_t     buffer;
    cfg_id_t     cfg_id;
    shot_count_t slot;
  } tag_t;

  typedef struct packed {
    logic         valid;
    frame_close_t close;
  } close_entry_t;

  // FRAMES
  logic                            any_frame_q;
  buffer_t                         current_q;
  phase_e        [ NumBuffers-1:0] phase_q;
  cfg_id_t       [ NumBuffers-1:0] frame_id_q;
  buffer_t                         current_now;
  cfg_id_t                         id_now;
  profile_t                        profile_now;
  profile_t                        frame_profile;

  // SLOTS, SEEN ON THE COUNTER PORT ONE CYCLE AFTER THE SLOT
  logic                            boundary_q;
  logic                            slot_seen;
  logic                            first_seen;
  shot_count_t                     slots_q;
  shift_counts_t                   fired_q;
  level_t                          missed_q;
  since_t                          since_q;
  logic                            last_fired_q;
  logic                            trigger_q;
  shot_count_t                     slots_now;
  shot_count_t                     index_seen;
  level_t                          level_seen;
  shift_counts_t                   fired_now;
  level_t                          missed_now;
  since_t                          since_now;
  logic                            last_fired_now;
  since_t                          period_low;
  since_t                          period_high;
  close_t                          frame_close_cycles;

  // TRIGGERS
  logic                            any_trigger_q;
  since_t                          since_trigger_q;
  tag_t                            trigger_tag_q;
  close_t                          trigger_close_q;
  profile_t                        trigger_profile_q;  // gate fields only
  channel_mask_t                   trigger_gates_q;  // enabled channels that the slot selects
  shot_count_t                     index_now;
  shift_table_t                    shifts_now;
  channel_mask_t                   gates_now;
  channel_mask_t                   gates_expected;
  tag_t                            attributed;
  tag_t          [    TagStages:1] tag_q;
  close_entry_t  [CloseStages-1:0] close_q;

  // SLOT SELECTION
  function automatic level_t level_of(shot_count_t index);
    level_t level;
    for (int k = 0; k < NumShifts; k++) begin
      level[k] = slot_selected(index, shift_t'(k));
    end
    return level;
  endfunction

  function automatic channel_mask_t selected_channels(channel_mask_t mask, shift_table_t shifts,
                                                      shot_count_t index);
    channel_mask_t selected;
    for (int c = 0; c < NumChannels; c++) begin
      selected[c] = mask[c] && slot_selected(index, shifts[c]);
    end
    return selected;
  endfunction

  // FRAMES
  assign current_now = boundary_i ? boundary_buffer_i : current_q;
  assign id_now = boundary_i ? next_snapshot_i.cfg_id : frame_id_q[current_q];
  assign profile_now = boundary_i ? next_snapshot_i.profile : snapshots_i[current_q].profile;
  assign frame_profile = snapshots_i[current_q].profile;
  assign shifts_now = boundary_i ? next_snapshot_i.shifts : snapshots_i[current_q].shifts;
  assign index_now = boundary_i ? '0 : slots_q;
  assign gates_now = selected_channels(profile_now.channel_mask, shifts_now, index_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_frame_q <= 1'b0;
      current_q   <= '0;
      phase_q     <= {NumBuffers{PhaseIdle}};
      frame_id_q  <= '0;
    end else begin
      if (boundary_i) begin
        any_frame_q                   <= 1'b1;
        current_q                     <= boundary_buffer_i;
        phase_q[boundary_buffer_i]    <= PhaseRunning;
        frame_id_q[boundary_buffer_i] <= next_snapshot_i.cfg_id;
      end
      if (frame_close_valid_i) begin
        phase_q[frame_close_i.buffer] <= PhaseClosing;
      end
      if (close_valid_i) begin
        phase_q[close_i.buffer] <= PhaseClosed;
      end
    end
  end

  // SLOTS
  assign slot_seen = shot_counts_i.fired[0] || shot_counts_i.suppressed;
  assign first_seen = slot_seen && boundary_q;
  assign slots_now = first_seen ? shot_count_t'(1) : slots_q + shot_count_t'(slot_seen);
  assign since_now = slot_seen ? '0 : since_q;
  assign last_fired_now = slot_seen ? shot_counts_i.fired[0] : last_fired_q;

  // Counts per shift, from the checker's own slot index and the trigger pin
  assign index_seen = first_seen ? '0 : slots_q;
  assign level_seen = level_of(index_seen);

  always_comb begin
    for (int k = 0; k < NumShifts; k++) begin
      fired_now[k] = (first_seen ? '0 : fired_q[k]) +
          shot_count_t'(slot_seen && trigger_q && level_seen[k]);
      missed_now[k] = (!first_seen && missed_q[k]) || (slot_seen && !trigger_q && level_seen[k]);
    end
  end
  assign period_low = since_t'(frame_profile.period_cyc) -
      (frame_profile.dither_enable ? since_t'(frame_profile.dither_amplitude) : '0);
  assign period_high = since_t'(frame_profile.period_cyc) +
      (frame_profile.dither_enable ? since_t'(frame_profile.dither_amplitude) : '0);
  assign frame_close_cycles = close_t'(frame_profile.spad_off_cyc) +
      close_t'(frame_profile.tdc_bound_cyc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q   <= 1'b0;
      slots_q      <= '0;
      fired_q      <= '0;
      missed_q     <= '0;
      since_q      <= '0;
      last_fired_q <= 1'b0;
      trigger_q    <= 1'b0;
    end else begin
      boundary_q   <= boundary_i;
      slots_q      <= slots_now;
      fired_q      <= fired_now;
      missed_q     <= missed_now;
      trigger_q    <= laser_trig_i;
      since_q      <= (since_now == '1) ? since_now : since_now + 1'b1;
      last_fired_q <= last_fired_now;
    end
  end

  // TRIGGERS
  // A shot is in the ingress from two cycles after its trigger up to its close, one cycle after
  // the sequencer's close. Validation keeps that before the next trigger.
  assign attributed = '{
          valid:
          any_trigger_q
          &&
          since_trigger_q
          >=
          since_t
          '(
          2
          ) &&
          since_trigger_q
          <=
          since_t
          '(
          trigger_close_q
          ) + 1'b1,
          buffer: trigger_tag_q.buffer,
          cfg_id: trigger_tag_q.cfg_id,
          slot: trigger_tag_q.slot
      };

  always_comb begin
    gates_expected = '0;
    if (laser_trig_i) begin
      if (profile_now.spad_on_cyc == '0) begin
        gates_expected = gates_now;
      end
    end else if (any_trigger_q && since_trigger_q >= since_t'(trigger_profile_q.spad_on_cyc)
                 && since_trigger_q < since_t'(trigger_profile_q.spad_off_cyc)) begin
      gates_expected = trigger_gates_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_trigger_q     <= 1'b0;
      since_trigger_q   <= '0;
      trigger_tag_q     <= '0;
      trigger_close_q   <= '0;
      trigger_profile_q <= '0;
      trigger_gates_q   <= '0;
      tag_q             <= '0;
      close_q           <= '0;
    end else begin
      if (laser_trig_i) begin
        any_trigger_q <= 1'b1;
        since_trigger_q <= since_t'(1);
        trigger_tag_q <= '{valid: 1'b1, buffer: current_now, cfg_id: id_now, slot: index_now};
        trigger_gates_q <= gates_now;
        trigger_close_q <= close_t'(profile_now.spad_off_cyc) + close_t'(profile_now.tdc_bound_cyc);
        trigger_profile_q <= '0;
        trigger_profile_q.spad_on_cyc <= profile_now.spad_on_cyc;
        trigger_profile_q.spad_off_cyc <= profile_now.spad_off_cyc;
        trigger_profile_q.channel_mask <= profile_now.channel_mask;
      end else if (since_trigger_q != '1) begin
        since_trigger_q <= since_trigger_q + 1'b1;
      end
      tag_q   <= {tag_q[TagStages-1:1], attributed};
      close_q <= {close_q[CloseStages-2:0], close_entry_t'{frame_close_valid_i, frame_close_i}};
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      // Snapshots
      for (int b = 0; b < NumBuffers; b++) begin
        if (phase_q[b] != PhaseIdle) begin
          assert (snapshots_i[b].cfg_id == frame_id_q[b]);
        end
      end

      // Boundaries
      if (boundary_i) begin
        assert (buffer_state_i[boundary_buffer_i] == BufferFree);
        assert (boundary_buffer_i == (any_frame_q ? ~current_q : '0));
        assert (!any_frame_q || phase_q[current_q] >= PhaseClosing);
      end

      // Shots
      if (laser_trig_i) begin
        assert (shot_ctx_i.buffer == current_now && shot_ctx_i.cfg_id == id_now);
        assert (shot_ctx_i.shot_index == (boundary_i ? '0 : slots_q));
        assert (shot_ctx_i.shot_index < profile_now.shots);
      end
      assert (shot_counts_i.fired[0] == trigger_q);
      assert (shot_counts_i.fired == (trigger_q ? level_seen : '0));
      if (slot_seen) begin
        assert (shot_counts_i.buffer == current_q && phase_q[current_q] == PhaseRunning);
        assert (slots_now <= frame_profile.shots);
        if (!first_seen) begin
          assert (since_q >= period_low && since_q <= period_high);
        end
      end
      assert (spad_gate_i == gates_expected);

      // Frame closes
      if (frame_close_valid_i) begin
        assert (any_frame_q && phase_q[current_q] == PhaseRunning);
        assert (frame_close_i.buffer == current_q && frame_close_i.shots.fired[0] == fired_now[0]);
        assert (frame_close_i.shots.fired == fired_now);
        assert (frame_close_i.shots.complete == ~missed_now);
        assert (slots_now == frame_profile.shots);
        assert (since_now + 1'b1 == since_t'(frame_close_cycles));
      end
      assert (close_valid_i == close_q[CloseStages-1].valid);
      if (close_valid_i) begin
        assert (close_i == close_q[CloseStages-1].close);
        assert (phase_q[close_i.buffer] == PhaseClosing);
        assert (snapshots_i[close_i.buffer].cfg_id == frame_id_q[close_i.buffer]);
      end

      // Histogram updates
      for (int l = 0; l < NumLanes; l++) begin
        if (updates_i[l].valid) begin
          assert (tag_q[TagStages].valid);
          assert (updates_i[l].buffer == tag_q[TagStages].buffer);
          assert (updates_i[l].cfg_id == tag_q[TagStages].cfg_id);
          assert (frame_id_q[updates_i[l].buffer] == updates_i[l].cfg_id);
          assert (phase_q[updates_i[l].buffer] inside {PhaseRunning, PhaseClosing});
          assert (snapshots_i[updates_i[l].buffer].profile.channel_mask[updates_i[l].channel]);
          assert (slot_selected(
              tag_q[TagStages].slot, snapshots_i[updates_i[l].buffer].shifts[updates_i[l].channel]
          ));
        end
      end
    end
  end
`else
  int unsigned errors = 0;
  int unsigned cycle = 0;
  string first_failure = "";

  always_ff @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  task automatic note(string name);
    if (errors == 0) begin
      first_failure = $sformatf("%s at cycle %0d", name, cycle);
    end
    errors++;
  endtask

  for (genvar b = 0; b < NumBuffers; b++) begin : gen_buffer
    SnapshotId :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        phase_q[b] != PhaseIdle |-> snapshots_i[b].cfg_id == frame_id_q[b])
    else begin
      note("SnapshotId");
      $error("[%m] snapshot %0d holds ID %0d, its frame runs %0d", b, snapshots_i[b].cfg_id,
             frame_id_q[b]);
    end
  end

  BoundaryOnFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      boundary_i |-> buffer_state_i[boundary_buffer_i] == BufferFree)
  else begin
    note("BoundaryOnFree");
    $error("[%m] boundary on a buffer that is not free");
  end

  BoundaryAlternates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      boundary_i |-> boundary_buffer_i == (any_frame_q ? ~current_q : '0))
  else begin
    note("BoundaryAlternates");
    $error("[%m] boundary out of buffer order");
  end

  BoundaryAfterClose :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      boundary_i && any_frame_q |-> phase_q[current_q] >= PhaseClosing)
  else begin
    note("BoundaryAfterClose");
    $error("[%m] boundary before the previous frame closed");
  end

  ShotTag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      laser_trig_i |-> shot_ctx_i.buffer == current_now && shot_ctx_i.cfg_id == id_now)
  else begin
    note("ShotTag");
    $error("[%m] shot tagged buffer %0d ID %0d, frame is buffer %0d ID %0d", shot_ctx_i.buffer,
           shot_ctx_i.cfg_id, current_now, id_now);
  end

  ShotIndex :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      laser_trig_i |-> shot_ctx_i.shot_index == (boundary_i ? '0 : slots_q)
      && shot_ctx_i.shot_index < profile_now.shots)
  else begin
    note("ShotIndex");
    $error("[%m] shot index %0d out of order", shot_ctx_i.shot_index);
  end

  SlotInFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_seen |-> shot_counts_i.buffer == current_q && phase_q[current_q] == PhaseRunning
      && slots_now <= frame_profile.shots)
  else begin
    note("SlotInFrame");
    $error("[%m] slot outside its frame or beyond the frame's shots");
  end

  ShotLevels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shot_counts_i.fired[0] == trigger_q
      && shot_counts_i.fired == (trigger_q ? level_seen : '0))
  else begin
    note("ShotLevels");
    $error("[%m] fired bits %b, slot index %0d", shot_counts_i.fired, index_seen);
  end

  SlotPeriod :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_seen && !first_seen |-> since_q >= period_low && since_q <= period_high)
  else begin
    note("SlotPeriod");
    $error("[%m] slot interval %0d outside %0d to %0d", since_q, period_low, period_high);
  end

  Gates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_gate_i == gates_expected)
  else begin
    note("Gates");
    $error("[%m] gates %h, expected %h", spad_gate_i, gates_expected);
  end

  FrameClose :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_close_valid_i |-> any_frame_q && phase_q[current_q] == PhaseRunning
      && frame_close_i.buffer == current_q && frame_close_i.shots.fired[0] == fired_now[0]
      && slots_now == frame_profile.shots && since_now + 1'b1 == since_t'(frame_close_cycles))
  else begin
    note("FrameClose");
    $error("[%m] sequencer close of buffer %0d after %0d slots, %0d fired", frame_close_i.buffer,
           slots_now, fired_now[0]);
  end

  FrameShotCounts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_close_valid_i |-> frame_close_i.shots.fired == fired_now
      && frame_close_i.shots.complete == ~missed_now)
  else begin
    note("FrameShotCounts");
    $error("[%m] sequencer close of buffer %0d carries counts %p, complete %b",
           frame_close_i.buffer, frame_close_i.shots.fired, frame_close_i.shots.complete);
  end

  IngressCloseTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_i == close_q[CloseStages-1].valid)
  else begin
    note("IngressCloseTime");
    $error("[%m] ingress close out of time");
  end

  IngressClose :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_i |-> close_i == close_q[CloseStages-1].close
      && phase_q[close_i.buffer] == PhaseClosing
      && snapshots_i[close_i.buffer].cfg_id == frame_id_q[close_i.buffer])
  else begin
    note("IngressClose");
    $error("[%m] ingress close of buffer %0d does not match its frame", close_i.buffer);
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    UpdateTag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        updates_i[l].valid |-> tag_q[TagStages].valid
        && updates_i[l].buffer == tag_q[TagStages].buffer
        && updates_i[l].cfg_id == tag_q[TagStages].cfg_id
        && frame_id_q[updates_i[l].buffer] == updates_i[l].cfg_id)
    else begin
      note("UpdateTag");
      $error("[%m] update tagged buffer %0d ID %0d, its shot was buffer %0d ID %0d",
             updates_i[l].buffer, updates_i[l].cfg_id, tag_q[TagStages].buffer,
             tag_q[TagStages].cfg_id);
    end

    UpdateInFrame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        updates_i[l].valid |-> phase_q[updates_i[l].buffer] inside {PhaseRunning, PhaseClosing}
        && snapshots_i[updates_i[l].buffer].profile.channel_mask[updates_i[l].channel])
    else begin
      note("UpdateInFrame");
      $error("[%m] update of buffer %0d channel %0d outside its frame or mask",
             updates_i[l].buffer, updates_i[l].channel);
    end

    UpdateSelected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) updates_i[l].valid |-> slot_selected(
        tag_q[TagStages].slot, snapshots_i[updates_i[l].buffer].shifts[updates_i[l].channel]
    ))
    else begin
      note("UpdateSelected");
      $error("[%m] update of buffer %0d channel %0d from slot %0d, which its shift does not select",
             updates_i[l].buffer, updates_i[l].channel, tag_q[TagStages].slot);
    end
  end
`endif

endmodule
