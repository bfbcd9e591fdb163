// AUTO shift tables, staged per buffer from the accepted points and applied two boundaries later.
module lrp_adapt
  import lrp_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  snapshot_t    [NumBuffers-1:0] snapshots_i,
    input  logic                          point_valid_i,      // point item accepted downstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  point_item_t                   point_i,            // judged on echo 0 and flags only
    input  frame_shots_t [NumBuffers-1:0] frame_shots_i,      // complete bits only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          boundary_i,
    input  buffer_t                       boundary_buffer_i,
    input  adapt_next_t                   adapt_next_i,
    output shift_table_t                  auto_shifts_o,
    output shift_table_t [           1:0] state_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumProfiles = 2;
  localparam logic [ChannelWidth:0] ChannelCount = (ChannelWidth + 1)'(Channels);

  typedef enum logic [1:0] {
    ResultNone = 2'd0,
    ResultFall = 2'd1,
    ResultStay = 2'd2,
    ResultRise = 2'd3
  } result_e;

  typedef shift_t [Channels-1:0] table_t;

  // STATE
  table_t [NumProfiles-1:0] table_q;
  table_t [NumProfiles-1:0] table_d;
  logic seeded_q;  // a boundary has seeded since reset
  cfg_id_t seed_id_q;
  result_e [NumBuffers-1:0][Channels-1:0] staged_q;

  // Echo 0 of the current channel, judged on arrival so that only two flags wait for the end
  logic echo_seen_q;
  logic echo_high_q;  // I >= INT_HIGH and C >= CONF_HIGH
  logic echo_low_q;  // I < INT_LOW

  // ITEM JUDGEMENT
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t item_snapshot;  // profile fields only
  /* verilator lint_on UNUSEDSIGNAL */
  logic item_auto;
  logic item_in_range;
  logic item_enabled;
  logic echo_first;
  logic channel_end;
  logic stage_write;
  result_e stage_result;
  logic echo_seen_d;
  logic echo_high_d;
  logic echo_low_d;

  assign item_snapshot = snapshots_i[point_i.buffer];
  assign item_auto = item_snapshot.profile.adapt == AdaptAuto;
  assign item_in_range = {1'b0, point_i.channel} < ChannelCount;
  assign item_enabled = item_snapshot.profile.channel_mask[point_i.channel];
  assign echo_first = point_valid_i && point_i.kind == ItemEcho && point_i.echo == '0;
  assign channel_end = point_valid_i && point_i.kind == ItemChannelEnd;
  assign stage_write = channel_end && item_auto && item_enabled && item_in_range && !point_i.ue;

  always_comb begin
    if (point_i.saturated) begin
      stage_result = ResultRise;
    end else if (!echo_seen_q) begin
      stage_result = ResultFall;
    end else if (echo_high_q) begin
      stage_result = ResultRise;
    end else if (echo_low_q) begin
      stage_result = ResultFall;
    end else begin
      stage_result = ResultStay;
    end
  end

  always_comb begin
    echo_seen_d = echo_seen_q;
    echo_high_d = echo_high_q;
    echo_low_d  = echo_low_q;
    if (echo_first) begin
      echo_seen_d = 1'b1;
      echo_high_d = point_i.raw_intensity >= item_snapshot.profile.int_high &&
          point_i.confidence >= item_snapshot.profile.conf_high;
      echo_low_d = point_i.raw_intensity < item_snapshot.profile.int_low;
    end else if (point_valid_i && point_i.kind != ItemEcho) begin
      echo_seen_d = 1'b0;
      echo_high_d = 1'b0;
      echo_low_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_seen_q <= 1'b0;
      echo_high_q <= 1'b0;
      echo_low_q  <= 1'b0;
    end else begin
      echo_seen_q <= echo_seen_d;
      echo_high_q <= echo_high_d;
      echo_low_q  <= echo_low_d;
    end
  end

  // SEED AND APPLY
  // The staged frame's snapshot still holds that frame in B, because lrp_regs writes the new
  // one at the end of the cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t staged_snapshot;  // ID, profile and shifts only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumShifts-1:0] staged_complete;
  logic staged_profile;
  logic seed;
  logic staged_current;  // staged frame ran under the seeded ID
  shift_t [NumProfiles-1:0] shift_max;

  assign staged_snapshot = snapshots_i[boundary_buffer_i];
  assign staged_complete = frame_shots_i[boundary_buffer_i].complete;
  assign staged_profile = staged_snapshot.profile_b;
  assign seed = !seeded_q || adapt_next_i.cfg_id != seed_id_q;
  assign staged_current = staged_snapshot.cfg_id == seed_id_q;
  assign shift_max[0] = adapt_next_i.shift_max_a;
  assign shift_max[1] = adapt_next_i.shift_max_b;

  always_comb begin
    table_d = table_q;
    if (boundary_i) begin
      for (int p = 0; p < NumProfiles; p++) begin
        for (int c = 0; c < Channels; c++) begin
          shift_t entry;
          shift_t ran;
          entry = table_q[p][c];
          ran   = staged_snapshot.shifts[c];
          if (seed) begin
            table_d[p][c] = (adapt_next_i.shots_table[c] < shift_max[p]) ?
                adapt_next_i.shots_table[c] : shift_max[p];
          end else if (staged_profile == 1'(p) && staged_current && ran == entry &&
                       staged_complete[ran]) begin
            unique case (staged_q[boundary_buffer_i][c])
              ResultRise: begin
                if (entry < shift_max[p]) begin
                  table_d[p][c] = entry + 1'b1;
                end
              end
              ResultFall: begin
                if (entry != '0) begin
                  table_d[p][c] = entry - 1'b1;
                end
              end
              default: begin
              end
            endcase
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q   <= '0;
      seeded_q  <= 1'b0;
      seed_id_q <= '0;
      for (int b = 0; b < NumBuffers; b++) begin
        for (int c = 0; c < Channels; c++) begin
          staged_q[b][c] <= ResultNone;
        end
      end
    end else begin
      table_q <= table_d;
      if (boundary_i) begin
        seeded_q  <= 1'b1;
        seed_id_q <= adapt_next_i.cfg_id;
        for (int c = 0; c < Channels; c++) begin
          staged_q[boundary_buffer_i][c] <= ResultNone;
        end
      end
      if (stage_write) begin
        staged_q[point_i.buffer][point_i.channel] <= stage_result;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    auto_shifts_o = '0;
    state_o = '0;
    for (int c = 0; c < Channels; c++) begin
      auto_shifts_o[c] = table_d[adapt_next_i.profile_b][c];
      for (int p = 0; p < NumProfiles; p++) begin
        state_o[p][c] = table_q[p][c];
      end
    end
  end

  // ASSERTIONS
  // Item order within the accepted stream: echoes of a channel by index, then its end, channels
  // ascending, and every item of one frame on one buffer.
  logic frame_open_q;
  buffer_t frame_buffer_q;
  channel_t next_channel_q;
  logic [2:0] echoes_q;
  logic within_max;

  always_comb begin
    within_max = 1'b1;
    for (int p = 0; p < NumProfiles; p++) begin
      for (int c = 0; c < Channels; c++) begin
        within_max &= table_q[p][c] <= shift_max[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q   <= 1'b0;
      frame_buffer_q <= '0;
      next_channel_q <= '0;
      echoes_q       <= '0;
    end else if (point_valid_i) begin
      unique case (point_i.kind)
        ItemEcho: begin
          echoes_q <= echoes_q + 1'b1;
        end
        ItemChannelEnd: begin
          echoes_q       <= '0;
          next_channel_q <= point_i.channel + 1'b1;
        end
        default: begin
          echoes_q       <= '0;
          next_channel_q <= '0;
        end
      endcase
      frame_open_q   <= point_i.kind != ItemFrameEnd;
      frame_buffer_q <= point_i.buffer;
    end
  end

  `LRP_ASSERT(ItemsOfOneBuffer, point_valid_i && frame_open_q |-> point_i.buffer == frame_buffer_q,
              clk_i, rst_ni)
  `LRP_ASSERT(ItemsInChannelOrder,
              point_valid_i && point_i.kind != ItemFrameEnd |-> point_i.channel == next_channel_q,
              clk_i, rst_ni)
  `LRP_ASSERT(EchoesInOrder,
              point_valid_i && point_i.kind == ItemEcho |-> 3'(point_i.echo) == echoes_q, clk_i,
              rst_ni)
  `LRP_ASSERT(EchoCountMatches,
              channel_end |-> point_i.echo_count == echoes_q && echo_seen_q == (echoes_q != '0),
              clk_i, rst_ni)
  `LRP_ASSERT(NoItemsOfBoundaryBuffer,
              boundary_i && point_valid_i |-> point_i.buffer != boundary_buffer_i, clk_i, rst_ni)
  `LRP_ASSERT(StagedOncePerFrame,
              stage_write |-> staged_q[point_i.buffer][point_i.channel] == ResultNone, clk_i,
              rst_ni)
  `LRP_ASSERT(StagedClearedAfterBoundary, boundary_i |=> staged_q[$past(boundary_buffer_i)] == '0,
              clk_i, rst_ni)
  `LRP_ASSERT(StagedOnlyByAuto, stage_write |-> item_auto, clk_i, rst_ni)
  `LRP_ASSERT(TablesChangeAtBoundary, !boundary_i |=> $stable(table_q), clk_i, rst_ni)
  `LRP_ASSERT(TablesWithinMax, seeded_q && !seed |-> within_max, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(BoundaryKnown, boundary_i, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(PointValidKnown, point_valid_i, clk_i, rst_ni)
  `LRP_ASSERT_INIT(ChannelsFit, Channels <= NumChannels && Channels > 0)

  // COVER
  `LRP_COVER(UeHoldsEntry, channel_end && item_auto && item_enabled && item_in_range && point_i.ue,
             clk_i, rst_ni)

endmodule
