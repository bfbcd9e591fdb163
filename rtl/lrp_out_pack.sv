// Beat packer of one DMA stream.
module lrp_out_pack
  import lrp_pkg::*;
#(
    parameter int unsigned ElemWidth = 16,
    parameter int unsigned LaneBits = 3,
    parameter int unsigned InElems = 4,
    parameter int unsigned Capacity = 16,
    localparam int unsigned Lanes = 1 << LaneBits,
    localparam int unsigned LineWidth = AxiAddrWidth - 4,
    localparam int unsigned ElemBytes = ElemWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // ELEMENTS
    input  logic                                 in_valid_i,
    output logic                                 in_ready_o,
    input  logic    [InElems-1:0][ElemWidth-1:0] in_data_i,
    input  buffer_t                              in_buffer_i,
    input  logic                                 in_last_i,

    // ITERATIONS
    input  logic                 iter_valid_i,
    output logic                 iter_ready_o,
    input  logic [LineWidth-1:0] iter_line_i,
    input  logic [ LaneBits-1:0] iter_lane_i,
    input  logic [   LaneBits:0] iter_count_i,
    input  logic                 iter_join_i,
    input  logic                 iter_wide_i,
    input  logic                 iter_pass_end_i,
    input  logic                 iter_short_i,

    // PACKED BEATS
    input  logic                       wide_valid_i,
    output logic                       wide_pop_o,
    input  logic    [AxiDataWidth-1:0] wide_data_i,
    input  buffer_t                    wide_buffer_i,
    input  logic                       wide_last_i,
    output logic                       cut_o,
    output buffer_t                    cut_buffer_o,

    // BEATS
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic    [   LineWidth-1:0] out_line_o,
    output logic    [AxiDataWidth-1:0] out_data_o,
    output logic    [AxiStrbWidth-1:0] out_strb_o,
    output buffer_t                    out_buffer_o,
    output logic                       out_pass_end_o
);
  `include "lrp_assert.svh"

  localparam int unsigned LevelWidth = $clog2(Capacity + 1);

  logic [Capacity-1:0][ElemWidth-1:0] elem_q;
  logic [Capacity-1:0] last_q;
  buffer_t [Capacity-1:0] tag_q;
  logic [LevelWidth-1:0] count_q;
  logic discard_q;
  logic wide_discard_q;  // dropping the rest of a cut packed frame

  logic push;
  logic out_free;
  logic available;
  logic complete;
  logic move;
  logic emit;
  logic [LevelWidth-1:0] discard_count;
  logic [Lanes:0] discard_hot;  // discard_count, one-hot
  logic discard_end;
  logic [Lanes:0] remove_idle_hot;  // elements an idle cycle removes, one-hot
  logic [LevelWidth-1:0] kept;
  logic [LevelWidth-1:0] kept_emit;
  logic [LevelWidth-1:0] kept_idle;
  logic [Capacity-1:0][ElemWidth-1:0] elem_emit;
  logic [Capacity-1:0][ElemWidth-1:0] elem_idle;
  logic [Capacity-1:0] last_emit;
  logic [Capacity-1:0] last_idle;
  buffer_t [Capacity-1:0] tag_emit;
  buffer_t [Capacity-1:0] tag_idle;

  // OPEN BEAT
  logic open_valid_q;
  logic [LineWidth-1:0] open_line_q;
  logic [AxiDataWidth-1:0] open_data_q;
  logic [AxiStrbWidth-1:0] open_strb_q;
  logic [LaneBits:0] open_end_q;  // lane after the last element, Lanes once full
  logic [LaneBits:0] open_end_next;
  buffer_t open_buffer_q;
  logic open_pass_end_q;

  logic out_valid_q;
  logic [LineWidth-1:0] out_line_q;
  logic [AxiDataWidth-1:0] out_data_q;
  logic [AxiStrbWidth-1:0] out_strb_q;
  buffer_t out_buffer_q;
  logic out_pass_end_q;

  logic skid_valid_q;
  logic [LineWidth-1:0] skid_line_q;
  logic [AxiDataWidth-1:0] skid_data_q;
  logic [AxiStrbWidth-1:0] skid_strb_q;
  buffer_t skid_buffer_q;
  logic skid_pass_end_q;

  // HANDSHAKES
  // An iteration that continues the open beat (iter_join_i) fills its next lanes. Any other
  // iteration first moves the open beat to the output register. A full beat or the end of a pass
  // moves without waiting for the next iteration.
  assign in_ready_o = (count_q <= LevelWidth'(Capacity - InElems));
  assign push = in_valid_i && in_ready_o;
  assign out_free = !skid_valid_q;
  assign available = iter_wide_i ? (iter_valid_i && wide_valid_i && !wide_discard_q) :
      (!discard_q && iter_valid_i && (count_q >= LevelWidth'(iter_count_i)));
  assign complete = open_pass_end_q || (open_end_q == (LaneBits + 1)'(Lanes));
  assign move = open_valid_q && out_free && (complete || (available && !iter_join_i));
  assign emit = available && (!open_valid_q || iter_join_i || move);
  assign iter_ready_o = emit;

  // DISCARD
  // After a pass that ended before its frame, the frame's remaining elements are dropped up to
  // and including the one marked last. An element goes when it is held and no element before it
  // is marked last, so the elements that go form a prefix of the store.
  always_comb begin
    logic [Lanes:0] take;
    logic earlier_last;
    take = '0;
    earlier_last = 1'b0;
    discard_end = 1'b0;
    for (int i = 0; i < Lanes && i < Capacity; i++) begin
      take[i] = LevelWidth'(i) < count_q && !earlier_last;
      discard_end = discard_end || (take[i] && last_q[i]);
      earlier_last = earlier_last || last_q[i];
    end

    discard_hot[0] = !take[0];
    for (int r = 1; r <= Lanes; r++) begin
      discard_hot[r] = take[r-1] && !take[r];
    end
    discard_count = '0;
    for (int r = 1; r <= Lanes; r++) begin
      if (discard_hot[r]) begin
        discard_count = LevelWidth'(r);
      end
    end
  end

  // The store's next contents are formed twice from registers, once for an emitted iteration
  // and once without, and emit only picks between them. It settles late and would otherwise
  // steer every shift select.
  always_comb begin
    kept_emit = count_q - LevelWidth'(iter_count_i);
    if (discard_q) begin
      remove_idle_hot = discard_hot;
      kept_idle       = count_q - discard_count;
    end else begin
      remove_idle_hot = (Lanes + 1)'(1);
      kept_idle       = count_q;
    end
    kept = emit ? kept_emit : kept_idle;
  end

  // ELEMENT STORE
  // Every shift and insert is written with constant indices, so no read can leave its array.
  // An insert position is matched as a removed count and a held count, each against a
  // constant, rather than through the subtract that forms the kept count, which would put that
  // subtract in front of every select.
  always_comb begin
    for (int i = 0; i < Capacity; i++) begin
      elem_emit[i] = elem_q[i];
      last_emit[i] = last_q[i];
      tag_emit[i]  = tag_q[i];
      elem_idle[i] = elem_q[i];
      last_idle[i] = last_q[i];
      tag_idle[i]  = tag_q[i];
      for (int r = 0; r <= Lanes && i + r < Capacity; r++) begin
        if (int'(iter_count_i) == r && i + r < int'(count_q)) begin
          elem_emit[i] = elem_q[i+r];
          last_emit[i] = last_q[i+r];
          tag_emit[i]  = tag_q[i+r];
        end
        if (remove_idle_hot[r] && i + r < int'(count_q)) begin
          elem_idle[i] = elem_q[i+r];
          last_idle[i] = last_q[i+r];
          tag_idle[i]  = tag_q[i+r];
        end
      end
      for (int k = 0; k < InElems && k <= i; k++) begin
        logic insert_emit;
        logic insert_idle;
        insert_emit = 1'b0;
        for (int r = 0; r < 2 ** (LaneBits + 1); r++) begin
          insert_emit = insert_emit || (int'(iter_count_i) == r && int'(count_q) == i - k + r);
        end
        insert_idle = 1'b0;
        for (int r = 0; r <= Lanes; r++) begin
          insert_idle = insert_idle || (remove_idle_hot[r] && int'(count_q) == i - k + r);
        end
        if (push && insert_emit) begin
          elem_emit[i] = in_data_i[k];
          last_emit[i] = in_last_i && (k == InElems - 1);
          tag_emit[i]  = in_buffer_i;
        end
        if (push && insert_idle) begin
          elem_idle[i] = in_data_i[k];
          last_idle[i] = in_last_i && (k == InElems - 1);
          tag_idle[i]  = in_buffer_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    elem_q <= emit ? elem_emit : elem_idle;
    last_q <= emit ? last_emit : last_idle;
    tag_q  <= emit ? tag_emit : tag_idle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      discard_q <= 1'b0;
    end else begin
      count_q <= kept + (push ? LevelWidth'(InElems) : '0);
      if (emit && !iter_wide_i && iter_pass_end_i && iter_short_i) begin
        discard_q <= 1'b1;
      end else if (discard_q && discard_end) begin
        discard_q <= 1'b0;
      end
    end
  end

  // PACKED BEATS
  // A packed beat fills a whole line from its own queue. After a cut, the rest of the frame's
  // beats are dropped up to the trailer, one per cycle, as fast as the packer can send them.
  assign cut_o = emit && iter_wide_i && iter_pass_end_i && iter_short_i;
  assign cut_buffer_o = wide_buffer_i;
  assign wide_pop_o = (emit && iter_wide_i) || (wide_discard_q && wide_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_discard_q <= 1'b0;
    end else if (cut_o) begin
      wide_discard_q <= 1'b1;
    end else if (wide_discard_q && wide_valid_i && wide_last_i) begin
      wide_discard_q <= 1'b0;
    end
  end

  // BEAT ASSEMBLY
  assign open_end_next = iter_wide_i ? (LaneBits + 1)'(Lanes) :
      (LaneBits + 1)'(iter_lane_i) + iter_count_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q    <= 1'b0;
      open_end_q      <= '0;
      open_pass_end_q <= 1'b0;
    end else if (emit) begin
      open_valid_q    <= 1'b1;
      open_end_q      <= open_end_next;
      open_pass_end_q <= iter_pass_end_i;
    end else if (move) begin
      open_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && iter_wide_i) begin
      open_line_q   <= iter_line_i;
      open_buffer_q <= wide_buffer_i;
      open_data_q   <= wide_data_i;
      open_strb_q   <= '1;
    end else if (emit) begin
      open_line_q <= iter_line_i;
      if (!iter_join_i) begin
        open_buffer_q <= tag_q[0];
      end
      for (int j = 0; j < Lanes; j++) begin
        if (!iter_join_i) begin
          open_data_q[j*ElemWidth+:ElemWidth] <= '0;
          open_strb_q[j*ElemBytes+:ElemBytes] <= '0;
        end
        for (int p = 0; p <= j && p < Capacity; p++) begin
          if (int'(iter_lane_i) == j - p && p < int'(iter_count_i)) begin
            open_data_q[j*ElemWidth+:ElemWidth] <= elem_q[p];
            open_strb_q[j*ElemBytes+:ElemBytes] <= '1;
          end
        end
      end
    end
  end

  // BEAT
  // A second register takes a moved beat while the burst stage refuses the first, so that the
  // packer never waits on that stage's ready within the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      if (out_ready_i) begin
        skid_valid_q <= 1'b0;
      end
    end else if (out_valid_q && !out_ready_i) begin
      skid_valid_q <= move;
    end else begin
      out_valid_q <= move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_valid_q) begin
      if (out_ready_i) begin
        out_line_q     <= skid_line_q;
        out_data_q     <= skid_data_q;
        out_strb_q     <= skid_strb_q;
        out_buffer_q   <= skid_buffer_q;
        out_pass_end_q <= skid_pass_end_q;
      end
    end else if (out_valid_q && !out_ready_i) begin
      if (move) begin
        skid_line_q     <= open_line_q;
        skid_data_q     <= open_data_q;
        skid_strb_q     <= open_strb_q;
        skid_buffer_q   <= open_buffer_q;
        skid_pass_end_q <= open_pass_end_q;
      end
    end else if (move) begin
      out_line_q     <= open_line_q;
      out_data_q     <= open_data_q;
      out_strb_q     <= open_strb_q;
      out_buffer_q   <= open_buffer_q;
      out_pass_end_q <= open_pass_end_q;
    end
  end

  assign out_valid_o    = out_valid_q;
  assign out_line_o     = out_line_q;
  assign out_data_o     = out_data_q;
  assign out_strb_o     = out_strb_q;
  assign out_buffer_o   = out_buffer_q;
  assign out_pass_end_o = out_pass_end_q;

  // ASSERTIONS
  logic consumed_last;
  always_comb begin
    consumed_last = 1'b0;
    for (int i = 0; i < Lanes && i < Capacity; i++) begin
      if (32'(i) < 32'(iter_count_i) && last_q[i]) begin
        consumed_last = 1'b1;
      end
    end
  end

  `LRP_ASSERT(LastOnlyAtPassEnd, emit && consumed_last |-> iter_pass_end_i && !iter_short_i, clk_i,
              rst_ni)
  `LRP_ASSERT(PassEndTakesLast,
              emit && !iter_wide_i && iter_pass_end_i && !iter_short_i |-> last_q[iter_count_i-1],
              clk_i, rst_ni)
  `LRP_ASSERT(WideLastOnlyAtPassEnd,
              emit && iter_wide_i && wide_last_i |-> iter_pass_end_i && !iter_short_i, clk_i,
              rst_ni)
  `LRP_ASSERT(WidePassEndTakesTrailer,
              emit && iter_wide_i && iter_pass_end_i && !iter_short_i |-> wide_last_i, clk_i,
              rst_ni)
  `LRP_ASSERT(WideBeatWaiting, iter_valid_i && iter_wide_i && !wide_discard_q |-> wide_valid_i,
              clk_i, rst_ni)
  `LRP_ASSERT(
      WideBeatFillsLine,
      iter_valid_i && iter_wide_i |-> iter_lane_i == '0 && iter_count_i == '0 && !iter_join_i,
      clk_i, rst_ni)
  `LRP_ASSERT(WideBeatFullStrobes,
              emit && iter_wide_i |=> open_strb_q == '1 && open_end_q == (LaneBits + 1)'(Lanes),
              clk_i, rst_ni)
  `LRP_ASSERT(
      JoinContinuesOpenBeat,
      iter_valid_i && iter_join_i |-> open_valid_q && !complete && iter_line_i == open_line_q && (LaneBits + 1)'(iter_lane_i) == open_end_q,
      clk_i, rst_ni)
  `LRP_ASSERT(BeatStable, out_valid_q && !out_ready_i |=> out_valid_q && $stable(out_line_q),
              clk_i, rst_ni)
  `LRP_ASSERT(SkidOnlyBehindBeat, skid_valid_q |-> out_valid_q, clk_i, rst_ni)
  `LRP_ASSERT(CountInRange, count_q <= LevelWidth'(Capacity), clk_i, rst_ni)
  `LRP_ASSERT_INIT(LineHoldsLanes, Lanes * ElemWidth == AxiDataWidth)

endmodule
