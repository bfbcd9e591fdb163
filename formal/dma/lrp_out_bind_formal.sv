// Pass binding harness for the histogram stream's table and address generator.
module lrp_out_bind_formal
  import lrp_pkg::*;
#(
    parameter int unsigned FrameElements = 16,
    parameter int unsigned SeqDepth = 2,
    parameter int unsigned IterDepth = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         desc_valid_i,
    input dma_desc_t                    desc_i,
    input logic                         start_i,
    input logic      [AxiAddrWidth-1:0] base_i,
    input logic                         token_valid_i,
    input logic                         token_last_i,
    input logic                         iter_ready_i
);
  `include "lrp_assert.svh"

  localparam int unsigned LaneBits = 3;
  localparam int unsigned ElemShift = 1;
  localparam int unsigned LineWidth = AxiAddrWidth - 4;
  localparam int unsigned ElemCountWidth = $clog2(FrameElements + 1);
  localparam int unsigned ShadowDims = 2;  // loads keep to two dimensions here
  localparam int unsigned PassSlots = 3;
  localparam int unsigned PassCountBits = $clog2(PassSlots + 1);
  localparam int unsigned TokenSlots = 4;
  localparam int unsigned TokenCountBits = $clog2(TokenSlots + 1);
  localparam int unsigned TokenIndexBits = $clog2(TokenSlots);

  // TABLE, SEQUENCER AND ADDRESS GENERATOR
  logic desc_ready;
  logic result_valid;
  dma_load_result_t result;
  logic block;
  logic activate;
  logic pending;
  dump_format_e start_format;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] offset;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] stride;
  logic [AxiAddrWidth-1:0] one_minus_stride;
  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] size_m1;
  logic unit;
  logic [NumDmaMods-1:0] mod_valid;
  dma_mod_t [NumDmaMods-1:0] mods;
  logic [1:0] outer;
  dump_format_e format;
  logic seq_ready;
  logic [NumDmaDims-1:0] seq_pop;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_offset;
  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_stride;
  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] head_size_m1;
  logic head_unit;
  logic token_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cut;  // the cut is the short flag of the iteration
  logic iter_join;  // a property of the packer
  logic [AgeCounterWidth-1:0] age_lower;
  logic [AgeCounterWidth-1:0] age_higher;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic iter_valid;  // iterations are checked where they enter the queue
  logic [LineWidth-1:0] iter_line;
  logic [LaneBits-1:0] iter_lane;
  logic [LaneBits:0] iter_count;
  logic iter_wide;
  logic iter_pass_end;
  logic iter_short;
  /* verilator lint_on UNUSEDSIGNAL */

  lrp_out_table #(
      .Stream(StreamHist)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_valid_i      (desc_valid_i),
      .desc_ready_o      (desc_ready),
      .desc_i            (desc_i),
      .block_i           (block),
      .result_valid_o    (result_valid),
      .result_o          (result),
      .activate_i        (activate),
      .pending_o         (pending),
      .start_format_o    (start_format),
      .offset_o          (offset),
      .stride_o          (stride),
      .one_minus_stride_o(one_minus_stride),
      .size_m1_o         (size_m1),
      .unit_o            (unit),
      .mod_valid_o       (mod_valid),
      .mod_o             (mods),
      .outer_o           (outer),
      .format_o          (format)
  );

  lrp_out_modseq #(
      .FifoDepth(SeqDepth)
  ) u_modseq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .offset_i          (offset),
      .stride_i          (stride),
      .one_minus_stride_i(one_minus_stride),
      .size_m1_i         (size_m1),
      .mod_valid_i       (mod_valid),
      .mod_i             (mods),
      .restart_i         (activate),
      .pop_i             (seq_pop),
      .ready_o           (seq_ready),
      .head_offset_o     (head_offset),
      .head_stride_o     (head_stride),
      .head_size_m1_o    (head_size_m1),
      .head_unit_o       (head_unit)
  );

  lrp_out_agu #(
      .LaneBits     (LaneBits),
      .ElemShift    (ElemShift),
      .FrameElements(FrameElements),
      .IterDepth    (IterDepth)
  ) u_agu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .start_packed_i (start_format == DumpPacked),
      .base_i         (base_i),
      .table_pending_i(pending),
      .activate_o     (activate),
      .block_o        (block),
      .offset_i       (offset),
      .stride_i       (stride),
      .size_m1_i      (size_m1),
      .unit_i         (unit),
      .outer_i        (outer),
      .packed_i       (format == DumpPacked),
      .seq_ready_i    (seq_ready),
      .head_offset_i  (head_offset),
      .head_stride_i  (head_stride),
      .head_size_m1_i (head_size_m1),
      .head_unit_i    (head_unit),
      .seq_pop_o      (seq_pop),
      .token_valid_i  (token_valid_i),
      .token_last_i   (token_last_i),
      .token_take_o   (token_take),
      .cut_o          (cut),
      .iter_valid_o   (iter_valid),
      .iter_ready_i   (iter_ready_i),
      .iter_line_o    (iter_line),
      .iter_lane_o    (iter_lane),
      .iter_count_o   (iter_count),
      .iter_join_o    (iter_join),
      .iter_wide_o    (iter_wide),
      .iter_pass_end_o(iter_pass_end),
      .iter_short_o   (iter_short),
      .age_lower_o    (age_lower),
      .age_higher_o   (age_higher)
  );

  // ITERATIONS
  // Each iteration is checked as it enters the generator's queue, which is a plain FIFO in front
  // of the packer.
  logic pushed;
  logic [LineWidth-1:0] pushed_line;
  logic [LaneBits-1:0] pushed_lane;
  logic [LaneBits:0] pushed_count;
  logic pushed_wide;
  logic pushed_pass_end;
  logic pushed_short;

  assign pushed = u_agu.valid_3_q;
  assign pushed_line = u_agu.address_q[AxiAddrWidth-1:4];
  assign pushed_lane = u_agu.lane_3_q;
  assign pushed_count = u_agu.count_push;
  assign pushed_wide = u_agu.wide_3_q;
  assign {pushed_pass_end, pushed_short} = u_agu.flags_3_q;

  // SHADOW TABLES
  // The harness keeps its own copy of the table that the loads stage, of the active table and of
  // the table, format and base that each pass took at its start, following the interface
  // specification rather than the unit's registers.
  typedef struct packed {
    logic [ShadowDims-1:0][AxiAddrWidth-1:0] offset;
    logic [ShadowDims-1:0][AxiAddrWidth-1:0] stride;
    logic [ShadowDims-1:0][DmaSizeWidth-1:0] size_m1;
    dump_format_e                            format;
  } bound_t;

  typedef struct packed {
    bound_t                  bound;
    logic [AxiAddrWidth-1:4] base;
  } pass_t;

  // One dimension of 65,536 elements with stride 1, raw
  function automatic bound_t reset_bound();
    bound_t t;
    t = '0;
    t.stride[0] = AxiAddrWidth'(1);
    t.size_m1[0] = '1;
    return t;
  endfunction

  logic   beat_fire;
  logic   accepted;
  logic   pending_now;
  bound_t staged_q;
  bound_t active_q;
  logic   shadow_pending_q;
  bound_t start_bound;

  assign beat_fire = desc_valid_i && desc_ready;
  assign accepted = result_valid && !result.refused;

  // A result in the cycle of a pass start is used by it, and a beat of a new load cancels a
  // table that waits
  assign pending_now = (shadow_pending_q || accepted) && !beat_fire;
  assign start_bound = pending_now ? staged_q : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q         <= reset_bound();
      active_q         <= reset_bound();
      shadow_pending_q <= 1'b0;
    end else begin
      if (beat_fire) begin
        for (int d = 0; d < ShadowDims; d++) begin
          if (desc_i.index == 2'(d)) begin
            staged_q.offset[d]  <= desc_i.dim_valid ? desc_i.dim.offset : '0;
            staged_q.stride[d]  <= desc_i.dim_valid ? desc_i.dim.stride : '0;
            staged_q.size_m1[d] <= desc_i.dim_valid ? desc_i.dim.size - 1'b1 : '0;
          end
        end
        if (desc_i.last) begin
          staged_q.format <= desc_i.format;
        end
      end
      if (start_i) begin
        active_q <= start_bound;
      end
      shadow_pending_q <= pending_now && !start_i;
    end
  end

  // PASSES IN FLIGHT
  // Passes in start order, from the one whose iterations leave the generator now to the one
  // that waits for its start.
  pass_t [PassSlots-1:0] passes_q;
  logic [PassCountBits-1:0] pass_count_q;
  pass_t head_pass;
  assign head_pass = passes_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q     <= '0;
      pass_count_q <= '0;
    end else begin
      pass_t [PassSlots-1:0] passes_next;
      logic [PassCountBits-1:0] pass_count;
      passes_next = passes_q;
      pass_count  = pass_count_q;
      if (pushed && pushed_pass_end && pass_count != '0) begin
        for (int i = 0; i < PassSlots - 1; i++) begin
          passes_next[i] = passes_next[i+1];
        end
        pass_count = pass_count - 1'b1;
      end
      if (start_i && 32'(pass_count) < PassSlots) begin
        passes_next[pass_count] = '{bound: start_bound, base: base_i[AxiAddrWidth-1:4]};
        pass_count = pass_count + 1'b1;
      end
      passes_q     <= passes_next;
      pass_count_q <= pass_count;
    end
  end

  // PACKED BEATS TAKEN
  // Each iteration of a packed pass takes one beat, so the beats' last flags leave in the order
  // of the iterations.
  logic [TokenSlots-1:0] token_lasts_q;
  logic [TokenCountBits-1:0] token_count_q;
  logic wide_pushed;

  assign wide_pushed = pushed && pushed_wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_lasts_q <= '0;
      token_count_q <= '0;
    end else begin
      logic [TokenSlots-1:0] lasts_next;
      logic [TokenCountBits-1:0] count_next;
      lasts_next = token_lasts_q;
      count_next = token_count_q;
      if (wide_pushed && count_next != '0) begin
        lasts_next = lasts_next >> 1;
        count_next = count_next - 1'b1;
      end
      if (token_take && 32'(count_next) < TokenSlots) begin
        lasts_next[TokenIndexBits'(count_next)] = token_last_i;
        count_next = count_next + 1'b1;
      end
      token_lasts_q <= lasts_next;
      token_count_q <= count_next;
    end
  end

  // REFERENCE WALK
  // The walk of the pass at the head, from its own bound table. The histogram load check
  // refuses any other inner stride, so dimension 0 always has stride 1. Each dimension keeps its
  // term (offset plus index times stride) and its elements left, and the address is their sum.
  logic fresh_q;  // the head pass has not yet produced an iteration
  logic [ShadowDims-1:0][AxiAddrWidth-1:0] term_q;
  logic [ShadowDims-1:0][DmaSizeWidth-1:0] left_q;  // elements after the current one
  logic [ElemCountWidth-1:0] elements_left_q;
  logic [ShadowDims-1:0][AxiAddrWidth-1:0] term;
  logic [ShadowDims-1:0][DmaSizeWidth-1:0] left;
  logic is_packed;
  logic [AxiAddrWidth-1:0] expect_address;
  logic [LaneBits:0] room;
  logic [DmaSizeWidth:0] row_left;
  logic [LaneBits:0] count_line;
  logic frame_end;
  logic [LaneBits:0] expect_count;
  logic row_end;
  logic outer_wrap;
  logic last_beat;
  logic expect_pass_end;
  logic expect_short;

  always_comb begin
    is_packed = head_pass.bound.format == DumpPacked;
    term = fresh_q ? head_pass.bound.offset : term_q;
    left = fresh_q ? head_pass.bound.size_m1 : left_q;
    expect_address = {head_pass.base, 4'h0} + ((term[0] + term[1]) << ElemShift);
    room = (LaneBits + 1)'(1 << LaneBits) - (LaneBits + 1)'(expect_address[3:ElemShift]);
    row_left = (DmaSizeWidth + 1)'(left[0]) + 1'b1;
    count_line = (row_left < (DmaSizeWidth + 1)'(room)) ? (LaneBits + 1)'(row_left) : room;
    frame_end = !is_packed && (32'(elements_left_q) <= 32'(count_line));
    expect_count = frame_end ? (LaneBits + 1)'(elements_left_q) : count_line;
    row_end = (DmaSizeWidth + 1)'(expect_count) == row_left;
    outer_wrap = row_end && (left[1] == '0);
    last_beat = is_packed && token_lasts_q[0];
    expect_pass_end = outer_wrap || frame_end || last_beat;
    expect_short = outer_wrap && !frame_end && !last_beat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q         <= 1'b1;
      term_q          <= '0;
      left_q          <= '0;
      elements_left_q <= ElemCountWidth'(FrameElements);
    end else if (pushed) begin
      fresh_q <= expect_pass_end;
      if (expect_pass_end) begin
        elements_left_q <= ElemCountWidth'(FrameElements);
      end else begin
        elements_left_q <= elements_left_q - ElemCountWidth'(expect_count);
        term_q <= term;
        left_q <= left;
        if (row_end) begin
          term_q[0] <= head_pass.bound.offset[0];
          left_q[0] <= head_pass.bound.size_m1[0];
          term_q[1] <= term[1] + head_pass.bound.stride[1];
          left_q[1] <= left[1] - 1'b1;
        end else begin
          term_q[0] <= term[0] + AxiAddrWidth'(expect_count);
          left_q[0] <= left[0] - DmaSizeWidth'(expect_count);
        end
      end
    end
  end

  // DESCRIPTOR PROTOCOL
  // Beats come as the register unit sends them: indices 0 to 3 in order, the last on index 3,
  // dimensions valid below NUM_DIMS, and the counts and format held through the load. Loads use
  // no modifiers and at most two dimensions, or are refused for their count, and the fields that
  // such a load leaves unused are zero.
  logic [1:0] beat_index_q;
  logic held_valid_q;
  dma_desc_t held_desc_q;
  logic desc_follows;
  logic desc_holds;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      held_valid_q <= 1'b0;
    end else begin
      if (beat_fire) begin
        beat_index_q <= beat_index_q + 1'b1;
      end
      held_valid_q <= desc_valid_i && !desc_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_valid_i) begin
      held_desc_q <= desc_i;
    end
  end

  always_comb begin
    desc_follows = !desc_valid_i || (desc_i.stream == StreamHist && desc_i.index == beat_index_q
        && desc_i.last == (beat_index_q == 2'd3)
        && desc_i.dim_valid == ({1'b0, beat_index_q} < desc_i.num_dims)
        && !desc_i.mod_valid && desc_i.mod == '0 && (desc_i.index < 2'd2 || desc_i.dim == '0)
        && !(desc_i.num_dims inside {3'd3, 3'd4})
        && (beat_index_q == '0 || (desc_i.num_dims == held_desc_q.num_dims
                                   && desc_i.num_mods == held_desc_q.num_mods
                                   && desc_i.format == held_desc_q.format)));
    desc_holds = !held_valid_q || (desc_valid_i && desc_i == held_desc_q);
  end

  // PASS START PROTOCOL
  // A start comes only while none waits, as the unit requires, and bases are 16-byte aligned
  logic start_legal;
  assign start_legal = !start_i || (!u_agu.start_pending_q && 32'(pass_count_q) < PassSlots);

  // PROPERTIES
  logic format_bound;
  logic iteration_bound;
  logic iteration_in_pass;
  logic tokens_in_range;

  assign format_bound = start_format == start_bound.format;
  assign iteration_in_pass = pass_count_q != '0 && (!pushed_wide || token_count_q != '0);
  assign iteration_bound = pushed_line == expect_address[AxiAddrWidth-1:4]
      && pushed_lane == expect_address[3:ElemShift]
      && pushed_count == (is_packed ? '0 : expect_count)
      && pushed_wide == is_packed
      && (!is_packed || count_line == (LaneBits + 1)'(1 << LaneBits))
      && pushed_pass_end == expect_pass_end
      && pushed_short == expect_short;
  assign tokens_in_range = 32'(token_count_q) < TokenSlots;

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
      assume (desc_follows);
      assume (desc_holds);
      assume (start_legal);
      assume (base_i[3:0] == '0);
    end
    if (started_formal_q && rst_ni) begin
      if (start_i) begin
        assert (format_bound);
      end
      if (pushed) begin
        assert (iteration_in_pass);
        assert (iteration_bound);
      end
      assert (tokens_in_range);
    end
  end

  // Reachability of the cases the proof is about. A packed pass needs a load, so its last
  // iteration comes from a pass that took a table at its start.
  always_comb begin
    if (started_formal_q && rst_ni) begin
      cover (start_i && accepted && pass_count_q != '0);
      cover (start_i && staged_q != active_q && !pending_now && result_valid);
      cover (pushed && pass_count_q == PassCountBits'(2));
      cover (pushed && pushed_wide && pushed_pass_end);
    end
  end
`endif

  `LRP_ASSUME(DescFollows, desc_follows, clk_i, rst_ni)
  `LRP_ASSUME(DescHolds, desc_holds, clk_i, rst_ni)
  `LRP_ASSUME(StartLegal, start_legal, clk_i, rst_ni)
  `LRP_ASSUME(BaseAligned, base_i[3:0] == '0, clk_i, rst_ni)
  `LRP_ASSERT(FormatBound, start_i |-> format_bound, clk_i, rst_ni)
  `LRP_ASSERT(IterationInPass, pushed |-> iteration_in_pass, clk_i, rst_ni)
  `LRP_ASSERT(IterationBound, pushed |-> iteration_bound, clk_i, rst_ni)
  `LRP_ASSERT(TokensInRange, tokens_in_range, clk_i, rst_ni)

endmodule
