// One ingress lane: delay, gate, alignment, bin mapping and pre-window hits in three stages.
module lrp_ingress_lane
  import lrp_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          in_valid_i,
    input  channel_t                      in_channel_i,
    input  tick_t                         in_time_i,
    input  tick_t                         in_start_i,
    input  buffer_t                       in_buffer_i,
    input  cfg_id_t                       in_cfg_id_i,
    input  logic         [ NumShifts-2:0] in_slot_i,        // low bits of the shot's slot index
    /* verilator lint_off UNUSEDSIGNAL */  // the lane reads its gate, binning and windows
    input  snapshot_t                     snapshot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hist_update_t                  update_o,
    output logic                          accepted_o,
    output logic                          gated_o,
    output logic                          out_of_window_o,
    output logic         [NumWindows-1:0] prewin_o,
    output channel_t                      channel_o
);
  `include "lrp_assert.svh"

  localparam int unsigned WindowBinWidth = $clog2(SegmentBins);
  localparam int unsigned ZoomShiftMax = (1 << ZoomShiftWidth) - 1;
  localparam int unsigned DeadSpanWidth = DeadTimeWidth + ZoomShiftMax;

  typedef logic [WindowBinWidth-1:0] window_bin_t;
  typedef logic [DeadSpanWidth-1:0] dead_span_t;
  typedef logic signed [OffsetTickWidth-1:0] offset_tick_t;
  typedef logic signed [DelayWidth:0] aligned_t;  // d + o_t, one bit wider than the delay

  // Settings of the event's frame, taken with the event in the first stage
  typedef struct packed {
    logic                      enabled;         // mask bit and slot selection
    tick_t                     gate_start;
    range_t                    gate_end;
    logic [BinShiftWidth-1:0]  bin_shift;
    logic [ZoomShiftWidth-1:0] zoom_shift;
    logic                      windowed;
    channel_windows_t          windows;
    logic [DeadTimeWidth-1:0]  fine_dead_time;
    logic                      aligned;
    offset_tick_t              offset_tick;
    range_t                    range_end;
  } lane_cfg_t;

  // DELAY STAGE
  logic                              delay_valid_q;
  channel_t                          delay_channel_q;
  buffer_t                           delay_buffer_q;
  cfg_id_t                           delay_cfg_id_q;
  delay_t                            delay_q;
  lane_cfg_t                         delay_cfg_q;
  lane_cfg_t                         in_cfg;

  // COMPARE STAGE
  logic                              compare_valid_q;
  channel_t                          compare_channel_q;
  buffer_t                           compare_buffer_q;
  cfg_id_t                           compare_cfg_id_q;
  logic                              compare_gated_q;
  bin_t                              compare_coarse_q;
  delay_t                            compare_offset_q        [NumWindows];
  logic                              compare_valid_window_q  [NumWindows];
  logic                              compare_windowed_q;
  logic         [ZoomShiftWidth-1:0] compare_zoom_shift_q;
  logic                              compare_live_q;
  dead_span_t                        compare_dead_span_q;
  logic                              compare_aligned_q;
  aligned_t                          compare_aligned_delay_q;
  range_t                            compare_range_end_q;
  logic         [ BinShiftWidth-1:0] compare_bin_shift_q;
  logic                              below_start;
  logic                              past_end;
  logic                              delay_gated;
  logic                              delay_live;
  dead_span_t                        dead_span;
  delay_t                            window_offset           [NumWindows];
  logic         [    DelayWidth-1:0] coarse_full;
  aligned_t                          aligned_delay;

  // BIN STAGE
  logic                              hit                     [NumWindows];
  window_bin_t                       window_bin              [NumWindows];
  logic                              window_select;
  bin_t                              bin;
  logic                              outside_range;
  logic         [    DelayWidth-1:0] aligned_full;
  logic                              gated;
  logic                              accepted;
  logic                              mapped;
  hist_update_t                      update_q;
  logic                              accepted_q;
  logic                              gated_q;
  logic                              out_of_window_q;
  delay_t                            span_offset             [NumWindows];
  logic         [    NumWindows-1:0] prewin;
  logic         [    NumWindows-1:0] prewin_q;

  // DELAY STAGE
  always_comb begin
    // An event on a slot not selected for its channel is treated as one of a disabled channel,
    // so it is gated before any window or alignment test and counts no pre-window hit.
    in_cfg.enabled = snapshot_i.profile.channel_mask[in_channel_i] &&
        slot_selected(shot_count_t'(in_slot_i), snapshot_i.shifts[in_channel_i]);
    in_cfg.gate_start = snapshot_i.profile.gate_start;
    in_cfg.gate_end = snapshot_i.profile.gate_end;
    in_cfg.bin_shift = snapshot_i.profile.bin_shift;
    in_cfg.zoom_shift = snapshot_i.profile.zoom_shift;
    in_cfg.windows = snapshot_i.windows[in_channel_i];
    in_cfg.fine_dead_time = snapshot_i.profile.fine_dead_time;
    in_cfg.windowed   = (snapshot_i.binning == BinningZoom) &&
        (in_cfg.windows[0].valid || in_cfg.windows[1].valid);
    in_cfg.aligned = snapshot_i.profile.spatial && !in_cfg.windowed;
    in_cfg.offset_tick = offset_ticks(snapshot_i.offsets[in_channel_i]);
    in_cfg.range_end = snapshot_i.profile.range_end;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q   <= 1'b0;
      delay_channel_q <= '0;
      delay_buffer_q  <= '0;
      delay_cfg_id_q  <= '0;
      delay_q         <= '0;
      delay_cfg_q     <= '0;
    end else begin
      delay_valid_q   <= in_valid_i;
      delay_channel_q <= in_channel_i;
      delay_buffer_q  <= in_buffer_i;
      delay_cfg_id_q  <= in_cfg_id_i;
      delay_q         <= delay_t'({1'b0, in_time_i}) - delay_t'({1'b0, in_start_i});
      delay_cfg_q     <= in_cfg;
    end
  end

  // COMPARE STAGE
  // A negative delay is gated, so the gate compares may treat the delay as unsigned.
  assign below_start = delay_q[DelayWidth-2:0] < delay_cfg_q.gate_start;
  assign past_end = $unsigned(delay_q) >= delay_cfg_q.gate_end;
  assign coarse_full = $unsigned(delay_q) >> delay_cfg_q.bin_shift;
  assign delay_gated = delay_q[DelayWidth-1] || !delay_cfg_q.enabled || below_start || past_end;
  assign delay_live = delay_valid_q && !delay_q[DelayWidth-1] && delay_cfg_q.enabled &&
      delay_cfg_q.windowed;
  assign dead_span = dead_span_t'(delay_cfg_q.fine_dead_time) << delay_cfg_q.zoom_shift;
  assign aligned_delay = aligned_t'(delay_q) + aligned_t'(delay_cfg_q.offset_tick);

  for (genvar w = 0; w < NumWindows; w++) begin : gen_offset
    assign window_offset[w] = delay_q - delay_t'({1'b0, delay_cfg_q.windows[w].start});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q         <= 1'b0;
      compare_channel_q       <= '0;
      compare_buffer_q        <= '0;
      compare_cfg_id_q        <= '0;
      compare_gated_q         <= 1'b0;
      compare_coarse_q        <= '0;
      compare_windowed_q      <= 1'b0;
      compare_zoom_shift_q    <= '0;
      compare_live_q          <= 1'b0;
      compare_dead_span_q     <= '0;
      compare_aligned_q       <= 1'b0;
      compare_aligned_delay_q <= '0;
      compare_range_end_q     <= '0;
      compare_bin_shift_q     <= '0;
      for (int w = 0; w < NumWindows; w++) begin
        compare_offset_q[w]       <= '0;
        compare_valid_window_q[w] <= 1'b0;
      end
    end else begin
      compare_valid_q         <= delay_valid_q;
      compare_channel_q       <= delay_channel_q;
      compare_buffer_q        <= delay_buffer_q;
      compare_cfg_id_q        <= delay_cfg_id_q;
      compare_gated_q         <= delay_gated;
      compare_coarse_q        <= bin_t'(coarse_full);
      compare_windowed_q      <= delay_cfg_q.windowed;
      compare_zoom_shift_q    <= delay_cfg_q.zoom_shift;
      compare_live_q          <= delay_live;
      compare_dead_span_q     <= dead_span;
      compare_aligned_q       <= delay_cfg_q.aligned;
      compare_aligned_delay_q <= aligned_delay;
      compare_range_end_q     <= delay_cfg_q.range_end;
      compare_bin_shift_q     <= delay_cfg_q.bin_shift;
      for (int w = 0; w < NumWindows; w++) begin
        compare_offset_q[w]       <= window_offset[w];
        compare_valid_window_q[w] <= delay_cfg_q.windows[w].valid;
      end
    end
  end

  // BIN STAGE
  // A window spans 512 << zoom_shift ticks, so a hit is an offset whose bits above that span
  // are all zero.
  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      hit[w] = compare_valid_window_q[w] &&
          ((compare_offset_q[w] >> (WindowBinWidth + 32'(compare_zoom_shift_q))) == '0);
      window_bin[w] = window_bin_t'($unsigned(compare_offset_q[w]) >> compare_zoom_shift_q);
    end
  end

  // ALIGNMENT
  // An aligned event that passed the gate on d is gated here when d + o_t leaves the range. d is
  // below 2^14 and o_t at most 512, so a non-negative aligned delay fits the unsigned delay width.
  assign outside_range = compare_aligned_delay_q[DelayWidth] ||
      (DelayWidth'(compare_aligned_delay_q) >= DelayWidth'(compare_range_end_q));
  assign aligned_full = DelayWidth'(compare_aligned_delay_q) >> compare_bin_shift_q;

  // BIN SELECT
  assign window_select = !hit[0];
  always_comb begin
    if (compare_windowed_q) begin
      bin = {window_select, window_bin[window_select]};
    end else if (compare_aligned_q) begin
      bin = bin_t'(aligned_full);
    end else begin
      bin = compare_coarse_q;
    end
  end

  assign gated = compare_gated_q || (compare_aligned_q && outside_range);
  assign accepted = compare_valid_q && !gated;
  assign mapped = !compare_windowed_q || hit[0] || hit[1];

  // PRE-WINDOW HITS
  // A hit has start_w - span <= d < start_w. Negative delays are not live, which clips the span
  // at delay 0. For a live event neither the offset nor its sum with the span can wrap, because
  // d and start_w stay below 2^14 and the span below 2^11.
  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      span_offset[w] = compare_offset_q[w] + delay_t'({1'b0, compare_dead_span_q});
      prewin[w] = compare_live_q && compare_valid_window_q[w] &&
          compare_offset_q[w][DelayWidth-1] && !span_offset[w][DelayWidth-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q        <= '0;
      accepted_q      <= 1'b0;
      gated_q         <= 1'b0;
      out_of_window_q <= 1'b0;
      prewin_q        <= '0;
    end else begin
      update_q <= '{
          valid: accepted && mapped,
          buffer: compare_buffer_q,
          cfg_id: compare_cfg_id_q,
          channel: compare_channel_q,
          bin: bin
      };
      accepted_q <= accepted && mapped;
      gated_q <= compare_valid_q && gated;
      out_of_window_q <= accepted && !mapped;
      prewin_q <= prewin;
    end
  end

  assign update_o        = update_q;
  assign accepted_o      = accepted_q;
  assign gated_o         = gated_q;
  assign out_of_window_o = out_of_window_q;
  assign prewin_o        = prewin_q;
  assign channel_o       = update_q.channel;

  // ASSERTIONS
  `LRP_ASSERT(
      CoarseBinInRange,
      delay_valid_q && !delay_gated && !delay_cfg_q.windowed |-> (coarse_full >> BinWidth) == '0,
      clk_i, rst_ni)
  `LRP_ASSERT(AlignedBinInRange,
              accepted && compare_aligned_q |-> (aligned_full >> BinWidth) == '0, clk_i, rst_ni)
  `LRP_ASSERT(AlignedOnlyCoarse, compare_aligned_q |-> !compare_windowed_q, clk_i, rst_ni)
  `LRP_ASSERT(OneOutcome, $onehot0({accepted_o, gated_o, out_of_window_o}), clk_i, rst_ni)
  `LRP_ASSERT(UpdateIsAccepted, update_o.valid == accepted_o, clk_i, rst_ni)
  `LRP_ASSERT(PreWindowOutsideWindow, !(prewin[0] && hit[0]) && !(prewin[1] && hit[1]), clk_i,
              rst_ni)
  `LRP_ASSERT_INIT(ZoomFitsDelay, WindowBinWidth + ZoomShiftMax < DelayWidth)
  `LRP_ASSERT_INIT(DeadSpanFitsDelay, DeadSpanWidth < DelayWidth - 1)
  `LRP_ASSERT_INIT(AlignedFitsDelay,
                   (1 << TickWidth) + (1 << (OffsetTickWidth - 2)) < (1 << DelayWidth))

endmodule
