// Address generator of one DMA stream.
module lrp_out_agu
  import lrp_pkg::*;
#(
    parameter int unsigned LaneBits = 3,
    parameter int unsigned ElemShift = 1,
    parameter int unsigned FrameElements = 65536,
    parameter int unsigned IterDepth = 8,
    localparam int unsigned Lanes = 1 << LaneBits,
    localparam int unsigned ElemCountWidth = $clog2(FrameElements + 1),
    localparam int unsigned LineWidth = AxiAddrWidth - 4
) (
    input logic clk_i,
    input logic rst_ni,

    // PASS START
    input  logic                    start_i,
    input  logic                    start_packed_i,   // format the pass takes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxiAddrWidth-1:0] base_i,           // bits 3:0 are zero
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    table_pending_i,
    output logic                    activate_o,
    output logic                    block_o,

    // ACTIVE TABLE
    input logic [NumDmaDims-1:0][AxiAddrWidth-1:0] offset_i,
    input logic [NumDmaDims-1:0][AxiAddrWidth-1:0] stride_i,
    input logic [NumDmaDims-1:0][DmaSizeWidth-1:0] size_m1_i,
    input logic                                    unit_i,
    input logic [           1:0]                   outer_i,
    input logic                                    packed_i,

    // MODIFIER SEQUENCER
    input  logic                                    seq_ready_i,
    input  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_offset_i,
    input  logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_stride_i,
    input  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] head_size_m1_i,
    input  logic                                    head_unit_i,
    output logic [NumDmaDims-1:0]                   seq_pop_o,

    // PACKED BEATS
    input  logic token_valid_i,  // a packed beat waits for its iteration
    input  logic token_last_i,
    output logic token_take_o,
    output logic cut_o,          // pattern ended before the packed frame

    // ITERATIONS
    output logic                 iter_valid_o,
    input  logic                 iter_ready_i,
    output logic [LineWidth-1:0] iter_line_o,
    output logic [ LaneBits-1:0] iter_lane_o,
    output logic [   LaneBits:0] iter_count_o,
    output logic                 iter_join_o,
    output logic                 iter_wide_o,
    output logic                 iter_pass_end_o,
    output logic                 iter_short_o,

    // EFFICIENCY COUNTERS
    output logic [AgeCounterWidth-1:0] age_lower_o,
    output logic [AgeCounterWidth-1:0] age_higher_o
);
  `include "lrp_assert.svh"

  localparam int unsigned EntryWidth = LineWidth + LaneBits + LaneBits + 1 + 4;
  localparam int unsigned IterCountWidth = $clog2(IterDepth + 1);

  typedef logic [AxiAddrWidth-1:0] word_t;

  typedef enum logic [2:0] {
    StateInit,
    StateIdle,
    StateSwap,
    StateFill,
    StateLoad,
    StateRun
  } state_e;

  state_e state_q;

  // PASS START
  logic start_pending_q;
  logic start_swap_q;
  logic start_packed_q;
  logic pass_packed_q;
  logic [AxiAddrWidth-1:4] start_base_q;  // bases are 16-byte aligned
  word_t pass_base_q;

  // LOOP STATE
  word_t [NumDmaDims-1:0] term_q;
  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] remaining_q;
  word_t [NumDmaDims-1:0] cur_offset_q;
  word_t [NumDmaDims-1:0] cur_stride_q;
  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] cur_size_m1_q;
  logic cur_unit_q;  // dimension 0 runs with stride 1
  logic [ElemCountWidth-1:0] elements_left_q;

  // DECISION
  // What the current iteration does is worked out one cycle ahead and held in registers, so
  // that the loop's many selects hang on registers and on fire alone.
  typedef struct packed {
    logic [LaneBits-1:0]   lane;
    logic [LaneBits:0]     count;
    logic [NumDmaDims-1:0] wrap;
    logic [NumDmaDims-1:0] reload;     // dimension takes its next parameters
    logic                  pass_end;
    logic                  short_end;  // pattern ended before the frame
  } decision_t;

  decision_t decision_q;
  decision_t decision_load;
  decision_t decision_next;

  // LOOP
  logic credit;
  logic fire;
  logic stall_for_params;
  logic [NumDmaDims-1:0] pop;
  word_t [NumDmaDims-1:0] term_next;
  logic [NumDmaDims-1:0][DmaSizeWidth-1:0] remaining_next;
  logic unit_next;
  logic [ElemCountWidth-1:0] elements_left_next;
  logic last_take;
  logic pass_end_now;
  logic short_now;
  logic [NumDmaDims-1:0] reload_now;

  // ADDRESS PIPELINE
  logic valid_1_q;
  logic valid_2_q;
  logic valid_3_q;
  word_t sum_low_q;
  word_t sum_high_q;
  word_t sum_q;
  word_t base_1_q;
  word_t base_2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t address_q;  // bits below one element are always zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LaneBits-1:0] lane_1_q;
  logic [LaneBits-1:0] lane_2_q;
  logic [LaneBits-1:0] lane_3_q;
  logic [LaneBits:0] count_1_q;
  logic [LaneBits:0] count_2_q;
  logic [LaneBits:0] count_3_q;
  logic [1:0] flags_1_q;
  logic [1:0] flags_2_q;
  logic [1:0] flags_3_q;
  logic wide_1_q;
  logic wide_2_q;
  logic wide_3_q;
  logic [LaneBits:0] count_push;
  logic [IterCountWidth-1:0] iter_count;
  logic iter_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic iter_full;  // credits keep the queue from filling
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EntryWidth-1:0] iter_data;
  logic iter_pop;
  logic head_valid_q;
  logic [EntryWidth-1:0] head_q;

  // JOIN
  logic previous_open_q;  // the last iteration pushed did not end its pass
  logic [LineWidth-1:0] previous_line_q;
  logic [LaneBits:0] previous_end_q;
  logic join_3;

  logic [AgeCounterWidth-1:0] age_lower_q;
  logic [AgeCounterWidth-1:0] age_higher_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StateInit;
      start_pending_q <= 1'b0;
      start_swap_q    <= 1'b0;
      start_packed_q  <= 1'b0;
      pass_packed_q   <= 1'b0;
      start_base_q    <= '0;
      pass_base_q     <= '0;
    end else begin
      if (start_i) begin
        start_pending_q <= 1'b1;
        start_swap_q    <= table_pending_i;
        start_packed_q  <= start_packed_i;
        start_base_q    <= base_i[AxiAddrWidth-1:4];
      end
      unique case (state_q)
        StateInit: state_q <= StateIdle;
        StateIdle: begin
          if (start_pending_q) begin
            start_pending_q <= 1'b0;
            pass_packed_q   <= start_packed_q;
            pass_base_q     <= {start_base_q, 4'h0};
            state_q         <= start_swap_q ? StateSwap : StateLoad;
          end
        end
        StateSwap: begin
          start_swap_q <= 1'b0;
          state_q      <= StateFill;
        end
        StateFill: begin
          if (seq_ready_i) begin
            state_q <= StateLoad;
          end
        end
        StateLoad: state_q <= StateRun;
        StateRun: begin
          if (fire && pass_end_now) begin
            state_q <= StateIdle;
          end
        end
        default:   state_q <= StateIdle;
      endcase
    end
  end

  assign activate_o = (state_q == StateSwap);
  assign block_o = (start_pending_q && start_swap_q) || (state_q == StateSwap);

  // ITERATION
  assign credit = (32'(iter_count) + 32'(head_valid_q) + 32'(valid_1_q) + 32'(valid_2_q) +
                   32'(valid_3_q)) < IterDepth;
  // A packed pass takes an iteration only for a beat that is already there, so its trailer beat
  // ends the pass without any iteration beyond it.
  assign fire = (state_q == StateRun) && credit && seq_ready_i && (!pass_packed_q || token_valid_i);
  assign stall_for_params = (state_q == StateRun) && credit && !seq_ready_i &&
      (!pass_packed_q || token_valid_i);

  // PACKED PASS END
  // The trailer beat ends the pass like a frame end. A pattern that wraps on the trailer is not
  // a cut.
  assign last_take = pass_packed_q && token_last_i;
  assign pass_end_now = decision_q.pass_end || last_take;
  assign short_now = decision_q.short_end && !last_take;
  always_comb begin
    for (int d = 0; d < NumDmaDims; d++) begin
      reload_now[d] = decision_q.reload[d] || (last_take && 2'(d) == outer_i);
    end
  end

  assign token_take_o = fire && pass_packed_q;
  assign cut_o = fire && pass_packed_q && short_now;

  // One iteration of a loop state: the lane and element count of its beat, the dimensions that
  // wrap and reload, and whether the pass ends.
  function automatic decision_t decide(
      logic [NumDmaDims-1:0][LaneBits-1:0] low, logic [NumDmaDims-1:0][DmaSizeWidth-1:0] remaining,
      logic unit, logic [ElemCountWidth-1:0] elements_left, logic [1:0] outer, logic packed_pass);
    decision_t result;
    logic [LaneBits:0] room;
    logic [LaneBits:0] row_left_low;
    logic row_short;
    logic [LaneBits:0] count_geometric;
    logic last_inner;
    logic frame_end;
    logic chain;

    result.lane = '0;
    for (int d = 0; d < NumDmaDims; d++) begin
      result.lane = result.lane + low[d];
    end
    room = (LaneBits + 1)'(Lanes) - {1'b0, result.lane};

    // Rows shorter than a line compare in the low bits only
    row_short = (remaining[0][DmaSizeWidth-1:LaneBits] == '0);
    row_left_low = {1'b0, remaining[0][LaneBits-1:0]} + 1'b1;
    if (!unit) begin
      count_geometric = (LaneBits + 1)'(1);
      last_inner = (remaining[0] == '0);
    end else if (row_short && row_left_low < room) begin
      count_geometric = row_left_low;
      last_inner = 1'b1;
    end else begin
      count_geometric = room;
      last_inner = row_short && (row_left_low == room);
    end

    // A packed frame's length is known only at its trailer beat
    frame_end = !packed_pass && (elements_left[ElemCountWidth-1:LaneBits+1] == '0) &&
        (elements_left[LaneBits:0] <= count_geometric);
    result.count = frame_end ? elements_left[LaneBits:0] : count_geometric;

    chain = last_inner;
    for (int d = 0; d < NumDmaDims; d++) begin
      if (d > 0) begin
        chain = chain && (remaining[d] == '0);
      end
      result.wrap[d] = chain;
    end
    result.pass_end  = result.wrap[outer] || frame_end;
    result.short_end = result.wrap[outer] && !frame_end;
    for (int d = 0; d < NumDmaDims; d++) begin
      result.reload[d] = (2'(d) <= outer) &&
          (result.wrap[d] || (result.pass_end && 2'(d) == outer));
    end
    return result;
  endfunction

  always_comb begin
    for (int d = 0; d < NumDmaDims; d++) begin
      pop[d] = fire && reload_now[d];
    end
  end

  assign seq_pop_o = pop;

  // LOOP STATE AFTER THIS ITERATION
  always_comb begin
    logic [NumDmaDims-1:0][LaneBits-1:0] low_next;
    logic [NumDmaDims-1:0][LaneBits-1:0] low_load;

    for (int d = 0; d < NumDmaDims; d++) begin
      if (decision_q.reload[d]) begin
        term_next[d]      = head_offset_i[d];
        remaining_next[d] = head_size_m1_i[d];
      end else if (d == 0) begin
        if (cur_unit_q) begin
          term_next[d]      = term_q[d] + AxiAddrWidth'(decision_q.count);
          remaining_next[d] = remaining_q[d] - DmaSizeWidth'(decision_q.count);
        end else begin
          term_next[d]      = term_q[d] + cur_stride_q[d];
          remaining_next[d] = remaining_q[d] - 1'b1;
        end
      end else if (decision_q.wrap[d-1]) begin
        term_next[d]      = term_q[d] + cur_stride_q[d];
        remaining_next[d] = remaining_q[d] - 1'b1;
      end else begin
        term_next[d]      = term_q[d];
        remaining_next[d] = remaining_q[d];
      end
      low_next[d] = term_next[d][LaneBits-1:0];
      low_load[d] = cur_offset_q[d][LaneBits-1:0];
    end
    unit_next = decision_q.reload[0] ? head_unit_i : cur_unit_q;
    elements_left_next = elements_left_q - ElemCountWidth'(decision_q.count);

    decision_next =
        decide(low_next, remaining_next, unit_next, elements_left_next, outer_i, pass_packed_q);
    decision_load = decide(low_load, cur_size_m1_q, cur_unit_q, ElemCountWidth'(FrameElements),
                           outer_i, pass_packed_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q          <= '0;
      remaining_q     <= '0;
      cur_offset_q    <= '0;
      cur_stride_q    <= '0;
      cur_size_m1_q   <= '0;
      cur_unit_q      <= '0;
      elements_left_q <= '0;
      decision_q      <= '0;
    end else begin
      unique case (state_q)
        StateInit, StateFill: begin
          cur_offset_q  <= offset_i;
          cur_stride_q  <= stride_i;
          cur_size_m1_q <= size_m1_i;
          cur_unit_q    <= unit_i;
        end
        StateLoad: begin
          term_q          <= cur_offset_q;
          remaining_q     <= cur_size_m1_q;
          elements_left_q <= ElemCountWidth'(FrameElements);
          decision_q      <= decision_load;
        end
        StateRun: begin
          if (fire) begin
            term_q          <= term_next;
            remaining_q     <= remaining_next;
            cur_unit_q      <= reload_now[0] ? head_unit_i : cur_unit_q;
            elements_left_q <= elements_left_next;
            decision_q      <= decision_next;
            for (int d = 0; d < NumDmaDims; d++) begin
              if (reload_now[d]) begin
                cur_offset_q[d]  <= head_offset_i[d];
                cur_stride_q[d]  <= head_stride_i[d];
                cur_size_m1_q[d] <= head_size_m1_i[d];
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // ADDRESS PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
      valid_2_q <= 1'b0;
      valid_3_q <= 1'b0;
    end else begin
      valid_1_q <= fire;
      valid_2_q <= valid_1_q;
      valid_3_q <= valid_2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_low_q  <= term_q[0] + term_q[1];
    sum_high_q <= term_q[2] + term_q[3];
    base_1_q   <= pass_base_q;
    lane_1_q   <= decision_q.lane;
    count_1_q  <= decision_q.count;
    flags_1_q  <= {pass_end_now, short_now};
    wide_1_q   <= pass_packed_q;

    sum_q      <= sum_low_q + sum_high_q;
    base_2_q   <= base_1_q;
    lane_2_q   <= lane_1_q;
    count_2_q  <= count_1_q;
    flags_2_q  <= flags_1_q;
    wide_2_q   <= wide_1_q;

    address_q  <= base_2_q + (sum_q << ElemShift);
    lane_3_q   <= lane_2_q;
    count_3_q  <= count_2_q;
    flags_3_q  <= flags_2_q;
    wide_3_q   <= wide_2_q;
  end

  // A packed beat takes no element from the packer's store
  assign count_push = wide_3_q ? '0 : count_3_q;

  // JOIN
  // An iteration joins the previous one when it starts in the same line at the lane right after
  // it, so the packer can fill one beat from both.
  assign join_3 = previous_open_q && !previous_end_q[LaneBits] &&
      (previous_end_q[LaneBits-1:0] == lane_3_q) &&
      (previous_line_q == address_q[AxiAddrWidth-1:4]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_open_q <= 1'b0;
      previous_line_q <= '0;
      previous_end_q  <= '0;
    end else if (valid_3_q) begin
      previous_open_q <= !flags_3_q[1];
      previous_line_q <= address_q[AxiAddrWidth-1:4];
      previous_end_q  <= (LaneBits + 1)'(lane_3_q) + count_3_q;
    end
  end

  lrp_out_fifo #(
      .Width(EntryWidth),
      .Depth(IterDepth)
  ) u_iterations (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (valid_3_q),
      .data_i ({address_q[AxiAddrWidth-1:4], lane_3_q, count_push, join_3, wide_3_q, flags_3_q}),
      .pop_i  (iter_pop),
      .data_o (iter_data),
      .empty_o(iter_empty),
      .full_o (iter_full),
      .count_o(iter_count)
  );

  // HEAD REGISTER
  // The packer sees the queue's head from a register, so its element shift starts the cycle
  // without the queue's read multiplexer in front.
  assign iter_pop = !iter_empty && (!head_valid_q || iter_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (!head_valid_q || iter_ready_i) begin
      head_valid_q <= !iter_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iter_pop) begin
      head_q <= iter_data;
    end
  end

  assign iter_valid_o = head_valid_q;
  assign {iter_line_o, iter_lane_o, iter_count_o, iter_join_o, iter_wide_o, iter_pass_end_o,
          iter_short_o} = head_q;

  // EFFICIENCY COUNTERS
  // A cycle in which the loop had room but waited for rolled-over parameters is an iteration
  // spent only on rollover preparation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_lower_q  <= '0;
      age_higher_q <= '0;
    end else begin
      if (fire && age_lower_q != '1) begin
        age_lower_q <= age_lower_q + 1'b1;
      end
      if (stall_for_params && age_higher_q != '1) begin
        age_higher_q <= age_higher_q + 1'b1;
      end
    end
  end

  assign age_lower_o  = age_lower_q;
  assign age_higher_o = age_higher_q;

  // ASSERTIONS
  `LRP_ASSERT(NoStartWhilePending, start_i |-> !start_pending_q, clk_i, rst_ni)
  `LRP_ASSERT(LaneMatchesAddress, valid_3_q |-> address_q[3:ElemShift] == lane_3_q, clk_i, rst_ni)
  `LRP_ASSERT(
      CountInLine,
      fire |-> decision_q.count != '0 && (32'(decision_q.lane) + 32'(decision_q.count)) <= Lanes,
      clk_i, rst_ni)
  `LRP_ASSERT(NoPushWhenFull, valid_3_q |-> iter_count < IterCountWidth'(IterDepth), clk_i, rst_ni)
  `LRP_ASSERT_INIT(LineHoldsLanes, (Lanes << ElemShift) == 16)

  // The decision prepared ahead must equal one worked out from the loop state it stands for
  logic [NumDmaDims-1:0][LaneBits-1:0] low_now;
  always_comb begin
    for (int d = 0; d < NumDmaDims; d++) begin
      low_now[d] = term_q[d][LaneBits-1:0];
    end
  end

  `LRP_ASSERT(DecisionMatchesState, state_q == StateRun |-> decision_q == decide(
                                    low_now, remaining_q, cur_unit_q, elements_left_q, outer_i,
                                    pass_packed_q), clk_i, rst_ni)

  // Packed passes
  `LRP_ASSERT(FormatConstantInPass, state_q == StateRun |-> pass_packed_q == packed_i, clk_i,
              rst_ni)
  `LRP_ASSERT(
      PackedBeatFillsLine,
      fire && pass_packed_q |-> decision_q.lane == '0 && decision_q.count == (LaneBits + 1)'(Lanes),
      clk_i, rst_ni)
  `LRP_ASSERT(
      WideIterationLineAligned,
      valid_3_q && wide_3_q |-> lane_3_q == '0 && count_3_q == (LaneBits + 1)'(Lanes) && !join_3,
      clk_i, rst_ni)
  `LRP_ASSERT(CutEndsPass, cut_o |=> state_q == StateIdle, clk_i, rst_ni)
  `LRP_COVER(PackedPass, fire && pass_packed_q && pass_end_now, clk_i, rst_ni)
  `LRP_COVER(PackedCut, cut_o, clk_i, rst_ni)
  `LRP_COVER(PackedLongPattern, fire && last_take && !decision_q.wrap[outer_i], clk_i, rst_ni)

endmodule
