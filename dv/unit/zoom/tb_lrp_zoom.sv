// Testbench of the zoom tracks against a step script from the Python model.
module tb_lrp_zoom;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  snapshot_t     [NumBuffers-1:0] snapshots;
  logic                           point_valid;
  point_item_t                    point;
  profile_t                       next_profile;
  logic                           boundary;
  buffer_t                        boundary_buffer;
  window_table_t                  auto_windows;

  lrp_zoom u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .snapshots_i      (snapshots),
      .point_valid_i    (point_valid),
      .point_i          (point),
      .next_profile_i   (next_profile),
      .boundary_i       (boundary),
      .boundary_buffer_i(boundary_buffer),
      .auto_windows_o   (auto_windows)
  );

  // KNOBS AND STATE
  string directory;
  string steps[$];
  int idle_pct = 30;
  int pair_pct = 50;
  int max_cycles = 2_000_000;
  int cycle = 0;
  int boundaries = 0;
  logic snapshot_due;
  buffer_t snapshot_buffer;
  int snapshot_limit;
  logic [2*NumChannels-1:0] snapshot_valid_bits;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL tb_lrp_zoom watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Compares every window's valid bit, and its start where valid.
  task automatic check_windows(string line, int index);
    string rest;
    int position;
    int value;
    rest = line.substr(2, line.len() - 1);
    position = 0;
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < NumWindows; w++) begin
        int count;
        string token;
        // Tokens are hex numbers separated by single spaces.
        token = "";
        while (position < rest.len() && rest[position] == " ") position++;
        while (position < rest.len() && rest[position] != " " && rest[position] != "\n") begin
          token = {token, rest.substr(position, position)};
          position++;
        end
        count = $sscanf(token, "%h", value);
        if (count != 1) $fatal(1, "bad check line at step %0d", index);
        if (auto_windows[c][w].valid != value[14]
            || (value[14] && auto_windows[c][w].start != value[13:0])) begin
          report_error($sformatf(
                       "step %0d: channel %0d window %0d is %b %0d, expected %b %0d",
                       index,
                       c,
                       w,
                       auto_windows[c][w].valid,
                       auto_windows[c][w].start,
                       value[14],
                       value[13:0]
                       ));
        end
      end
    end
    checks++;
  endtask

  task automatic drive_point(string line);
    int kind, buffer, channel, echo, distance, position, windowed, window, count, ue, n;
    n = $sscanf(
        line,
        "P %d %d %h %d %h %h %d %d %d %d",
        kind,
        buffer,
        channel,
        echo,
        distance,
        position,
        windowed,
        window,
        count,
        ue
    );
    if (n != 10) $fatal(1, "bad point step: %s", line);
    point            = '0;
    point.kind       = item_e'(kind);
    point.buffer     = buffer_t'(buffer);
    point.channel    = channel_t'(channel);
    point.echo       = echo_t'(echo);
    point.distance   = distance_t'(distance);
    point.position   = tick_t'(position);
    point.windowed   = windowed[0];
    point.window     = window[0];
    point.echo_count = 3'(count);
    point.ue         = ue[0];
    point.intensity  = 16'($urandom);
    point.confidence = 8'($urandom);
    point_valid      = 1'b1;
  endtask

  // Drives a boundary and checks the windows that the snapshot takes in this cycle. The new
  // frame's snapshot is written at the end of the cycle, as lrp_regs does.
  task automatic drive_boundary(string line, string expected, int index);
    int buffer, limit, n;
    n = $sscanf(line, "B %d %h %h", buffer, limit, snapshot_valid_bits);
    if (n != 3) $fatal(1, "bad boundary step: %s", line);
    if (expected[0] != "W") $fatal(1, "boundary step %0d without its windows", index);
    if (buffer_t'(buffer) != boundary_buffer) $fatal(1, "step %0d: buffer out of step", index);
    boundary = 1'b1;
    #0.2;
    check_windows(expected, index);
    boundaries++;
    snapshot_buffer = buffer_t'(buffer);
    snapshot_limit  = limit;
    snapshot_due    = 1'b1;
  endtask

  // The items of a boundary's buffer end before it and start after it.
  function automatic bit same_buffer(string line, buffer_t buffer);
    int first, second, n;
    if (line[0] == "B") begin
      n = $sscanf(line, "B %d", first) + 1;
      second = first;
    end else begin
      n = $sscanf(line, "P %d %d", first, second);
    end
    if (n != 2) $fatal(1, "bad step: %s", line);
    return buffer_t'(second) == buffer;
  endfunction

  // STEPS
  initial begin
    int index;
    start_checks("tb_lrp_zoom");
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    void'($value$plusargs("idle_pct=%d", idle_pct));
    void'($value$plusargs("pair_pct=%d", pair_pct));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    read_steps(directory, "steps.txt", "tb_lrp_zoom", steps);
    snapshots              = '0;
    point_valid            = 1'b0;
    point                  = '0;
    boundary               = 1'b0;
    boundary_buffer        = '0;
    snapshot_due           = 1'b0;
    next_profile           = '0;
    next_profile.range_end = range_t'(1 << 14);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    index = 0;
    while (index < steps.size()) begin
      string line;
      @(negedge clk);
      point_valid = 1'b0;
      point       = 'x;
      if (boundary) begin
        boundary_buffer = ~boundary_buffer;
      end
      boundary = 1'b0;
      if (snapshot_due) begin
        snapshots[snapshot_buffer].valid = 1'b1;
        snapshots[snapshot_buffer].profile.miss_limit = MissLimitWidth'(snapshot_limit);
        for (int c = 0; c < NumChannels; c++) begin
          for (int w = 0; w < NumWindows; w++) begin
            snapshots[snapshot_buffer].windows[c][w].valid = snapshot_valid_bits[c*NumWindows+w];
            snapshots[snapshot_buffer].windows[c][w].start = tick_t'($urandom);
          end
        end
        snapshot_due = 1'b0;
      end
      while (index < steps.size() && steps[index][0] == "C") begin
        check_windows(steps[index], index);
        index++;
      end
      if (index >= steps.size()) break;
      if (percent_chance(idle_pct)) continue;
      line = steps[index];
      index++;
      unique case (line[0])
        "P": begin
          drive_point(line);
          // A boundary may meet an item of the other buffer in one cycle.
          if (index + 1 < steps.size() && steps[index][0] == "B" && percent_chance(
                  pair_pct
              ) && !same_buffer(
                  steps[index], point.buffer
              )) begin
            drive_boundary(steps[index], steps[index+1], index);
            index += 2;
          end
        end
        "B": begin
          if (index >= steps.size()) $fatal(1, "boundary step %0d without its windows", index);
          drive_boundary(line, steps[index], index - 1);
          index++;
          if (index < steps.size() && steps[index][0] == "P" && percent_chance(
                  pair_pct
              ) && !same_buffer(
                  steps[index], boundary_buffer
              )) begin
            drive_point(steps[index]);
            index++;
          end
        end
        "N": begin
          int shift, range_end, n;
          n = $sscanf(line, "N %d %h", shift, range_end);
          if (n != 2) $fatal(1, "bad profile step: %s", line);
          next_profile.zoom_shift = ZoomShiftWidth'(shift);
          next_profile.range_end  = range_t'(range_end);
        end
        "R": begin
          rst_n = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          boundary_buffer = '0;
        end
        default: $fatal(1, "unknown step: %s", line);
      endcase
    end

    @(negedge clk);
    point_valid = 1'b0;
    boundary    = 1'b0;
    repeat (4) @(negedge clk);
    $display("tb_lrp_zoom: %0d boundaries", boundaries);
    finish_checks();
  end

endmodule
