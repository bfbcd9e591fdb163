// Testbench of the AUTO shift tables against a step script from the Python model.
module tb_lrp_adapt;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  snapshot_t    [NumBuffers-1:0] snapshots;
  logic                          point_valid;
  point_item_t                   point;
  frame_shots_t [NumBuffers-1:0] frame_shots;
  logic                          boundary;
  buffer_t                       boundary_buffer;
  adapt_next_t                   adapt_next;
  shift_table_t                  auto_shifts;
  shift_table_t [           1:0] state;

  lrp_adapt u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .snapshots_i      (snapshots),
      .point_valid_i    (point_valid),
      .point_i          (point),
      .frame_shots_i    (frame_shots),
      .boundary_i       (boundary),
      .boundary_buffer_i(boundary_buffer),
      .adapt_next_i     (adapt_next),
      .auto_shifts_o    (auto_shifts),
      .state_o          (state)
  );

  // KNOBS AND STATE
  string directory;
  string steps[$];
  int idle_pct = 30;
  int pair_pct = 50;
  int max_cycles = 2_000_000;
  int cycle = 0;
  int boundaries = 0;
  shift_table_t [1:0] expected_state;
  logic after_boundary;
  logic snapshot_due;
  buffer_t snapshot_buffer;
  snapshot_t snapshot_next;
  logic [NumShifts-1:0] complete_next;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL tb_lrp_adapt watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic check_state(string when);
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < NumChannels; c++) begin
        check(state[p][c] == expected_state[p][c], $sformatf(
              "%s: profile %s channel %0d state %0d, expected %0d",
              when,
              p ? "B" : "A",
              c,
              state[p][c],
              expected_state[p][c]
              ));
      end
    end
  endtask

  task automatic drive_point(string line);
    int kind, buffer, channel, echo, intensity, confidence, saturated, count, ue, n;
    n = $sscanf(
        line,
        "P %d %d %h %d %h %h %d %d %d",
        kind,
        buffer,
        channel,
        echo,
        intensity,
        confidence,
        saturated,
        count,
        ue
    );
    if (n != 9) $fatal(1, "bad point step: %s", line);
    // Fields the unit must not read carry noise.
    point               = point_item_t'({$urandom, $urandom, $urandom, $urandom});
    point.kind          = item_e'(kind);
    point.buffer        = buffer_t'(buffer);
    point.channel       = channel_t'(channel);
    point.echo          = echo_t'(echo);
    point.raw_intensity = IntensityWidth'(intensity);
    point.confidence    = ConfidenceWidth'(confidence);
    point.saturated     = saturated[0];
    point.echo_count    = 3'(count);
    point.ue            = ue[0];
    point_valid         = 1'b1;
  endtask

  task automatic drive_config(string line);
    int cfg_id, max_a, max_b, n;
    shift_table_t shots;
    n = $sscanf(line, "K %h %d %d %h", cfg_id, max_a, max_b, shots);
    if (n != 4) $fatal(1, "bad config step: %s", line);
    adapt_next.cfg_id      = cfg_id_t'(cfg_id);
    adapt_next.shift_max_a = shift_t'(max_a);
    adapt_next.shift_max_b = shift_t'(max_b);
    adapt_next.shots_table = shots;
  endtask

  // Drives the boundary and checks the shifts that the snapshot takes in this cycle.
  task automatic drive_boundary(string line, int index);
    int buffer, profile_b, n;
    shift_table_t expected_shifts;
    shift_table_t [1:0] old_state;
    shift_table_t [1:0] new_state;
    shift_table_t old_a, old_b, new_a, new_b;  // whole targets, since not every simulator's $sscanf writes an element of a packed array
    int cfg_id, snap_profile, adapt, int_low, int_high, conf_high, complete;
    channel_mask_t mask;
    shift_table_t  shifts;
    n = $sscanf(
        line,
        "B %d %d %h %h %h %h %h %h %d %d %h %h %h %h %h %h",
        buffer,
        profile_b,
        expected_shifts,
        old_a,
        old_b,
        new_a,
        new_b,
        cfg_id,
        snap_profile,
        adapt,
        int_low,
        int_high,
        conf_high,
        mask,
        shifts,
        complete
    );
    if (n != 16) $fatal(1, "bad boundary step: %s", line);
    old_state = {old_b, old_a};
    new_state = {new_b, new_a};
    if (old_state != expected_state || buffer_t'(buffer) != boundary_buffer) begin
      $fatal(1, "step %0d: script out of step with the testbench", index);
    end
    boundary             = 1'b1;
    boundary_buffer      = buffer_t'(buffer);
    adapt_next.profile_b = profile_b[0];
    #0.2;
    for (int c = 0; c < NumChannels; c++) begin
      check(auto_shifts[c] == expected_shifts[c], $sformatf(
            "step %0d: boundary %0d channel %0d shift %0d, expected %0d",
            index,
            boundaries,
            c,
            auto_shifts[c],
            expected_shifts[c]
            ));
    end
    check_state($sformatf("step %0d: in the boundary cycle", index));
    expected_state = new_state;
    boundaries++;

    snapshot_next                      = snapshot_t'({128{$urandom}});
    snapshot_next.valid                = 1'b1;
    snapshot_next.cfg_id               = cfg_id_t'(cfg_id);
    snapshot_next.profile_b            = snap_profile[0];
    snapshot_next.profile.adapt        = adapt_e'(adapt);
    snapshot_next.profile.int_low      = IntensityWidth'(int_low);
    snapshot_next.profile.int_high     = IntensityWidth'(int_high);
    snapshot_next.profile.conf_high    = ConfidenceWidth'(conf_high);
    snapshot_next.profile.channel_mask = mask;
    snapshot_next.shifts               = shifts;
    complete_next                      = NumShifts'(complete);
    snapshot_buffer                    = buffer_t'(buffer);
    snapshot_due                       = 1'b1;
  endtask

  // The items of a boundary's buffer end before it and start after it.
  function automatic bit same_buffer(string line, buffer_t buffer);
    int first, second, n;
    n = $sscanf(line.substr(2, line.len() - 1), "%d %d", first, second);
    if (n != 2) $fatal(1, "bad step: %s", line);
    return buffer_t'(line[0] == "B" ? first : second) == buffer;
  endfunction

  // STEPS
  initial begin
    int index;
    start_checks("tb_lrp_adapt");
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "+vectors=DIR is required");
    void'($value$plusargs("idle_pct=%d", idle_pct));
    void'($value$plusargs("pair_pct=%d", pair_pct));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    read_steps(directory, "steps.txt", "tb_lrp_adapt", steps);
    snapshots       = '0;
    frame_shots     = '0;
    point_valid     = 1'b0;
    point           = '0;
    boundary        = 1'b0;
    boundary_buffer = '0;
    adapt_next      = '0;
    expected_state  = '0;
    after_boundary  = 1'b0;
    snapshot_due    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    index = 0;
    while (index < steps.size()) begin
      string line;
      @(negedge clk);
      point_valid = 1'b0;
      point       = 'x;

      // The snapshot and the frame's shot counts of a boundary are seen from the next cycle, and
      // between boundaries the buffer and profile inputs already name the next boundary's.
      if (boundary) begin
        boundary_buffer = ~boundary_buffer;
      end
      boundary = 1'b0;
      adapt_next.profile_b = $urandom_range(1);
      if (snapshot_due) begin
        snapshots[snapshot_buffer] = snapshot_next;
        for (int s = 0; s < NumShifts; s++) begin
          frame_shots[snapshot_buffer].fired[s] = shot_count_t'($urandom);
        end
        frame_shots[snapshot_buffer].complete = complete_next;
        snapshot_due = 1'b0;
      end
      if (after_boundary || percent_chance(5)) begin
        check_state($sformatf("step %0d: between boundaries", index));
        after_boundary = 1'b0;
      end

      if (percent_chance(idle_pct)) continue;
      line = steps[index];
      index++;
      unique case (line[0])
        "P": begin
          drive_point(line);
          // A boundary may meet an item of the other buffer in one cycle.
          if (index < steps.size() && steps[index][0] == "B" && percent_chance(
                  pair_pct
              ) && !same_buffer(
                  steps[index], point.buffer
              )) begin
            drive_boundary(steps[index], index);
            index++;
            after_boundary = 1'b1;
          end
        end
        "B": begin
          drive_boundary(line, index - 1);
          after_boundary = 1'b1;
          if (index < steps.size() && steps[index][0] == "P" && percent_chance(
                  pair_pct
              ) && !same_buffer(
                  steps[index], boundary_buffer
              )) begin
            drive_point(steps[index]);
            index++;
          end
        end
        "K": drive_config(line);
        "R": begin
          rst_n = 1'b0;
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          expected_state = '0;
          boundary_buffer = '0;
          boundary = 1'b0;
          check_state($sformatf("step %0d: after reset", index - 1));
        end
        default: $fatal(1, "unknown step: %s", line);
      endcase
    end

    @(negedge clk);
    point_valid = 1'b0;
    boundary    = 1'b0;
    @(negedge clk);
    check_state("at the end");
    $display("tb_lrp_adapt: %0d boundaries", boundaries);
    finish_checks(boundaries * NumChannels);
  end

endmodule
