// Valid and ready handshake of one testbench stream.
interface tb_lrp_stream_if #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n
);

  logic valid;
  logic ready;
  T     data;
  logic taken_q = 1'b0;  // the last rising edge took a beat

  always @(posedge clk) begin
    taken_q <= valid && ready;
  end

endinterface
