// Modifier sequencer that prepares rolled-over parameters ahead of use.
module lrp_out_modseq
  import lrp_pkg::*;
#(
    parameter int unsigned FifoDepth = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // ACTIVE TABLE
    input logic     [  NumDmaDims-1:0][AxiAddrWidth-1:0] offset_i,
    input logic     [  NumDmaDims-1:0][AxiAddrWidth-1:0] stride_i,
    input logic     [AxiAddrWidth-1:0]                   one_minus_stride_i,
    input logic     [  NumDmaDims-1:0][DmaSizeWidth-1:0] size_m1_i,
    input logic     [  NumDmaMods-1:0]                   mod_valid_i,
    input dma_mod_t [  NumDmaMods-1:0]                   mod_i,

    // CONTROL
    input  logic                  restart_i,
    input  logic [NumDmaDims-1:0] pop_i,
    output logic                  ready_o,

    // PARAMETERS AFTER THE NEXT APPLICATION
    output logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_offset_o,
    output logic [NumDmaDims-1:0][AxiAddrWidth-1:0] head_stride_o,
    output logic [NumDmaDims-1:0][DmaSizeWidth-1:0] head_size_m1_o,
    output logic                                    head_unit_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumParams = 3;
  localparam int unsigned EntryWidth = 2 * AxiAddrWidth + DmaSizeWidth + 1;
  localparam int unsigned LevelWidth = $clog2(FifoDepth + 1);

  typedef logic [AxiAddrWidth-1:0] word_t;

  // MODIFIER STATE
  logic [NumDmaMods-1:0][DmaCountWidth-1:0] applied_q;
  word_t [NumDmaMods-1:0] displacement_q;
  word_t [NumDmaMods-1:0] increment_q;  // signed step of each displacement
  logic [NumDmaDims-1:0][NumParams-1:0][NumDmaMods-1:0] select_q;  // modifiers of each sum
  logic restart_q;
  logic [NumDmaDims-1:0] step;

  // SUM PIPELINE
  logic [NumDmaDims-1:0] valid_a_q;
  logic [NumDmaDims-1:0] valid_b_q;
  logic [NumDmaDims-1:0] valid_c_q;
  word_t [NumDmaDims-1:0][NumParams-1:0] pair_low_q;
  word_t [NumDmaDims-1:0][NumParams-1:0] pair_high_q;
  word_t [NumDmaDims-1:0][NumParams-1:0] sum_q;

  // QUEUES
  logic [NumDmaDims-1:0] fifo_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumDmaDims-1:0] fifo_full;  // credits keep the queues from filling
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumDmaDims-1:0][LevelWidth-1:0] fifo_count;
  logic [NumDmaDims-1:0][EntryWidth-1:0] fifo_data_in;
  logic [NumDmaDims-1:0][EntryWidth-1:0] fifo_data_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumDmaDims-1:0] head_unit;  // constant zero above dimension 0
  /* verilator lint_on UNUSEDSIGNAL */

  // SIGNED INCREMENTS AND SELECTS
  // The sign and the choice of sum are taken from the table a cycle ahead, so the running sums
  // and the pair sums below are plain adds of registers. The table changes only with a restart,
  // and no modifier steps in the cycle after one, while these registers still hold the old
  // table. The displacements are zero in that cycle, so a stale select adds nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
      select_q    <= '0;
      restart_q   <= 1'b0;
    end else begin
      for (int m = 0; m < NumDmaMods; m++) begin
        increment_q[m] <= mod_i[m].subtract ? -mod_i[m].displacement : mod_i[m].displacement;
        for (int d = 0; d < NumDmaDims; d++) begin
          for (int p = 0; p < NumParams; p++) begin
            select_q[d][p][m] <= mod_valid_i[m] && mod_i[m].target == 2'(d)
                && mod_i[m].param == dma_param_e'(p);
          end
        end
      end
      restart_q <= restart_i;
    end
  end

  // STEP
  always_comb begin
    for (int d = 0; d < NumDmaDims; d++) begin
      step[d] = !restart_i && !restart_q && ((32'(fifo_count[d]) + 32'(valid_a_q[d]) + 32'(valid_b_q[d]) +
                                32'(valid_c_q[d])) < FifoDepth);
    end
  end

  // Each modifier advances with the dimension it targets, so all modifiers of one dimension
  // step together and the sums below see one consistent application count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_q      <= '0;
      displacement_q <= '0;
    end else if (restart_i) begin
      applied_q      <= '0;
      displacement_q <= '0;
    end else begin
      for (int m = 0; m < NumDmaMods; m++) begin
        if (mod_valid_i[m] && step[mod_i[m].target]) begin
          if (applied_q[m] + 1'b1 == mod_i[m].count) begin
            applied_q[m]      <= '0;
            displacement_q[m] <= '0;
          end else begin
            applied_q[m] <= applied_q[m] + 1'b1;
            displacement_q[m] <= displacement_q[m] + increment_q[m];
          end
        end
      end
    end
  end

  // SUMS
  function automatic word_t term(int m, int d, int p);
    return displacement_q[m] & {AxiAddrWidth{select_q[d][p][m]}};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= '0;
      valid_b_q <= '0;
      valid_c_q <= '0;
    end else if (restart_i) begin
      valid_a_q <= '0;
      valid_b_q <= '0;
      valid_c_q <= '0;
    end else begin
      valid_a_q <= step;
      valid_b_q <= valid_a_q;
      valid_c_q <= valid_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < NumDmaDims; d++) begin
      for (int p = 0; p < NumParams; p++) begin
        pair_low_q[d][p]  <= term(0, d, p) + term(1, d, p);
        pair_high_q[d][p] <= term(2, d, p) + term(3, d, p);
        sum_q[d][p]       <= pair_low_q[d][p] + pair_high_q[d][p];
      end
    end
  end

  // QUEUES
  for (genvar d = 0; d < NumDmaDims; d++) begin : gen_dim
    logic [AxiAddrWidth-1:0] offset_next;
    logic [AxiAddrWidth-1:0] stride_next;
    logic [DmaSizeWidth-1:0] size_m1_next;
    logic                    unit_next;

    assign offset_next  = offset_i[d] + sum_q[d][ParamOffset];
    assign stride_next  = stride_i[d] + sum_q[d][ParamStride];
    assign size_m1_next = size_m1_i[d] + sum_q[d][ParamSize][DmaSizeWidth-1:0];
    // Only dimension 0 packs runs, so only it needs the unit-stride flag
    if (d == 0) begin : gen_unit
      assign unit_next = (sum_q[d][ParamStride] == one_minus_stride_i);
    end else begin : gen_no_unit
      assign unit_next = 1'b0;
    end
    assign fifo_data_in[d] = {offset_next, stride_next, size_m1_next, unit_next};

    lrp_out_fifo #(
        .Width(EntryWidth),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(restart_i),
        .push_i (valid_c_q[d]),
        .data_i (fifo_data_in[d]),
        .pop_i  (pop_i[d]),
        .data_o (fifo_data_out[d]),
        .empty_o(fifo_empty[d]),
        .full_o (fifo_full[d]),
        .count_o(fifo_count[d])
    );

    assign {head_offset_o[d], head_stride_o[d], head_size_m1_o[d], head_unit[d]} = fifo_data_out[d];
  end

  assign head_unit_o = head_unit[0];
  assign ready_o = !(|fifo_empty);

  // ASSERTIONS
  `LRP_ASSERT(PopOnlyReady, |pop_i |-> ready_o, clk_i, rst_ni)
  `LRP_ASSERT(NoOverfill, !(valid_c_q[0] && fifo_count[0] == LevelWidth'(FifoDepth) && !pop_i[0]),
              clk_i, rst_ni)

endmodule
