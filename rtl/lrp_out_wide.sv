// Queue of packed beats that wait for their address generator iterations.
module lrp_out_wide
  import lrp_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // PACKED BEATS IN
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic    [AxiDataWidth-1:0] in_data_i,
    input  buffer_t                    in_buffer_i,
    input  logic                       in_last_i,

    // TOKENS
    output logic token_valid_o,
    output logic token_last_o,
    input  logic token_take_i,
    input  logic cut_i,

    // PACKED BEATS OUT
    output logic                       out_valid_o,
    input  logic                       out_pop_i,
    output logic    [AxiDataWidth-1:0] out_data_o,
    output buffer_t                    out_buffer_o,
    output logic                       out_last_o
);
  `include "lrp_assert.svh"

  localparam int unsigned EntryWidth = AxiDataWidth + $bits(buffer_t) + 1;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);

  logic push;
  logic data_empty;
  logic data_full;
  logic token_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic token_full;  // never fuller than the data queue
  logic [LevelWidth-1:0] data_count;
  logic [LevelWidth-1:0] token_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic token_pop;
  logic skip_q;

  assign in_ready_o = !data_full;
  assign push = in_valid_i && in_ready_o;

  // BEATS
  lrp_out_fifo #(
      .Width(EntryWidth),
      .Depth(Depth)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (push),
      .data_i ({in_data_i, in_buffer_i, in_last_i}),
      .pop_i  (out_pop_i),
      .data_o ({out_data_o, out_buffer_o, out_last_o}),
      .empty_o(data_empty),
      .full_o (data_full),
      .count_o(data_count)
  );

  assign out_valid_o = !data_empty;

  // TOKENS
  // A token stands for a beat that no iteration has claimed yet. After a cut the frame's
  // remaining tokens are skipped up to its trailer, so the next pass starts on its own beats.
  lrp_out_fifo #(
      .Width(1),
      .Depth(Depth)
  ) u_tokens (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (push),
      .data_i (in_last_i),
      .pop_i  (token_pop),
      .data_o (token_last_o),
      .empty_o(token_empty),
      .full_o (token_full),
      .count_o(token_count)
  );

  assign token_valid_o = !token_empty && !skip_q;
  assign token_pop = token_take_i || (skip_q && !token_empty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else if (cut_i) begin
      skip_q <= 1'b1;
    end else if (skip_q && !token_empty && token_last_o) begin
      skip_q <= 1'b0;
    end
  end

  // ASSERTIONS
  `LRP_ASSERT(TakeOnlyValid, token_take_i |-> token_valid_o, clk_i, rst_ni)
  `LRP_ASSERT(CutNotOnTrailer, cut_i |-> token_take_i && !token_last_o, clk_i, rst_ni)
  `LRP_ASSERT(TokensBehindBeats, token_count <= data_count, clk_i, rst_ni)

endmodule
