// Inactive and active stream table of one DMA stream, with the load check.
module lrp_out_table
  import lrp_pkg::*;
#(
    parameter dma_stream_e Stream = StreamHist
) (
    input logic clk_i,
    input logic rst_ni,

    // DESCRIPTOR BEATS
    input  logic             desc_valid_i,
    output logic             desc_ready_o,
    input  dma_desc_t        desc_i,
    input  logic             block_i,
    output logic             result_valid_o,
    output dma_load_result_t result_o,

    // ACTIVATION
    input  logic         activate_i,
    output logic         pending_o,
    output dump_format_e start_format_o, // format a pass starting now takes

    // ACTIVE TABLE
    output logic         [  NumDmaDims-1:0][AxiAddrWidth-1:0] offset_o,
    output logic         [  NumDmaDims-1:0][AxiAddrWidth-1:0] stride_o,
    output logic         [AxiAddrWidth-1:0]                   one_minus_stride_o,
    output logic         [  NumDmaDims-1:0][DmaSizeWidth-1:0] size_m1_o,
    output logic                                              unit_o,
    output logic         [  NumDmaMods-1:0]                   mod_valid_o,
    output dma_mod_t     [  NumDmaMods-1:0]                   mod_o,
    output logic         [             1:0]                   outer_o,
    output dump_format_e                                      format_o
);
  `include "lrp_assert.svh"

  localparam int unsigned DimIndexWidth = $clog2(NumDmaDims);
  localparam bit IsHist = (Stream == StreamHist);

  // One table copy
  typedef struct packed {
    logic [NumDmaDims-1:0][AxiAddrWidth-1:0] offset;
    logic [NumDmaDims-1:0][AxiAddrWidth-1:0] stride;
    logic [AxiAddrWidth-1:0]                 one_minus_stride;  // of dimension 0
    logic [NumDmaDims-1:0][DmaSizeWidth-1:0] size_m1;
    logic                                    unit;              // dimension 0 has stride 1
    logic [NumDmaMods-1:0]                   mod_valid;
    dma_mod_t [NumDmaMods-1:0]               mods;
    logic [2:0]                              num_dims;
    logic [2:0]                              num_mods;
    dump_format_e                            format;
  } table_t;

  // One dimension of size 65,536 and unit stride, so a stream without a load writes its frame
  // contiguously from its base.
  function automatic table_t reset_table();
    table_t t;
    t = '0;
    t.stride[0] = AxiAddrWidth'(1);
    t.size_m1[0] = '1;
    t.unit = 1'b1;
    t.num_dims = 3'd1;
    return t;
  endfunction

  table_t inactive_q;
  table_t active_q;
  logic pending_q;
  logic checking_q;
  logic inner_stride_bad_q;
  logic [NumDmaDims-1:0] offset_odd_q;  // not a multiple of 8 elements
  logic [NumDmaDims-1:0] stride_odd_q;
  logic row_odd_q;
  logic [NumDmaMods-1:0] displacement_odd_q;  // offset or stride modifier
  logic align_bad;
  logic inner_size_bad;
  logic result_valid_q;
  dma_load_result_t result_q;
  logic beat_fire;
  logic [DimIndexWidth-1:0] index;
  dma_reason_e reason;

  assign desc_ready_o = !block_i && !checking_q;
  assign beat_fire = desc_valid_i && desc_ready_o;
  assign index = desc_i.index;

  // RECEIVE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inactive_q         <= reset_table();
      inner_stride_bad_q <= 1'b0;
      offset_odd_q       <= '0;
      stride_odd_q       <= '0;
      row_odd_q          <= 1'b0;
      displacement_odd_q <= '0;
    end else if (beat_fire) begin
      // Unused dimensions have size 1 and never move the address
      if (desc_i.dim_valid) begin
        inactive_q.offset[index]  <= desc_i.dim.offset;
        inactive_q.stride[index]  <= desc_i.dim.stride;
        inactive_q.size_m1[index] <= desc_i.dim.size - 1'b1;
      end else begin
        inactive_q.offset[index]  <= '0;
        inactive_q.stride[index]  <= '0;
        inactive_q.size_m1[index] <= '0;
      end
      inactive_q.mod_valid[index] <= desc_i.mod_valid;
      inactive_q.mods[index]      <= desc_i.mod;
      if (index == '0) begin
        inactive_q.one_minus_stride <= AxiAddrWidth'(1) - desc_i.dim.stride;
        inactive_q.unit             <= desc_i.dim_valid && (desc_i.dim.stride == 32'sd1);
        inner_stride_bad_q          <= (desc_i.dim.stride != 32'sd1);
        row_odd_q                   <= !desc_i.dim_valid || (desc_i.dim.size[2:0] != '0);
      end

      // Alignment of a packed pass, flagged per beat and judged with the count fields
      offset_odd_q[index] <= desc_i.dim_valid && (desc_i.dim.offset[2:0] != '0);
      stride_odd_q[index] <= desc_i.dim_valid && (desc_i.dim.stride[2:0] != '0);
      displacement_odd_q[index] <= desc_i.mod.param inside {ParamOffset, ParamStride} &&
          (desc_i.mod.displacement[2:0] != '0);
      if (desc_i.last) begin
        inactive_q.num_dims <= desc_i.num_dims;
        inactive_q.num_mods <= desc_i.num_mods;
        inactive_q.format   <= IsHist ? desc_i.format : DumpRaw;
      end
    end
  end

  // ROW LENGTH
  // A row of fewer than 8 elements can start at a lane where it needs two iterations, more than
  // one per four elements. A size of 0 stands for 65,536 and passes.
  always_comb begin
    logic [DmaSizeWidth:0] row_length;
    row_length = {1'b0, inactive_q.size_m1[0]} + 1'b1;
    inner_size_bad = (row_length < (DmaSizeWidth + 1)'(MinDumpInnerSize));
  end

  // PACKED ALIGNMENT
  // Every packed beat must fill one 16-byte line, so dimension 0's size, the offsets, the outer
  // strides and the offset and stride displacements are multiples of 8 elements.
  always_comb begin
    align_bad = IsHist && (inactive_q.format == DumpPacked) && row_odd_q;
    for (int d = 0; d < NumDmaDims; d++) begin
      if (3'(d) < inactive_q.num_dims) begin
        align_bad = align_bad || (IsHist && inactive_q.format == DumpPacked && offset_odd_q[d]);
        if (d > 0) begin
          align_bad = align_bad || (IsHist && inactive_q.format == DumpPacked && stride_odd_q[d]);
        end
      end
    end
    for (int m = 0; m < NumDmaMods; m++) begin
      if (inactive_q.mod_valid[m] && 3'(m) < inactive_q.num_mods) begin
        align_bad = align_bad ||
            (IsHist && inactive_q.format == DumpPacked && displacement_odd_q[m]);
      end
    end
  end

  // CHECK
  always_comb begin
    logic target_bad;
    target_bad = (inactive_q.num_mods > 3'(NumDmaMods));
    for (int m = 0; m < NumDmaMods; m++) begin
      if (inactive_q.mod_valid[m]) begin
        if ({1'b0, inactive_q.mods[m].target} >= inactive_q.num_dims) begin
          target_bad = 1'b1;
        end
        if (IsHist && inactive_q.mods[m].target == 2'd0) begin
          target_bad = 1'b1;
        end
      end
    end
    if (inactive_q.num_dims == 3'd0 || inactive_q.num_dims > 3'(NumDmaDims)) begin
      reason = DmaReasonDims;
    end else if (IsHist && inner_stride_bad_q) begin
      reason = DmaReasonInnerStride;
    end else if (IsHist && inner_size_bad) begin
      reason = DmaReasonInnerSize;
    end else if (target_bad) begin
      reason = DmaReasonModTarget;
    end else if (align_bad) begin
      reason = DmaReasonPackedAlign;
    end else begin
      reason = DmaReasonNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q     <= 1'b0;
      result_valid_q <= 1'b0;
      result_q       <= '0;
      pending_q      <= 1'b0;
    end else begin
      checking_q     <= beat_fire && desc_i.last;
      result_valid_q <= checking_q;
      if (checking_q) begin
        result_q.stream  <= Stream;
        result_q.refused <= (reason != DmaReasonNone);
        result_q.reason  <= reason;
      end
      if (activate_i || beat_fire) begin
        pending_q <= 1'b0;
      end else if (checking_q && reason == DmaReasonNone) begin
        pending_q <= 1'b1;
      end
    end
  end

  // ACTIVATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= reset_table();
    end else if (activate_i) begin
      active_q <= inactive_q;
    end
  end

  // A beat of a new load in the same cycle as a pass start cancels the waiting table first,
  // because that beat already overwrites it.
  assign pending_o          = pending_q && !beat_fire;
  assign start_format_o     = pending_o ? inactive_q.format : active_q.format;
  assign format_o           = active_q.format;
  assign result_valid_o     = result_valid_q;
  assign result_o           = result_q;
  assign offset_o           = active_q.offset;
  assign stride_o           = active_q.stride;
  assign one_minus_stride_o = active_q.one_minus_stride;
  assign size_m1_o          = active_q.size_m1;
  assign unit_o             = active_q.unit;
  assign outer_o            = 2'(active_q.num_dims - 3'd1);

  // Invalid modifiers are dropped here, so the sequencer never sees them.
  always_comb begin
    for (int m = 0; m < NumDmaMods; m++) begin
      mod_valid_o[m] = active_q.mod_valid[m] && (3'(m) < active_q.num_mods);
      mod_o[m]       = active_q.mods[m];
    end
  end

  // ASSERTIONS
  `LRP_ASSERT(ActivateOnlyPending, activate_i |-> pending_q, clk_i, rst_ni)
  `LRP_ASSERT(NoBeatWhileBlocked, block_i |-> !beat_fire, clk_i, rst_ni)
  if (!IsHist) begin : gen_points_raw
    `LRP_ASSERT(PointsStayRaw, active_q.format == DumpRaw, clk_i, rst_ni)
  end
  `LRP_ASSERT(ActiveDimsInRange, active_q.num_dims inside {[3'd1 : 3'(NumDmaDims)]}, clk_i, rst_ni)
  `LRP_ASSERT(DescStable, desc_valid_i && !desc_ready_o |=> desc_valid_i && $stable(desc_i), clk_i,
              rst_ni)

endmodule
