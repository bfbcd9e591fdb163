package tb_lrp_top_pkg;

  // Checks and failures of the whole run
  class score;
    static int unsigned checks = 0;
    static int unsigned errors = 0;

    static function void pass();
      checks++;
    endfunction

    static function void fail(string message);
      errors++;
      $display("FAIL tb_lrp_top: %s", message);
      $fflush();
      $error("%s", message);
    endfunction

    static function void check(bit condition, string message);
      if (condition) checks++;
      else fail(message);
    endfunction
  endclass

  // Simulator-independent generator, so one seed gives one run in every simulator
  function automatic logic [63:0] next_random(logic [63:0] state);
    logic [63:0] x;
    x = (state == 64'd0) ? 64'h9E37_79B9_7F4A_7C15 : state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  function automatic bit chance(logic [63:0] state, int unsigned percent);
    return 32'(state[47:16] % 100) < percent;
  endfunction

  // SCRIPT WORDS
  typedef string words_t[$];

  function automatic words_t split(string text);
    words_t words;
    string  word;
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == "\015") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
    return words;
  endfunction

  // A malformed number fails the run instead of reading as zero
  function automatic longint number(string word, bit hex, string where);
    bit ok;
    ok = word.len() > 0;
    for (int i = 0; i < word.len(); i++) begin
      if (!((word[i] >= "0" && word[i] <= "9") || (i == 0 && word[i] == "-" && !hex) ||
            (hex && ((word[i] >= "a" && word[i] <= "f") || (word[i] >= "A" && word[i] <= "F")))))
        ok = 1'b0;
    end
    if (!ok) begin
      score::fail($sformatf("%s: bad number '%s'", where, word));
      return 0;
    end
    return hex ? longint'(word.atohex()) & 64'hFFFF_FFFF : longint'(word.atoi());
  endfunction

  function automatic string case_dir();
    string path;
    if (!$value$plusargs("case=%s", path)) path = ".";
    return path;
  endfunction

  function automatic int open_log(string name);
    int fd;
    fd = $fopen({case_dir(), "/obs/", name}, "w");
    if (fd == 0) score::fail($sformatf("cannot open obs/%s", name));
    return fd;
  endfunction

  function automatic int plusarg_int(string name, int fallback);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
    return value;
  endfunction

endpackage
