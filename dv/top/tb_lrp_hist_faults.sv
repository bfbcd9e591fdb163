module tb_lrp_hist_faults
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  longint cycle_i,
    input  logic   active_i,
    input  logic   frame_sync_i,
    input  logic   trailer_i,     // trailer accepted in this cycle
    output int     unapplied_o    // faults whose cycle has not come
);

  typedef enum int {
    AnchorReset,
    AnchorSync,
    AnchorTrailer
  } anchor_e;

  typedef enum int {
    KindFlip,
    KindFault,
    KindZero,
    KindClean
  } kind_e;

  typedef struct {
    anchor_e anchor;
    int      index;
    longint  offset;
    kind_e   kind;
    int      buffer;
    int      bank;
    int      row;
    int      a;
    int      b;
    string   text;
    bit      applied;
  } fault_t;

  fault_t faults        [$];
  longint reset_cycles  [$];
  longint sync_cycles   [$];
  longint trailer_cycles[$];
  bit     in_reset;
  int     log_fd;

  // FAULT FILE
  function automatic bit field_in(longint value, longint low, longint high, string name,
                                  string where);
    if (value >= low && value <= high) return 1'b1;
    score::fail($sformatf("%s: %s %0d is outside %0d to %0d", where, name, value, low, high));
    return 1'b0;
  endfunction

  // The one negative field, -1 for no second bit, is read here because atoi of a signed word is
  // not alike in every simulator
  function automatic longint signed_number(string word, string where);
    if (word.len() > 1 && word[0] == "-")
      return -number(word.substr(1, word.len() - 1), 1'b0, where);
    return number(word, 1'b0, where);
  endfunction

  function automatic void parse(string line, string where);
    words_t words;
    fault_t fault;
    bit     ok;
    words = split(line);
    if (words.size() == 0 || words[0].substr(0, 0) == "#") return;
    if (words.size() != 9) begin
      score::fail($sformatf("%s: %0d fields, expected 9", where, words.size()));
      return;
    end

    ok = 1'b1;
    case (words[0])
      "reset":   fault.anchor = AnchorReset;
      "sync":    fault.anchor = AnchorSync;
      "trailer": fault.anchor = AnchorTrailer;
      default: begin
        score::fail($sformatf("%s: unknown anchor '%s'", where, words[0]));
        ok = 1'b0;
      end
    endcase
    case (words[3])
      "flip":  fault.kind = KindFlip;
      "fault": fault.kind = KindFault;
      "zero":  fault.kind = KindZero;
      "clean": fault.kind = KindClean;
      default: begin
        score::fail($sformatf("%s: unknown kind '%s'", where, words[3]));
        ok = 1'b0;
      end
    endcase
    if (!ok) return;

    fault.index  = int'(number(words[1], 1'b0, where));
    fault.offset = number(words[2], 1'b0, where);
    fault.buffer = int'(number(words[4], 1'b0, where));
    fault.bank   = int'(number(words[5], 1'b0, where));
    fault.row    = int'(number(words[6], 1'b0, where));
    fault.a      = int'(signed_number(words[7], where));
    fault.b      = int'(signed_number(words[8], where));
    ok &= field_in(fault.index, 0, 1 << 30, "index", where);
    ok &= field_in(fault.offset, 0, 1 << 30, "offset", where);
    ok &= field_in(fault.buffer, 0, NumBuffers - 1, "buffer", where);
    ok &= field_in(fault.bank, 0, NumBanks - 1, "bank", where);
    ok &= field_in(fault.row, 0, BankRows - 1, "row", where);
    case (fault.kind)
      KindFlip: begin
        ok &= field_in(fault.a, 0, EccWordWidth - 1, "bit", where);
        ok &= field_in(fault.b, -1, EccWordWidth - 1, "second bit", where);
        if (fault.a == fault.b) begin
          score::fail($sformatf("%s: both bits are %0d", where, fault.a));
          ok = 1'b0;
        end
      end
      KindFault: begin
        ok &= field_in(fault.a, 0, 1, "buffer xor", where);
        ok &= field_in(fault.b, 0, BankRows - 1, "row xor", where);
        if (fault.a == 0 && fault.b == 0) begin
          score::fail({where, ": an address fault needs a nonzero buffer or row xor"});
          ok = 1'b0;
        end
      end
      default: ;
    endcase
    if (!ok) return;

    fault.text = $sformatf(
        "%s %0d %0d %s %0d %0d %0d %0d %0d",
        words[0],
        fault.index,
        fault.offset,
        words[3],
        fault.buffer,
        fault.bank,
        fault.row,
        fault.a,
        fault.b
    );
    fault.applied = 1'b0;
    faults.push_back(fault);
  endfunction

  // A case without faults has no fault file
  task automatic read_faults();
    string path;
    string line;
    int    fd;
    int    line_number;
    path = {case_dir(), "/faults.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) return;
    line_number = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      parse(line, $sformatf("faults.txt:%0d", line_number));
    end
    $fclose(fd);
  endtask

  // BACKDOOR ACCESS
  function automatic ecc_word_t zero_word(int buffer, int row);
    return {ecc_check('0, ecc_addr_of(buffer_t'(buffer), hist_row_t'(row))), ecc_data_t'(0)};
  endfunction

  task automatic apply(int index);
    fault_t    fault;
    ecc_word_t word;
    longint    start;
    fault = faults[index];
    start = cycle_i;
    case (fault.kind)
      KindFlip: begin
        tb_lrp_top.u_hist_backdoor.flip(fault.buffer, fault.bank, fault.row, fault.a);
        if (fault.b >= 0)
          tb_lrp_top.u_hist_backdoor.flip(fault.buffer, fault.bank, fault.row, fault.b);
        $fdisplay(log_fd, "%0d %s", cycle_i, fault.text);
      end
      KindFault: begin
        tb_lrp_top.u_hist_backdoor.read_fault(fault.buffer, fault.bank, fault.row, fault.a,
                                              fault.b);
        $fdisplay(log_fd, "%0d %s", cycle_i, fault.text);
      end
      KindZero: begin
        tb_lrp_top.u_hist_backdoor.peek(fault.buffer, fault.bank, fault.row, word);
        $fdisplay(log_fd, "%0d %s %018h", cycle_i, fault.text, word);
        score::check(word == zero_word(fault.buffer, fault.row), $sformatf(
                     "buffer %0d bank %0d row %0d holds %018h at %0d, not its zero code word %018h",
                     fault.buffer,
                     fault.bank,
                     fault.row,
                     word,
                     cycle_i,
                     zero_word(
                         fault.buffer, fault.row
                     )
                     ));
      end
      KindClean: begin
        tb_lrp_top.u_hist_backdoor.peek(fault.buffer, fault.bank, fault.row, word);
        $fdisplay(log_fd, "%0d %s %018h", cycle_i, fault.text, word);
        score::check(word[EccWordWidth-1:EccDataWidth] == ecc_check(
                     word[EccDataWidth-1:0],
                     ecc_addr_of(
                         buffer_t'(fault.buffer), hist_row_t'(fault.row))
                     ), $sformatf(
                     "buffer %0d bank %0d row %0d holds %018h at %0d, not a code word",
                     fault.buffer,
                     fault.bank,
                     fault.row,
                     word,
                     cycle_i
                     ));
      end
      default: ;
    endcase
    // Later faults of the same cycle would land late behind a backdoor call that waits
    score::check(cycle_i == start, $sformatf(
                 "faults.txt: '%s' took until %0d, from %0d", fault.text, cycle_i, start));
    faults[index].applied = 1'b1;
    unapplied_o--;
  endtask

  // ANCHORS AND APPLICATION
  // Every input is sampled at the falling edge, in the cycle it belongs to, so a fault with
  // offset 0 lands in the anchor cycle itself.
  function automatic longint anchor_cycle(fault_t fault);
    case (fault.anchor)
      AnchorReset: return (fault.index < reset_cycles.size()) ? reset_cycles[fault.index] : -1;
      AnchorSync: return (fault.index < sync_cycles.size()) ? sync_cycles[fault.index] : -1;
      AnchorTrailer:
      return (fault.index < trailer_cycles.size()) ? trailer_cycles[fault.index] : -1;
      default: return -1;
    endcase
  endfunction

  initial begin
    in_reset = 1'b0;
    log_fd   = open_log("faults.txt");
    read_faults();
    unapplied_o = faults.size();
    forever begin
      @(negedge clk_i);
      if (!rst_ni && !in_reset) reset_cycles.push_back(cycle_i);
      in_reset = !rst_ni;
      if (active_i && frame_sync_i) sync_cycles.push_back(cycle_i);
      if (active_i && trailer_i) trailer_cycles.push_back(cycle_i);
      foreach (faults[i]) begin
        if (!faults[i].applied && anchor_cycle(
                faults[i]
            ) >= 0 && anchor_cycle(
                faults[i]
            ) + faults[i].offset == cycle_i)
          apply(i);
      end
    end
  end

  final $fclose(log_fd);

endmodule
