// TDC ingress: shot attribution, four binning lanes, out-of-window and pre-window counts.
module lrp_ingress
  import lrp_pkg::*;
#(
    parameter int unsigned ShotQueueDepth = 2
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              tdc_start_valid_i,
    input  logic                   [       TickWidth-1:0]                     tdc_start_time_i,
    input  logic                   [        NumLanes-1:0]                     tdc_ev_valid_i,
    input  logic                   [        NumLanes-1:0][  ChannelWidth-1:0] tdc_ev_channel_i,
    input  logic                   [        NumLanes-1:0][     TickWidth-1:0] tdc_ev_time_i,
    input  snapshot_t              [      NumBuffers-1:0]                     snapshots_i,
    input  logic                                                              boundary_i,
    input  buffer_t                                                           boundary_buffer_i,
    input  logic                                                              shot_push_i,
    /* verilator lint_off UNUSEDSIGNAL */  // selection needs only the low bits of the index
    input  shot_ctx_t                                                         shot_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                              shot_close_i,
    input  logic                                                              frame_close_valid_i,
    input  frame_close_t                                                      frame_close_i,
    output hist_update_t           [        NumLanes-1:0]                     updates_o,
    output logic                                                              close_valid_o,
    output frame_close_t                                                      close_o,
    input  buffer_t                                                           oow_read_buffer_i,
    input  channel_t                                                          oow_read_channel_i,
    output logic                   [OutOfWindowWidth-1:0]                     oow_read_count_o,
    output logic                   [      NumWindows-1:0][PreWindowWidth-1:0] prewin_read_counts_o,
    output ingress_counts_t                                                   counts_o,
    output ingress_global_counts_t                                            global_counts_o
);
  `include "lrp_assert.svh"

  localparam int unsigned QueueCountWidth = $clog2(ShotQueueDepth + 1);
  localparam int unsigned LaneCountWidth = $clog2(NumLanes + 1);
  // Port register, lane entry and three lane stages, then the close one cycle later
  localparam int unsigned LaneStages = 3;
  localparam int unsigned CloseDelay = LaneStages + 2;
  localparam int unsigned PreWindowMax = (1 << PreWindowWidth) - 1;

  typedef logic [QueueCountWidth-1:0] queue_count_t;
  typedef logic [LaneCountWidth-1:0] lane_count_t;
  typedef logic [OutOfWindowWidth-1:0] oow_count_t;
  typedef logic [NumWindows-1:0][PreWindowWidth-1:0] prewin_counts_t;
  typedef logic [NumWindows-1:0][PreWindowWidth:0] prewin_sums_t;
  typedef lane_count_t [NumWindows-1:0] prewin_increments_t;
  typedef logic [NumShifts-2:0] slot_low_t;  // the index bits that decide slot selection

  // What the ingress keeps of a shot
  typedef struct packed {
    buffer_t   buffer;
    cfg_id_t   cfg_id;
    slot_low_t slot;
  } shot_tag_t;

  // Side information that follows the lanes to the counters
  typedef struct packed {
    logic    missed_marker;
    buffer_t buffer;
  } side_t;

  // PORT REGISTERS
  logic                                                            marker_valid_q;
  tick_t                                                           marker_time_q;
  logic                   [      NumLanes-1:0]                     event_valid_q;
  channel_t               [      NumLanes-1:0]                     event_channel_q;
  tick_t                  [      NumLanes-1:0]                     event_time_q;
  logic                                                            push_q;
  shot_tag_t                                                       push_tag;
  shot_tag_t                                                       push_tag_q;
  logic                                                            close_q;
  logic                                                            frame_close_valid_q;
  frame_close_t                                                    frame_close_q;

  // ATTRIBUTION
  shot_tag_t              [ShotQueueDepth-1:0]                     queue_q;
  queue_count_t                                                    queue_count_q;
  queue_count_t                                                    queue_count_popped;
  logic                                                            waiting;
  logic                                                            match;
  logic                                                            stray;
  logic                                                            missed;
  logic                                                            pop;
  logic                                                            open_q;
  shot_tag_t                                                       open_tag_q;
  tick_t                                                           open_start_q;
  logic                                                            open_now;
  shot_tag_t                                                       tag_now;
  tick_t                                                           start_now;
  logic                   [      NumLanes-1:0]                     unattributed;

  // LANE ENTRY
  logic                   [      NumLanes-1:0]                     lane_valid_q;
  channel_t               [      NumLanes-1:0]                     lane_channel_q;
  tick_t                  [      NumLanes-1:0]                     lane_time_q;
  tick_t                                                           lane_start_q;
  buffer_t                                                         lane_buffer_q;
  cfg_id_t                                                         lane_cfg_id_q;
  slot_low_t                                                       lane_slot_q;
  snapshot_t                                                       lane_snapshot;
  side_t                                                           side_entry_q;
  side_t                  [    LaneStages-1:0]                     side_q;
  ingress_global_counts_t                                          global_counts_q;

  // LANE OUTPUTS
  hist_update_t           [      NumLanes-1:0]                     lane_update;
  logic                   [      NumLanes-1:0]                     lane_accepted;
  logic                   [      NumLanes-1:0]                     lane_gated;
  logic                   [      NumLanes-1:0]                     lane_out_of_window;
  logic                   [      NumLanes-1:0][    NumWindows-1:0] lane_prewin;
  channel_t               [      NumLanes-1:0]                     lane_channel_out;

  // CLOSE DELAY
  logic                   [    CloseDelay-1:0]                     close_valid_pipe_q;
  frame_close_t           [    CloseDelay-1:0]                     close_pipe_q;

  // OUT-OF-WINDOW AND PRE-WINDOW COUNTERS
  buffer_t                                                         count_buffer;
  oow_count_t             [    NumBuffers-1:0][   NumChannels-1:0] oow_q;
  lane_count_t            [   NumChannels-1:0]                     oow_increment;
  logic                   [   NumChannels-1:0][OutOfWindowWidth:0] oow_sum;
  prewin_counts_t         [    NumBuffers-1:0][   NumChannels-1:0] prewin_q;
  prewin_increments_t     [   NumChannels-1:0]                     prewin_increment;
  prewin_sums_t           [   NumChannels-1:0]                     prewin_sum;

  // PORT REGISTERS
  assign push_tag = '{
          buffer: shot_ctx_i.buffer,
          cfg_id: shot_ctx_i.cfg_id,
          slot: slot_low_t'(shot_ctx_i.shot_index)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_valid_q      <= 1'b0;
      marker_time_q       <= '0;
      event_valid_q       <= '0;
      event_channel_q     <= '0;
      event_time_q        <= '0;
      push_q              <= 1'b0;
      push_tag_q          <= '0;
      close_q             <= 1'b0;
      frame_close_valid_q <= 1'b0;
      frame_close_q       <= '0;
    end else begin
      marker_valid_q      <= tdc_start_valid_i;
      marker_time_q       <= tdc_start_time_i;
      event_valid_q       <= tdc_ev_valid_i;
      event_channel_q     <= tdc_ev_channel_i;
      event_time_q        <= tdc_ev_time_i;
      push_q              <= shot_push_i;
      push_tag_q          <= push_tag;
      close_q             <= shot_close_i;
      frame_close_valid_q <= frame_close_valid_i;
      frame_close_q       <= frame_close_i;
    end
  end

  // ATTRIBUTION
  // A marker opens the oldest waiting shot. The shot stays open through its close cycle, and a
  // close with no open shot retires the oldest waiting shot as a missed marker. A shot pushed in
  // this cycle waits from the next one.
  assign waiting = queue_count_q != '0;
  assign match = marker_valid_q && waiting;
  assign stray = marker_valid_q && !waiting;
  assign open_now = match || open_q;
  assign tag_now = match ? queue_q[0] : open_tag_q;
  assign start_now = match ? marker_time_q : open_start_q;
  assign missed = close_q && !open_now && waiting;
  assign pop = match || missed;
  assign queue_count_popped = queue_count_q - queue_count_t'(pop);
  assign unattributed = open_now ? '0 : event_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_count_q <= '0;
      open_q        <= 1'b0;
      open_tag_q    <= '0;
      open_start_q  <= '0;
    end else begin
      if (pop) begin
        for (int i = 0; i < ShotQueueDepth - 1; i++) begin
          queue_q[i] <= queue_q[i+1];
        end
      end
      if (push_q) begin
        queue_q[queue_count_popped] <= push_tag_q;
      end
      queue_count_q <= queue_count_popped + queue_count_t'(push_q);
      open_q        <= open_now && !close_q;
      if (match) begin
        open_tag_q   <= queue_q[0];
        open_start_q <= marker_time_q;
      end
    end
  end

  // LANE ENTRY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q    <= '0;
      lane_channel_q  <= '0;
      lane_time_q     <= '0;
      lane_start_q    <= '0;
      lane_buffer_q   <= '0;
      lane_cfg_id_q   <= '0;
      lane_slot_q     <= '0;
      side_entry_q    <= '0;
      global_counts_q <= '0;
    end else begin
      lane_valid_q <= open_now ? event_valid_q : '0;
      lane_channel_q <= event_channel_q;
      lane_time_q <= event_time_q;
      lane_start_q <= start_now;
      lane_buffer_q <= tag_now.buffer;
      lane_cfg_id_q <= tag_now.cfg_id;
      lane_slot_q <= tag_now.slot;
      side_entry_q <= '{
          missed_marker: missed,
          buffer: missed ? queue_q[0].buffer : tag_now.buffer
      };
      global_counts_q <= '{unattributed: 3'($countones(unattributed)), stray_marker: stray};
    end
  end

  // LANES
  assign lane_snapshot = snapshots_i[lane_buffer_q];

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    lrp_ingress_lane u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_valid_i     (lane_valid_q[l]),
        .in_channel_i   (lane_channel_q[l]),
        .in_time_i      (lane_time_q[l]),
        .in_start_i     (lane_start_q),
        .in_buffer_i    (lane_buffer_q),
        .in_cfg_id_i    (lane_cfg_id_q),
        .in_slot_i      (lane_slot_q),
        .snapshot_i     (lane_snapshot),
        .update_o       (lane_update[l]),
        .accepted_o     (lane_accepted[l]),
        .gated_o        (lane_gated[l]),
        .out_of_window_o(lane_out_of_window[l]),
        .prewin_o       (lane_prewin[l]),
        .channel_o      (lane_channel_out[l])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q <= {side_q[LaneStages-2:0], side_entry_q};
    end
  end

  // COUNTS
  assign updates_o = lane_update;
  assign counts_o = '{
          accepted: 3'($countones(lane_accepted)),
          gated: 3'($countones(lane_gated)),
          out_of_window: 3'($countones(lane_out_of_window)),
          missed_marker: side_q[LaneStages-1].missed_marker,
          buffer: side_q[LaneStages-1].buffer
      };
  assign global_counts_o = global_counts_q;

  // CLOSE DELAY
  // The frame close follows the shot close of its last slot through the lanes, and one more
  // register puts it strictly after the frame's last update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_pipe_q <= '0;
      close_pipe_q       <= '0;
    end else begin
      close_valid_pipe_q <= {close_valid_pipe_q[CloseDelay-2:0], frame_close_valid_q};
      close_pipe_q       <= {close_pipe_q[CloseDelay-2:0], frame_close_q};
    end
  end

  assign close_valid_o = close_valid_pipe_q[CloseDelay-1];
  assign close_o = close_pipe_q[CloseDelay-1];

  // OUT-OF-WINDOW COUNTERS
  // Every lane of a cycle carries the same buffer. Up to four lanes may add to one channel.
  assign count_buffer = side_q[LaneStages-1].buffer;

  // The carry of the sum saturates the counter, so no compare follows the add
  for (genvar c = 0; c < NumChannels; c++) begin : gen_oow_sum
    assign oow_sum[c] = {1'b0, oow_q[count_buffer][c]} + (OutOfWindowWidth + 1)'(oow_increment[c]);
  end

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      oow_increment[c] = '0;
      for (int l = 0; l < NumLanes; l++) begin
        oow_increment[c] += lane_count_t'(lane_out_of_window[l] &&
                                          (lane_channel_out[l] == channel_t'(c)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oow_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (boundary_i && (boundary_buffer_i == buffer_t'(b))) begin
            oow_q[b][c] <= '0;
          end else if ((count_buffer == buffer_t'(b)) && (oow_increment[c] != '0)) begin
            oow_q[b][c] <= oow_sum[c][OutOfWindowWidth] ? '1 : oow_sum[c][OutOfWindowWidth-1:0];
          end
        end
      end
    end
  end

  assign oow_read_count_o = oow_q[oow_read_buffer_i][oow_read_channel_i];

  // PRE-WINDOW COUNTERS
  // Same scheme as the out-of-window counters, one counter per window. An event may hit the
  // spans of both windows, so each window has its own increment.
  for (genvar c = 0; c < NumChannels; c++) begin : gen_prewin_sum
    for (genvar w = 0; w < NumWindows; w++) begin : gen_window
      assign prewin_sum[c][w] = {1'b0, prewin_q[count_buffer][c][w]} +
          (PreWindowWidth + 1)'(prewin_increment[c][w]);
    end
  end

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < NumWindows; w++) begin
        prewin_increment[c][w] = '0;
        for (int l = 0; l < NumLanes; l++) begin
          prewin_increment[c][w] += lane_count_t'(lane_prewin[l][w] &&
                                                  (lane_channel_out[l] == channel_t'(c)));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prewin_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        for (int c = 0; c < NumChannels; c++) begin
          for (int w = 0; w < NumWindows; w++) begin
            if (boundary_i && (boundary_buffer_i == buffer_t'(b))) begin
              prewin_q[b][c][w] <= '0;
            end else if ((count_buffer == buffer_t'(b)) && (prewin_increment[c][w] != '0)) begin
              prewin_q[b][c][w] <= prewin_sum[c][w][PreWindowWidth] ?
                  '1 : prewin_sum[c][w][PreWindowWidth-1:0];
            end
          end
        end
      end
    end
  end

  assign prewin_read_counts_o = prewin_q[oow_read_buffer_i][oow_read_channel_i];

  // ASSERTIONS
  `LRP_ASSERT(QueueNoOverflow, push_q |-> queue_count_popped < queue_count_t'(ShotQueueDepth),
              clk_i, rst_ni)
  `LRP_ASSERT(PushWithNothingUnclosed, push_q |-> !open_q && !waiting, clk_i, rst_ni)
  `LRP_ASSERT(CloseHasShot, close_q |-> open_now || waiting, clk_i, rst_ni)
  `LRP_ASSERT(OneShotOpen, match |-> !open_q, clk_i, rst_ni)
  `LRP_ASSERT(LanesShareBuffer,
              (|lane_accepted || |lane_out_of_window) |-> lane_update[0].buffer == count_buffer,
              clk_i, rst_ni)
  `LRP_ASSERT(PreWindowSharesBuffer, |lane_prewin |-> lane_update[0].buffer == count_buffer, clk_i,
              rst_ni)
  `LRP_ASSERT(CloseAfterUpdates,
              close_valid_o |-> !(|lane_accepted) || (lane_update[0].buffer != close_o.buffer),
              clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(CloseValidKnown, close_valid_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The pre-window counters are checked against a plain saturating sum of their lane hits.
  logic [NumWindows-1:0][LaneCountWidth+ChannelWidth-1:0] prewin_increment_total;
  logic [NumWindows-1:0][LaneCountWidth+ChannelWidth-1:0] prewin_hit_total;
  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      prewin_increment_total[w] = '0;
      prewin_hit_total[w] = '0;
      for (int c = 0; c < NumChannels; c++) begin
        prewin_increment_total[w] += (LaneCountWidth + ChannelWidth)'(prewin_increment[c][w]);
      end
      for (int l = 0; l < NumLanes; l++) begin
        prewin_hit_total[w] += (LaneCountWidth + ChannelWidth)'(lane_prewin[l][w]);
      end
    end
  end

  `LRP_ASSERT(PreWindowHitsDecoded, prewin_increment_total == prewin_hit_total, clk_i, rst_ni)

  // The coverage build evaluated the continuous assignments of these blocks after the register
  // updates of the clock edge, so the checks compare registered copies instead of using $past
  // and $stable.
  for (genvar b = 0; b < NumBuffers; b++) begin : gen_prewin_buffer_checks
    logic                             cleared;
    logic                             open_buffer;
    logic                             cleared_q;
    logic                             held_q;
    prewin_counts_t [NumChannels-1:0] counts_q;
    assign cleared = boundary_i && (boundary_buffer_i == buffer_t'(b));
    assign open_buffer = count_buffer == buffer_t'(b);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cleared_q <= 1'b0;
        held_q    <= 1'b0;
        counts_q  <= '0;
      end else begin
        cleared_q <= cleared;
        held_q    <= !cleared && !open_buffer;
        counts_q  <= prewin_q[b];
      end
    end

    `LRP_ASSERT(PreWindowClearedAtBoundary, cleared_q |-> prewin_q[b] == '0, clk_i, rst_ni)
    `LRP_ASSERT(PreWindowOpenBufferOnly, held_q |-> prewin_q[b] == counts_q, clk_i, rst_ni)

    for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
      for (genvar w = 0; w < NumWindows; w++) begin : gen_window
        int unsigned next_sum;
        int unsigned expected_q;
        logic        check_q;
        assign next_sum = int'(prewin_q[b][c][w]) + int'(prewin_increment[c][w]);

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            check_q    <= 1'b0;
            expected_q <= '0;
          end else begin
            check_q    <= !cleared && open_buffer;
            expected_q <= (next_sum > PreWindowMax) ? PreWindowMax : next_sum;
          end
        end

        `LRP_ASSERT(PreWindowNoLostIncrement, check_q |-> int'(prewin_q[b][c][w]) == expected_q,
                    clk_i, rst_ni)
      end
    end
  end
`endif

  `LRP_ASSERT_INIT(QueueDeepEnough, ShotQueueDepth >= 2)

endmodule
