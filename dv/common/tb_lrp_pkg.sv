// Stimulus sources, stream drivers, checkers and vector readers of the unit testbenches.
package tb_lrp_pkg;
  import lrp_pkg::*;

  // RANDOM SOURCE
  // An xorshift64 generator gives the same stimulus in every simulator for one seed. Each
  // testbench keeps the word position and seed scramble it was written with, because a change
  // would change its stimulus.
  class xorshift;
    longint unsigned state;
    int unsigned     low_bit;  // first state bit of a 32-bit word

    function new(longint unsigned seed, int unsigned low_bit = 9);
      this.state   = seed;
      this.low_bit = low_bit;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int unsigned word();
      void'(next());
      return int'(state >> low_bit);
    endfunction

    // Uniform below limit by multiply and shift
    function int unsigned below(int unsigned limit);
      return int'((longint'(word()) * longint'(limit)) >> 32);
    endfunction

    function bit chance(int unsigned percent);
      return word() % 100 < percent;
    endfunction
  endclass

  // CHECK LOG
  // One log of checks serves the whole simulation. It is kept in package variables, because
  // some simulators seed a new object from the random generator of the process that creates
  // it, which would change the $urandom stimulus of the testbenches that use it.
  string bench_name = "testbench";
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned report_limit = 0;  // 0 reports every error
  bit report_cycle = 1'b0;  // report check_cycle with each error
  bit report_display = 1'b0;  // report with $display instead of $error
  longint unsigned check_cycle = 0;

  function automatic void start_checks(string bench, int unsigned limit = 0);
    bench_name   = bench;
    report_limit = limit;
  endfunction

  // A testbench that must print its summary after a failed check reports with $display and
  // fails in finish_checks(), because Verilator stops at the first $error.
  function automatic void report_error(string what);
    string where;
    errors++;
    if (report_limit != 0 && errors > report_limit) begin
      return;
    end
    where = report_cycle ? $sformatf("cycle %0d: ", check_cycle) : "";
    if (report_display) begin
      $display("ERROR: %s%s", where, what);
    end else begin
      $error("%s%s", where, what);
    end
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      report_error(what);
    end
  endfunction

  // Ends the run. Fewer than min_checks checks fail it, so a run that compared nothing
  // never passes.
  function automatic void finish_checks(int unsigned min_checks = 1);
    if (errors != 0 || checks < min_checks) begin
      $display("FAIL %s %0d errors in %0d checks", bench_name, errors, checks);
      $fatal(1, "FAIL %s", bench_name);
    end
    $display("PASS %s %0d checks", bench_name, checks);
    $finish;
  endfunction

  // $URANDOM HELPERS
  // They draw on the generator of the calling process, as $urandom written in their place would.
  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return (high <= low) ? low : low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit percent_chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STALL PROFILE
  // Ready probabilities of up to two outputs and the gap probability of the input change every
  // few hundred cycles, so long stalls and full rate both occur. With enabled low every ready
  // stays high and no gap is drawn, but the profile still advances.
  class stall_profile;
    xorshift     source;
    int unsigned ready_percent[2] = '{100, 100};
    int unsigned gap_percent      = 0;
    bit          enabled          = 1'b1;

    function new(xorshift source);
      this.source = source;
    endfunction

    // Called once every rising edge, ahead of ready()
    function void step();
      if (source.word() % 400 == 0) begin
        unique case (source.word() % 5)
          0: ready_percent = '{100, 100};
          1: ready_percent = '{3, 100};
          2: ready_percent = '{100, 5};
          default: begin
            ready_percent[0] = source.word() % 101;
            ready_percent[1] = source.word() % 101;
          end
        endcase
        gap_percent = (source.word() % 2 == 0) ? 0 : source.word() % 60;
      end
    endfunction

    function bit ready(int unsigned port);
      return !enabled || source.chance(ready_percent[port]);
    endfunction

    function bit gap();
      return enabled && source.chance(gap_percent);
    endfunction
  endclass

  // STREAM DRIVER
  // The driver changes its inputs at falling edges and learns from taken_q whether the rising
  // edge in between took the beat, so it never races the DUT's registers.
  class stream_driver #(
      type T = logic
  );
    virtual tb_lrp_stream_if #(T) vif;
    stall_profile                 profile;

    function new(virtual tb_lrp_stream_if #(T) vif, stall_profile profile = null);
      this.vif     = vif;
      this.profile = profile;
    endfunction

    function void idle();
      vif.valid = 1'b0;
      vif.data  = '0;
    endfunction

    // Returns at the falling edge after the beat was taken. With clear set the payload goes
    // unknown there.
    task drive(T item, bit clear = 1'b0);
      while (profile != null && profile.gap()) begin
        vif.valid = 1'b0;
        vif.data  = T'('x);
        @(negedge vif.clk);
      end
      vif.valid = 1'b1;
      vif.data  = item;
      @(negedge vif.clk);
      while (!vif.taken_q) @(negedge vif.clk);
      vif.valid = 1'b0;
      if (clear) begin
        vif.data = T'('x);
      end
    endtask
  endclass

  // HOLD MONITOR
  // A raised valid must hold with an unchanged, fully known payload until the beat is taken.
  class hold_monitor #(
      type T = logic
  );
    virtual tb_lrp_stream_if #(T) vif;
    string                        what;

    function new(virtual tb_lrp_stream_if #(T) vif, string what);
      this.vif  = vif;
      this.what = what;
    endfunction

    task run();
      bit stalled = 1'b0;
      T   held;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n) begin
          if (stalled) begin
            check(vif.valid === 1'b1 && vif.data === held && !$isunknown(vif.data), {
                  what, " dropped or changed while stalled"});
          end
          stalled = vif.valid && !vif.ready;
          held    = vif.data;
        end else begin
          stalled = 1'b0;
        end
      end
    endtask
  endclass

  // EXPECTED ITEMS
  // Items must arrive exactly as listed and in order.
  class expect_queue #(
      type T = logic
  );
    T            items[$];
    int unsigned seen      = 0;
    string       what;

    function new(string what);
      this.what = what;
    endfunction

    function bit done();
      return seen >= items.size();
    endfunction

    function void check_next(T got);
      checks++;
      if (seen >= items.size()) begin
        report_error($sformatf("unexpected %s %p", what, got));
      end else if (got !== items[seen]) begin
        report_error($sformatf("%s %0d: got %p, expected %p", what, seen, got, items[seen]));
      end
      seen++;
    endfunction
  endclass

  // VECTOR FILES
  function automatic int open_vector(string directory, string name, string bench);
    int handle;
    handle = $fopen({directory, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL %s cannot open %s/%s", bench, directory, name);
    end
    return handle;
  endfunction

  // Every line of a step script that holds more than its newline
  task automatic read_steps(string directory, string name, string bench, ref string steps[$]);
    int handle;
    string line;
    handle = open_vector(directory, name, bench);
    while ($fgets(line, handle) > 0) begin
      if (line.len() > 1) begin
        steps.push_back(line);
      end
    end
    $fclose(handle);
    if (steps.size() == 0) $fatal(1, "FAIL %s: no steps in %s/%s", bench, directory, name);
  endtask

  // Lines of buffer, channel, group, four lane values and three flags. Values are read as 64-bit
  // integers, so wide and signed formats fit.
  function automatic int read_beat_line(int handle, output longint field[10]);
    return $fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d %d",
        field[0],
        field[1],
        field[2],
        field[3],
        field[4],
        field[5],
        field[6],
        field[7],
        field[8],
        field[9]
    );
  endfunction

  task automatic read_readout_beats(string directory, string name, string bench,
                                    ref readout_beat_t beats[$]);
    int handle;
    int fields;
    longint field[10];
    handle = open_vector(directory, name, bench);
    while (!$feof(
        handle
    )) begin
      fields = read_beat_line(handle, field);
      if (fields == 10) begin
        readout_beat_t beat;
        beat         = '0;
        beat.buffer  = buffer_t'(field[0]);
        beat.channel = channel_t'(field[1]);
        beat.group   = group_t'(field[2]);
        for (int lane = 0; lane < BinsPerGroup; lane++) begin
          beat.counts[lane] = count_t'(field[3+lane]);
        end
        beat.saturated       = field[7][0];
        beat.last_in_channel = field[8][0];
        beat.last_in_frame   = field[9][0];
        beats.push_back(beat);
      end else if (fields > 0) begin
        $fatal(1, "FAIL %s %s line %0d", bench, name, beats.size() + 1);
      end
    end
    $fclose(handle);
  endtask

  task automatic read_value_beats(string directory, string name, string bench,
                                  ref value_beat_t beats[$]);
    int handle;
    int fields;
    longint field[10];
    handle = open_vector(directory, name, bench);
    while (!$feof(
        handle
    )) begin
      fields = read_beat_line(handle, field);
      if (fields == 10) begin
        value_beat_t beat;
        beat         = '0;
        beat.buffer  = buffer_t'(field[0]);
        beat.channel = channel_t'(field[1]);
        beat.group   = group_t'(field[2]);
        for (int lane = 0; lane < BinsPerGroup; lane++) begin
          beat.values[lane] = value_t'(field[3+lane]);
        end
        beat.windowed        = field[7][0];
        beat.last_in_channel = field[8][0];
        beat.last_in_frame   = field[9][0];
        beats.push_back(beat);
      end else if (fields > 0) begin
        $fatal(1, "FAIL %s %s line %0d", bench, name, beats.size() + 1);
      end
    end
    $fclose(handle);
  endtask

  task automatic read_filtered_beats(string directory, string name, string bench,
                                     ref filtered_beat_t beats[$]);
    int handle;
    int fields;
    longint field[10];
    handle = open_vector(directory, name, bench);
    while (!$feof(
        handle
    )) begin
      fields = read_beat_line(handle, field);
      if (fields == 10) begin
        filtered_beat_t beat;
        beat         = '0;
        beat.buffer  = buffer_t'(field[0]);
        beat.channel = channel_t'(field[1]);
        beat.group   = group_t'(field[2]);
        for (int lane = 0; lane < BinsPerGroup; lane++) begin
          beat.values[lane] = filtered_t'(field[3+lane]);
        end
        beat.windowed        = field[7][0];
        beat.last_in_channel = field[8][0];
        beat.last_in_frame   = field[9][0];
        beats.push_back(beat);
      end else if (fields > 0) begin
        $fatal(1, "FAIL %s %s line %0d", bench, name, beats.size() + 1);
      end
    end
    $fclose(handle);
  endtask

  // Lines of buffer, channel, ambient and four flags
  task automatic read_channel_infos(string directory, string name, string bench,
                                    ref channel_info_t infos[$]);
    int handle;
    int fields;
    longint field[7];
    handle = open_vector(directory, name, bench);
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6]
      );
      if (fields == 7) begin
        channel_info_t info;
        info                = '0;
        info.buffer         = buffer_t'(field[0]);
        info.channel        = channel_t'(field[1]);
        info.ambient        = ambient_t'(field[2]);
        info.ambient_var    = info.ambient;  // unfiltered unless the bench reads its own levels
        info.windowed       = field[3][0];
        info.saturated      = field[4][0];
        info.pileup_clamped = field[5][0];
        info.last_in_frame  = field[6][0];
        infos.push_back(info);
      end else if (fields > 0) begin
        $fatal(1, "FAIL %s %s line %0d", bench, name, infos.size() + 1);
      end
    end
    $fclose(handle);
  endtask

endpackage
