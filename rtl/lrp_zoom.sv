// Zoom tracks: staged per buffer from the accepted points and applied two boundaries later.
module lrp_zoom
  import lrp_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  snapshot_t     [NumBuffers-1:0] snapshots_i,
    input  logic                           point_valid_i,      // point item accepted downstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  point_item_t                    point_i,            // tracks need no intensity
    input  profile_t                       next_profile_i,     // zoom shift and range end only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           boundary_i,
    input  buffer_t                        boundary_buffer_i,
    output window_table_t                  auto_windows_o
);
  `include "lrp_assert.svh"

  localparam int unsigned HalfWindowTicks = SegmentBins / 2;
  localparam int unsigned SignedTickWidth = RangeWidth + 2;
  localparam int unsigned MissCountWidth = MissLimitWidth;

  typedef enum logic [1:0] {
    OpNone = 2'd0,
    OpSet  = 2'd1,  // replace the track, valid or not, with miss count 0
    OpMiss = 2'd2
  } op_e;

  // APPLIED TRACKS
  logic [NumChannels-1:0][NumWindows-1:0] track_valid_q;
  tick_t [NumChannels-1:0][NumWindows-1:0] track_centre_q;
  logic [NumChannels-1:0][NumWindows-1:0][MissCountWidth-1:0] track_miss_q;

  // STAGED UPDATES
  op_e [NumBuffers-1:0][NumChannels-1:0][NumWindows-1:0] staged_op_q;
  logic [NumBuffers-1:0][NumChannels-1:0][NumWindows-1:0] staged_valid_q;
  tick_t [NumBuffers-1:0][NumChannels-1:0][NumWindows-1:0] staged_centre_q;
  logic [NumWindows-1:0] seen_q;  // window hit in this channel

  // ITEM DECODE
  // Only one channel entry of one buffer changes per accepted item.
  logic stage_write;
  logic [NumWindows-1:0] write_window;
  op_e write_op;
  logic write_valid;
  tick_t centre;
  logic [NumWindows-1:0] frame_windows;
  logic [NumWindows-1:0] seen_d;

  assign centre = point_i.position;

  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      frame_windows[w] = snapshots_i[point_i.buffer].windows[point_i.channel][w].valid;
    end

    stage_write  = 1'b0;
    write_window = '0;
    write_op     = OpNone;
    write_valid  = 1'b0;
    seen_d       = seen_q;

    if (point_valid_i) begin
      unique case (point_i.kind)
        ItemEcho: begin
          if (!point_i.windowed) begin
            // Coarse channels take their two strongest echoes as tracks.
            if (point_i.echo < echo_t'(NumWindows)) begin
              stage_write                   = 1'b1;
              write_window[point_i.echo[0]] = 1'b1;
              write_op                      = OpSet;
              write_valid                   = 1'b1;
            end
          end else if (frame_windows[point_i.window] && !seen_q[point_i.window]) begin
            // Echoes arrive strongest first, so the first one in a window sets its centre.
            stage_write                  = 1'b1;
            write_window[point_i.window] = 1'b1;
            write_op                     = OpSet;
            write_valid                  = 1'b1;
            seen_d[point_i.window]       = 1'b1;
          end
        end

        // A flagged channel stages nothing, so its tracks stay as they are
        ItemChannelEnd: begin
          seen_d = '0;
          if (!point_i.ue) begin
            if (!point_i.windowed) begin
              if (point_i.echo_count != '0) begin
                for (int w = 0; w < NumWindows; w++) begin
                  if (point_i.echo_count <= 3'(w)) begin
                    stage_write     = 1'b1;
                    write_window[w] = 1'b1;
                    write_op        = OpSet;
                  end
                end
              end
            end else begin
              for (int w = 0; w < NumWindows; w++) begin
                if (frame_windows[w] && !seen_q[w]) begin
                  stage_write     = 1'b1;
                  write_window[w] = 1'b1;
                  write_op        = OpMiss;
                end
              end
            end
          end
        end

        default: begin
          seen_d = '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_d;
    end
  end

  // APPLY
  // The staged frame's snapshot still holds that frame in B, because lrp_regs writes the new
  // one at the end of the cycle.
  logic [NumChannels-1:0][NumWindows-1:0] track_valid_d;
  tick_t [NumChannels-1:0][NumWindows-1:0] track_centre_d;
  logic [NumChannels-1:0][NumWindows-1:0][MissCountWidth-1:0] track_miss_d;
  logic [MissLimitWidth-1:0] miss_limit;

  assign miss_limit = snapshots_i[boundary_buffer_i].profile.miss_limit;

  always_comb begin
    track_valid_d  = track_valid_q;
    track_centre_d = track_centre_q;
    track_miss_d   = track_miss_q;
    if (boundary_i) begin
      for (int c = 0; c < NumChannels; c++) begin
        for (int w = 0; w < NumWindows; w++) begin
          unique case (staged_op_q[boundary_buffer_i][c][w])
            OpSet: begin
              track_valid_d[c][w]  = staged_valid_q[boundary_buffer_i][c][w];
              track_centre_d[c][w] = staged_centre_q[boundary_buffer_i][c][w];
              track_miss_d[c][w]   = '0;
            end
            OpMiss: begin
              // A miss only ages a track that is still valid at the applying boundary.
              if (track_valid_q[c][w]) begin
                if ({1'b0, track_miss_q[c][w]} + 1'b1 > {1'b0, miss_limit}) begin
                  track_valid_d[c][w] = 1'b0;
                end else begin
                  track_miss_d[c][w] = track_miss_q[c][w] + 1'b1;
                end
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // STAGING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBuffers; b++) begin
        for (int c = 0; c < NumChannels; c++) begin
          for (int w = 0; w < NumWindows; w++) begin
            staged_op_q[b][c][w] <= OpNone;
          end
        end
      end
      staged_valid_q  <= '0;
      staged_centre_q <= '0;
      track_valid_q   <= '0;
      track_centre_q  <= '0;
      track_miss_q    <= '0;
    end else begin
      track_valid_q  <= track_valid_d;
      track_centre_q <= track_centre_d;
      track_miss_q   <= track_miss_d;

      if (boundary_i) begin
        for (int c = 0; c < NumChannels; c++) begin
          for (int w = 0; w < NumWindows; w++) begin
            staged_op_q[boundary_buffer_i][c][w] <= OpNone;
          end
        end
      end

      if (stage_write) begin
        for (int w = 0; w < NumWindows; w++) begin
          if (write_window[w]) begin
            staged_op_q[point_i.buffer][point_i.channel][w]     <= write_op;
            staged_valid_q[point_i.buffer][point_i.channel][w]  <= write_valid;
            staged_centre_q[point_i.buffer][point_i.channel][w] <= centre;
          end
        end
      end
    end
  end

  // AUTO WINDOWS
  // Each track compares its centre with two shared bounds instead of clamping centre - half,
  // which keeps the subtract and the compares side by side on this port-to-port path.
  logic signed [SignedTickWidth-1:0] half_width;
  logic signed [SignedTickWidth-1:0] last_start;
  logic signed [SignedTickWidth-1:0] last_centre;

  always_comb begin
    half_width = SignedTickWidth'(HalfWindowTicks) <<< next_profile_i.zoom_shift;
    last_start = SignedTickWidth'(next_profile_i.range_end) - (half_width <<< 1);
    if (last_start < 0) begin
      last_start = '0;
    end
    last_centre = last_start + half_width;
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < NumWindows; w++) begin
        logic signed [SignedTickWidth-1:0] centre_wide;
        tick_t                             start;
        centre_wide = SignedTickWidth'(track_centre_d[c][w]);
        if (centre_wide < half_width) begin
          start = '0;
        end else if (centre_wide > last_centre) begin
          start = tick_t'(last_start);
        end else begin
          start = tick_t'(centre_wide - half_width);
        end
        auto_windows_o[c][w].valid = track_valid_d[c][w];
        auto_windows_o[c][w].start = start;
      end
    end
  end

  // ASSERTIONS
  `LRP_ASSERT(NoItemsOfBoundaryBuffer,
              boundary_i && point_valid_i |-> point_i.buffer != boundary_buffer_i, clk_i, rst_ni)
  `LRP_ASSERT(StagedClearedAfterApply, boundary_i |=> staged_op_q[$past(boundary_buffer_i)] == '0,
              clk_i, rst_ni)
  `LRP_ASSERT(TracksChangeAtBoundary, !boundary_i |=> $stable({track_valid_q, track_centre_q,
                                                               track_miss_q}), clk_i, rst_ni)
  `LRP_ASSERT(
      WindowedEchoInValidWindow,
      point_valid_i && point_i.kind == ItemEcho && point_i.windowed |-> frame_windows[point_i.window],
      clk_i, rst_ni)
  `LRP_ASSERT(CoarseEchoHasNoWindow,
              point_valid_i && point_i.kind == ItemEcho && !point_i.windowed |-> !point_i.window,
              clk_i, rst_ni)
  `LRP_ASSERT(FlaggedChannelHasNoEcho, point_valid_i && point_i.ue |-> point_i.kind != ItemEcho,
              clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(BoundaryKnown, boundary_i, clk_i, rst_ni)

  // COVER
  `LRP_COVER(
      UeHoldsMiss,
      point_valid_i && point_i.kind == ItemChannelEnd && point_i.ue && point_i.windowed && (frame_windows & ~seen_q) != '0,
      clk_i, rst_ni)
  `LRP_COVER(UeHoldsCoarse,
             point_valid_i && point_i.kind == ItemChannelEnd && point_i.ue && !point_i.windowed,
             clk_i, rst_ni)

endmodule
