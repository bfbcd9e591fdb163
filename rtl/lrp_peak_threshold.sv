// Channel threshold from the ambient level, and emission of the echoes that pass it.
module lrp_peak_threshold
  import lrp_pkg::*;
#(
    localparam int unsigned NeighbourCount = $size(neighbourhood_t)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input snapshot_t [NumBuffers-1:0] snapshots_i,

    // HELD LIST
    input  logic                                               held_valid_i,
    input  buffer_t                                            held_buffer_i,
    input  channel_t                                           held_channel_i,
    input  logic           [NumEchoes-1:0]                     held_entry_valid_i,
    input  bin_t           [NumEchoes-1:0]                     held_bin_i,
    input  neighbourhood_t [NumEchoes-1:0]                     held_values_i,
    input  logic           [NumEchoes-1:0][NeighbourCount-1:0] held_outside_i,
    output logic                                               release_o,

    // CHANNEL INFO
    input  logic          info_valid_i,
    output logic          info_ready_o,
    input  channel_info_t info_i,

    // ECHO ITEMS
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output echo_item_t out_o
);
  `include "lrp_assert.svh"

  localparam int unsigned PeakIndex = NeighbourCount / 2;
  localparam int unsigned TapSumWidth = TapWidth + TapIndexWidth + 1;  // signed sum of taps
  localparam int unsigned SquareWidth = 2 * TapWidth;
  localparam int unsigned SquareSumWidth = SquareWidth + TapIndexWidth - 1;  // at most 2**18
  localparam int unsigned MultiplierWidth = SquareSumWidth;
  localparam int unsigned ProductWidth = AmbientWidth + MultiplierWidth;
  localparam int unsigned BackgroundWidth = AmbientWidth + TapSumWidth;  // signed, exact B
  localparam int unsigned VarianceBits = AmbientWidth + SquareSumWidth - 1;  // V below 2**52
  localparam int unsigned RadicandWidth = VarianceBits + ThresholdFracBits;
  localparam int unsigned RootWidth = RadicandWidth / 2;
  localparam int unsigned KFracBits = 4;  // k in UQ4.4
  localparam int unsigned ScaledWidth = ThresholdWidth + RootWidth - KFracBits;
  localparam int unsigned LimitWidth = BackgroundWidth + 2;  // signed, exact T
  localparam int unsigned CarryShift = ThresholdFracBits - ValueFracBits;  // T to y scale
  localparam int unsigned LevelWidth = LimitWidth - CarryShift;  // signed, floor(T / 256)
  localparam int unsigned StepWidth = $clog2(MultiplierWidth + 1);
  localparam int unsigned ScaleProductWidth = ThresholdWidth + RootWidth;
  localparam int unsigned LimitLowBits = LimitWidth / 2;
  localparam int unsigned LimitHighBits = LimitWidth - LimitLowBits;

  typedef enum logic [3:0] {
    StateIdle,
    StateSums,
    StateWaitInfo,
    StateMultiply,
    StateSign,
    StateRoot,
    StateScale,
    StateLimitLow,
    StateLimit,
    StateCompare,
    StateEmit,
    StateChannelEnd,
    StateFrameEnd
  } state_e;

  state_e                                state_q;
  logic          [    TapIndexWidth-1:0] tap_index_q;
  logic          [        StepWidth-1:0] step_q;
  logic signed   [      TapSumWidth-1:0] tap_sum_q;
  logic          [   SquareSumWidth-1:0] square_sum_q;
  /* verilator lint_off UNUSEDSIGNAL */
  channel_info_t                         info_q;  // buffer and channel are checked on arrival only
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     ProductWidth-1:0] background_product_q;
  logic          [     ProductWidth-1:0] variance_product_q;
  logic signed   [  BackgroundWidth-1:0] background_q;
  logic                                  root_started_q;
  logic          [        RootWidth-1:0] sigma_q;
  logic          [   ThresholdWidth-1:0] k_q;  // LSB first while scaling
  logic          [      TapSumWidth-1:0] background_multiplier_q;  // |sum_k|, LSB first
  logic          [   SquareSumWidth-1:0] variance_multiplier_q;  // sum_k2, LSB first
  logic          [ScaleProductWidth-1:0] scale_product_q;
  logic          [       LimitLowBits:0] limit_low_q;  // low half of T and its carry
  logic signed   [       LimitWidth-1:0] limit_q;
  logic          [                  2:0] echo_count_q;
  echo_t                                 echo_index_q;
  logic                                  out_valid_q;
  echo_item_t                            out_q;

  // KERNEL SUMS
  // Only the kernel and the threshold factor are read from the snapshot.
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t                             snapshot;
  /* verilator lint_on UNUSEDSIGNAL */
  tap_t                                  tap;
  logic signed   [      SquareWidth-1:0] square;
  logic                                  tap_used;

  assign snapshot = snapshots_i[held_buffer_i];
  assign tap      = snapshot.kernel_taps[tap_index_q];
  assign square   = tap * tap;
  assign tap_used = {1'b0, tap_index_q} < snapshot.kernel_meta.length;

  // SERIAL MULTIPLY
  // a * sum_k and a_v * sum_k2 retire one multiplier bit per cycle, so each step adds only the
  // 34-bit level into the top of a right-shifting product.
  logic [AmbientWidth:0] background_partial;
  logic [AmbientWidth:0] variance_partial;

  always_comb begin
    background_partial = {1'b0, background_product_q[ProductWidth-1-:AmbientWidth]}
        + (background_multiplier_q[0] ? {1'b0, info_q.ambient} : '0);
    variance_partial = {1'b0, variance_product_q[ProductWidth-1-:AmbientWidth]}
        + (variance_multiplier_q[0] ? {1'b0, info_q.ambient_var} : '0);
  end

  // SQUARE ROOT
  logic                     root_start;
  logic                     root_busy;
  logic                     root_done;
  logic [    RootWidth-1:0] root;
  logic [RadicandWidth-1:0] radicand;

  assign root_start = state_q == StateRoot && !root_started_q;
  assign radicand   = {variance_product_q[VarianceBits-1:0], ThresholdFracBits'(0)};

  lrp_isqrt #(
      .RadicandWidth(RadicandWidth)
  ) u_isqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (root_start),
      .radicand_i(radicand),
      .busy_o    (root_busy),
      .done_o    (root_done),
      .root_o    (root)
  );

  // THRESHOLD COMPARE
  // (y << 8) > T holds exactly when y > floor(T / 256), because y << 8 is a multiple of 256.
  // The compare therefore runs at 41 bits against the shifted limit instead of 49.
  localparam logic signed [LimitWidth-1:0] FilteredMax =
      LimitWidth'((65'sd1 <<< (FilteredWidth - 1)) - 1);
  localparam logic signed [LimitWidth-1:0] FilteredMin = -LimitWidth'(65'sd1 <<< (FilteredWidth - 1));

  logic signed [LevelWidth-1:0] level;
  logic        [ NumEchoes-1:0] passes;
  logic        [           2:0] pass_count;

  assign level = LevelWidth'(limit_q >>> CarryShift);

  always_comb begin
    for (int e = 0; e < NumEchoes; e++) begin
      passes[e] = held_entry_valid_i[e] &&
          LevelWidth'($signed(held_values_i[e][PeakIndex])) > level;
    end
    // Entries are sorted, so the passing ones form a prefix.
    pass_count = '0;
    for (int e = NumEchoes - 1; e >= 0; e--) begin
      pass_count = passes[e] ? 3'(pass_count + 1'b1) : '0;
    end
  end

  // THRESHOLD SCALE
  // k * sigma retires one bit of k per cycle in the same way, and T = B + ((k * sigma) >> 4)
  // is added in two halves on consecutive cycles.
  logic        [      RootWidth:0] scale_partial;
  logic        [  ScaledWidth-1:0] scaled;
  logic signed [   LimitWidth-1:0] background_wide;
  logic        [   LimitWidth-1:0] scaled_wide;
  logic        [LimitHighBits-1:0] limit_high;

  assign scale_partial = {1'b0, scale_product_q[ScaleProductWidth-1-:RootWidth]}
      + (k_q[0] ? {1'b0, sigma_q} : '0);
  assign scaled = ScaledWidth'(scale_product_q >> KFracBits);
  assign background_wide = LimitWidth'(background_q);
  assign scaled_wide = LimitWidth'(scaled);
  assign limit_high = background_wide[LimitWidth-1-:LimitHighBits]
      + scaled_wide[LimitWidth-1-:LimitHighBits] + LimitHighBits'(limit_low_q[LimitLowBits]);

  // SATURATED BACKGROUND
  // Bc = B >> 8 carries the eight fraction bits of y.
  logic signed [LimitWidth-1:0] background_shifted;
  filtered_t                    background_out;

  assign background_shifted = LimitWidth'(background_q) >>> CarryShift;

  always_comb begin
    if (background_shifted > FilteredMax) begin
      background_out = filtered_t'(FilteredMax);
    end else if (background_shifted < FilteredMin) begin
      background_out = filtered_t'(FilteredMin);
    end else begin
      background_out = filtered_t'(background_shifted);
    end
  end

  // ITEM FORMING
  logic       out_free;
  echo_item_t echo_item;
  echo_item_t end_item;
  echo_item_t frame_item;

  assign out_free = !out_valid_q || out_ready_i;

  always_comb begin
    end_item                = '0;
    end_item.kind           = ItemChannelEnd;
    end_item.buffer         = held_buffer_i;
    end_item.channel        = held_channel_i;
    end_item.background     = background_out;
    end_item.sigma          = SqrtWidth'(sigma_q);
    end_item.windowed       = info_q.windowed;
    end_item.saturated      = info_q.saturated;
    end_item.pileup_clamped = info_q.pileup_clamped;
    end_item.ue             = info_q.ue;
    end_item.echo_count     = echo_count_q;

    frame_item              = end_item;
    frame_item.kind         = ItemFrameEnd;
    frame_item.ue           = 1'b0;
    frame_item.echo_count   = '0;

    echo_item               = end_item;
    echo_item.kind          = ItemEcho;
    echo_item.echo          = echo_index_q;
    echo_item.bin           = held_bin_i[echo_index_q];
    for (int n = 0; n < NeighbourCount; n++) begin
      echo_item.neighbourhood[n] = held_outside_i[echo_index_q][n] ? background_out
          : held_values_i[echo_index_q][n];
    end
  end

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q                 <= StateIdle;
      tap_index_q             <= '0;
      step_q                  <= '0;
      tap_sum_q               <= '0;
      square_sum_q            <= '0;
      info_q                  <= '0;
      background_product_q    <= '0;
      variance_product_q      <= '0;
      background_q            <= '0;
      root_started_q          <= 1'b0;
      sigma_q                 <= '0;
      k_q                     <= '0;
      background_multiplier_q <= '0;
      variance_multiplier_q   <= '0;
      scale_product_q         <= '0;
      limit_low_q             <= '0;
      limit_q                 <= '0;
      echo_count_q            <= '0;
      echo_index_q            <= '0;
      out_valid_q             <= 1'b0;
      out_q                   <= '0;
    end else begin
      if (out_valid_q && out_ready_i) begin
        out_valid_q <= 1'b0;
      end

      unique case (state_q)
        StateIdle: begin
          if (held_valid_i) begin
            state_q      <= StateSums;
            tap_index_q  <= '0;
            tap_sum_q    <= '0;
            square_sum_q <= '0;
          end
        end

        StateSums: begin
          if (tap_used) begin
            tap_sum_q    <= tap_sum_q + TapSumWidth'(tap);
            square_sum_q <= square_sum_q + SquareSumWidth'($unsigned(square));
          end
          tap_index_q <= tap_index_q + 1'b1;
          if (tap_index_q == '1) begin
            state_q <= StateWaitInfo;
          end
        end

        StateWaitInfo: begin
          if (info_valid_i) begin
            state_q                 <= StateMultiply;
            info_q                  <= info_i;
            step_q                  <= '0;
            background_multiplier_q <= tap_sum_q < 0 ? -tap_sum_q : tap_sum_q;
            variance_multiplier_q   <= square_sum_q;
            background_product_q    <= '0;
            variance_product_q      <= '0;
          end
        end

        StateMultiply: begin
          background_product_q <= {background_partial, background_product_q[MultiplierWidth-1:1]};
          variance_product_q <= {variance_partial, variance_product_q[MultiplierWidth-1:1]};
          background_multiplier_q <= background_multiplier_q >> 1;
          variance_multiplier_q <= variance_multiplier_q >> 1;
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(MultiplierWidth - 1)) begin
            state_q <= StateSign;
          end
        end

        StateSign: begin
          background_q <= tap_sum_q < 0 ? -BackgroundWidth'(background_product_q)
              : BackgroundWidth'(background_product_q);
          state_q <= StateRoot;
          root_started_q <= 1'b0;
        end

        StateRoot: begin
          root_started_q <= 1'b1;
          k_q            <= snapshot.profile.threshold_k;
          if (root_done) begin
            sigma_q         <= root;
            scale_product_q <= '0;
            step_q          <= '0;
            state_q         <= StateScale;
          end
        end

        StateScale: begin
          scale_product_q <= {scale_partial, scale_product_q[ThresholdWidth-1:1]};
          k_q             <= k_q >> 1;
          step_q          <= step_q + 1'b1;
          if (step_q == StepWidth'(ThresholdWidth - 1)) begin
            state_q <= StateLimitLow;
          end
        end

        StateLimitLow: begin
          limit_low_q <= (LimitLowBits + 1)'(background_wide[LimitLowBits-1:0])
              + (LimitLowBits + 1)'(scaled_wide[LimitLowBits-1:0]);
          state_q <= StateLimit;
        end

        StateLimit: begin
          limit_q <= {limit_high, limit_low_q[LimitLowBits-1:0]};
          state_q <= StateCompare;
        end

        // A channel flagged by an uncorrectable error reports no echoes
        StateCompare: begin
          echo_count_q <= info_q.ue ? '0 : pass_count;
          echo_index_q <= '0;
          state_q      <= info_q.ue || pass_count == '0 ? StateChannelEnd : StateEmit;
        end

        StateEmit: begin
          if (out_free) begin
            out_valid_q  <= 1'b1;
            out_q        <= echo_item;
            echo_index_q <= echo_index_q + 1'b1;
            if (3'(echo_index_q) + 3'd1 == echo_count_q) begin
              state_q <= StateChannelEnd;
            end
          end
        end

        StateChannelEnd: begin
          if (out_free) begin
            out_valid_q <= 1'b1;
            out_q       <= end_item;
            state_q     <= info_q.last_in_frame ? StateFrameEnd : StateIdle;
          end
        end

        StateFrameEnd: begin
          if (out_free) begin
            out_valid_q <= 1'b1;
            out_q       <= frame_item;
            state_q     <= StateIdle;
          end
        end

        default: state_q <= StateIdle;
      endcase
    end
  end

  assign release_o = out_free && ((state_q == StateChannelEnd && !info_q.last_in_frame)
      || state_q == StateFrameEnd);
  assign info_ready_o = state_q == StateWaitInfo;
  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // ASSERTIONS
  `LRP_ASSERT(OutStableUntilAccepted,
              out_valid_q && !out_ready_i |=> out_valid_q && $stable(out_q), clk_i, rst_ni)
  `LRP_ASSERT(
      InfoMatchesList,
      info_valid_i && info_ready_o |-> info_i.channel == held_channel_i && info_i.buffer == held_buffer_i,
      clk_i, rst_ni)
  `LRP_ASSERT(ListHeldWhileBusy, state_q != StateIdle |-> held_valid_i, clk_i, rst_ni)
  `LRP_ASSERT(PassesFormPrefix,
              state_q == StateCompare |-> (passes & (passes + 1'b1)) == '0 || passes == '1, clk_i,
              rst_ni)
  `LRP_ASSERT(RootStartsIdle, root_start |-> !root_busy, clk_i, rst_ni)
  `LRP_ASSERT(ProductFits,
              state_q == StateSign |-> variance_product_q < (ProductWidth'(1) << VarianceBits),
              clk_i, rst_ni)
  `LRP_ASSERT(NoEchoOfFlaggedChannel, state_q == StateEmit |-> !info_q.ue, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(OutValidKnown, out_valid_q, clk_i, rst_ni)

  // COVER
  `LRP_COVER(UeEchoesWithheld, state_q == StateCompare && info_q.ue && pass_count != '0, clk_i,
             rst_ni)
  `LRP_COVER(UeLastInFrame, state_q == StateChannelEnd && info_q.ue && info_q.last_in_frame, clk_i,
             rst_ni)

endmodule
