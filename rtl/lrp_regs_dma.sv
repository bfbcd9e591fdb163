// DMA control, descriptor staging and load handshake, and DMA status.
module lrp_regs_dma
  import lrp_pkg::*;
  import lrp_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  word_addr_t word_i,
    input  logic       write_i,
    input  word_addr_t read_word_i,
    input  word_t      wdata_i,
    output word_t      read_data_o,
    output logic       load_busy_o,

    // DMA UNIT
    output dma_ctrl_t                              dma_ctrl_o,
    output logic                                   desc_valid_o,
    input  logic                                   desc_ready_i,
    output dma_desc_t                              desc_o,
    input  logic                                   load_result_valid_i,
    input  dma_load_result_t                       load_result_i,
    input  dma_error_t                             dma_error_i,
    input  logic                                   dump_cut_i,
    input  logic             [AgeCounterWidth-1:0] age_lower_hist_i,
    input  logic             [AgeCounterWidth-1:0] age_higher_hist_i,
    input  logic             [AgeCounterWidth-1:0] age_lower_points_i,
    input  logic             [AgeCounterWidth-1:0] age_higher_points_i
);
  `include "lrp_assert.svh"

  localparam int unsigned NumStreams = 2;
  localparam int unsigned NumBeats = NumDmaDims;
  localparam int unsigned BeatIndexWidth = $clog2(NumBeats);
  localparam int unsigned DescCountWidth = 3;
  localparam int unsigned BaseAlignBits = 4;
  localparam int unsigned BaseWidth = AxiAddrWidth - BaseAlignBits;

  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [DescCountWidth-1:0] desc_count_t;

  // CONTROL
  logic                                            hist_enable_q;
  logic                                            points_enable_q;
  logic         [   BaseWidth-1:0]                 hist_base_q;
  logic         [   BaseWidth-1:0]                 points_base_q;

  // STAGING
  dma_stream_e                                     sel_stream_q;
  beat_index_t                                     sel_index_q;
  dma_dim_t     [  NumStreams-1:0][NumDmaDims-1:0] dims_d;
  dma_dim_t     [  NumStreams-1:0][NumDmaDims-1:0] dims_q;
  dma_mod_t     [  NumStreams-1:0][NumDmaMods-1:0] mods_d;
  dma_mod_t     [  NumStreams-1:0][NumDmaMods-1:0] mods_q;
  desc_count_t  [  NumStreams-1:0]                 num_dims_d;
  desc_count_t  [  NumStreams-1:0]                 num_dims_q;
  desc_count_t  [  NumStreams-1:0]                 num_mods_d;
  desc_count_t  [  NumStreams-1:0]                 num_mods_q;
  dump_format_e                                    format_d;  // histogram stream only
  dump_format_e                                    format_q;

  // LOAD
  // The stream's staging entries are copied at the DMA_LOAD write, so firmware may edit them
  // while the beats are still moving.
  logic                                            load_start;
  dma_stream_e                                     load_stream_q;
  dma_dim_t     [  NumDmaDims-1:0]                 load_dims_q;
  dma_mod_t     [  NumDmaMods-1:0]                 load_mods_q;
  desc_count_t                                     load_num_dims_q;
  desc_count_t                                     load_num_mods_q;
  dump_format_e                                    load_format_q;
  beat_index_t                                     beat_index_q;
  logic                                            sending_q;
  logic                                            waiting_q;
  logic                                            beat_accepted;
  logic                                            last_accepted;

  // STATUS
  logic                                            error_q;
  dma_stream_e                                     error_stream_q;
  logic         [             1:0]                 error_resp_q;
  logic         [AxiAddrWidth-1:0]                 error_addr_q;
  logic         [  NumStreams-1:0]                 loaded_q;
  dma_reason_e  [  NumStreams-1:0]                 load_reason_q;
  logic                                            error_clear;
  logic                                            dump_cut_q;
  logic                                            dump_cut_clear;

  assign load_start = write_i && word_i == RegDmaLoad;
  assign error_clear = write_i && word_i == RegDmaStatus && wdata_i[0];
  assign dump_cut_clear = write_i && word_i == RegDmaStatus && wdata_i[DumpCutBit];
  assign beat_accepted = sending_q && desc_ready_i;
  assign last_accepted = beat_accepted && beat_index_q == beat_index_t'(NumBeats - 1);

  // STAGING WRITES
  always_comb begin
    dims_d = dims_q;
    mods_d = mods_q;
    num_dims_d = num_dims_q;
    num_mods_d = num_mods_q;
    format_d = format_q;
    if (write_i) begin
      unique case (word_i)
        RegDimOffset: dims_d[sel_stream_q][sel_index_q].offset = wdata_i;
        RegDimStride: dims_d[sel_stream_q][sel_index_q].stride = wdata_i;
        RegDimSize:   dims_d[sel_stream_q][sel_index_q].size = wdata_i[DmaSizeWidth-1:0];
        RegModCtrl: begin
          mods_d[sel_stream_q][sel_index_q].target = wdata_i[1:0];
          mods_d[sel_stream_q][sel_index_q].param = dma_param_e'(wdata_i[5:4]);
          mods_d[sel_stream_q][sel_index_q].subtract = wdata_i[8];
          mods_d[sel_stream_q][sel_index_q].count = wdata_i[16+:DmaCountWidth];
        end
        RegModDisp:   mods_d[sel_stream_q][sel_index_q].displacement = wdata_i;
        RegDescCount: begin
          num_dims_d[sel_stream_q] = wdata_i[DescCountWidth-1:0];
          num_mods_d[sel_stream_q] = wdata_i[4+:DescCountWidth];
          if (sel_stream_q == StreamHist) begin
            format_d = dump_format_e'(wdata_i[DescFormatBit]);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // CONTROL AND STAGING REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_enable_q <= 1'b0;
      points_enable_q <= 1'b0;
      hist_base_q <= '0;
      points_base_q <= '0;
      sel_stream_q <= StreamHist;
      sel_index_q <= '0;
      dims_q <= '0;
      mods_q <= '0;
      num_dims_q <= '0;
      num_mods_q <= '0;
      format_q <= DumpRaw;
    end else begin
      dims_q <= dims_d;
      mods_q <= mods_d;
      num_dims_q <= num_dims_d;
      num_mods_q <= num_mods_d;
      format_q <= format_d;
      if (write_i && word_i == RegDmaCtrl) begin
        hist_enable_q   <= wdata_i[0];
        points_enable_q <= wdata_i[1];
      end
      if (write_i && word_i == RegDmaHistBase) begin
        hist_base_q <= wdata_i[AxiAddrWidth-1:BaseAlignBits];
      end
      if (write_i && word_i == RegDmaPointsBase) begin
        points_base_q <= wdata_i[AxiAddrWidth-1:BaseAlignBits];
      end
      if (write_i && word_i == RegDescSel) begin
        sel_stream_q <= dma_stream_e'(wdata_i[0]);
        sel_index_q  <= wdata_i[1+:BeatIndexWidth];
      end
    end
  end

  // DESCRIPTOR BEATS
  // The captured set shifts down by one entry per accepted beat, so beat n always sends entry 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_stream_q <= StreamHist;
      load_dims_q <= '0;
      load_mods_q <= '0;
      load_num_dims_q <= '0;
      load_num_mods_q <= '0;
      load_format_q <= DumpRaw;
      beat_index_q <= '0;
      sending_q <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      if (load_start) begin
        load_stream_q <= dma_stream_e'(wdata_i[0]);
        load_dims_q <= dims_q[wdata_i[0]];
        load_mods_q <= mods_q[wdata_i[0]];
        load_num_dims_q <= num_dims_q[wdata_i[0]];
        load_num_mods_q <= num_mods_q[wdata_i[0]];
        load_format_q <= (dma_stream_e'(wdata_i[0]) == StreamHist) ? format_q : DumpRaw;
        beat_index_q <= '0;
        sending_q <= 1'b1;
      end else if (beat_accepted) begin
        load_dims_q <= {dma_dim_t'('0), load_dims_q[NumDmaDims-1:1]};
        load_mods_q <= {dma_mod_t'('0), load_mods_q[NumDmaMods-1:1]};
        beat_index_q <= beat_index_q + 1'b1;
        sending_q <= !last_accepted;
      end
      if (last_accepted) begin
        waiting_q <= 1'b1;
      end else if (load_result_valid_i) begin
        waiting_q <= 1'b0;
      end
    end
  end

  always_comb begin
    desc_o.stream = load_stream_q;
    desc_o.index = beat_index_q;
    desc_o.dim_valid = DescCountWidth'(beat_index_q) < load_num_dims_q;
    desc_o.dim = load_dims_q[0];
    desc_o.mod_valid = DescCountWidth'(beat_index_q) < load_num_mods_q;
    desc_o.mod = load_mods_q[0];
    desc_o.last = beat_index_q == beat_index_t'(NumBeats - 1);
    desc_o.num_dims = load_num_dims_q;
    desc_o.num_mods = load_num_mods_q;
    desc_o.format = load_format_q;
  end

  // STATUS
  // An error or a cut in the cycle of a clearing write keeps its bit set. The address and
  // response are taken only while ERROR is clear, so they describe the first failure since the
  // last clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      error_stream_q <= StreamHist;
      error_resp_q <= '0;
      error_addr_q <= '0;
      loaded_q <= '0;
      load_reason_q <= {NumStreams{DmaReasonNone}};
      dump_cut_q <= 1'b0;
    end else begin
      error_q <= (error_q && !error_clear) || dma_error_i.valid;
      dump_cut_q <= (dump_cut_q && !dump_cut_clear) || dump_cut_i;
      if (dma_error_i.valid && !error_q) begin
        error_stream_q <= dma_error_i.stream;
        error_resp_q   <= dma_error_i.resp;
        error_addr_q   <= dma_error_i.addr;
      end
      if (load_start) begin
        loaded_q[wdata_i[0]] <= 1'b0;
        load_reason_q[wdata_i[0]] <= DmaReasonNone;
      end
      if (load_result_valid_i) begin
        loaded_q[load_result_i.stream] <= !load_result_i.refused;
        load_reason_q[load_result_i.stream] <= load_result_i.refused ? load_result_i.reason
                                                                     : DmaReasonNone;
      end
    end
  end

  // READ DATA
  always_comb begin
    read_data_o = '0;
    unique case (read_word_i)
      RegDmaCtrl: read_data_o[1:0] = {points_enable_q, hist_enable_q};
      RegDmaStatus: begin
        read_data_o[0] = error_q;
        read_data_o[1] = error_stream_q;
        read_data_o[3:2] = error_resp_q;
        read_data_o[4] = loaded_q[StreamHist];
        read_data_o[5] = loaded_q[StreamPoints];
        read_data_o[10:8] = load_reason_q[StreamHist];
        read_data_o[14:12] = load_reason_q[StreamPoints];
        read_data_o[16] = load_busy_o;
        read_data_o[DumpCutBit] = dump_cut_q;
      end
      RegDmaErrAddr: read_data_o = error_addr_q;
      RegDmaHistBase: read_data_o = {hist_base_q, BaseAlignBits'(0)};
      RegDmaPointsBase: read_data_o = {points_base_q, BaseAlignBits'(0)};
      RegDescSel: read_data_o[2:0] = {sel_index_q, sel_stream_q};
      RegDimOffset: read_data_o = dims_q[sel_stream_q][sel_index_q].offset;
      RegDimStride: read_data_o = dims_q[sel_stream_q][sel_index_q].stride;
      RegDimSize: read_data_o[DmaSizeWidth-1:0] = dims_q[sel_stream_q][sel_index_q].size;
      RegModCtrl: begin
        read_data_o[1:0] = mods_q[sel_stream_q][sel_index_q].target;
        read_data_o[5:4] = mods_q[sel_stream_q][sel_index_q].param;
        read_data_o[8] = mods_q[sel_stream_q][sel_index_q].subtract;
        read_data_o[16+:DmaCountWidth] = mods_q[sel_stream_q][sel_index_q].count;
      end
      RegModDisp: read_data_o = mods_q[sel_stream_q][sel_index_q].displacement;
      RegDescCount: begin
        read_data_o[DescCountWidth-1:0] = num_dims_q[sel_stream_q];
        read_data_o[4+:DescCountWidth] = num_mods_q[sel_stream_q];
        read_data_o[DescFormatBit] = (sel_stream_q == StreamHist) ? format_q : DumpRaw;
      end
      RegAgeLowerHist: read_data_o = age_lower_hist_i;
      RegAgeHigherHist: read_data_o = age_higher_hist_i;
      RegAgeLowerPoints: read_data_o = age_lower_points_i;
      RegAgeHigherPoints: read_data_o = age_higher_points_i;
      default: read_data_o = '0;
    endcase
  end

  // OUTPUTS
  assign load_busy_o = sending_q || waiting_q;
  assign desc_valid_o = sending_q;
  assign dma_ctrl_o = '{
          hist_enable: hist_enable_q,
          points_enable: points_enable_q,
          hist_base: {hist_base_q, BaseAlignBits'(0)},
          points_base: {points_base_q, BaseAlignBits'(0)}
      };

  // ASSERTIONS
  `LRP_ASSERT(DescHeldUntilReady,
              desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(desc_o), clk_i, rst_ni)
  `LRP_ASSERT(NoLoadWhileBusy, load_start |-> !load_busy_o, clk_i, rst_ni)
  `LRP_ASSERT(ResultOnlyWhenWaiting, load_result_valid_i |-> waiting_q, clk_i, rst_ni)
  `LRP_ASSERT(ResultMatchesStream, load_result_valid_i |-> load_result_i.stream == load_stream_q,
              clk_i, rst_ni)
  `LRP_ASSERT(NotSendingAndWaiting, !(sending_q && waiting_q), clk_i, rst_ni)
  `LRP_ASSERT(PointsDescRaw,
              desc_valid_o && desc_o.stream == StreamPoints |-> desc_o.format == DumpRaw, clk_i,
              rst_ni)

endmodule
