// Unit testbench of lrp_out with a stream-table model and an AXI4 write memory.
`timescale 1ns / 1ps

module tb_lrp_out;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  localparam int unsigned HistElems = NumChannels * NumBins;
  localparam int unsigned PointElems = NumChannels * NumEchoes;
  localparam int unsigned GroupsPerChannel = NumBins / BinsPerGroup;
  localparam int unsigned MaxFrames = 48;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam logic [31:0] HistBase = 32'h1000_0000;
  localparam logic [31:0] PointsBase = 32'h4000_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.5 clk = ~clk;

  // DUT PORTS
  snapshot_t [NumBuffers-1:0] snapshots;
  frame_flags_t [NumBuffers-1:0] frame_flags;
  frame_shots_t [NumBuffers-1:0] frame_shots;
  logic point_valid;
  logic point_ready;
  point_item_t point;
  logic dump_valid;
  logic dump_ready;
  readout_beat_t dump;
  frame_done_t frame_done;
  dma_ctrl_t dma_ctrl;
  logic desc_valid;
  logic desc_ready;
  dma_desc_t desc;
  logic load_result_valid;
  dma_load_result_t load_result;
  dma_error_t dma_error;
  logic [AgeCounterWidth-1:0] age_lower_hist;
  logic [AgeCounterWidth-1:0] age_higher_hist;
  logic [AgeCounterWidth-1:0] age_lower_points;
  logic [AgeCounterWidth-1:0] age_higher_points;
  logic tvalid;
  logic tready;
  logic [StreamDataWidth-1:0] tdata;
  logic tlast;
  logic awvalid;
  logic awready;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [AxiLenWidth-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;

  lrp_out dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .snapshots_i        (snapshots),
      .frame_flags_i      (frame_flags),
      .frame_shots_i      (frame_shots),
      .point_valid_i      (point_valid),
      .point_ready_o      (point_ready),
      .point_i            (point),
      .dump_valid_i       (dump_valid),
      .dump_ready_o       (dump_ready),
      .dump_i             (dump),
      .frame_done_o       (frame_done),
      .dma_ctrl_i         (dma_ctrl),
      .desc_valid_i       (desc_valid),
      .desc_ready_o       (desc_ready),
      .desc_i             (desc),
      .load_result_valid_o(load_result_valid),
      .load_result_o      (load_result),
      .dma_error_o        (dma_error),
      .age_lower_hist_o   (age_lower_hist),
      .age_higher_hist_o  (age_higher_hist),
      .age_lower_points_o (age_lower_points),
      .age_higher_points_o(age_higher_points),
      .m_axis_tvalid_o    (tvalid),
      .m_axis_tready_i    (tready),
      .m_axis_tdata_o     (tdata),
      .m_axis_tlast_o     (tlast),
      .m_axi_awvalid_o    (awvalid),
      .m_axi_awready_i    (awready),
      .m_axi_awaddr_o     (awaddr),
      .m_axi_awlen_o      (awlen),
      .m_axi_awsize_o     (awsize),
      .m_axi_awburst_o    (awburst),
      .m_axi_wvalid_o     (wvalid),
      .m_axi_wready_i     (wready),
      .m_axi_wdata_o      (wdata),
      .m_axi_wstrb_o      (wstrb),
      .m_axi_wlast_o      (wlast),
      .m_axi_bvalid_i     (bvalid),
      .m_axi_bready_o     (bready),
      .m_axi_bresp_i      (bresp)
  );

  // BOOKKEEPING
  string test_name;
  int unsigned seed;
  longint unsigned cycle = 0;
  bit kill = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    check_cycle <= cycle + 1;
  end

  // BACKPRESSURE SETTINGS, percent ready
  int tready_pct = 70;
  int awready_pct = 60;
  int wready_pct = 70;
  int b_latency_max = 40;
  int dump_gap_pct = 10;
  int point_gap_pct = 30;
  int ue_pct = 0;  // frames with an uncorrectable error
  int ue_frames = 0;
  int ue_channels = 0;
  bit awready_hold = 0;  // address ready held low
  bit tready_hold = 0;  // stream ready held low

  // INPUT START TIMES
  // The point driver normally waits for each channel's dump. Unpaced, it sends the first frame's
  // items point_start_cycles after the frame start, and the dump starts dump_start_cycles after it.
  bit points_unpaced = 0;
  int dump_start_cycles = 0;
  int point_start_cycles = 0;

  // STREAM TABLE MODEL
  typedef struct {
    logic [31:0] offset;
    logic [31:0] stride;
    logic [15:0] size;
  } mdim_t;

  typedef struct {
    bit          valid;
    int          target;
    int          param;
    bit          subtract;
    logic [31:0] displacement;
    logic [15:0] count;
  } mmod_t;

  typedef struct {
    mdim_t dims[4];
    mmod_t mods[4];
    int    num_dims;
    int    num_mods;
    bit    packed_format;  // FORMAT PACKED, histogram stream only
  } mtable_t;

  mtable_t active_table[2];
  mtable_t pending_table[2];
  bit pending_valid[2];
  mtable_t receive_table[2];
  int unsigned applied[2][4];
  longint unsigned model_iterations[2];
  int activations_new = 0;
  int activations_old_race = 0;
  int race_cancel_seen = 0;
  int race_same_cycle_seen = 0;

  function automatic mtable_t default_table();
    mtable_t t;
    for (int d = 0; d < 4; d++) begin
      t.dims[d].offset = 0;
      t.dims[d].stride = 0;
      t.dims[d].size = 1;
      t.mods[d].valid = 0;
      t.mods[d].target = 0;
      t.mods[d].param = 0;
      t.mods[d].subtract = 0;
      t.mods[d].displacement = 0;
      t.mods[d].count = 1;
    end
    t.dims[0].stride = 1;
    t.dims[0].size = 0;
    t.num_dims = 1;
    t.num_mods = 0;
    t.packed_format = 0;
    return t;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < 2; s++) begin
      active_table[s] = default_table();
      pending_valid[s] = 0;
      model_iterations[s] = 0;
      for (int m = 0; m < 4; m++) applied[s][m] = 0;
    end
  endfunction

  function automatic longint unsigned count_of(logic [15:0] count);
    return (count == 0) ? 65536 : count;
  endfunction

  // Parameter of one dimension after the applications recorded so far
  function automatic logic [31:0] effective(int s, int d, int p);
    logic [63:0] value;
    value = (p == 0) ? active_table[s].dims[d].offset :
        (p == 1) ? active_table[s].dims[d].stride : {16'h0, active_table[s].dims[d].size};
    for (int m = 0; m < 4; m++) begin
      mmod_t md = active_table[s].mods[m];
      if (md.valid && m < active_table[s].num_mods && md.target == d && md.param == p) begin
        logic [63:0] delta;
        delta = 64'(applied[s][m]) * 64'(md.displacement);
        value = md.subtract ? value - delta : value + delta;
      end
    end
    return value[31:0];
  endfunction

  function automatic longint unsigned effective_size(int s, int d);
    logic [15:0] size16;
    size16 = effective(s, d, 2) & 32'hFFFF;
    return (size16 == 0) ? 65536 : size16;
  endfunction

  function automatic void apply_mods(int s, int d);
    for (int m = 0; m < 4; m++) begin
      mmod_t md = active_table[s].mods[m];
      if (md.valid && m < active_table[s].num_mods && md.target == d) begin
        applied[s][m] = (longint'(applied[s][m]) + 1 == count_of(md.count)) ? 0 : applied[s][m] + 1;
      end
    end
  endfunction

  // EXPECTED BURSTS
  class exp_burst;
    int stream;
    int frame;
    int pass_id;
    logic [31:0] addr;
    int len;
    int last_element;  // index of the burst's last element in the pass
    logic [AxiDataWidth-1:0] data[16];
    logic [AxiStrbWidth-1:0] strb[16];
  endclass

  exp_burst exp_q[2][$];
  bit pass_aborted[2][int];
  int pass_count[2];
  bit frame_dma_error[MaxFrames];

  typedef struct {
    logic [27:0] line;
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    int last_element;
  } mbeat_t;

  // Frame contents
  logic [15:0] hist_values[MaxFrames][];
  logic [63:0] slot_values[MaxFrames][];

  // PACKED REFERENCE
  // The packed image of a frame, written from the format's description field by field: a bit
  // string filled from bit 0 of each beat, every field least significant bit first.
  logic [127:0] packed_image[MaxFrames][$];
  int packed_length[MaxFrames];
  bit frame_packed[MaxFrames];  // format the model gave the frame at its pass start
  bit frame_cut[MaxFrames];
  logic [127:0] reference_beat;
  int reference_position;

  function automatic void reference_put(int k, logic [31:0] value, int width);
    for (int i = 0; i < width; i++) begin
      reference_beat[reference_position] = value[i];
      reference_position++;
      if (reference_position == 128) begin
        packed_image[k].push_back(reference_beat);
        reference_beat = '0;
        reference_position = 0;
      end
    end
  endfunction

  function automatic void reference_pad(int k);
    if (reference_position != 0) begin
      packed_image[k].push_back(reference_beat);
      reference_beat = '0;
      reference_position = 0;
    end
  endfunction

  function automatic void pack_reference(int k);
    logic [127:0] header;
    logic [255:0] shift_bits;
    logic [127:0] trailer;
    packed_image[k].delete();
    reference_beat = '0;
    reference_position = 0;

    header = '0;
    header[7:0] = 8'd1;
    header[15:8] = frames[k].cfg_id;
    header[47:16] = 32'(k + 100);
    header[48] = frames[k].profile_b;
    header[49] = frames[k].binning;
    header[51:50] = frames[k].adapt;
    header[52] = frames[k].spatial;
    header[53] = frames[k].pileup;
    header[54] = frames[k].fine_pileup;
    header[58:56] = frames[k].bin_shift;
    header[61:60] = frames[k].zoom_shift;
    header[79:64] = 16'd64;
    header[95:80] = 16'd1024;
    header[111:96] = frames[k].shots;
    packed_image[k].push_back(header);
    header = '0;
    for (int i = 0; i < 8; i++) header[16*i+:16] = frames[k].fired[i];
    packed_image[k].push_back(header);
    shift_bits = '0;
    for (int c = 0; c < NumChannels; c++) shift_bits[4*c+:3] = frames[k].shifts[c];
    packed_image[k].push_back(shift_bits[127:0]);
    packed_image[k].push_back(shift_bits[255:128]);

    for (int c = 0; c < NumChannels; c++) begin
      for (int g = 0; g < 64; g++) begin
        logic [15:0] all = '0;
        int width = 0;
        for (int i = 0; i < 16; i++) all |= hist_values[k][c*NumBins+g*16+i];
        for (int b = 0; b < 16; b++) if (all[b]) width = b + 1;
        reference_put(k, 32'(width), 5);
        for (int i = 0; i < 16; i++) reference_put(k, 32'(hist_values[k][c*NumBins+g*16+i]), width);
      end
      reference_pad(k);
    end

    trailer = '0;
    trailer[7:0] = 8'd1;
    trailer[15:8] = frames[k].cfg_id;
    trailer[47:16] = 32'(k + 100);
    trailer[63:48] = 16'(packed_image[k].size() + 1);
    packed_image[k].push_back(trailer);
    packed_length[k] = packed_image[k].size();
  endfunction

  // One pass of stream s over frame k, walked index by index as the stream table describes it
  function automatic void model_pass(int s, int k, logic [31:0] base);
    automatic int esize = (s == 0) ? 2 : 8;
    automatic int lanes = 16 / esize;
    automatic bit packed_pass = (s == 0) && active_table[0].packed_format;
    automatic int elements = (s == 0) ? HistElems : PointElems;
    automatic int outer = active_table[s].num_dims - 1;
    longint unsigned index[4];
    mbeat_t beats[$];
    mbeat_t beat;
    automatic bit beat_open = 0;
    automatic int row = 0;
    automatic int beat_row = -1;
    automatic bit beat_unit = 0;
    automatic longint unsigned iterations = 0;
    logic [31:0] previous_address;
    automatic int pass_id = pass_count[s]++;
    exp_burst burst;

    pass_aborted[s][pass_id] = 0;
    for (int d = 0; d < 4; d++) index[d] = 0;
    if (s == 0) begin
      frame_packed[k] = packed_pass;
      frame_cut[k] = 0;
    end
    if (packed_pass) begin
      pack_reference(k);
      elements = 8 * packed_length[k];
    end

    for (int e = 0; e < elements; e++) begin
      logic [63:0] sum = 0;
      logic [31:0] address;
      logic [63:0] value;
      bit unit;
      bit carry;
      int lane;
      for (int d = 0; d <= outer; d++) begin
        sum = sum + 64'(effective(s, d, 0)) + 64'(index[d]) * 64'(effective(s, d, 1));
      end
      address = base + 32'(sum) * esize;
      value = packed_pass ? 64'(packed_image[k][e/8][(e%8)*16+:16]) :
          (s == 0) ? 64'(hist_values[k][e]) : slot_values[k][e];
      unit = (effective(s, 0, 1) == 32'd1);
      lane = (address[3:0]) / esize;

      // An iteration covers one element, or with unit stride the part of a row in one line
      if (!(beat_open && unit && beat_unit && beat_row == row && beat.line == address[31:4])) begin
        iterations++;
      end
      beat_row  = row;
      beat_unit = unit;

      // A beat takes elements while each lands right after the previous one in the same line
      if (!(beat_open && address == previous_address + esize && beat.line == address[31:4])) begin
        if (beat_open) beats.push_back(beat);
        beat_open = 1;
        beat.line = address[31:4];
        beat.data = '0;
        beat.strb = '0;
      end
      previous_address = address;
      for (int b = 0; b < esize; b++) begin
        beat.data[(lane*esize+b)*8+:8] = value[b*8+:8];
        beat.strb[lane*esize+b] = 1'b1;
      end
      beat.last_element = e;

      // Advance the index vector, applying modifiers on each dimension that wraps
      carry = 1;
      for (int d = 0; d <= outer && carry; d++) begin
        index[d]++;
        if (index[d] == effective_size(s, d)) begin
          index[d] = 0;
          apply_mods(s, d);
          if (d == 0) row++;
        end else begin
          carry = 0;
        end
      end
      if (carry) begin
        // A packed frame longer than the pattern is cut
        if (packed_pass && e < elements - 1) frame_cut[k] = 1;
        break;
      end
      if (e == elements - 1) begin
        apply_mods(s, outer);
      end
    end
    if (beat_open) beats.push_back(beat);
    model_iterations[s] += iterations;

    // Greedy bursts of consecutive lines within one 4 KB page
    burst = null;
    foreach (beats[i]) begin
      if (burst != null && beats[i].line == 28'(burst.addr[31:4] + burst.len + 1) &&
          burst.len < 15 && beats[i].line[7:0] != 0) begin
        burst.len++;
      end else begin
        if (burst != null) exp_q[s].push_back(burst);
        burst = new();
        burst.stream = s;
        burst.frame = k;
        burst.pass_id = pass_id;
        burst.addr = {beats[i].line, 4'h0};
        burst.len = 0;
      end
      burst.data[burst.len] = beats[i].data;
      burst.strb[burst.len] = beats[i].strb;
      burst.last_element = beats[i].last_element;
    end
    if (burst != null) exp_q[s].push_back(burst);
  endfunction

  // LOAD CHECK MODEL
  // A packed load must put every beat of 8 elements in one line. Size displacements are free.
  function automatic bit packed_aligned(mtable_t t);
    if (count_of(t.dims[0].size) % 8 != 0) return 0;
    for (int d = 0; d < t.num_dims; d++) begin
      if (t.dims[d].offset % 8 != 0) return 0;
      if (d > 0 && t.dims[d].stride % 8 != 0) return 0;
    end
    for (int m = 0; m < t.num_mods && m < 4; m++) begin
      if (t.mods[m].valid && t.mods[m].param != 2 && t.mods[m].displacement % 8 != 0) return 0;
    end
    return 1;
  endfunction

  // Histogram rows need at least 8 elements, a size of 0 standing for 65,536
  function automatic bit rows_keep_up(mtable_t t);
    return count_of(t.dims[0].size) >= 8;
  endfunction

  function automatic dma_reason_e expected_reason(int s, mtable_t t);
    automatic bit target_bad = (t.num_mods > 4);
    for (int m = 0; m < 4; m++) begin
      if (t.mods[m].valid) begin
        if (t.mods[m].target >= t.num_dims) target_bad = 1;
        if (s == 0 && t.mods[m].target == 0) target_bad = 1;
      end
    end
    if (t.num_dims < 1 || t.num_dims > 4) return DmaReasonDims;
    if (s == 0 && t.dims[0].stride != 32'd1) return DmaReasonInnerStride;
    if (s == 0 && !rows_keep_up(t)) return DmaReasonInnerSize;
    if (target_bad) return DmaReasonModTarget;
    if (s == 0 && t.packed_format && !packed_aligned(t)) return DmaReasonPackedAlign;
    return DmaReasonNone;
  endfunction

  // FRAMES
  typedef struct {
    cfg_id_t cfg_id;
    logic profile_b;
    logic dump;
    logic dma_hist;
    logic dma_points;
    frame_flags_t flags;
    int echo_count[NumChannels];
    // Header fields of a packed dump
    logic binning;
    logic [1:0] adapt;
    logic spatial;
    logic pileup;
    logic fine_pileup;
    logic [2:0] bin_shift;
    logic [1:0] zoom_shift;
    logic [15:0] shots;
    logic [2:0] shifts[NumChannels];
    logic [15:0] fired[8];
  } frame_cfg_t;

  frame_cfg_t frames[MaxFrames];
  point_item_t echoes[MaxFrames][NumChannels][NumEchoes];
  bit channel_ue[MaxFrames][NumChannels];
  int num_frames;
  bit started[MaxFrames];
  bit dump_released[MaxFrames];
  int dump_beats_sent[MaxFrames];
  longint unsigned dump_first_cycle[MaxFrames];
  int dump_cycles[MaxFrames];
  localparam int unsigned DumpSlackCycles = 64;
  bit dump_finished[MaxFrames];
  bit done_seen[MaxFrames];
  bit trailer_seen[MaxFrames];
  int next_trailer_frame;
  int next_done_frame;
  int race_start[MaxFrames];  // cycles from the last load's first beat to the first dump word
  longint unsigned race_start_cycle[MaxFrames];
  bit race_load[MaxFrames];
  bit race_twice[MaxFrames];
  logic [63:0] expected_stream[$];
  int expected_stream_frame[$];

  function automatic point_record_t make_record(int k, point_item_t it);
    point_record_t r;
    r = '0;
    r.windowed = it.windowed;
    r.pileup_clamped = it.pileup_clamped;
    r.saturated = it.saturated;
    r.cfg_id = frames[k].cfg_id;
    r.echo = it.echo;
    r.channel = it.channel;
    r.confidence = it.confidence;
    r.intensity = it.intensity;
    r.distance = it.distance;
    return r;
  endfunction

  function automatic void prepare_frame(int k, int max_echoes, int echo_pct);
    hist_values[k] = new[HistElems];
    slot_values[k] = new[PointElems];
    for (int i = 0; i < HistElems; i++) hist_values[k][i] = 16'($urandom);
    for (int i = 0; i < PointElems; i++) slot_values[k][i] = '1;
    frames[k].cfg_id = 8'(k * 7 + 3);
    frames[k].profile_b = k[0];
    frames[k].flags = frame_flags_t'({3'($urandom_range(7)), 1'b0});
    if (ue_pct != 0 && $urandom_range(99) < ue_pct) begin
      frames[k].flags.ue = 1'b1;
      ue_frames++;
    end
    // Header fields follow the frame index here, and packed tests draw them at random
    frames[k].binning = k[1];
    frames[k].adapt = 2'(k % 3);
    frames[k].spatial = k[2];
    frames[k].pileup = k[0];
    frames[k].fine_pileup = k[1];
    frames[k].bin_shift = 3'(k);
    frames[k].zoom_shift = 2'(k + 1);
    frames[k].shots = 16'(1000 + k);
    for (int c = 0; c < NumChannels; c++) frames[k].shifts[c] = 3'(c + k);
    for (int i = 0; i < 8; i++) frames[k].fired[i] = 16'((1000 + k) >> i);
    for (int c = 0; c < NumChannels; c++) begin
      automatic int n = 0;
      if (max_echoes > 0 && percent_chance(echo_pct)) n = $urandom_range(max_echoes, 1);
      // A flagged channel reports no echoes, only its channel end with the flag
      channel_ue[k][c] = frames[k].flags.ue && $urandom_range(3) == 0;
      if (channel_ue[k][c]) begin
        n = 0;
        ue_channels++;
      end
      frames[k].echo_count[c] = n;
      for (int e = 0; e < n; e++) begin
        point_item_t it;
        it = '0;
        it.kind = ItemEcho;
        it.buffer = buffer_t'(k % 2);
        it.channel = channel_t'(c);
        it.echo = echo_t'(e);
        it.distance = distance_t'($urandom);
        it.intensity = 16'($urandom);
        it.confidence = 8'($urandom);
        it.windowed = 1'($urandom);
        it.window = 1'($urandom);
        it.saturated = 1'($urandom);
        it.pileup_clamped = 1'($urandom);
        it.echo_count = 3'(n);
        echoes[k][c][e] = it;
        slot_values[k][c*4+e] = make_record(k, it);
      end
    end
  endfunction

  // DESCRIPTOR DRIVER
  task automatic load(int s, mtable_t t, int gap_pct);
    for (int i = 0; i < 4; i++) begin
      dma_desc_t d;
      while (gap_pct > 0 && percent_chance(gap_pct)) @(negedge clk);
      d = '0;
      d.stream = dma_stream_e'(s);
      d.index = 2'(i);
      d.dim_valid = (i < t.num_dims);
      d.dim.offset = t.dims[i].offset;
      d.dim.stride = t.dims[i].stride;
      d.dim.size = t.dims[i].size;
      d.mod_valid = (i < t.num_mods);
      d.mod.target = 2'(t.mods[i].target);
      d.mod.param = dma_param_e'(t.mods[i].param);
      d.mod.subtract = t.mods[i].subtract;
      d.mod.displacement = t.mods[i].displacement;
      d.mod.count = t.mods[i].count;
      d.last = (i == 3);
      d.num_dims = 3'(t.num_dims);
      d.num_mods = 3'(t.num_mods);
      d.format = t.packed_format ? DumpPacked : DumpRaw;
      desc_valid = 1'b1;
      desc = d;
      #0.1;
      while (!desc_ready && !kill) begin
        @(negedge clk);
        #0.1;
      end
      @(negedge clk);
      desc_valid = 1'b0;
      if (kill) return;
    end
    while (!load_result_valid && !kill) @(negedge clk);
    @(negedge clk);
  endtask

  // DESCRIPTOR AND PASS MONITOR
  int load_results_seen = 0;
  int load_refusals_seen = 0;
  int refusal_reasons[dma_reason_e];
  bit hist_frame_open;
  bit points_frame_open;

  always @(posedge clk) begin
    if (rst_n && !kill) begin
      // Load results come first, then cancelling beats, then pass starts, as in one cycle
      if (load_result_valid && load_result.stream == StreamHist && sweep_frame >= 0) begin
        sweep_result_cycle[sweep_frame] = cycle;
      end
      if (load_result_valid) begin
        automatic int s = int'(load_result.stream);
        automatic dma_reason_e reason = expected_reason(s, receive_table[s]);
        load_results_seen++;
        check(load_result.refused == (reason != DmaReasonNone) && load_result.reason == reason,
              $sformatf(
              "load result stream %0d refused %0d reason %0d, expected reason %0d",
              s,
              load_result.refused,
              load_result.reason,
              reason
              ));
        if (reason == DmaReasonNone) begin
          pending_table[s] = receive_table[s];
          pending_valid[s] = 1;
        end else begin
          load_refusals_seen++;
          refusal_reasons[reason]++;
        end
      end
      if (desc_valid && desc_ready) begin
        automatic int s = int'(desc.stream);
        automatic int i = int'(desc.index);
        if (pending_valid[s] && s == 0 && dump_valid && dump_ready && !hist_frame_open &&
            frames[buffer_frame[dump.buffer]].dump && frames[buffer_frame[dump.buffer]].dma_hist) begin
          race_cancel_seen++;
        end
        pending_valid[s] = 0;
        receive_table[s].dims[i].offset = desc.dim.offset;
        receive_table[s].dims[i].stride = desc.dim.stride;
        receive_table[s].dims[i].size = desc.dim.size;
        if (!desc.dim_valid) begin
          receive_table[s].dims[i].offset = 0;
          receive_table[s].dims[i].stride = 0;
          receive_table[s].dims[i].size   = 1;
        end
        receive_table[s].mods[i].valid = desc.mod_valid;
        receive_table[s].mods[i].target = int'(desc.mod.target);
        receive_table[s].mods[i].param = int'(desc.mod.param);
        receive_table[s].mods[i].subtract = desc.mod.subtract;
        receive_table[s].mods[i].displacement = desc.mod.displacement;
        receive_table[s].mods[i].count = desc.mod.count;
        if (desc.last) begin
          receive_table[s].num_dims = int'(desc.num_dims);
          receive_table[s].num_mods = int'(desc.num_mods);
          receive_table[s].packed_format = (s == 0) && (desc.format == DumpPacked);
        end
      end
      if (dump_valid && dump_ready) begin
        automatic int k = buffer_frame[dump.buffer];
        if (frames[k].dump && frames[k].dma_hist && !hist_frame_open) begin
          hist_start_cycle[k] = cycle;
          if (race_load[k] && load_result_valid && load_result.stream == StreamHist) begin
            race_same_cycle_seen++;
          end
          start_pass(0, k, dma_ctrl.hist_base);
        end
        if (frames[k].dump && frames[k].dma_hist) hist_frame_open = !dump.last_in_frame;
      end
      if (point_valid && point_ready) begin
        automatic int k = buffer_frame[point.buffer];
        if (frames[k].dma_points && !points_frame_open) begin
          start_pass(1, k, dma_ctrl.points_base);
        end
        if (frames[k].dma_points) points_frame_open = (point.kind != ItemFrameEnd);
      end
    end
  end

  int buffer_frame[NumBuffers];

  // LOAD SWEEP
  // A frame's load is placed so that its result lands a chosen number of cycles from the
  // frame's first dump word. The load's own latency is measured on the frames before.
  localparam int unsigned SweepReach = 20;
  localparam int unsigned SweepSettle = 80;
  localparam int unsigned SweepDumpDelay = 40;
  bit sweep_load[MaxFrames];
  int sweep_frame = -1;
  longint sweep_result_cycle[MaxFrames];
  longint hist_start_cycle[MaxFrames];
  bit sweep_seen[int];
  int sweep_latency = 6;

  function automatic int sweep_offset(int k);
    return int'(sweep_result_cycle[k] - hist_start_cycle[k]);
  endfunction

  // A load that lands after its frame's start is still waiting at the next start, which claims it
  // and holds the descriptor port for a few cycles. Positive and negative offsets therefore
  // alternate, so that every positive offset is tried on a start that claims nothing.
  bit sweep_previous_late = 0;

  function automatic int sweep_next_target();
    for (int o = -int'(SweepReach); o <= int'(SweepReach); o++) begin
      if (!sweep_seen.exists(o) && (o <= 0) == sweep_previous_late) return o;
    end
    for (int o = -int'(SweepReach); o <= int'(SweepReach); o++) begin
      if (!sweep_seen.exists(o)) return o;
    end
    return $urandom_range(2 * SweepReach) - int'(SweepReach);
  endfunction

  function automatic void start_pass(int s, int k, logic [31:0] base);
    if (pending_valid[s]) begin
      active_table[s]  = pending_table[s];
      pending_valid[s] = 0;
      for (int m = 0; m < 4; m++) applied[s][m] = 0;
      if ((race_load[k] || sweep_load[k]) && s == 0) activations_new++;
    end else if (race_load[k] && s == 0) begin
      activations_old_race++;
    end
    model_pass(s, k, {base[31:4], 4'h0});
  endfunction

  // FRAME STARTER
  task automatic frame_starter();
    for (int k = 0; k < num_frames && !kill; k++) begin
      int b = k % 2;
      while (!kill && k >= 2 && !done_seen[k-2]) @(negedge clk);
      if (kill) return;
      snapshots[b].valid = 1'b1;
      snapshots[b].cfg_id = frames[k].cfg_id;
      snapshots[b].profile_b = frames[k].profile_b;
      snapshots[b].frame_number = 32'(k + 100);
      snapshots[b].dump = frames[k].dump;
      snapshots[b].dma_hist = frames[k].dma_hist;
      snapshots[b].dma_points = frames[k].dma_points;
      snapshots[b].binning = binning_e'(frames[k].binning);
      snapshots[b].profile.adapt = adapt_e'(frames[k].adapt);
      snapshots[b].profile.spatial = frames[k].spatial;
      snapshots[b].profile.pileup_enable = frames[k].pileup;
      snapshots[b].profile.fine_pileup = frames[k].fine_pileup;
      snapshots[b].profile.bin_shift = frames[k].bin_shift;
      snapshots[b].profile.zoom_shift = frames[k].zoom_shift;
      snapshots[b].profile.shots = frames[k].shots;
      for (int c = 0; c < NumChannels; c++) snapshots[b].shifts[c] = frames[k].shifts[c];
      for (int i = 0; i < 8; i++) frame_shots[b].fired[i] = frames[k].fired[i];
      frame_flags[b]  = frames[k].flags;
      buffer_frame[b] = k;
      @(negedge clk);
      started[k] = 1;
      frame_hook(k);
      if (!race_load[k] && !sweep_load[k]) dump_released[k] = 1;
    end
  endtask

  // Per-test actions at a frame start, such as loads
  mtable_t hook_table[MaxFrames][2];
  bit hook_load[MaxFrames][2];

  task automatic frame_hook(int k);
    for (int s = 0; s < 2; s++) begin
      if (hook_load[k][s]) begin
        if (sweep_load[k] && s == 0) begin
          int target;
          int load_delay;
          while (!kill && k > 0 && !dump_finished[k-1]) @(negedge clk);
          repeat (SweepSettle) @(negedge clk);
          target = sweep_next_target();
          load_delay = int'(SweepDumpDelay) + target - sweep_latency;
          if (load_delay < 0) load_delay = 0;
          sweep_frame = k;
          fork
            begin
              repeat (load_delay) @(negedge clk);
              load(s, hook_table[k][s], 0);
            end
            begin
              repeat (SweepDumpDelay) @(negedge clk);
              dump_released[k] = 1;
            end
          join
          while (!kill && dump_beats_sent[k] == 0) @(negedge clk);
          repeat (4) @(negedge clk);
          $display(
              "tb_lrp_out %s: frame %0d load lead %0d, target %0d, result %0d cycles from the first word",
              test_name, k, load_delay - int'(SweepDumpDelay), target, sweep_offset(k));
          // The load's latency, measured where no claimed table held the descriptor port
          if (!sweep_previous_late || sweep_offset(k) <= 0) begin
            sweep_latency = sweep_offset(k) - (load_delay - int'(SweepDumpDelay));
          end
          sweep_seen[sweep_offset(k)] = 1;
          sweep_previous_late = (sweep_offset(k) > 0);
        end else if (race_load[k] && s == 0) begin
          // Start from an idle packer, so that the first dump word is taken in the cycle it is
          // offered and the race does not depend on the random stalls before it.
          while (!kill && k > 0 && !dump_finished[k-1]) @(negedge clk);
          while (!kill && !dump_ready) @(negedge clk);

          // The dump driver compares the start cycle with the cycle count, which changes only at
          // the rising edge, so the order of processes at one falling edge cannot move it.
          if (!race_twice[k]) begin
            race_start_cycle[k] = cycle + longint'(race_start[k]);
            dump_released[k] = 1;
          end
          fork
            begin
              load(s, hook_table[k][s], 0);
              // A second load right behind the first cancels it with its first beat
              if (race_twice[k]) begin
                mtable_t t = hook_table[k][s];
                t.mods[0].displacement = t.mods[0].displacement + 32'h100;
                t.dims[0].offset = t.dims[0].offset + 16;
                load(s, t, 0);
              end
            end
            begin
              // The second load's first beat follows the first load's result by one cycle
              if (race_twice[k]) begin
                while (!kill && !(load_result_valid && load_result.stream == StreamHist)) begin
                  @(negedge clk);
                end
                race_start_cycle[k] = cycle + 1 + longint'(race_start[k]);
                dump_released[k] = 1;
              end
            end
          join
        end else begin
          load(s, hook_table[k][s], 30);
        end
      end
    end
  endtask

  // DUMP DRIVER
  task automatic dump_driver();
    for (int k = 0; k < num_frames && !kill; k++) begin
      while (!kill && !(dump_released[k] && (k == 0 || dump_finished[k-1]) &&
                        (!race_load[k] || cycle >= race_start_cycle[k]))) begin
        @(negedge clk);
      end
      if (k == 0) repeat (dump_start_cycles) @(negedge clk);
      for (int c = 0; c < NumChannels && !kill; c++) begin
        for (int g = 0; g < GroupsPerChannel && !kill; g++) begin
          readout_beat_t beat;
          if (!(race_load[k] && c == 0 && g == 0)) begin
            while (percent_chance(dump_gap_pct)) @(negedge clk);
          end
          beat = '0;
          beat.buffer = buffer_t'(k % 2);
          beat.channel = channel_t'(c);
          beat.group = group_t'(g);
          for (int i = 0; i < BinsPerGroup; i++) begin
            beat.counts[i] = hist_values[k][c*NumBins+g*BinsPerGroup+i];
          end
          beat.last_in_channel = (g == GroupsPerChannel - 1);
          beat.last_in_frame = beat.last_in_channel && (c == NumChannels - 1);
          dump_valid = 1'b1;
          dump = beat;
          if (c == 0 && g == 0) dump_first_cycle[k] = cycle;
          #0.1;
          while (!dump_ready && !kill) begin
            @(negedge clk);
            #0.1;
          end
          @(negedge clk);
          dump_valid = 1'b0;
          dump_beats_sent[k]++;
        end
      end
      dump_finished[k] = 1;
      dump_cycles[k]   = int'(cycle - dump_first_cycle[k]);
    end
  endtask

  // POINT DRIVER
  task automatic send_item(point_item_t it);
    while (percent_chance(point_gap_pct)) @(negedge clk);
    point_valid = 1'b1;
    point = it;
    #0.1;
    while (!point_ready && !kill) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    point_valid = 1'b0;
  endtask

  task automatic point_driver();
    for (int k = 0; k < num_frames && !kill; k++) begin
      point_item_t it;
      if (points_unpaced) begin
        while (!kill && !(started[k] && (k == 0 || trailer_queued(k - 1)))) @(negedge clk);
        if (k == 0) repeat (point_start_cycles) @(negedge clk);
      end else begin
        while (!kill &&
               !(dump_beats_sent[k] > 0 && (k == 0 || trailer_queued(k - 1)))) begin @(negedge clk);
            end
      end
      for (int c = 0; c < NumChannels && !kill; c++) begin
        while (!kill && !points_unpaced && dump_beats_sent[k] < (c + 1) * GroupsPerChannel) begin
          @(negedge clk);
        end
        for (int e = 0; e < frames[k].echo_count[c] && !kill; e++) begin
          send_item(echoes[k][c][e]);
        end
        it = '0;
        it.kind = ItemChannelEnd;
        it.buffer = buffer_t'(k % 2);
        it.channel = channel_t'(c);
        it.echo_count = 3'(frames[k].echo_count[c]);
        it.ue = channel_ue[k][c];
        if (!kill) send_item(it);
      end
      it = '0;
      it.kind = ItemFrameEnd;
      it.buffer = buffer_t'(k % 2);
      if (!kill) send_item(it);
      points_sent_frames++;
    end
  endtask

  int points_sent_frames = 0;

  function automatic bit trailer_queued(int k);
    return points_sent_frames > k;
  endfunction

  // POINT STREAM CHECK
  int expected_points[MaxFrames];
  int frame_records_seen;
  bit done_last_cycle = 0;
  int paired_dones = 0;  // frame done in two consecutive cycles

  always @(posedge clk) begin
    if (rst_n && !kill) begin
      tready <= !tready_hold && percent_chance(tready_pct);
      if (tvalid && tready) begin
        automatic int k = next_trailer_frame;
        if (k >= num_frames) begin
          check(0, "stream record after the last frame");
        end else if (!tlast) begin
          int c;
          int e;
          automatic point_record_t r = point_record_t'(tdata);
          c = int'(r.channel);
          e = int'(r.echo);
          check(tdata == 64'(make_record(k, echoes[k][c][e])) && e < frames[k].echo_count[c],
                $sformatf("frame %0d record %h unexpected", k, tdata));
          check(frame_records_seen == record_index(k, c, e), $sformatf(
                "frame %0d record for channel %0d echo %0d out of order", k, c, e));
          frame_records_seen++;
        end else begin
          logic [63:0] t;
          t = '0;
          t[63] = 1'b1;
          t[31:0] = 32'(k + 100);
          t[39:32] = frames[k].cfg_id;
          t[48:40] = 9'(total_points(k));
          t[49] = frames[k].flags.dropped;
          t[50] = frames[k].flags.saturated;
          t[51] = frames[k].flags.ingress_error;
          t[52] = frames[k].profile_b;
          t[53] = frames[k].dump;
          t[54] = frame_dma_error[k];
          t[55] = frame_cut[k];
          t[56] = frames[k].flags.ue;
          check(tdata == 64'(t), $sformatf("frame %0d trailer %h, expected %h", k, tdata, t));
          check(frame_records_seen == total_points(k), $sformatf(
                "frame %0d trailer after %0d of %0d records", k, frame_records_seen, total_points(k)
                ));
          check(frame_bursts_left(k) == 0, $sformatf(
                "frame %0d trailer with %0d bursts unanswered", k, frame_bursts_left(k)));
          trailer_seen[k] = 1;
          frame_records_seen = 0;
          next_trailer_frame++;
        end
      end
      if (frame_done.valid) begin
        automatic int k = next_done_frame;
        check(
            k < num_frames && trailer_seen[k] && frame_done.buffer == buffer_t'(k % 2) &&
                  frame_done.point_count == 9'(total_points(
            k)) && frame_done.dma_error == frame_dma_error[k], $sformatf(
            "frame done %0d buffer %0d count %0d error %0d",
            k,
            frame_done.buffer,
            frame_done.point_count,
            frame_done.dma_error
            ));
        if (k < num_frames) check_dump_result(k);
        done_seen[k] = 1;
        next_done_frame++;
        if (done_last_cycle) paired_dones++;
      end
      done_last_cycle = frame_done.valid;
    end else begin
      tready <= 1'b0;
    end
  end

  // Dump fields of frame completion; frames that the histogram stream did not write read zero
  function automatic void check_dump_result(int k);
    automatic bit written = frames[k].dump && frames[k].dma_hist;
    automatic int length = !written ? 0 : frame_packed[k] ? packed_length[k] : 8192;
    check(
        frame_done.dump_written == written &&
          frame_done.dump_format == (written && frame_packed[k] ? DumpPacked : DumpRaw) &&
          frame_done.dump_cut == (written && frame_cut[k]) &&
          int'(frame_done.dump_length) == length,
        $sformatf(
        "frame done %0d dump written %0d format %0d cut %0d length %0d, expected %0d %0d %0d %0d",
        k,
        frame_done.dump_written,
        frame_done.dump_format,
        frame_done.dump_cut,
        frame_done.dump_length,
        written,
        frame_packed[k],
        frame_cut[k],
        length
        ));
    if (written && frame_packed[k]) packed_frames_done++;
    if (written && frame_cut[k]) cut_frames_done++;
  endfunction

  int packed_frames_done = 0;
  int cut_frames_done = 0;

  function automatic int total_points(int k);
    int n = 0;
    for (int c = 0; c < NumChannels; c++) n += frames[k].echo_count[c];
    return n;
  endfunction

  function automatic int record_index(int k, int c, int e);
    int n = 0;
    for (int i = 0; i < c; i++) n += frames[k].echo_count[i];
    return n + e;
  endfunction

  // AXI4 WRITE MEMORY
  typedef struct {
    logic [31:0]     addr;
    int              len;
    longint unsigned raised;  // cycle in which AWVALID rose
  } aw_t;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } w_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
    int              stream;
    int              frame;
    int              pass_id;
    logic [31:0]     addr;
  } b_t;

  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  int outstanding = 0;
  int w_beats_in_burst = 0;
  logic [31:0] bad_lo = '1;
  logic [31:0] bad_hi = '1;
  logic [1:0] bad_resp = 2'b10;
  int errors_returned = 0;
  int bursts_checked = 0;
  dma_error_t expected_errors[$];
  logic [7:0] memory[logic [31:0]];
  logic [31:0] aw_order[$];  // accepted addresses, in order
  longint unsigned aw_raised = 0;
  longint unsigned abort_cycle[2][int];  // error response of an aborted pass
  int late_bursts[2][int];  // bursts of an aborted pass whose address rose after the response
  int bursts_after_error[2][int];  // bursts of an aborted pass completed after the response

  // Error under an address stall: the address ready is held from the failing burst's address,
  // and the failing response is held until the test lets it go
  bit stall_test = 0;
  bit stall_armed = 0;
  bit stall_waiting = 0;  // address ready held since the failing burst's address
  bit hold_error_response = 0;
  longint stall_error_cycle = -1;
  longint stall_ready_cycle = -1;  // first address taken after the stall
  int stall_held_bursts;
  int stall_pass;

  function automatic int frame_bursts_left(int k);
    int n = 0;
    for (int s = 0; s < 2; s++) begin
      foreach (exp_q[s][i]) begin
        if (exp_q[s][i].frame == k && !pass_aborted[s][exp_q[s][i].pass_id]) n++;
      end
    end
    foreach (b_q[i]) if (b_q[i].frame == k) n++;
    return n;
  endfunction

  // Protocol: payload held while waiting
  logic aw_wait_q;
  logic w_wait_q;
  logic t_wait_q;
  logic [AxiAddrWidth-1:0] awaddr_q;
  logic [AxiLenWidth-1:0] awlen_q;
  logic [AxiDataWidth-1:0] wdata_q;
  logic wlast_q;
  logic [63:0] tdata_q;
  logic tlast_q;

  always @(posedge clk) begin
    if (rst_n && !kill) begin
      if (aw_wait_q) check(awvalid && awaddr == awaddr_q && awlen == awlen_q, "AW changed");
      if (w_wait_q) check(wvalid && wdata == wdata_q && wlast == wlast_q, "W changed");
      if (t_wait_q) check(tvalid && tdata == tdata_q && tlast == tlast_q, "stream changed");
    end
    aw_wait_q <= rst_n && awvalid && !awready;
    w_wait_q  <= rst_n && wvalid && !wready;
    t_wait_q  <= rst_n && tvalid && !tready;
    awaddr_q  <= awaddr;
    awlen_q   <= awlen;
    wdata_q   <= wdata;
    wlast_q   <= wlast;
    tdata_q   <= tdata;
    tlast_q   <= tlast;
  end

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && !aw_wait_q) aw_raised = cycle;
      if (awvalid && awready) begin
        aw_t a;
        if (stall_waiting) begin
          stall_ready_cycle = cycle;
          stall_waiting = 0;
        end
        if (stall_armed && bad_lo >= {awaddr[31:4], 4'h0} &&
            bad_lo < {awaddr[31:4] + 28'(awlen) + 28'd1, 4'h0}) begin
          awready_hold  = 1;
          stall_armed   = 0;
          stall_waiting = 1;
        end
        a.addr   = awaddr;
        a.len    = int'(awlen);
        a.raised = aw_raised;
        check(awsize == 3'd4 && awburst == 2'd1 && awaddr[3:0] == 0 && awlen < 16, $sformatf(
              "AW size %0d burst %0d addr %h len %0d", awsize, awburst, awaddr, awlen));
        check((awaddr[11:4] + awlen) < 256, $sformatf("burst at %h crosses 4 KB", awaddr));
        aw_q.push_back(a);
        aw_order.push_back(a.addr);
        outstanding++;
        check(outstanding <= AxiMaxOutstanding, $sformatf("%0d outstanding", outstanding));
      end
      if (wvalid && wready) begin
        w_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        w_q.push_back(w);
      end
      if (bvalid && bready) begin
        automatic b_t b = b_q.pop_front();
        outstanding--;
        if (b.resp[1]) begin
          dma_error_t x;
          x.valid  = 1'b1;
          x.stream = dma_stream_e'(b.stream);
          x.resp   = b.resp;
          x.addr   = b.addr;
          expected_errors.push_back(x);
          abort_cycle[b.stream][b.pass_id] = cycle;
          late_bursts[b.stream][b.pass_id] = 0;
          bursts_after_error[b.stream][b.pass_id] = 0;
          if (stall_test && stall_error_cycle < 0) begin
            stall_error_cycle = cycle;
            stall_held_bursts = held_bursts(b.stream, b.pass_id, b.frame);
            stall_pass = b.pass_id;
          end
        end
      end
      complete_bursts();
      awready <= percent_chance(awready_pct) && !awready_hold;
      wready  <= percent_chance(wready_pct);
      if (b_q.size() > 0 && b_q[0].due <= cycle && !(hold_error_response && b_q[0].resp[1])) begin
        bvalid <= 1'b1;
        bresp  <= b_q[0].resp;
      end else begin
        bvalid <= 1'b0;
      end
    end
    if (dma_error.valid && rst_n && !kill) begin
      dma_error_t x;
      if (expected_errors.size() == 0) begin
        check(0, "DMA error report without an error response");
      end else begin
        x = expected_errors.pop_front();
        check(dma_error.stream == x.stream && dma_error.resp == x.resp && dma_error.addr == x.addr,
              $sformatf(
              "DMA error report stream %0d resp %0d addr %h",
              dma_error.stream,
              dma_error.resp,
              dma_error.addr
              ));
      end
    end
  end

  // A burst is checked once its address and all its beats have arrived
  function automatic void complete_bursts();
    while (aw_q.size() > 0) begin
      int  n = -1;
      aw_t a = aw_q[0];
      foreach (w_q[i]) begin
        if (w_q[i].last) begin
          n = i + 1;
          break;
        end
      end
      if (n < 0 && w_q.size() <= a.len + 1) return;
      check(n == a.len + 1, $sformatf("burst at %h has %0d beats for AWLEN %0d", a.addr, n, a.len));
      if (n < 0) n = a.len + 1;
      check_burst(a, n);
      aw_q.pop_front();
      for (int i = 0; i < n; i++) void'(w_q.pop_front());
    end
  endfunction

  function automatic void check_burst(aw_t a, int n);
    int s = (a.addr >= PointsBase) ? 1 : 0;
    exp_burst x;
    b_t b;
    bit bad = 0;
    // A stream issues its bursts in order, and after the error response at most one more burst of
    // the aborted pass raises its address. Any other burst ends the aborted pass, even where the
    // next pass writes an address that the aborted pass would have reached later.
    while (exp_q[s].size() > 0 && pass_aborted[s][exp_q[s][0].pass_id]) begin
      automatic int p = exp_q[s][0].pass_id;
      if (aborted_burst_due(s, a)) break;
      while (exp_q[s].size() > 0 && exp_q[s][0].pass_id == p) void'(exp_q[s].pop_front());
    end
    if (exp_q[s].size() == 0) begin
      check(0, $sformatf("unexpected burst at %h", a.addr));
      return;
    end
    x = exp_q[s].pop_front();
    if (abort_cycle[s].exists(x.pass_id)) begin
      if (a.raised > abort_cycle[s][x.pass_id]) late_bursts[s][x.pass_id]++;
      bursts_after_error[s][x.pass_id]++;
    end
    bursts_checked++;
    check(x.addr == a.addr && x.len == a.len, $sformatf(
          "stream %0d burst %h len %0d, expected %h len %0d", s, a.addr, a.len, x.addr, x.len));
    for (int i = 0; i < n && i <= x.len; i++) begin
      bit ok = (w_q[i].strb == x.strb[i]);
      for (int j = 0; j < AxiStrbWidth; j++) begin
        if (x.strb[i][j] && w_q[i].data[j*8+:8] != x.data[i][j*8+:8]) ok = 0;
      end
      check(ok, $sformatf("stream %0d burst %h beat %0d data", s, a.addr, i));
    end
    for (int i = 0; i <= a.len; i++) begin
      if ({a.addr[31:4] + 28'(i), 4'h0} >= bad_lo && {a.addr[31:4] + 28'(i), 4'h0} < bad_hi) begin
        bad = 1;
      end
    end
    b.due = cycle + $urandom_range(b_latency_max);
    b.resp = bad ? bad_resp : 2'b00;
    b.stream = s;
    b.frame = x.frame;
    b.pass_id = x.pass_id;
    b.addr = a.addr;
    if (b_q.size() > 0 && b.due < b_q[b_q.size()-1].due) b.due = b_q[b_q.size()-1].due;
    b_q.push_back(b);
    if (bad) begin
      // One failing burst per test, so later passes over the same slot write normally
      bad_lo = '1;
      bad_hi = '1;
      pass_aborted[s][x.pass_id] = 1;
      frame_dma_error[x.frame] = 1;
      errors_returned++;
    end else begin
      for (int i = 0; i <= a.len; i++) begin
        for (int j = 0; j < AxiStrbWidth; j++) begin
          if (w_q[i].strb[j]) memory[{a.addr[31:4]+28'(i), 4'h0}+j] = w_q[i].data[j*8+:8];
        end
      end
    end
  endfunction

  function automatic bit aborted_burst_due(int s, aw_t a);
    automatic int p = exp_q[s][0].pass_id;
    if (exp_q[s][0].addr != a.addr) return 0;
    if (!abort_cycle[s].exists(p) || a.raised <= abort_cycle[s][p]) return 1;
    return late_bursts[s][p] == 0;
  endfunction

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_lrp_out %s: watchdog after %0d cycles", test_name, WatchdogCycles);
    $error("watchdog expired");
    $fatal(1);
  end

  // TABLE HELPERS
  function automatic mtable_t table_1d(logic [31:0] offset, logic [31:0] stride, logic [15:0] size);
    mtable_t t = default_table();
    t.dims[0].offset = offset;
    t.dims[0].stride = stride;
    t.dims[0].size = size;
    t.num_dims = 1;
    return t;
  endfunction

  function automatic mtable_t rotation_table();
    mtable_t t = default_table();
    t.dims[0].offset = 0;
    t.dims[0].stride = 1;
    t.dims[0].size = 1024;
    t.dims[1].offset = 0;
    t.dims[1].stride = 1024;
    t.dims[1].size = 64;
    t.mods[0].valid = 1;
    t.mods[0].target = 1;
    t.mods[0].param = 0;
    t.mods[0].subtract = 0;
    t.mods[0].displacement = 65536;
    t.mods[0].count = 4;
    t.num_dims = 2;
    t.num_mods = 1;
    return t;
  endfunction

  function automatic mtable_t random_table(int s);
    mtable_t t = default_table();
    t.num_dims = $urandom_range(4, 1);
    t.num_mods = $urandom_range(4, 0);
    for (int d = 0; d < 4; d++) begin
      t.dims[d].offset = $urandom_range(64);
      t.dims[d].stride = percent_chance(50) ? 1 : $urandom_range(31);
      t.dims[d].size   = $urandom_range(d == 0 ? 40 : 6, 1);
      if (d >= t.num_dims) begin
        t.dims[d].offset = 0;
        t.dims[d].stride = 0;
        t.dims[d].size   = 1;
      end
    end
    if (s == 0) begin
      t.dims[0].stride = 1;
      t.dims[0].size   = $urandom_range(1024, 8);
      t.dims[0].offset = $urandom_range(1000);
      for (int d = 1; d < 4; d++) t.dims[d].stride = $urandom_range(4096);
    end
    for (int m = 0; m < 4; m++) begin
      t.mods[m].valid = (m < t.num_mods);
      t.mods[m].target = (s == 0 && t.num_dims > 1) ? $urandom_range(t.num_dims - 1, 1) :
          $urandom_range(t.num_dims - 1);
      t.mods[m].param = $urandom_range(2);
      if (s == 0 && t.mods[m].param == 1 && percent_chance(50)) t.mods[m].param = 0;
      t.mods[m].subtract = percent_chance(30) && t.mods[m].param == 2;
      t.mods[m].displacement = $urandom_range(64);
      t.mods[m].count = $urandom_range(5);
    end
    if (s == 0 && t.num_dims == 1) t.num_mods = 0;
    for (int m = t.num_mods; m < 4; m++) t.mods[m].valid = 0;
    return t;
  endfunction

  // RUN
  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    point_valid = 1'b0;
    dump_valid = 1'b0;
    desc_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic clear_run_state();
    for (int k = 0; k < MaxFrames; k++) begin
      started[k] = 0;
      dump_released[k] = 0;
      dump_beats_sent[k] = 0;
      dump_finished[k] = 0;
      done_seen[k] = 0;
      trailer_seen[k] = 0;
      frame_dma_error[k] = 0;
      frame_packed[k] = 0;
      frame_cut[k] = 0;
      sweep_load[k] = 0;
      race_load[k] = 0;
      race_twice[k] = 0;
      hook_load[k][0] = 0;
      hook_load[k][1] = 0;
    end
    next_trailer_frame = 0;
    next_done_frame = 0;
    frame_records_seen = 0;
    points_sent_frames = 0;
    buffer_frame[0] = 0;
    buffer_frame[1] = 0;
    hist_frame_open = 0;
    points_frame_open = 0;
    exp_q[0].delete();
    exp_q[1].delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    expected_errors.delete();
    aw_order.delete();
    outstanding = 0;
  endtask

  task automatic run_frames();
    fork
      frame_starter();
      dump_driver();
      point_driver();
    join
    while (!kill && next_done_frame < num_frames) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  task automatic final_checks();
    for (int s = 0; s < 2; s++) begin
      int left = 0;
      foreach (exp_q[s][i]) if (!pass_aborted[s][exp_q[s][i].pass_id]) left++;
      check(left == 0, $sformatf("stream %0d has %0d expected bursts never written", s, left));
    end
    check(aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 && outstanding == 0,
          "memory model not idle at the end");
    check(expected_errors.size() == 0, "error responses without a DMA error report");
    check(64'(age_lower_hist) == model_iterations[0], $sformatf(
          "AGE_LOWER_HIST %0d, model %0d", age_lower_hist, model_iterations[0]));
    check(64'(age_lower_points) == model_iterations[1], $sformatf(
          "AGE_LOWER_POINTS %0d, model %0d", age_lower_points, model_iterations[1]));
    check(age_higher_hist == 0 && age_higher_points == 0, $sformatf(
          "AGE_HIGHER %0d %0d", age_higher_hist, age_higher_points));
  endtask

  function automatic void set_frames(int n, bit dump_all, bit hist, bit points, int max_echoes,
                                     int echo_pct);
    num_frames = n;
    for (int k = 0; k < n; k++) begin
      frames[k].dump = dump_all;
      frames[k].dma_hist = hist;
      frames[k].dma_points = points;
      prepare_frame(k, max_echoes, echo_pct);
    end
  endfunction

  // Bytes of the memory image, little endian
  function automatic logic [15:0] memory_half(logic [31:0] addr);
    logic [15:0] v;
    v[7:0]  = memory.exists(addr) ? memory[addr] : 8'hxx;
    v[15:8] = memory.exists(addr + 1) ? memory[addr+1] : 8'hxx;
    return v;
  endfunction

  // TESTS
  task automatic test_rotation();
    load(0, rotation_table(), 20);
    load(1, table_1d(0, 1, 256), 20);
    set_frames(6, 1, 1, 1, 4, 40);
    run_frames();
    // Frames 2 to 5 are the last writers of the four slots
    for (int k = 2; k < 6; k++) begin
      int slot = k % 4;
      bit ok = 1;
      for (int i = 0; i < HistElems; i += 997) begin
        if (memory_half(HistBase + 32'(slot * 131072 + i * 2)) !== hist_values[k][i]) ok = 0;
      end
      check(ok, $sformatf("slot %0d does not hold frame %0d", slot, k));
    end
  endtask

  task automatic test_short_long();
    mtable_t hist_short = rotation_table();
    mtable_t points_long = default_table();
    hist_short.dims[1].size = 16;
    // A row start off the line grid makes bursts meet 4 KB boundaries and shared lines
    hist_short.dims[0].offset = 43;
    points_long.dims[0].stride = 1;
    points_long.dims[0].size = 96;
    points_long.dims[1].stride = 128;
    points_long.dims[1].size = 5;
    points_long.mods[0].valid = 1;
    points_long.mods[0].target = 1;
    points_long.mods[0].param = 0;
    points_long.mods[0].displacement = 1024;
    points_long.mods[0].count = 3;
    points_long.num_dims = 2;
    points_long.num_mods = 1;
    load(0, hist_short, 0);
    load(1, points_long, 0);
    set_frames(5, 1, 1, 1, 3, 50);
    run_frames();
  endtask

  task automatic test_load_race();
    set_frames(14, 1, 1, 1, 2, 20);
    for (int k = 0; k < 14; k++) begin
      mtable_t t = rotation_table();
      t.mods[0].displacement = 32'(65536 + 4096 * k);
      t.dims[0].offset = 32'(8 * k);
      hook_table[k][0] = t;
      hook_load[k][0] = 1;
      race_load[k] = 1;
      race_twice[k] = (k >= 6);
      race_start[k] = (k < 6) ? 3 + k : k - 6;
    end
    run_frames();
    $display(
        "tb_lrp_out %s: %0d new, %0d old, %0d cancelled in the start cycle, %0d results in it",
        test_name, activations_new, activations_old_race, race_cancel_seen, race_same_cycle_seen);
    check(activations_new > 0 && activations_old_race > 0 && race_cancel_seen > 0, $sformatf(
          "race outcomes: %0d new, %0d old, %0d cancelled in the start cycle",
          activations_new,
          activations_old_race,
          race_cancel_seen
          ));
    check(race_same_cycle_seen > 0, "no load result in a pass start cycle");
  endtask

  task automatic test_refused();
    mtable_t bad_stride = rotation_table();
    mtable_t bad_size = rotation_table();
    mtable_t bad_target = rotation_table();
    mtable_t bad_dims = rotation_table();
    mtable_t bad_short = rotation_table();
    mtable_t quad_rows = rotation_table();
    mtable_t full_frame = table_1d(0, 1, 0);
    bad_stride.dims[0].stride = 2;
    // Rows of 6 starting at lane 4 cross a line; rows of 3 never keep up
    bad_size.dims[0].size = 6;
    bad_size.dims[0].offset = 4;
    bad_short.dims[0].size = 3;
    bad_target.mods[0].target = 0;
    bad_dims.num_dims = 5;
    // Rows of 4 are refused however they lie, and a size of 0 is 65,536 elements
    quad_rows.dims[0].size = 4;
    quad_rows.dims[0].offset = 4;
    quad_rows.dims[1].stride = 12;
    quad_rows.dims[1].size = 0;
    quad_rows.num_mods = 0;
    load(0, rotation_table(), 10);
    set_frames(9, 1, 1, 0, 2, 30);
    hook_table[1][0] = bad_stride;
    hook_load[1][0]  = 1;
    hook_table[2][0] = bad_size;
    hook_load[2][0]  = 1;
    hook_table[3][0] = bad_target;
    hook_load[3][0]  = 1;
    hook_table[4][0] = bad_dims;
    hook_load[4][0]  = 1;
    hook_table[5][0] = bad_short;
    hook_load[5][0]  = 1;
    hook_table[6][0] = quad_rows;
    hook_load[6][0]  = 1;
    hook_table[7][0] = full_frame;
    hook_load[7][0]  = 1;
    run_frames();
    check(load_refusals_seen == 6, $sformatf("%0d refusals", load_refusals_seen));
    check(load_results_seen == 8, $sformatf("%0d load results", load_results_seen));
  endtask

  task automatic test_slverr();
    load(0, rotation_table(), 0);
    load(1, table_1d(0, 1, 256), 0);
    set_frames(6, 1, 1, 1, 3, 40);
    // Frame 1 lands in slot 1; fail a line in the middle of its dump
    bad_lo   = HistBase + 32'h0002_0000 + 32'h0000_8000;
    bad_hi   = bad_lo + 32'h10;
    bad_resp = 2'b10;
    run_frames();
    check(errors_returned >= 1 && frame_dma_error[1] && !frame_dma_error[2], $sformatf(
          "errors %0d", errors_returned));
    for (int k = 2; k < 6; k++) begin
      int slot = k % 4;
      bit ok = 1;
      for (int i = 0; i < HistElems; i += 1009) begin
        if (memory_half(HistBase + 32'(slot * 131072 + i * 2)) !== hist_values[k][i]) ok = 0;
      end
      check(ok, $sformatf("slot %0d does not hold frame %0d after the error", slot, k));
    end
  endtask

  task automatic test_decerr_points();
    load(1, table_1d(0, 1, 256), 0);
    set_frames(4, 0, 1, 1, 4, 60);
    bad_lo   = PointsBase + 32'h200;
    bad_hi   = bad_lo + 32'h10;
    bad_resp = 2'b11;
    run_frames();
    check(errors_returned >= 1, "no error returned");
  endtask

  // Each point pass starts 40 rows above the one before, so the pass after an error writes a line
  // that the aborted pass would have reached later.
  task automatic test_decerr_overlap();
    mtable_t t = default_table();
    logic [63:0] first_row[2];
    t.dims[0].size = 2;
    t.dims[1].stride = 8;
    t.dims[1].size = 128;
    t.mods[0].valid = 1;
    t.mods[0].target = 1;
    t.mods[0].param = 0;
    t.mods[0].displacement = 320;
    t.mods[0].count = 4;
    t.num_dims = 2;
    t.num_mods = 1;
    load(1, t, 0);
    set_frames(3, 0, 1, 1, 4, 60);
    bad_lo   = PointsBase + 32'h80;
    bad_hi   = bad_lo + 32'h10;
    bad_resp = 2'b11;
    run_frames();
    check(errors_returned == 1 && frame_dma_error[0] && !frame_dma_error[1], $sformatf(
          "errors %0d", errors_returned));

    // Frame 1 starts on a row of frame 0 past its failing line, below frame 2
    for (int e = 0; e < 2; e++) begin
      for (int h = 0; h < 4; h++) begin
        first_row[e][16*h+:16] = memory_half(PointsBase + 32'h0a00 + 32'(8 * e + 2 * h));
      end
    end
    check(first_row[0] === slot_values[1][0] && first_row[1] === slot_values[1][1], $sformatf(
          "line %h holds %h %h, not frame 1", PointsBase + 32'h0a00, first_row[1], first_row[0]));
  endtask

  // ERROR UNDER AN ADDRESS STALL
  // Frame k fails a line in the middle of stream k % 2's pass, SLVERR or DECERR by pairs of
  // frames, and the last two frames are clean. The address ready is held low from the failing
  // burst's address for StallCycles, so the unit holds several bursts of the pass, and then the
  // failing response and the address ready are let go a lead of -3 to +3 cycles apart.
  localparam int unsigned StallCycles = 200;
  localparam int unsigned StallLeads = 7;
  localparam int unsigned StallEvents = 2 * StallLeads;
  localparam int unsigned MinHeldBursts = 4;

  int point_slots_taken[MaxFrames];  // point slots of the frame that the unit has taken
  int event_pass[StallEvents];
  int event_held[StallEvents];
  longint event_error_cycle[StallEvents];
  longint event_ready_cycle[StallEvents];

  always @(posedge clk) begin
    if (rst_n && !kill && point_valid && point_ready) begin
      automatic int k = buffer_frame[point.buffer];
      automatic int n = NumEchoes * int'(point.channel) + int'(point.echo) + 1;
      if (point.kind == ItemChannelEnd) n = NumEchoes * (int'(point.channel) + 1);
      if (point.kind == ItemFrameEnd) n = PointElems;
      if (n > point_slots_taken[k]) point_slots_taken[k] = n;
    end
  end

  // Bursts of pass p whose elements the unit has all taken and whose address it has not handed
  // over yet
  function automatic int held_bursts(int s, int p, int k);
    automatic int taken = (s == 0) ? BinsPerGroup * dump_beats_sent[k] : point_slots_taken[k];
    int n = 0;
    foreach (exp_q[s][i]) if (exp_q[s][i].pass_id == p && exp_q[s][i].last_element < taken) n++;
    foreach (aw_q[i]) if (address_stream(aw_q[i].addr) == s) n--;
    return n;
  endfunction

  // Rows of 8 elements 16 apart, one beat and one burst each, in four slots of 16,384 elements
  function automatic mtable_t stall_hist_table();
    mtable_t t = rotation_table();
    t.dims[0].size = 8;
    t.dims[1].stride = 16;
    t.dims[1].size = 512;
    t.mods[0].displacement = 16384;
    return t;
  endfunction

  // Every fourth element, one burst each, in four slots of 1,024 elements
  function automatic mtable_t stall_points_table();
    mtable_t t = table_1d(0, 4, 256);
    t.mods[0].valid = 1;
    t.mods[0].target = 0;
    t.mods[0].param = 0;
    t.mods[0].subtract = 0;
    t.mods[0].displacement = 1024;
    t.mods[0].count = 4;
    t.num_mods = 1;
    return t;
  endfunction

  function automatic logic [31:0] stall_slot(int s, int k);
    return (s == 0) ? HistBase + 32'((k % 4) * 32768) : PointsBase + 32'((k % 4) * 8192);
  endfunction

  task automatic stall_event(int k);
    automatic int s = k % 2;
    automatic int lead = k / 2 - int'(StallLeads / 2);
    while (!kill && !started[k]) @(negedge clk);
    bad_lo = stall_slot(s, k) + ((s == 0) ? 32'h2000 : 32'h1000);
    bad_hi = bad_lo + 32'h10;
    bad_resp = ((k / 2) % 2 == 0) ? 2'b10 : 2'b11;
    stall_error_cycle = -1;
    stall_ready_cycle = -1;
    hold_error_response = 1;
    stall_armed = 1;
    while (!kill && !stall_waiting) @(negedge clk);
    repeat (StallCycles) @(negedge clk);

    if (lead >= 0) begin
      hold_error_response = 0;
      repeat (lead) @(negedge clk);
      awready_hold = 0;
    end else begin
      awready_hold = 0;
      repeat (-lead) @(negedge clk);
      hold_error_response = 0;
    end
    while (!kill && (stall_error_cycle < 0 || stall_ready_cycle < 0)) @(negedge clk);
    event_pass[k] = stall_pass;
    event_held[k] = stall_held_bursts;
    event_error_cycle[k] = stall_error_cycle;
    event_ready_cycle[k] = stall_ready_cycle;
  endtask

  // A clean pass is checked in its slot at its frame done, before the slot is written again
  function automatic void check_stall_slot(int s, int k);
    bit ok = 1;
    if (s == 0) begin
      for (int e = 0; e < 4096; e++) begin
        automatic logic [31:0] addr = stall_slot(0, k) + 32'(2 * (16 * (e / 8) + e % 8));
        if (memory_half(addr) !== hist_values[k][e]) ok = 0;
      end
    end else begin
      for (int e = 0; e < int'(PointElems); e++) begin
        for (int h = 0; h < 4; h++) begin
          automatic logic [31:0] addr = stall_slot(1, k) + 32'(32 * e + 2 * h);
          if (memory_half(addr) !== slot_values[k][e][16*h+:16]) ok = 0;
        end
      end
    end
    check(ok, $sformatf("stream %0d slot %0d does not hold frame %0d", s, k % 4, k));
  endfunction

  task automatic test_error_stall();
    awready_pct = 100;
    dump_gap_pct = 0;
    point_gap_pct = 0;
    points_unpaced = 1;
    stall_test = 1;
    load(0, stall_hist_table(), 0);
    load(1, stall_points_table(), 0);
    set_frames(StallEvents + 2, 1, 1, 1, 4, 60);
    fork
      run_frames();
      for (int k = 0; k < StallEvents && !kill; k++) stall_event(k);
      for (int k = 0; k < StallEvents + 2 && !kill; k++) begin
        while (!kill && !done_seen[k]) @(negedge clk);
        for (int s = 0; s < 2; s++) begin
          if (k >= StallEvents || s != k % 2) check_stall_slot(s, k);
        end
      end
    join

    // A second burst of an aborted pass raised after the response has already failed in
    // check_burst, as an unexpected burst or against the next pass, so the count is only shown
    check(errors_returned == StallEvents, $sformatf(
          "%0d error responses for %0d failing lines", errors_returned, StallEvents));
    for (int k = 0; k < StallEvents; k++) begin
      automatic int s = k % 2;
      automatic int p = event_pass[k];
      $display(
          "tb_lrp_out %s: frame %0d stream %0d resp %0d: %0d bursts held at the response, address taken %0d cycles from it, %0d bursts of the pass completed after it, %0d raised after it",
          test_name, k, s, ((k / 2) % 2 == 0) ? 2 : 3, event_held[k],
          event_ready_cycle[k] - event_error_cycle[k], bursts_after_error[s][p], late_bursts[s][p]);
      check(frame_dma_error[k] && abort_cycle[s].exists(p), $sformatf(
            "frame %0d stream %0d has no error", k, s));
      check(event_held[k] >= int'(MinHeldBursts), $sformatf(
            "frame %0d: the unit held %0d bursts of the pass at the response", k, event_held[k]));
    end
  endtask

  task automatic test_empty();
    set_frames(4, 0, 1, 1, 0, 0);
    frames[1].dma_points = 0;
    frames[2].dump = 1;
    run_frames();
  endtask

  task automatic test_age();
    mtable_t t = default_table();
    // Single-element rows with a modifier on every rollover stress the prepared parameters
    t.dims[0].offset = 3;
    t.dims[0].stride = 5;
    t.dims[0].size = 1;
    t.dims[1].stride = 2;
    t.dims[1].size = 1;
    t.dims[2].stride = 17;
    t.dims[2].size = 3;
    t.dims[3].stride = 64;
    t.dims[3].size = 200;
    t.mods[0].valid = 1;
    t.mods[0].target = 1;
    t.mods[0].param = 0;
    t.mods[0].displacement = 1;
    t.mods[0].count = 3;
    t.mods[1].valid = 1;
    t.mods[1].target = 0;
    t.mods[1].param = 1;
    t.mods[1].displacement = 2;
    t.mods[1].count = 2;
    t.mods[2].valid = 1;
    t.mods[2].target = 1;
    t.mods[2].param = 2;
    t.mods[2].subtract = 0;
    t.mods[2].displacement = 0;
    t.mods[2].count = 0;
    t.num_dims = 4;
    t.num_mods = 3;
    tready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    b_latency_max = 4;
    load(1, t, 0);
    set_frames(3, 0, 1, 1, 4, 80);
    run_frames();
  endtask

  task automatic test_random();
    set_frames(12, 0, 1, 1, 4, 30);
    // One failing line near the start of either stream's region, hit when a pattern reaches it
    bad_lo   = (percent_chance(50) ? HistBase : PointsBase) + 32'($urandom_range(16'h3FF)) * 16;
    bad_hi   = bad_lo + 16;
    bad_resp = percent_chance(50) ? 2'b10 : 2'b11;
    for (int k = 0; k < 12; k++) begin
      frames[k].dump = percent_chance(75);
      frames[k].dma_hist = percent_chance(90);
      frames[k].dma_points = percent_chance(80);
      for (int s = 0; s < 2; s++) begin
        hook_load[k][s]  = percent_chance(60);
        hook_table[k][s] = random_table(s);
      end
    end
    run_frames();
  endtask

  // Dump beats offered every cycle with the AXI slave always ready
  task automatic throughput_frames(bit short_rows);
    mtable_t rows = rotation_table();
    dump_gap_pct = 0;
    tready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    b_latency_max = 60;
    if (short_rows) begin
      // Rows of 8 elements that start mid-line need two beats and a burst each
      rows.dims[0].size = 8;
      rows.dims[0].offset = 4;
      rows.dims[1].stride = 8;
      rows.dims[1].size = 8192;
      rows.num_mods = 0;
    end
    load(0, rows, 0);
    set_frames(4, 1, 1, 1, 4, 30);
    run_frames();
    for (int k = 0; k < 4; k++) begin
      $display("tb_lrp_out %s: frame %0d dump of %0d beats took %0d cycles", test_name, k,
               HistElems / BinsPerGroup, dump_cycles[k]);
      check(dump_cycles[k] <= HistElems / BinsPerGroup + DumpSlackCycles, $sformatf(
            "frame %0d dump took %0d cycles for %0d beats",
            k,
            dump_cycles[k],
            HistElems / BinsPerGroup
            ));
    end
  endtask

  // Rows of 13 elements from an odd offset, 16 contiguous rows then a gap of 3 elements, with the
  // dump offered every cycle and responses up to 60 cycles late
  task automatic test_odd_rows();
    mtable_t rows = default_table();
    dump_gap_pct = 0;
    tready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    b_latency_max = 60;
    rows.dims[0].offset = 5;
    rows.dims[0].stride = 1;
    rows.dims[0].size = 13;
    rows.dims[1].stride = 13;
    rows.dims[1].size = 16;
    rows.dims[2].stride = 211;
    rows.dims[2].size = 0;
    rows.num_dims = 3;
    load(0, rows, 0);
    set_frames(3, 1, 1, 1, 4, 30);
    run_frames();
    for (int k = 0; k < 3; k++) begin
      bit ok = 1;
      $display("tb_lrp_out %s: frame %0d dump of %0d beats took %0d cycles", test_name, k,
               HistElems / BinsPerGroup, dump_cycles[k]);
      check(dump_cycles[k] <= HistElems / BinsPerGroup + DumpSlackCycles, $sformatf(
            "frame %0d dump took %0d cycles", k, dump_cycles[k]));
      // Every frame overwrites the same slots, so the image holds the last frame
      if (k == 2) begin
        for (int i = 0; i < HistElems; i += 37) begin
          automatic int row = i / 13;
          automatic int element = 5 + (row / 16) * 211 + (row % 16) * 13 + i % 13;
          if (memory_half(HistBase + 32'(element * 2)) !== hist_values[k][i]) ok = 0;
        end
        check(ok, "odd rows: memory image does not hold the last frame");
      end
    end
  endtask

  // Write ready on under a third of cycles fills the beat buffer, so the burst stage refuses
  // beats and the packer must hold them in its output and second registers. The random test's
  // address ready fills the address skid register behind a waiting address.
  int pack_hold_cycles = 0;
  int pack_skid_cycles = 0;
  int aw_skid_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_dma.u_hist.u_pack.out_valid_q && !dut.u_dma.u_hist.u_pack.out_ready_i) begin
      pack_hold_cycles++;
    end
    if (rst_n && dut.u_dma.u_hist.u_pack.skid_valid_q) pack_skid_cycles++;
    if (rst_n && dut.u_dma.u_axi.skid_valid_q) aw_skid_cycles++;
  end

  // Cycles in which the histogram stream refused a packed beat of the packer, and the fullest the
  // packed beat queue became
  int wide_refused_cycles = 0;
  int wide_queue_peak = 0;

  always @(posedge clk) begin
    if (rst_n && dut.element_valid && dut.element.wide && !dut.element_ready) wide_refused_cycles++;
    if (rst_n && int'(dut.u_dma.u_hist.gen_wide.u_wide.u_beats.count_q) > wide_queue_peak) begin
      wide_queue_peak = int'(dut.u_dma.u_hist.gen_wide.u_wide.u_beats.count_q);
    end
  end

  task automatic test_slow_writes();
    mtable_t rows = rotation_table();
    rows.dims[0].offset = 3;
    rows.dims[0].size = 1021;
    dump_gap_pct = 0;
    awready_pct = 40;
    wready_pct = 30;
    b_latency_max = 50;
    load(0, rows, 0);
    load(1, table_1d(0, 1, 256), 0);
    set_frames(4, 1, 1, 1, 4, 40);
    run_frames();
    $display("tb_lrp_out %s: beat held %0d cycles, second register full %0d cycles", test_name,
             pack_hold_cycles, pack_skid_cycles);
    check(pack_hold_cycles > 1000 && pack_skid_cycles > 100, $sformatf(
          "packer held a refused beat in %0d cycles, second register full in %0d",
          pack_hold_cycles,
          pack_skid_cycles
          ));
    for (int k = 0; k < 4; k++) begin
      bit ok = 1;
      // The pattern covers 64 rows of 1,021 elements, and the rest of each frame is dropped
      for (int i = 0; i < 64 * 1021; i += 331) begin
        automatic int element = (k % 4) * 65536 + 3 + (i / 1021) * 1024 + i % 1021;
        if (memory_half(HistBase + 32'(element * 2)) !== hist_values[k][i]) ok = 0;
      end
      check(ok, $sformatf("slow writes: slot %0d does not hold frame %0d", k % 4, k));
    end
  endtask

  task automatic test_reset();
    load(0, rotation_table(), 0);
    set_frames(3, 1, 1, 1, 3, 40);
    fork
      run_frames();
      begin
        while (dump_beats_sent[1] < 5000) @(negedge clk);
        kill = 1;
      end
    join
    reset_dut(3);
    model_reset();
    clear_run_state();
    kill = 0;
    // After the reset, the default tables run again and nothing of the old traffic appears
    set_frames(3, 1, 1, 1, 3, 40);
    run_frames();
  endtask

  // Reset in the middle of a packed dump, then packed frames from a new load
  task automatic test_packed_reset();
    load(0, packed_rotation_table(), 0);
    packed_frames(3, ShapeWidths, 3, 40);
    fork
      run_frames();
      begin
        while (dump_beats_sent[1] < 5000) @(negedge clk);
        kill = 1;
      end
    join
    reset_dut(3);
    model_reset();
    clear_run_state();
    kill = 0;
    packed_frames_done = 0;
    load(0, packed_rotation_table(), 0);
    packed_frames(3, ShapeWidths, 3, 40);
    run_frames();
    for (int k = 0; k < 3; k++) check_packed_slot(k, packed_slot_base(k % 4), 1 << 30, "reset");
    check(packed_frames_done == 3, $sformatf("%0d packed frames after reset", packed_frames_done));
  endtask

  // FIRST OFFERS AFTER RESET
  // The arbiter's inputs are sampled at the edge, so the value is the one it chose from.
  logic [1:0] first_offer;
  bit first_offer_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_offer_seen <= 1'b0;
    end else if (!first_offer_seen && dut.u_dma.u_axi.burst_valid_i != '0) begin
      first_offer <= dut.u_dma.u_axi.burst_valid_i;
      first_offer_seen <= 1'b1;
    end
  end

  // Both streams offer their first burst in the same cycle after reset, and the address ready
  // stays low until both burst queues are full. Single-beat bursts keep the queues short.
  localparam int unsigned HistBursts = 32;
  localparam int unsigned PointBursts = 10;
  localparam int unsigned MaxStartLead = 40;
  localparam int unsigned QueueFillCycles = 200;
  int start_lead = 0;

  function automatic int address_stream(logic [31:0] addr);
    return (addr >= PointsBase) ? 1 : 0;
  endfunction

  task automatic test_reset_order();
    mtable_t rows = default_table();
    mtable_t point_table = table_1d(0, 4, 16'(PointBursts));
    bit coincided = 0;
    rows.dims[0].size = 8;
    rows.dims[1].stride = 16;
    rows.dims[1].size = 16'(HistBursts);
    rows.num_dims = 2;
    dump_gap_pct = 0;
    point_gap_pct = 0;
    tready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    b_latency_max = 4;
    points_unpaced = 1;

    // Search for the start times
    // The two paths differ in latency, so every lead of the points over the dump is tried
    // until both first bursts reach the arbiter in one cycle. Each try starts from reset.
    for (int lead = -int'(MaxStartLead); lead <= int'(MaxStartLead) && !coincided; lead++) begin
      reset_dut(3);
      model_reset();
      clear_run_state();
      kill = 0;
      awready_hold = 1;
      dump_start_cycles = (lead > 0) ? lead : 0;
      point_start_cycles = (lead < 0) ? -lead : 0;
      load(0, rows, 0);
      load(1, point_table, 0);
      set_frames(1, 1, 1, 1, 4, 40);
      fork
        run_frames();
        begin
          while (!first_offer_seen) @(negedge clk);
          if (first_offer == 2'b11) begin
            coincided  = 1;
            start_lead = lead;
            repeat (QueueFillCycles) @(negedge clk);
            awready_hold = 0;
          end else begin
            // Reset goes first, so the drivers drop their valids inside it
            rst_n = 1'b0;
            kill  = 1;
          end
        end
      join
    end
    kill = 0;
    check(coincided, $sformatf(
          "no start lead within %0d cycles brought both first bursts to the arbiter together",
          MaxStartLead
          ));
    if (!coincided) return;

    // Histogram first, then alternation
    check(aw_order.size() >= 2 * PointBursts, $sformatf("%0d addresses", aw_order.size()));
    if (aw_order.size() < 2 * PointBursts) return;
    check(aw_order[0] == HistBase && aw_order[1] == PointsBase, $sformatf(
          "first addresses after reset %h %h, expected %h %h",
          aw_order[0],
          aw_order[1],
          HistBase,
          PointsBase
          ));
    for (int i = 0; i < 2 * PointBursts; i++) begin
      check(address_stream(aw_order[i]) == i % 2, $sformatf(
            "address %0d (%h) from stream %0d while both streams offered",
            i,
            aw_order[i],
            address_stream(
                aw_order[i]
            )
            ));
    end
    $display("tb_lrp_out %s: both first bursts offered together with the points %0d cycles ahead",
             test_name, start_lead);
  endtask

  // PACKED FRAMES
  typedef enum int {
    ShapeWidths,  // every group at a random width of 0 to 16
    ShapeZeros,
    ShapeNarrow,  // widths of 0 to 3
    ShapeFull     // every group at width 16, with saturated bins
  } shape_e;

  function automatic void shape_frame(int k, shape_e shape);
    for (int c = 0; c < NumChannels; c++) begin
      for (int g = 0; g < 64; g++) begin
        int width;
        case (shape)
          ShapeWidths: width = $urandom_range(16);
          ShapeZeros:  width = 0;
          ShapeNarrow: width = $urandom_range(3);
          default:     width = 16;
        endcase
        for (int i = 0; i < 16; i++) begin
          logic [16:0] value = 17'($urandom) & ((17'd1 << width) - 1);
          if (shape == ShapeFull && percent_chance(10)) value = 17'h0FFFF;
          hist_values[k][c*NumBins+g*16+i] = value[15:0];
        end
        // One count of the group reaches the width
        if (width > 0) begin
          automatic int i = $urandom_range(15);
          hist_values[k][c*NumBins+g*16+i][width-1] = 1'b1;
        end
      end
    end
  endfunction

  function automatic void randomize_header(int k);
    frames[k].binning = 1'($urandom);
    frames[k].adapt = 2'($urandom_range(2));
    frames[k].spatial = 1'($urandom);
    frames[k].pileup = 1'($urandom);
    frames[k].fine_pileup = 1'($urandom);
    frames[k].bin_shift = 3'($urandom);
    frames[k].zoom_shift = 2'($urandom);
    frames[k].shots = 16'($urandom);
    for (int c = 0; c < NumChannels; c++) frames[k].shifts[c] = 3'($urandom);
    for (int i = 0; i < 8; i++) frames[k].fired[i] = 16'($urandom);
  endfunction

  function automatic void packed_frames(int n, shape_e shape, int max_echoes, int echo_pct);
    set_frames(n, 1, 1, 1, max_echoes, echo_pct);
    for (int k = 0; k < n; k++) begin
      randomize_header(k);
      shape_frame(k, shape);
    end
  endfunction

  // Four slots of 66 rows of 1,024 elements, room for the longest packed frame
  localparam int unsigned PackedSlotElements = 67584;

  function automatic mtable_t packed_rotation_table();
    mtable_t t = rotation_table();
    t.dims[1].size = 66;
    t.mods[0].displacement = PackedSlotElements;
    t.packed_format = 1;
    return t;
  endfunction

  function automatic mtable_t random_packed_table();
    mtable_t t = default_table();
    t.packed_format = 1;
    t.num_dims = $urandom_range(4, 1);
    t.num_mods = (t.num_dims > 1) ? $urandom_range(4) : 0;
    t.dims[0].offset = 8 * $urandom_range(125);
    t.dims[0].stride = 1;
    t.dims[0].size = 16'(8 * $urandom_range(128, 1));
    for (int d = 1; d < 4; d++) begin
      t.dims[d].offset = (d < t.num_dims) ? 8 * $urandom_range(64) : 0;
      t.dims[d].stride = (d < t.num_dims) ? 8 * $urandom_range(600) : 0;
      t.dims[d].size   = (d < t.num_dims) ? 16'($urandom_range(12, 1)) : 1;
    end
    for (int m = 0; m < 4; m++) begin
      t.mods[m].valid = (m < t.num_mods);
      t.mods[m].target = (t.num_dims > 1) ? $urandom_range(t.num_dims - 1, 1) : 1;
      t.mods[m].param = $urandom_range(2);
      t.mods[m].subtract = percent_chance(30) && t.mods[m].param == 2;
      t.mods[m].displacement = (t.mods[m].param == 2) ? $urandom_range(3) : 8 * $urandom_range(32);
      t.mods[m].count = $urandom_range(5);
    end
    return t;
  endfunction

  // The packed image of frame k from its beat 0 at byte address base, up to beats
  function automatic void check_packed_slot(int k, logic [31:0] base, int beats, string what);
    automatic int bad = 0;
    for (int b = 0; b < beats && b < packed_length[k]; b++) begin
      for (int j = 0; j < 16; j++) begin
        automatic logic [31:0] a = base + 32'(16 * b + j);
        if (!memory.exists(a) || memory[a] !== packed_image[k][b][8*j+:8]) bad++;
      end
    end
    check(bad == 0, $sformatf("%s: frame %0d image differs in %0d bytes", what, k, bad));
  endfunction

  function automatic logic [31:0] packed_slot_base(int slot);
    return HistBase + 32'(slot * PackedSlotElements * 2);
  endfunction

  task automatic test_packed_rotation();
    load(0, packed_rotation_table(), 20);
    load(1, table_1d(0, 1, 256), 20);
    packed_frames(6, ShapeWidths, 4, 40);
    // Later frames are shorter, so older bytes stay behind them in the slots
    shape_frame(4, ShapeNarrow);
    shape_frame(5, ShapeZeros);
    run_frames();
    for (int k = 2; k < 6; k++) check_packed_slot(k, packed_slot_base(k % 4), 1 << 30, "rotation");
    check(packed_length[5] == 197, $sformatf("frame of zeros is %0d beats", packed_length[5]));
    check(packed_frames_done == 6 && cut_frames_done == 0, $sformatf(
          "%0d packed and %0d cut frames", packed_frames_done, cut_frames_done));
  endtask

  task automatic test_packed_patterns();
    mtable_t four = default_table();
    mtable_t three = default_table();
    four.packed_format = 1;
    four.dims[0].offset = 16;
    four.dims[0].stride = 1;
    four.dims[0].size = 64;
    four.dims[1].offset = 8;
    four.dims[1].stride = 136;
    four.dims[1].size = 12;
    four.dims[2].stride = 2048;
    four.dims[2].size = 9;
    four.dims[3].stride = 32768;
    four.dims[3].size = 3;
    four.mods[0] = '{1, 1, 1, 0, 8, 3};
    four.mods[1] = '{1, 2, 0, 0, 64, 2};
    four.mods[2] = '{1, 3, 2, 1, 1, 2};
    four.mods[3] = '{1, 2, 2, 0, 1, 4};
    four.num_dims = 4;
    four.num_mods = 4;
    three.packed_format = 1;
    three.dims[0].stride = 1;
    three.dims[0].size = 256;
    three.dims[1].offset = 8;
    three.dims[1].stride = 264;
    three.dims[1].size = 40;
    three.dims[2].stride = 16384;
    three.dims[2].size = 8;
    three.mods[0] = '{1, 1, 0, 0, 16, 3};
    three.mods[1] = '{1, 2, 1, 1, 8, 2};
    three.num_dims = 3;
    three.num_mods = 2;
    load(0, four, 0);
    packed_frames(12, ShapeWidths, 3, 40);
    shape_frame(1, ShapeNarrow);
    hook_table[3][0] = three;
    hook_load[3][0]  = 1;
    shape_frame(4, ShapeZeros);
    for (int k = 6; k < 12; k++) begin
      hook_load[k][0]  = percent_chance(70);
      hook_table[k][0] = percent_chance(70) ? random_packed_table() : random_table(0);
      if (percent_chance(30)) shape_frame(k, ShapeNarrow);
    end
    run_frames();
    check(packed_frames_done >= 6 && cut_frames_done > 0, $sformatf(
          "%0d packed and %0d cut frames", packed_frames_done, cut_frames_done));
  endtask

  // Rows of 1,024 elements, 16 rows to a slot: 2,048 beats, far short of a full-width frame. The
  // point items do not wait for the dump, so a frame's trailer is ready long before its dump ends.
  task automatic test_packed_cut();
    mtable_t t = packed_rotation_table();
    t.dims[1].size = 16;
    t.mods[0].displacement = 16384;
    t.mods[0].count = 3;
    points_unpaced = 1;
    dump_gap_pct = 0;
    tready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    b_latency_max = 30;
    load(0, t, 0);
    packed_frames(5, ShapeFull, 3, 40);
    shape_frame(2, ShapeZeros);
    run_frames();
    for (int k = 0; k < 5; k++) begin
      $display("tb_lrp_out %s: frame %0d of %0d beats, cut %0d, dump took %0d cycles", test_name,
               k, packed_length[k], frame_cut[k], dump_cycles[k]);
      check(dump_cycles[k] <= HistElems / BinsPerGroup + DumpSlackCycles, $sformatf(
            "frame %0d dump took %0d cycles", k, dump_cycles[k]));
    end
    check(cut_frames_done == 4 && !frame_cut[2], $sformatf("%0d cut frames", cut_frames_done));
    $display("tb_lrp_out %s: packed beats refused in %0d cycles, beat queue peak %0d", test_name,
             wide_refused_cycles, wide_queue_peak);
    check(wide_refused_cycles == 0, $sformatf(
          "the stream refused packed beats in %0d cycles", wide_refused_cycles));
    check(packed_length[0] == 8389, $sformatf("full-width frame is %0d beats", packed_length[0]));
    for (int k = 2; k < 5; k++)
      check_packed_slot(k, HistBase + 32'((k % 3) * 16384 * 2), 2048, "cut");
  endtask

  // A pattern of 25,600 beats per slot against frames of a few hundred
  task automatic test_packed_long();
    mtable_t t = packed_rotation_table();
    t.dims[1].size = 200;
    t.mods[0].displacement = 204800;
    t.mods[0].count = 3;
    load(0, t, 0);
    load(1, table_1d(0, 1, 256), 0);
    packed_frames(6, ShapeNarrow, 3, 40);
    shape_frame(1, ShapeZeros);
    run_frames();
    for (int k = 3; k < 6; k++)
      check_packed_slot(k, HistBase + 32'((k % 3) * 204800 * 2), 1 << 30, "long");
    check(cut_frames_done == 0 && packed_frames_done == 6, $sformatf(
          "%0d packed and %0d cut frames", packed_frames_done, cut_frames_done));
  endtask

  task automatic test_packed_refusals();
    mtable_t good = packed_rotation_table();
    mtable_t tables[10];
    foreach (tables[i]) tables[i] = packed_rotation_table();
    tables[0].dims[0].size         = 1020;  // row not a whole number of beats
    tables[1].dims[0].offset       = 4;  // dimension 0 offset
    tables[2].dims[1].offset       = 3;  // outer offset
    tables[3].dims[1].stride       = 1028;  // outer stride
    tables[4].mods[0].displacement = 67588;  // offset displacement
    tables[5].mods[0].param        = 1;  // stride displacement
    tables[5].mods[0].displacement = 12;
    tables[6].mods[0].param        = 2;  // size displacement, accepted
    tables[6].mods[0].displacement = 3;
    tables[6].mods[0].count        = 2;
    tables[7]                      = rotation_table();  // raw rows off the beat grid, accepted
    tables[7].dims[0].offset       = 4;
    tables[7].dims[0].size         = 1020;
    tables[8].mods[0].target       = 0;  // modifier target is reported first
    tables[8].dims[0].offset       = 4;
    tables[9]                      = good;
    load(0, good, 10);
    packed_frames(11, ShapeWidths, 2, 30);
    for (int i = 0; i < 10; i++) begin
      hook_table[i+1][0] = tables[i];
      hook_load[i+1][0]  = 1;
    end
    run_frames();
    check(load_refusals_seen == 7, $sformatf("%0d refusals", load_refusals_seen));
    check(load_results_seen == 11, $sformatf("%0d load results", load_results_seen));
    check(refusal_reasons[DmaReasonPackedAlign] == 6 && refusal_reasons[DmaReasonModTarget] == 1,
          $sformatf(
          "%0d alignment and %0d target refusals",
          refusal_reasons[DmaReasonPackedAlign],
          refusal_reasons[DmaReasonModTarget]
          ));
  endtask

  task automatic test_packed_load_sweep();
    automatic int frames_run = MaxFrames - 2;
    automatic int missing = 0;
    dump_gap_pct = 0;
    load(0, packed_rotation_table(), 0);
    packed_frames(frames_run, ShapeWidths, 2, 20);
    for (int k = 0; k < frames_run; k++) begin
      mtable_t t;
      if (k % 2 == 1) begin
        t = packed_rotation_table();
        t.dims[0].offset = 32'(8 * (k % 7));
      end else begin
        t = rotation_table();
        t.dims[0].offset = 32'(k);
        t.dims[0].size = 1024 - 32;
      end
      hook_table[k][0] = t;
      hook_load[k][0] = (k > 0);
      sweep_load[k] = (k > 0);
      if (k % 4 == 3) shape_frame(k, ShapeNarrow);
    end
    run_frames();
    for (int o = -int'(SweepReach); o <= int'(SweepReach); o++) begin
      if (!sweep_seen.exists(o)) begin
        missing++;
        $display("tb_lrp_out %s: no load result %0d cycles from a first word", test_name, o);
      end
    end
    check(missing == 0, $sformatf("%0d offsets of the sweep not reached", missing));
    check(activations_new > 0, "no load used by the pass it raced");
  endtask

  task automatic test_packed_slverr();
    load(0, packed_rotation_table(), 0);
    load(1, table_1d(0, 1, 256), 0);
    packed_frames(6, ShapeWidths, 3, 40);
    bad_lo   = packed_slot_base(1) + 32'h0000_4000;
    bad_hi   = bad_lo + 32'h10;
    bad_resp = 2'b10;
    run_frames();
    check(errors_returned == 1 && frame_dma_error[1] && !frame_dma_error[2], $sformatf(
          "errors %0d", errors_returned));
    for (int k = 2; k < 6; k++) check_packed_slot(k, packed_slot_base(k % 4), 1 << 30, "slverr");
  endtask

  task automatic test_packed_backpressure();
    tready_pct = 30;
    awready_pct = 30;
    wready_pct = 25;
    b_latency_max = 60;
    point_gap_pct = 50;
    load(0, packed_rotation_table(), 0);
    load(1, table_1d(0, 1, 256), 0);
    packed_frames(5, ShapeWidths, 4, 60);
    shape_frame(3, ShapeFull);
    run_frames();
    for (int k = 1; k < 5; k++)
      check_packed_slot(k, packed_slot_base(k % 4), 1 << 30, "backpressure");
    check(pack_hold_cycles > 1000, $sformatf("beat held in %0d cycles", pack_hold_cycles));
  endtask

  // The sink holds the stream until the trailers of two empty frames wait in the output queue,
  // so they are taken in consecutive cycles while the third frame's start waits for the first.
  task automatic test_trailer_pair();
    set_frames(4, 0, 1, 1, 0, 0);
    for (int k = 2; k < 4; k++) prepare_frame(k, 4, 50);
    tready_pct  = 100;
    tready_hold = 1;
    fork
      run_frames();
      begin
        while (!kill && !(trailer_queued(1) && dut.u_stream.fifo_count == 2)) @(negedge clk);
        repeat (10) @(negedge clk);
        check(!started[2], "third frame started before the held trailers left");
        tready_hold = 0;
      end
    join
    check(paired_dones > 0, "no frame done in two consecutive cycles");
  endtask

  // Full-width frames, every readout word offered at once and the slave always ready
  task automatic test_packed_throughput();
    dump_gap_pct = 0;
    tready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    b_latency_max = 60;
    load(0, packed_rotation_table(), 0);
    packed_frames(4, ShapeFull, 4, 30);
    shape_frame(1, ShapeWidths);
    run_frames();
    for (int k = 0; k < 4; k++) begin
      $display("tb_lrp_out %s: frame %0d of %0d packed beats, dump took %0d cycles", test_name, k,
               packed_length[k], dump_cycles[k]);
      check(dump_cycles[k] <= HistElems / BinsPerGroup + DumpSlackCycles, $sformatf(
            "frame %0d dump took %0d cycles", k, dump_cycles[k]));
    end
    $display("tb_lrp_out %s: packed beats refused in %0d cycles, beat queue peak %0d", test_name,
             wide_refused_cycles, wide_queue_peak);
    check(wide_refused_cycles == 0, $sformatf(
          "the stream refused packed beats in %0d cycles", wide_refused_cycles));
  endtask

  initial begin
    start_checks("tb_lrp_out");
    report_cycle   = 1'b1;
    report_display = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rotation";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ue_pct=%d", ue_pct)) ue_pct = 0;
    void'($urandom(seed));
    snapshots = '0;
    frame_flags = '0;
    frame_shots = '0;
    point_valid = 1'b0;
    point = '0;
    dump_valid = 1'b0;
    dump = '0;
    desc_valid = 1'b0;
    desc = '0;
    dma_ctrl = '0;
    dma_ctrl.hist_base = HistBase;
    dma_ctrl.points_base = PointsBase;
    dma_ctrl.hist_enable = 1'b1;
    dma_ctrl.points_enable = 1'b1;
    model_reset();
    clear_run_state();
    #1 rst_n = 1'b0;
    reset_dut(4);

    case (test_name)
      "rotation": test_rotation();
      "short_long": test_short_long();
      "load_race": test_load_race();
      "refused": test_refused();
      "slverr": test_slverr();
      "decerr_points": test_decerr_points();
      "decerr_overlap": test_decerr_overlap();
      "error_stall": test_error_stall();
      "empty": test_empty();
      "age": test_age();
      "random": begin
        test_random();
        check(aw_skid_cycles > 0, "the address skid register never held a burst");
      end
      "reset": test_reset();
      "throughput": throughput_frames(0);
      "throughput_short_rows": throughput_frames(1);
      "odd_rows": test_odd_rows();
      "slow_writes": test_slow_writes();
      "reset_order": test_reset_order();
      "packed_rotation": test_packed_rotation();
      "packed_patterns": test_packed_patterns();
      "packed_cut": test_packed_cut();
      "packed_long": test_packed_long();
      "packed_refusals": test_packed_refusals();
      "packed_load_sweep": test_packed_load_sweep();
      "packed_slverr": test_packed_slverr();
      "packed_backpressure": test_packed_backpressure();
      "packed_throughput": test_packed_throughput();
      "packed_reset": test_packed_reset();
      "trailer_pair": test_trailer_pair();
      default: check(0, {"unknown test ", test_name});
    endcase
    final_checks();
    check(bursts_checked > 0 || test_name == "empty", "no burst was checked");
    if (ue_pct != 0) begin
      check(ue_frames > 0 && ue_channels > 0, "no frame or channel flagged by a UE");
      $display("tb_lrp_out %s: %0d frames and %0d channels flagged by a UE", test_name, ue_frames,
               ue_channels);
    end

    $display(
        "tb_lrp_out %s: %0d bursts, %0d histogram and %0d point passes, %0d error responses, %0d refusals, race %0d new %0d old, address skid full %0d cycles, %0d packed and %0d cut frames",
        test_name, bursts_checked, pass_count[0], pass_count[1], errors_returned,
        load_refusals_seen, activations_new, activations_old_race, aw_skid_cycles,
        packed_frames_done, cut_frames_done);
    finish_checks();
  end

endmodule
