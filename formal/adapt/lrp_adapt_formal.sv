// Staging, apply and seeding of a small lrp_adapt against a frame-level reference.
module lrp_adapt_formal
  import lrp_pkg::*;
#(
    parameter int unsigned Channels = 2,
    parameter int unsigned IdBits = 3,
    localparam int unsigned NumProfiles = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // SEQUENCER AND REGISTER FILE
    input logic                         boundary_i,       // taken when the buffer is free
    input logic                         profile_b_i,      // the next frame's profile
    input logic                         commit_i,         // taken when its ID is free
    input logic   [         IdBits-1:0] commit_id_i,
    input shift_t [    NumProfiles-1:0] commit_max_i,
    input shift_t [       Channels-1:0] commit_shots_i,
    input adapt_e                       frame_adapt_i,    // the new frame's settings
    input logic   [ IntensityWidth-1:0] frame_low_i,
    input logic   [ IntensityWidth-1:0] frame_high_i,
    input logic   [ConfidenceWidth-1:0] frame_conf_i,
    input logic   [       Channels-1:0] frame_mask_i,
    input shift_t [       Channels-1:0] frame_shifts_i,
    input logic   [      NumShifts-1:0] frame_complete_i,

    // POINT ITEMS
    input logic                       item_valid_i,
    input logic                       item_echo_i,        // an echo rather than the channel end
    input logic [ IntensityWidth-1:0] item_intensity_i,
    input logic [ConfidenceWidth-1:0] item_confidence_i,
    input logic                       item_saturated_i,
    input logic                       item_ue_i           // flagged by an uncorrectable error
);
  `include "lrp_assert.svh"

  localparam int unsigned ChannelBits = $clog2(Channels + 1);
  localparam int unsigned FrameBits = 3;
  localparam logic [ChannelBits-1:0] AllChannels = ChannelBits'(Channels);

  typedef logic [IdBits-1:0] id_t;
  typedef logic [FrameBits-1:0] frame_t;

  typedef enum logic [1:0] {
    ResultNone = 2'd0,
    ResultFall = 2'd1,
    ResultStay = 2'd2,
    ResultRise = 2'd3
  } result_e;

  typedef struct packed {
    logic                       valid;
    id_t                        id;
    logic                       profile_b;
    adapt_e                     adapt;
    logic [IntensityWidth-1:0]  low;
    logic [IntensityWidth-1:0]  high;
    logic [ConfidenceWidth-1:0] conf;
    logic [Channels-1:0]        mask;
    shift_t [Channels-1:0]      shifts;
    logic [NumShifts-1:0]       complete;
  } frame_info_t;

  // SEQUENCER AND FRAMES
  // Boundaries alternate buffers from buffer 0. A buffer is busy from its boundary to its frame
  // end item, and its snapshot, ID and complete bits change only at its boundary.
  buffer_t next_buffer_q;
  logic [NumBuffers-1:0] busy_q;
  frame_info_t [NumBuffers-1:0] frame_q;
  logic boundary;
  buffer_t staged_buffer;

  // COMMITTED BANK
  id_t id_q;
  shift_t [NumProfiles-1:0] max_q;
  shift_t [Channels-1:0] shots_q;
  logic commit;

  // ITEM STREAM
  // Items come for the oldest busy frame, by channel, echoes before the channel end.
  buffer_t item_buffer_q;
  logic [ChannelBits-1:0] channel_q;
  logic [2:0] echo_q;
  logic point_valid;
  point_item_t point;
  logic echo_item;
  logic end_item;
  logic frame_end_item;

  // GHOST FRAME NUMBERS
  frame_t frame_number_q;  // frames started since reset, modulo 8
  frame_t [NumBuffers-1:0] tag_q;  // frame number of the frame last started on each buffer
  logic [1:0] started_q;  // boundaries since reset, up to 2

  assign staged_buffer = next_buffer_q;
  assign boundary = boundary_i && !busy_q[next_buffer_q];
  assign commit = commit_i && commit_id_i != id_q &&
      !(frame_q[0].valid && commit_id_i == frame_q[0].id) &&
      !(frame_q[1].valid && commit_id_i == frame_q[1].id);

  assign point_valid = item_valid_i && busy_q[item_buffer_q];
  assign frame_end_item = channel_q == AllChannels;
  assign echo_item = point_valid && !frame_end_item && item_echo_i && echo_q < 3'(NumEchoes);
  assign end_item = point_valid && !frame_end_item && !echo_item;

  always_comb begin
    point               = '0;
    point.kind          = frame_end_item ? ItemFrameEnd : echo_item ? ItemEcho : ItemChannelEnd;
    point.buffer        = item_buffer_q;
    point.channel       = frame_end_item ? channel_t'(Channels - 1) : channel_t'(channel_q);
    point.echo          = echo_t'(echo_q);
    point.raw_intensity = item_intensity_i;
    point.intensity     = item_intensity_i;
    point.confidence    = item_confidence_i;
    point.saturated     = item_saturated_i;
    point.ue            = item_ue_i;
    point.echo_count    = frame_end_item ? 3'd0 : echo_q;
  end

  // DUT
  snapshot_t [NumBuffers-1:0] snapshots;
  frame_shots_t [NumBuffers-1:0] frame_shots;
  adapt_next_t adapt_next;
  shift_table_t auto_shifts;
  shift_table_t [NumProfiles-1:0] state;

  always_comb begin
    snapshots   = '0;
    frame_shots = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      snapshots[b].valid             = frame_q[b].valid;
      snapshots[b].cfg_id            = cfg_id_t'(frame_q[b].id);
      snapshots[b].profile_b         = frame_q[b].profile_b;
      snapshots[b].profile.adapt     = frame_q[b].adapt;
      snapshots[b].profile.int_low   = frame_q[b].low;
      snapshots[b].profile.int_high  = frame_q[b].high;
      snapshots[b].profile.conf_high = frame_q[b].conf;
      for (int c = 0; c < Channels; c++) begin
        snapshots[b].profile.channel_mask[c] = frame_q[b].mask[c];
        snapshots[b].shifts[c]               = frame_q[b].shifts[c];
      end
      frame_shots[b].complete = frame_q[b].complete;
    end
    adapt_next             = '0;
    adapt_next.cfg_id      = cfg_id_t'(id_q);
    adapt_next.profile_b   = profile_b_i;
    adapt_next.shift_max_a = max_q[0];
    adapt_next.shift_max_b = max_q[1];
    for (int c = 0; c < Channels; c++) begin
      adapt_next.shots_table[c] = shots_q[c];
    end
  end

  lrp_adapt #(
      .Channels(Channels)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .snapshots_i      (snapshots),
      .point_valid_i    (point_valid),
      .point_i          (point),
      .frame_shots_i    (frame_shots),
      .boundary_i       (boundary),
      .boundary_buffer_i(staged_buffer),
      .adapt_next_i     (adapt_next),
      .auto_shifts_o    (auto_shifts),
      .state_o          (state)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_buffer_q  <= '0;
      busy_q         <= '0;
      frame_q        <= '0;
      id_q           <= '0;
      max_q          <= '0;
      shots_q        <= '0;
      item_buffer_q  <= '0;
      channel_q      <= '0;
      echo_q         <= '0;
      frame_number_q <= '0;
      tag_q          <= '0;
      started_q      <= '0;
    end else begin
      if (commit) begin
        id_q    <= commit_id_i;
        max_q   <= commit_max_i;
        shots_q <= commit_shots_i;
      end
      if (boundary) begin
        next_buffer_q <= ~next_buffer_q;
        busy_q[next_buffer_q] <= 1'b1;
        frame_q[next_buffer_q] <= '{
            1'b1,
            id_q,
            profile_b_i,
            frame_adapt_i,
            frame_low_i,
            frame_high_i,
            frame_conf_i,
            frame_mask_i,
            frame_shifts_i,
            frame_complete_i
        };
        tag_q[next_buffer_q] <= frame_number_q;
        frame_number_q <= frame_number_q + 1'b1;
        if (started_q != 2'd2) begin
          started_q <= started_q + 1'b1;
        end
      end
      if (echo_item) begin
        echo_q <= echo_q + 1'b1;
      end
      if (end_item) begin
        echo_q    <= '0;
        channel_q <= channel_q + 1'b1;
      end
      if (point_valid && frame_end_item) begin
        channel_q             <= '0;
        busy_q[item_buffer_q] <= 1'b0;
        item_buffer_q         <= ~item_buffer_q;
      end
    end
  end

  // REFERENCE
  // The tables as the AUTO state section defines them, with each frame's results kept per buffer
  // until the boundary that next takes the buffer.
  shift_t [NumProfiles-1:0][Channels-1:0] ref_table_q;
  shift_t [NumProfiles-1:0][Channels-1:0] ref_table_d;
  logic ref_seeded_q;
  id_t ref_seed_id_q;
  result_e [NumBuffers-1:0][Channels-1:0] ref_result_q;
  logic ref_seen_q;  // echo 0 of the current channel has passed
  logic [IntensityWidth-1:0] ref_intensity_q;
  logic [ConfidenceWidth-1:0] ref_confidence_q;
  logic ref_seed;
  frame_info_t staged;
  frame_info_t item_frame;
  result_e judged;

  assign ref_seed = !ref_seeded_q || id_q != ref_seed_id_q;
  assign staged = frame_q[staged_buffer];
  assign item_frame = frame_q[item_buffer_q];

  always_comb begin
    if (item_saturated_i) begin
      judged = ResultRise;
    end else if (ref_seen_q && ref_intensity_q >= item_frame.high &&
                 ref_confidence_q >= item_frame.conf) begin
      judged = ResultRise;
    end else if (!ref_seen_q || ref_intensity_q < item_frame.low) begin
      judged = ResultFall;
    end else begin
      judged = ResultStay;
    end
  end

  always_comb begin
    shift_t s;
    ref_table_d = ref_table_q;
    s = '0;
    if (boundary) begin
      for (int p = 0; p < NumProfiles; p++) begin
        for (int c = 0; c < Channels; c++) begin
          s = ref_table_q[p][c];
          if (ref_seed) begin
            ref_table_d[p][c] = shots_q[c] < max_q[p] ? shots_q[c] : max_q[p];
          end else if (staged.profile_b == 1'(p) && staged.id == ref_seed_id_q &&
                       staged.shifts[c] == s && staged.complete[s]) begin
            if (ref_result_q[staged_buffer][c] == ResultRise) begin
              ref_table_d[p][c] = s < max_q[p] ? s + 1'b1 : max_q[p];
            end else if (ref_result_q[staged_buffer][c] == ResultFall) begin
              ref_table_d[p][c] = s > 0 ? s - 1'b1 : '0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_table_q      <= '0;
      ref_seeded_q     <= 1'b0;
      ref_seed_id_q    <= '0;
      ref_result_q     <= '0;
      ref_seen_q       <= 1'b0;
      ref_intensity_q  <= '0;
      ref_confidence_q <= '0;
    end else begin
      ref_table_q <= ref_table_d;
      if (boundary) begin
        ref_seeded_q                <= 1'b1;
        ref_seed_id_q               <= id_q;
        ref_result_q[staged_buffer] <= '0;
      end
      if (echo_item && echo_q == '0) begin
        ref_seen_q       <= 1'b1;
        ref_intensity_q  <= item_intensity_i;
        ref_confidence_q <= item_confidence_i;
      end
      if (end_item) begin
        ref_seen_q <= 1'b0;
        if (item_frame.adapt == AdaptAuto && item_frame.mask[int'(channel_q)] && !item_ue_i) begin
          ref_result_q[item_buffer_q][int'(channel_q)] <= judged;
        end
      end
    end
  end

  // CHECKS
  // The tables and the shifts that the snapshot takes match the reference.
  logic tables_match;
  logic shifts_match;

  always_comb begin
    tables_match = 1'b1;
    shifts_match = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      for (int p = 0; p < NumProfiles; p++) begin
        tables_match &= state[p][c] == (c < Channels ? ref_table_q[p][c] : '0);
      end
      if (boundary) begin
        shifts_match &= auto_shifts[c] == (c < Channels ? ref_table_d[profile_b_i][c] : '0);
      end
    end
  end

  // A table entry moves at a boundary without seeding only by a result that the frame two back
  // staged, of the table's profile, under the ID of the last seeding.
  logic applied_two_back;
  logic never_older_id;

  always_comb begin
    applied_two_back = 1'b1;
    never_older_id   = 1'b1;
    for (int p = 0; p < NumProfiles; p++) begin
      for (int c = 0; c < Channels; c++) begin
        if (boundary && !ref_seed && u_dut.table_d[p][c] != u_dut.table_q[p][c]) begin
          applied_two_back &= ref_result_q[staged_buffer][c] != ResultNone &&
              staged.profile_b == 1'(p) && started_q == 2'd2 &&
              tag_q[staged_buffer] == frame_t'(frame_number_q - 2'd2);
          never_older_id &= staged.id == ref_seed_id_q;
        end
      end
    end
  end

  // A staged result waits in the unit exactly as long as the reference keeps it, so it is
  // cleared by the boundary that applies or drops it and never taken twice.
  logic staged_once;

  always_comb begin
    staged_once = 1'b1;
    for (int b = 0; b < NumBuffers; b++) begin
      for (int c = 0; c < Channels; c++) begin
        staged_once &= u_dut.staged_q[b][c] == ref_result_q[b][c];
      end
    end
  end

  // LEMMAS
  logic seed_lemma;
  logic echo_lemma;
  logic frame_lemma;

  assign seed_lemma = u_dut.seeded_q == ref_seeded_q &&
      (!ref_seeded_q || u_dut.seed_id_q == cfg_id_t'(ref_seed_id_q));
  assign echo_lemma = u_dut.echo_seen_q == ref_seen_q &&
      u_dut.echo_high_q == (ref_seen_q && ref_intensity_q >= item_frame.high &&
                            ref_confidence_q >= item_frame.conf) &&
      u_dut.echo_low_q == (ref_seen_q && ref_intensity_q < item_frame.low) &&
      ref_seen_q == (echo_q != '0) && (!ref_seen_q || busy_q[item_buffer_q]) &&
      channel_q <= AllChannels && echo_q <= 3'(NumEchoes) &&
      (echo_q == '0 || channel_q < AllChannels);
  assign frame_lemma =
      started_q != 2'd3 && (started_q == '0) == (!frame_q[0].valid && !frame_q[1].valid) &&
      (started_q < 2'd2 || tag_q[next_buffer_q] == frame_t'(frame_number_q - 2'd2)) &&
      (started_q == '0 || tag_q[~next_buffer_q] == frame_t'(frame_number_q - 1'b1)) &&
      (started_q != '0 || next_buffer_q == '0 && busy_q == '0 && item_buffer_q == '0) &&
      (started_q != 2'd1 || next_buffer_q == 1'b1 && !frame_q[1].valid) &&
      (!busy_q[0] || frame_q[0].valid) && (!busy_q[1] || frame_q[1].valid) &&
      (busy_q == '0 && item_buffer_q == next_buffer_q ||
       busy_q == '1 && item_buffer_q == next_buffer_q ||
       busy_q[item_buffer_q] && !busy_q[~item_buffer_q] && item_buffer_q != next_buffer_q) &&
      (channel_q == '0 || busy_q[item_buffer_q]) &&
      (!ref_seeded_q || started_q != '0) && (ref_seeded_q || started_q == '0) &&
      (!ref_seeded_q || frame_q[~next_buffer_q].valid &&
       frame_q[~next_buffer_q].id == ref_seed_id_q) &&
      (frame_q[0].valid || ref_result_q[0] == '0) && (frame_q[1].valid || ref_result_q[1] == '0);

  // Under the seeded ID every entry stays within its profile's SHIFT_MAX.
  logic table_lemma;

  always_comb begin
    table_lemma = 1'b1;
    for (int p = 0; p < NumProfiles; p++) begin
      for (int c = 0; c < Channels; c++) begin
        table_lemma &= !ref_seeded_q || id_q != ref_seed_id_q || ref_table_q[p][c] <= max_q[p];
      end
    end
  end

  `LRP_ASSERT(TablesMatch, tables_match, clk_i, rst_ni)
  `LRP_ASSERT(ShiftsMatch, shifts_match, clk_i, rst_ni)
  `LRP_ASSERT(AppliedTwoBack, applied_two_back, clk_i, rst_ni)
  `LRP_ASSERT(NeverOlderId, never_older_id, clk_i, rst_ni)
  `LRP_ASSERT(StagedOnce, staged_once, clk_i, rst_ni)
  `LRP_ASSERT(SeedLemma, seed_lemma, clk_i, rst_ni)
  `LRP_ASSERT(EchoLemma, echo_lemma, clk_i, rst_ni)
  `LRP_ASSERT(FrameLemma, frame_lemma, clk_i, rst_ni)
  `LRP_ASSERT(TableLemma, table_lemma, clk_i, rst_ni)

  // COVERAGE
  logic moved;
  logic result_waiting;
  logic stale_drop;

  always_comb begin
    moved          = 1'b0;
    result_waiting = 1'b0;
    stale_drop     = 1'b0;
    for (int c = 0; c < Channels; c++) begin
      for (int p = 0; p < NumProfiles; p++) begin
        moved |= ref_table_d[p][c] != ref_table_q[p][c];
      end
      result_waiting |= ref_result_q[staged_buffer][c] != ResultNone;
      stale_drop |= ref_result_q[staged_buffer][c] != ResultNone &&
          staged.shifts[c] != ref_table_q[staged.profile_b][c];
    end
  end

`ifdef FORMAL
  logic started_formal_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_formal_q <= 1'b1;
  end

  always_comb begin
    if (!started_formal_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (started_formal_q && rst_ni) begin
      assert (tables_match);
      assert (shifts_match);
      assert (applied_two_back);
      assert (never_older_id);
      assert (staged_once);
      assert (seed_lemma);
      assert (echo_lemma);
      assert (frame_lemma);
      assert (table_lemma);
      cover (boundary && !ref_seed && moved && staged.profile_b);
      cover (boundary && !ref_seed && result_waiting && staged.id != ref_seed_id_q);
      cover (boundary && !ref_seed && stale_drop && !moved);
      cover (boundary && ref_seeded_q && ref_seed && result_waiting);
      cover (boundary && point_valid && end_item);
    end
  end
`endif

endmodule
