module tb_lrp_axi_memory
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  longint                    cycle_i,
    input  logic                      active_i,
    input  logic                      awvalid_i,
    output logic                      awready_o,
    input  logic   [AxiAddrWidth-1:0] awaddr_i,
    input  logic   [ AxiLenWidth-1:0] awlen_i,
    input  logic   [             2:0] awsize_i,
    input  logic   [             1:0] awburst_i,
    input  logic                      wvalid_i,
    output logic                      wready_o,
    input  logic   [AxiDataWidth-1:0] wdata_i,
    input  logic   [AxiStrbWidth-1:0] wstrb_i,
    input  logic                      wlast_i,
    output logic                      bvalid_o,
    input  logic                      bready_i,
    output logic   [             1:0] bresp_o,
    output int                        outstanding_o
);

  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlverr = 2'd2;
  localparam logic [1:0] RespDecerr = 2'd3;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = AxiStrbWidth;

  typedef struct packed {
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0]  len;
  } address_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } beat_t;

  typedef struct packed {
    longint     due;
    logic [1:0] resp;
  } response_t;

  logic      [ 7:0] memory       [logic [AxiAddrWidth-1:0]];
  address_t         addresses    [$];
  beat_t            beats        [$];
  response_t        responses    [$];

  int               axi_fd;
  bit               full_strobes;
  int               aw_percent;
  int               w_percent;
  int               b_delay_max;
  int               error_beat;
  logic      [ 1:0] error_resp;
  logic      [31:0] hist_lo;
  logic      [31:0] hist_hi;
  int               hist_beats;
  logic      [63:0] random_q;

  // Writes every complete burst, in address order, to the memory
  function automatic void retire_bursts();
    address_t       burst;
    beat_t          beat;
    logic     [1:0] resp;
    bit             hist;
    while (addresses.size() > 0 && beats.size() > int'(addresses[0].len)) begin
      burst = addresses.pop_front();
      hist  = burst.addr >= hist_lo && burst.addr < hist_hi;
      resp  = RespOkay;
      for (int i = 0; i <= int'(burst.len); i++) begin
        beat = beats.pop_front();
        score::check(beat.last == (i == int'(burst.len)), $sformatf(
                     "burst at %08h: wlast %0d on beat %0d of %0d",
                     burst.addr,
                     beat.last,
                     i,
                     int'(burst.len) + 1
                     ));
        for (int b = 0; b < BeatBytes; b++) begin
          if (beat.strb[b]) memory[burst.addr+i*BeatBytes+b] = beat.data[8*b+:8];
        end
        if (hist && full_strobes) begin
          score::check(
              &beat.strb, $sformatf(
              "histogram beat %0d of the burst at %08h has wstrb %04h", i, burst.addr, beat.strb));
        end
        if (hist) begin
          hist_beats++;
          if (hist_beats == error_beat) resp = error_resp;
        end
      end
      random_q = next_random(random_q);
      responses.push_back('{due: cycle_i + 1 + longint'(random_q[40:9] % 32'(b_delay_max + 1)),
                          resp: resp});
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    address_t burst;
    if (!rst_ni) begin
      addresses.delete();
      beats.delete();
      responses.delete();
      outstanding_o = 0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      bresp_o   <= RespOkay;
    end else begin
      // HANDSHAKES OF THIS CYCLE
      if (active_i && awvalid_i && awready_o) begin
        burst = '{addr: awaddr_i, len: awlen_i};
        $fdisplay(axi_fd, "AW %0d %08h %0d", cycle_i, awaddr_i, awlen_i);
        score::check(awsize_i == BeatSize && awburst_i == BurstIncr, $sformatf(
                     "AW at %0d: size %0d burst %0d", cycle_i, awsize_i, awburst_i));
        score::check(awaddr_i[3:0] == 4'h0 && awlen_i < AxiMaxBurst, $sformatf(
                     "AW at %0d: address %08h len %0d", cycle_i, awaddr_i, awlen_i));
        score::check(int'(awaddr_i % PageBytes) + (int'(awlen_i) + 1) * BeatBytes <= PageBytes,
                     $sformatf(
                     "AW at %0d: burst at %08h len %0d crosses 4 KB", cycle_i, awaddr_i, awlen_i));
        score::check(outstanding_o < AxiMaxOutstanding, $sformatf(
                     "AW at %0d: more than %0d bursts outstanding", cycle_i, AxiMaxOutstanding));
        outstanding_o++;
        addresses.push_back(burst);
      end
      if (active_i && wvalid_i && wready_o) begin
        $fdisplay(axi_fd, "W %0d %032h %04h %0d", cycle_i, wdata_i, wstrb_i, wlast_i);
        beats.push_back('{data: wdata_i, strb: wstrb_i, last: wlast_i});
      end
      if (active_i && bvalid_o && bready_i) begin
        $fdisplay(axi_fd, "B %0d %0d", cycle_i, bresp_o);
        outstanding_o--;
        void'(responses.pop_front());
      end
      retire_bursts();

      // NEXT CYCLE
      random_q = next_random(random_q);
      awready_o <= chance(random_q, aw_percent);
      random_q = next_random(random_q);
      wready_o <= chance(random_q, w_percent);
      if (!(bvalid_o && !bready_i)) begin
        if (responses.size() > 0 && responses[0].due <= cycle_i + 1) begin
          bvalid_o <= 1'b1;
          bresp_o  <= responses[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

  initial begin
    aw_percent = plusarg_int("awready_pct", 100);
    w_percent = plusarg_int("wready_pct", 100);
    b_delay_max = plusarg_int("bdelay_max", 0);
    error_beat = plusarg_int("bresp_err_beat", 0);
    error_resp = (plusarg_int("bresp_decerr", 0) != 0) ? RespDecerr : RespSlverr;
    full_strobes = plusarg_int("hist_full_strobes", 0) != 0;
    if (!$value$plusargs("hist_addr_lo=%h", hist_lo)) hist_lo = '0;
    if (!$value$plusargs("hist_addr_hi=%h", hist_hi)) hist_hi = '1;
    hist_beats    = 0;
    random_q      = 64'(plusarg_int("seed", 1)) ^ 64'h4158_494D_454D_0002;
    outstanding_o = 0;
    awready_o     = 1'b0;
    wready_o      = 1'b0;
    bvalid_o      = 1'b0;
    bresp_o       = RespOkay;
    axi_fd        = open_log("axi.txt");
  end

  // MEMORY IMAGE
  final begin
    int fd;
    fd = open_log("mem.txt");
    foreach (memory[addr]) $fdisplay(fd, "%08h %02h", addr, memory[addr]);
    $fclose(fd);
    $fclose(axi_fd);
  end

endmodule
