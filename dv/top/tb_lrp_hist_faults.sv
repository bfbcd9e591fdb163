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
    output int     unapplied_o    // faults and peeks whose cycle has not come
);

  typedef enum int {
    AnchorRelease,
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
    int        epoch;
    anchor_e   anchor;
    int        index;
    longint    offset;
    kind_e     kind;
    int        buffer;
    int        bank;
    int        row;
    int        a;
    int        b;
    string     text;
    longint    cycle;
    ecc_word_t word;
    bit        applied;
  } fault_t;

  // Faults change the stored rows and peeks only check them, each from a file of its own
  fault_t faults        [$];
  fault_t peeks         [$];

  // Anchors of the current epoch, the run since the last reset started
  int     epoch;
  longint release_cycle;
  longint sync_cycles   [$];
  longint trailer_cycles[$];
  bit     in_reset;

  // FAULT AND PEEK FILES
  function automatic bit field_in(longint value, longint low, longint high, string name,
                                  string where);
    if (value >= low && value <= high) return 1'b1;
    score::fail($sformatf("%s: %s %0d is outside %0d to %0d", where, name, value, low, high));
    return 1'b0;
  endfunction

  // The one negative field, -1 for no second bit, is read here because the simulator's atoi
  // read "-1" as 0
  function automatic longint signed_number(string word, string where);
    if (word.len() > 1 && word[0] == "-")
      return -number(word.substr(1, word.len() - 1), 1'b0, where);
    return number(word, 1'b0, where);
  endfunction

  function automatic bit parse(words_t words, string where, bit peek, int file_epoch,
                               output fault_t fault);
    bit ok;
    ok = 1'b1;
    fault.epoch = file_epoch;
    case (words[0])
      "release": fault.anchor = AnchorRelease;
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
    if (!ok) return 1'b0;
    if (peek != (fault.kind inside {KindZero, KindClean})) begin
      score::fail($sformatf("%s: kind '%s' belongs in the other file", where, words[3]));
      return 1'b0;
    end

    fault.index  = int'(number(words[1], 1'b0, where));
    fault.offset = number(words[2], 1'b0, where);
    fault.buffer = int'(number(words[4], 1'b0, where));
    fault.bank   = int'(number(words[5], 1'b0, where));
    fault.row    = int'(number(words[6], 1'b0, where));
    fault.a      = int'(signed_number(words[7], where));
    fault.b      = int'(signed_number(words[8], where));
    ok &= field_in(fault.index, 0, (fault.anchor == AnchorRelease) ? 0 : 1 << 30, "index", where);
    ok &= field_in(fault.offset, 0, 1 << 30, "offset", where);
    ok &= field_in(fault.buffer, 0, NumBuffers - 1, "buffer", where);
    ok &= field_in(fault.bank, 0, NumBanks - 1, "bank", where);
    ok &= field_in(fault.row, 0, BankRows - 1, "row", where);
    if (fault.kind == KindFlip) begin
      ok &= field_in(fault.a, 0, EccWordWidth - 1, "bit", where);
      ok &= field_in(fault.b, -1, EccWordWidth - 1, "second bit", where);
      if (fault.a == fault.b) begin
        score::fail($sformatf("%s: both bits are %0d", where, fault.a));
        ok = 1'b0;
      end
    end else if (fault.kind == KindFault) begin
      ok &= field_in(fault.a, 0, 1, "buffer xor", where);
      ok &= field_in(fault.b, 0, BankRows - 1, "row xor", where);
      if (fault.a == 0 && fault.b == 0) begin
        score::fail({where, ": an address fault needs a nonzero buffer or row xor"});
        ok = 1'b0;
      end
    end

    // logged as the model writes the fields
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
    fault.cycle = -1;
    fault.word = '0;
    fault.applied = 1'b0;
    return ok;
  endfunction

  // An 'E n' line makes the lines after it count their anchors in epoch n. A case without faults
  // has no file.
  task automatic read_file(string name, bit peek);
    string  line;
    string  where;
    words_t words;
    fault_t fault;
    int     fd;
    int     line_number;
    int     file_epoch;
    fd = $fopen({case_dir(), "/", name}, "r");
    if (fd == 0) return;
    line_number = 0;
    file_epoch  = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      where = $sformatf("%s:%0d", name, line_number);
      words = split(line);
      if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
      if (words[0] == "E" && words.size() == 2) begin
        file_epoch = int'(number(words[1], 1'b0, where));
      end else if (words.size() != 9) begin
        score::fail($sformatf("%s: %0d fields, expected 9", where, words.size()));
      end else if (parse(words, where, peek, file_epoch, fault)) begin
        if (peek) peeks.push_back(fault);
        else faults.push_back(fault);
      end
    end
    $fclose(fd);
  endtask

  // Both logs list what was applied in file order, which the model compares line by line
  function automatic void write_log(string name, fault_t items[$], bit peek);
    int fd;
    fd = open_log(name);
    foreach (items[i]) begin
      if (!items[i].applied) continue;
      if (peek) $fdisplay(fd, "%0d %s %018h", items[i].cycle, items[i].text, items[i].word);
      else $fdisplay(fd, "%0d %s", items[i].cycle, items[i].text);
    end
    $fclose(fd);
  endfunction

  // BACKDOOR ACCESS
  function automatic ecc_word_t zero_word(int buffer, int row);
    return {ecc_check('0, ecc_addr_of(buffer_t'(buffer), hist_row_t'(row))), ecc_data_t'(0)};
  endfunction

  function automatic bit code_word(ecc_word_t word, int buffer, int row);
    return word[EccWordWidth-1:EccDataWidth] ==
        ecc_check(word[EccDataWidth-1:0], ecc_addr_of(buffer_t'(buffer), hist_row_t'(row)));
  endfunction

  task automatic apply(inout fault_t fault);
    ecc_word_t word;
    longint    start;
    start = cycle_i;
    case (fault.kind)
      KindFlip: begin
        tb_lrp_top.u_hist_backdoor.flip(fault.buffer, fault.bank, fault.row, fault.a);
        if (fault.b >= 0)
          tb_lrp_top.u_hist_backdoor.flip(fault.buffer, fault.bank, fault.row, fault.b);
      end
      KindFault: begin
        tb_lrp_top.u_hist_backdoor.read_fault(fault.buffer, fault.bank, fault.row, fault.a,
                                              fault.b);
      end
      KindZero: begin
        tb_lrp_top.u_hist_backdoor.peek(fault.buffer, fault.bank, fault.row, word);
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
        score::check(code_word(word, fault.buffer, fault.row), $sformatf(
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
                 "'%s' took until %0d, from %0d", fault.text, cycle_i, start));
    fault.cycle   = start;
    fault.word    = word;
    fault.applied = 1'b1;
    unapplied_o--;
  endtask

  // ANCHORS AND APPLICATION
  // Every input is sampled at the falling edge, in the cycle it belongs to, so a fault with
  // offset 0 lands in the anchor cycle itself. The release cycle R is the first with the
  // internal reset released.
  function automatic longint anchor_cycle(fault_t fault);
    if (fault.epoch != epoch) return -1;
    case (fault.anchor)
      AnchorRelease: return release_cycle;
      AnchorSync: return (fault.index < sync_cycles.size()) ? sync_cycles[fault.index] : -1;
      AnchorTrailer:
      return (fault.index < trailer_cycles.size()) ? trailer_cycles[fault.index] : -1;
      default: return -1;
    endcase
  endfunction

  function automatic bit due(fault_t fault);
    return !fault.applied && anchor_cycle(fault) >= 0 &&
        anchor_cycle(fault) + fault.offset == cycle_i;
  endfunction

  initial begin
    epoch         = -1;
    release_cycle = -1;
    in_reset      = 1'b0;
    read_file("faults.txt", 1'b0);
    read_file("peeks.txt", 1'b1);
    unapplied_o = faults.size() + peeks.size();
    forever begin
      @(negedge clk_i);
      if (!rst_ni && !in_reset) begin
        epoch++;
        release_cycle = -1;
        sync_cycles.delete();
        trailer_cycles.delete();
      end
      in_reset = !rst_ni;
      if (epoch >= 0 && active_i && release_cycle < 0) release_cycle = cycle_i;
      if (active_i && frame_sync_i) sync_cycles.push_back(cycle_i);
      if (active_i && trailer_i) trailer_cycles.push_back(cycle_i);
      foreach (faults[i]) if (due(faults[i])) apply(faults[i]);
      foreach (peeks[i]) if (due(peeks[i])) apply(peeks[i]);
    end
  end

  final begin
    write_log("faults.txt", faults, 1'b0);
    write_log("peeks.txt", peeks, 1'b1);
  end

endmodule
