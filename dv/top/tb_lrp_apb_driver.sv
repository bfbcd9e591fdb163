module tb_lrp_apb_driver
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  longint                                    cycle_i,
    input  logic                                      frame_sync_i,
    input  int                                        frames_started_i,
    input  int                                        trailers_i,
    input  int                                        outstanding_i,
    output logic                                      psel_o,
    output logic                                      penable_o,
    output logic                                      pwrite_o,
    output logic   [ApbAddrWidth-1:0]                 paddr_o,
    output logic   [ApbDataWidth-1:0]                 pwdata_o,
    output logic   [             3:0]                 pstrb_o,
    output logic   [             2:0]                 pprot_o,
    input  logic                                      pready_i,
    input  logic   [ApbDataWidth-1:0]                 prdata_i,
    input  logic                                      pslverr_i,
    output logic                                      reset_request_o,
    output int                                        reset_cycles_o,
    output logic                                      preload_request_o,
    output logic   [ChannelWidth-1:0]                 preload_channel_o,
    output logic   [     NumBins-1:0][CountWidth-1:0] preload_counts_o,
    input  logic                                      preload_done_i,
    output int                                        ready_percent_o,
    output logic                                      done_o
);

  localparam logic [ApbAddrWidth-1:0] CommitAddr = 12'h010;
  localparam logic [ApbAddrWidth-1:0] ActiveIdAddr = 12'h00C;
  localparam int EndTailCycles = 64;
  localparam int PollGapCycles = 15;

  int script_fd;
  int reads_fd;
  int writes_fd;
  int marks_fd;
  int line_number;
  bit align_pending;
  bit bus_held;
  bit setup_in_reset;  // next setup phase falls into the internal reset
  int align_delta;

  function automatic int access_length(bit write, logic [ApbAddrWidth-1:0] addr,
                                       logic [ApbDataWidth-1:0] data, logic [3:0] strb);
    return (write && addr == CommitAddr && data[0] && strb == 4'hF) ? CommitCycles + 1 : 1;
  endfunction

  // WAITSYNC ALIGNMENT
  // Called just after the edge that saw frame_sync_o, so the earliest setup phase is the next cycle.
  task automatic align_to_sync(int length);
    int lead;
    lead = align_delta - length - 1;
    if (lead < 0) begin
      score::fail($sformatf(
                  "apb.txt:%0d: WAITSYNC %0d too short for an access of %0d cycles",
                  line_number,
                  align_delta,
                  length
                  ));
      lead = 0;
    end
    repeat (lead) @(posedge clk_i);
    align_pending = 1'b0;
  endtask

  // The bus is released only when no transfer follows in the same cycle, because a second
  // nonblocking write of psel in one time step is not ordered alike by every simulator.
  task automatic release_bus();
    if (bus_held) begin
      psel_o    <= 1'b0;
      penable_o <= 1'b0;
      bus_held = 1'b0;
    end
  endtask

  // ONE TRANSFER
  task automatic transfer(bit write, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data,
                          logic [3:0] strb, bit expect_error, bit compare,
                          logic [ApbDataWidth-1:0] mask);
    int length;
    int waited;
    longint completion;

    length = access_length(write, addr, data, strb);
    if (align_pending) begin
      release_bus();
      do @(posedge clk_i); while (!frame_sync_i);
      align_to_sync(length);
      setup_in_reset = 1'b0;
    end

    // A transfer set up while the internal reset is still active gets one wait state.
    length += int'(setup_in_reset);
    setup_in_reset = 1'b0;

    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= write;
    paddr_o   <= addr;
    pwdata_o  <= write ? data : '0;
    pstrb_o   <= write ? strb : 4'h0;
    @(posedge clk_i);
    penable_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!pready_i);
    completion = cycle_i;
    bus_held   = 1'b1;

    if (write) $fdisplay(writes_fd, "%0d %03h %08h %0d", completion, addr, data, pslverr_i);
    else $fdisplay(reads_fd, "%0d %03h %08h %0d", completion, addr, prdata_i, pslverr_i);

    score::check(waited == length, $sformatf(
                 "apb.txt:%0d: %s %03h took %0d access cycles, expected %0d",
                 line_number,
                 write ? "write" : "read",
                 addr,
                 waited,
                 length
                 ));
    score::check(pslverr_i == expect_error, $sformatf(
                 "apb.txt:%0d: %s %03h pslverr %0d, expected %0d",
                 line_number,
                 write ? "write" : "read",
                 addr,
                 pslverr_i,
                 expect_error
                 ));
    if (!write && compare) begin
      score::check((prdata_i & mask) == (data & mask), $sformatf(
                   "apb.txt:%0d: read %03h gave %08h, expected %08h mask %08h",
                   line_number,
                   addr,
                   prdata_i,
                   data,
                   mask
                   ));
    end
  endtask

  // SCRIPT OPERATIONS
  task automatic wait_active_id(logic [7:0] id);
    forever begin
      transfer(1'b0, ActiveIdAddr, '0, 4'h0, 1'b0, 1'b0, '0);
      if (prdata_i[7:0] == id) break;
      release_bus();
      repeat (PollGapCycles) @(posedge clk_i);
    end
  endtask

  // Returns just after edge cycle_high, so the next setup phase is R - 1 and its access is R
  task automatic wait_reset_end();
    do @(posedge clk_i); while (rst_ni);
    do @(posedge clk_i); while (!rst_ni);
    setup_in_reset = 1'b1;
  endtask

  task automatic reset_design(int cycles);
    reset_cycles_o  = cycles;
    reset_request_o = 1'b1;
    wait_reset_end();
    reset_request_o = 1'b0;
  endtask

  // Counts of bins 0 to 1,023, four hex digits each, written into both buffers while idle
  task automatic preload_channel(channel_t channel, string counts, string where);
    if (counts.len() != 4 * NumBins) begin
      score::fail($sformatf(
                  "%s: PRELOAD needs %0d hex digits, got %0d", where, 4 * NumBins, counts.len()));
      return;
    end
    for (int bin = 0; bin < NumBins; bin++) begin
      preload_counts_o[bin] = CountWidth'(number(counts.substr(4 * bin, 4 * bin + 3), 1'b1, where));
    end
    preload_channel_o = channel;
    preload_request_o = 1'b1;
    do @(posedge clk_i); while (!preload_done_i);
    preload_request_o = 1'b0;
    do @(posedge clk_i); while (preload_done_i);
  endtask

  function automatic string trim(string text);
    int last;
    last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\015" || text[last] == " ")) last--;
    return text.substr(0, last);
  endfunction

  // Every started frame must send its trailer and every burst its response, and no frame may
  // start during the tail, so a case clears CTRL.ENABLE before END.
  task automatic finish_run();
    int started;
    do begin
      started = frames_started_i;
      while (trailers_i < started || outstanding_i != 0) @(posedge clk_i);
      repeat (EndTailCycles) @(posedge clk_i);
    end while (frames_started_i != started);
    done_o = 1'b1;
  endtask

  function automatic int arguments(string op);
    case (op)
      "W", "WE", "PRELOAD": return 3;
      "R": return 4;
      "RE", "I", "WAITF", "WAITID", "WAITSYNC", "RESET", "READY": return 2;
      default: return 1;
    endcase
  endfunction

  task automatic run_script();
    string         line;
    string         where;
    words_t        words;
    logic   [31:0] addr;
    logic   [31:0] data;
    logic   [31:0] last;
    longint        count;

    line_number = 0;
    while (!$feof(
        script_fd
    )) begin
      line = "";
      if ($fgets(line, script_fd) == 0) break;
      line_number++;
      where = $sformatf("apb.txt:%0d", line_number);
      words = split(line);
      if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
      if (words.size() < arguments(words[0])) begin
        score::fail($sformatf("%s: %s needs %0d fields", where, words[0], arguments(words[0])));
        continue;
      end
      addr  = 0;
      data  = 0;
      last  = 0;
      count = 0;
      if (words[0] inside {"W", "WE", "R", "RE", "WAITID"}) begin
        addr = 32'(number(words[1], 1'b1, where));
        if (words.size() > 2) data = 32'(number(words[2], 1'b1, where));
        if (words.size() > 3) last = 32'(number(words[3], 1'b1, where));
      end else if (words[0] inside {"I", "WAITF", "WAITSYNC", "RESET", "READY"}) begin
        count = number(words[1], 1'b0, where);
      end

      if (!(words[0] inside {"W", "WE", "R", "RE", "WAITID", "WAITSYNC", "MARK"})) release_bus();

      case (words[0])
        "W", "WE": begin
          transfer(1'b1, addr[ApbAddrWidth-1:0], data, (words.size() > 3) ? last[3:0] : 4'hF,
                   words[0] == "WE", 1'b0, '0);
        end
        "R": transfer(1'b0, addr[ApbAddrWidth-1:0], data, 4'h0, 1'b0, 1'b1, last);
        "RE": transfer(1'b0, addr[ApbAddrWidth-1:0], '0, 4'h0, 1'b1, 1'b0, '0);
        "I": begin
          repeat (count) @(posedge clk_i);
          if (count > 0) setup_in_reset = 1'b0;
        end
        "WAITF": while (longint'(trailers_i) < count) @(posedge clk_i);
        "WAITID": wait_active_id(addr[7:0]);
        "WAITSYNC": begin
          align_pending = 1'b1;
          align_delta   = int'(count);
        end
        "RESET": reset_design(int'(count));
        "READY": ready_percent_o = int'(count);
        "PRELOAD": preload_channel(channel_t'(number(words[1], 1'b0, where)), words[2], where);
        "MARK": $fdisplay(marks_fd, "%0d %s", cycle_i, trim(line.substr(5, line.len() - 1)));
        "END": begin
          if (align_pending) score::fail({where, ": WAITSYNC before END"});
          finish_run();
          return;
        end
        default: score::fail({where, ": unknown operation ", words[0]});
      endcase
    end
    score::fail("apb.txt has no END");
    release_bus();
    finish_run();
  endtask

  initial begin
    psel_o            = 1'b0;
    penable_o         = 1'b0;
    pwrite_o          = 1'b0;
    paddr_o           = '0;
    pwdata_o          = '0;
    pstrb_o           = '0;
    pprot_o           = '0;
    reset_request_o   = 1'b0;
    reset_cycles_o    = 0;
    preload_request_o = 1'b0;
    preload_channel_o = '0;
    preload_counts_o  = '0;
    ready_percent_o   = plusarg_int("tready_pct", 100);
    done_o            = 1'b0;
    align_pending     = 1'b0;
    bus_held          = 1'b0;
    reads_fd          = open_log("reads.txt");
    writes_fd         = open_log("writes.txt");
    marks_fd          = open_log("marks.txt");
    script_fd         = $fopen({case_dir(), "/apb.txt"}, "r");
    if (script_fd == 0) begin
      score::fail("cannot open apb.txt");
      done_o = 1'b1;
    end else begin
      wait_reset_end();
      run_script();
    end
  end

  final begin
    $fclose(reads_fd);
    $fclose(writes_fd);
    $fclose(marks_fd);
  end

endmodule
