// Matched filter of up to sixteen taps over four bins per cycle.
module lrp_mf
  import lrp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input snapshot_t [NumBuffers-1:0] snapshots_i,

    // VALUES
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  value_beat_t in_i,

    input  logic          info_valid_i,
    output logic          info_ready_o,
    input  channel_info_t info_i,

    // FILTERED VALUES
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output filtered_beat_t out_o,

    output logic          info_valid_o,
    input  logic          info_ready_i,
    output channel_info_t info_o
);
  `include "lrp_assert.svh"

  localparam int unsigned HistoryBins = MaxTaps - 1;
  localparam int unsigned WindowBins = HistoryBins + BinsPerGroup;
  localparam int unsigned NumValueParts = 2;
  localparam int unsigned PartWidth = ValueWidth / NumValueParts;
  localparam int unsigned ProductWidth = PartWidth + TapWidth;  // 8191 x -128 fits
  localparam int unsigned PartSumWidth = ProductWidth + TapIndexWidth;
  localparam int unsigned SumWidth = ValueWidth + 1 + TapWidth + TapIndexWidth;
  localparam int unsigned Latency = 7;
  localparam int unsigned LowPart = 0;
  localparam int unsigned HighPart = 1;
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned PendingWidth = 4;
  localparam int unsigned KernelLengthWidth = TapIndexWidth + 1;
  localparam group_t SecondSegmentGroup = group_t'(SegmentBins / BinsPerGroup);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [PartSumWidth-1:0] part_sum_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  // What travels beside the values
  typedef struct packed {
    buffer_t  buffer;
    channel_t channel;
    group_t   group;
    logic     windowed;
    logic     last_in_channel;
    logic     last_in_frame;
  } meta_t;

  logic advance;
  logic in_accept;

  assign in_accept = in_valid_i && advance;

  // STAGE VALIDS AND META
  logic  [Latency:1] valid_q;
  meta_t             meta_q  [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Latency-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      meta_q[0].buffer          <= in_i.buffer;
      meta_q[0].channel         <= in_i.channel;
      meta_q[0].group           <= in_i.group;
      meta_q[0].windowed        <= in_i.windowed;
      meta_q[0].last_in_channel <= in_i.last_in_channel;
      meta_q[0].last_in_frame   <= in_i.last_in_frame;
      for (int stage = 1; stage < Latency; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // STAGE 1: HISTORY AND TAPS
  // The window holds the group and the fifteen bins before it. A segment's first group sees
  // zeros before it.
  value_t       [       WindowBins-1:0] window_q;
  logic                                 segment_start;
  kernel_taps_t                         snapshot_taps;
  kernel_taps_t                         kernel_taps;
  logic         [KernelLengthWidth-1:0] kernel_length;

  // Each product is taken in two halves of the value, and every lane loads its own copy of the
  // taps for each half, so a tap bit drives only about a dozen multiplier inputs. The keep
  // attribute stops synthesis from joining the equal copies again.
  (* keep *)
  kernel_taps_t                         taps_q        [BinsPerGroup][NumValueParts];

  assign segment_start = in_i.group == '0 || (in_i.windowed && in_i.group == SecondSegmentGroup);
  assign snapshot_taps = snapshots_i[in_i.buffer].kernel_taps;
  assign kernel_length = snapshots_i[in_i.buffer].kernel_meta.length;

  always_comb begin
    for (int tap = 0; tap < MaxTaps; tap++) begin
      kernel_taps[tap] = (tap < int'(kernel_length)) ? snapshot_taps[tap] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_accept) begin
      for (int bin = 0; bin < HistoryBins; bin++) begin
        window_q[bin] <= segment_start ? '0 : window_q[bin+BinsPerGroup];
      end
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        window_q[HistoryBins+lane] <= in_i.values[lane];
        for (int part = 0; part < NumValueParts; part++) begin
          taps_q[lane][part] <= kernel_taps;
        end
      end
    end
  end

  // STAGE 2: PRODUCTS
  // The two halves of each value keep separate products and adder trees up to stage 7, so
  // that no stage adds more than 26 bits.
  product_t products_2_q[BinsPerGroup][NumValueParts][MaxTaps];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        for (int part = 0; part < NumValueParts; part++) begin
          for (int tap = 0; tap < MaxTaps; tap++) begin
            products_2_q[lane][part][tap] <=
                signed'({1'b0, window_q[HistoryBins+lane-tap][part*PartWidth+:PartWidth]}) *
                ProductWidth'(taps_q[lane][part][tap]);
          end
        end
      end
    end
  end

  // STAGES 3 TO 6: ADDER TREES
  part_sum_t sums_3_q[BinsPerGroup][NumValueParts] [MaxTaps/2];
  part_sum_t sums_4_q[BinsPerGroup][NumValueParts] [MaxTaps/4];
  part_sum_t sums_5_q[BinsPerGroup][NumValueParts] [MaxTaps/8];
  part_sum_t sums_6_q[BinsPerGroup][NumValueParts];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        for (int part = 0; part < NumValueParts; part++) begin
          for (int pair = 0; pair < MaxTaps / 2; pair++) begin
            sums_3_q[lane][part][pair] <= PartSumWidth'(products_2_q[lane][part][2*pair]) +
                PartSumWidth'(products_2_q[lane][part][2*pair+1]);
          end
          for (int pair = 0; pair < MaxTaps / 4; pair++) begin
            sums_4_q[lane][part][pair] <= sums_3_q[lane][part][2*pair] +
                sums_3_q[lane][part][2*pair+1];
          end
          for (int pair = 0; pair < MaxTaps / 8; pair++) begin
            sums_5_q[lane][part][pair] <= sums_4_q[lane][part][2*pair] +
                sums_4_q[lane][part][2*pair+1];
          end
          sums_6_q[lane][part] <= sums_5_q[lane][part][0] + sums_5_q[lane][part][1];
        end
      end
    end
  end

  // STAGE 7: HALVES JOINED
  // The low half's sum passes below bit 13 unchanged, so the carry chain spans 26 bits. Sixteen
  // 8-bit taps on 26-bit values stay within -2**37 and 2**37, so the saturation to 40 bits never
  // acts and the sum is only sign-extended.
  sum_t                         joined       [BinsPerGroup];
  filtered_t [BinsPerGroup-1:0] filtered_7_q;

  always_comb begin
    for (int lane = 0; lane < BinsPerGroup; lane++) begin
      joined[lane] = (SumWidth'(sums_6_q[lane][HighPart]) <<< PartWidth) +
          SumWidth'(sums_6_q[lane][LowPart]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int lane = 0; lane < BinsPerGroup; lane++) begin
        filtered_7_q[lane] <= FilteredWidth'(joined[lane]);
      end
    end
  end

  // OUTPUT FIFO
  // Two entries with a registered full flag, so the pipeline's advance never depends on
  // out_ready_i in the same cycle.
  filtered_beat_t out_entry_q[FifoDepth];
  filtered_beat_t out_beat;
  logic out_head_q;
  logic out_tail_q;
  logic [1:0] out_count_q;
  logic out_push;
  logic out_pop;

  always_comb begin
    out_beat                 = '0;
    out_beat.buffer          = meta_q[Latency-1].buffer;
    out_beat.channel         = meta_q[Latency-1].channel;
    out_beat.group           = meta_q[Latency-1].group;
    out_beat.values          = filtered_7_q;
    out_beat.windowed        = meta_q[Latency-1].windowed;
    out_beat.last_in_channel = meta_q[Latency-1].last_in_channel;
    out_beat.last_in_frame   = meta_q[Latency-1].last_in_frame;
  end

  assign advance    = out_count_q != 2'(FifoDepth);
  assign in_ready_o = advance;
  assign out_push   = advance && valid_q[Latency];
  assign out_pop    = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q  <= 1'b0;
      out_tail_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (out_push) begin
        out_tail_q <= !out_tail_q;
      end
      if (out_pop) begin
        out_head_q <= !out_head_q;
      end
      out_count_q <= out_count_q + 2'(out_push) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_entry_q[out_tail_q] <= out_beat;
    end
  end

  assign out_valid_o = out_count_q != '0;
  assign out_o       = out_entry_q[out_head_q];

  // INFO FIFO
  // A channel's info leaves only after the channel's last filtered beat has been accepted.
  channel_info_t info_entry_q[FifoDepth];
  logic info_head_q;
  logic info_tail_q;
  logic [1:0] info_count_q;
  logic info_push;
  logic info_pop;
  logic [PendingWidth-1:0] pending_q;
  logic last_accepted;

  assign info_ready_o  = info_count_q != 2'(FifoDepth);
  assign info_push     = info_valid_i && info_ready_o;
  assign info_valid_o  = info_count_q != '0 && pending_q != '0;
  assign info_pop      = info_valid_o && info_ready_i;
  assign info_o        = info_entry_q[info_head_q];
  assign last_accepted = out_pop && out_o.last_in_channel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_head_q  <= 1'b0;
      info_tail_q  <= 1'b0;
      info_count_q <= '0;
      pending_q    <= '0;
    end else begin
      if (info_push) begin
        info_tail_q <= !info_tail_q;
      end
      if (info_pop) begin
        info_head_q <= !info_head_q;
      end
      info_count_q <= info_count_q + 2'(info_push) - 2'(info_pop);
      pending_q    <= pending_q + PendingWidth'(last_accepted) - PendingWidth'(info_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_push) begin
      info_entry_q[info_tail_q] <= info_i;
    end
  end

  // ASSERTIONS
  group_t   last_group_q;
  channel_t last_channel_q;

  always_ff @(posedge clk_i) begin
    if (in_accept) begin
      last_group_q   <= in_i.group;
      last_channel_q <= in_i.channel;
    end
  end

  `LRP_ASSERT_INIT(HistoryCoversKernel, HistoryBins >= MaxTaps - 1)
  `LRP_ASSERT_INIT(SumFitsFiltered, SumWidth <= FilteredWidth)
  `LRP_ASSERT_INIT(PartsCoverValue, PartWidth * NumValueParts == ValueWidth)
  logic next_group;

  assign next_group = in_i.group == last_group_q + 1'b1 && in_i.channel == last_channel_q;

  `LRP_ASSERT(GroupsInOrder, in_accept && in_i.group != '0 |-> next_group, clk_i, rst_ni)
  `LRP_ASSERT(KernelLengthInRange, in_accept |-> kernel_length inside {[1 : MaxTaps]}, clk_i,
              rst_ni)
  `LRP_ASSERT(OutHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o), clk_i, rst_ni)
  `LRP_ASSERT(InfoHeld, info_valid_o && !info_ready_i |=> info_valid_o && $stable(info_o), clk_i,
              rst_ni)
  `LRP_ASSERT(OutFifoBounded, out_count_q <= 2'(FifoDepth), clk_i, rst_ni)
  `LRP_ASSERT(InfoFifoBounded, info_count_q <= 2'(FifoDepth), clk_i, rst_ni)
  `LRP_ASSERT(PendingNoWrap, pending_q == '1 |-> !last_accepted || info_pop, clk_i, rst_ni)
  `LRP_ASSERT(InfoNotEarly, info_pop |-> pending_q != '0, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutKnown, out_valid_o ? out_o : '0, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InfoValidKnown, info_valid_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(InfoKnown, info_valid_o ? info_o : '0, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(ReadyKnown, {in_ready_o, info_ready_o}, clk_i, rst_ni)

endmodule
