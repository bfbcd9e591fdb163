module tb_lrp_adapt_formal;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;

  localparam int unsigned Channels = 8;
  localparam int unsigned IdBits = 3;
  localparam int unsigned NumProfiles = 2;
  localparam int unsigned Cycles = 400_000;
  localparam int unsigned ResetEvery = 150_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic boundary;
  logic profile_b;
  logic commit;
  logic [IdBits-1:0] commit_id;
  shift_t [NumProfiles-1:0] commit_max;
  shift_t [Channels-1:0] commit_shots;
  adapt_e frame_adapt;
  logic [IntensityWidth-1:0] frame_low;
  logic [IntensityWidth-1:0] frame_high;
  logic [ConfidenceWidth-1:0] frame_conf;
  logic [Channels-1:0] frame_mask;
  shift_t [Channels-1:0] frame_shifts;
  logic [NumShifts-1:0] frame_complete;
  logic item_valid;
  logic item_echo;
  logic [IntensityWidth-1:0] item_intensity;
  logic [ConfidenceWidth-1:0] item_confidence;
  logic item_saturated;
  logic item_ue;

  lrp_adapt_formal #(
      .Channels(Channels),
      .IdBits  (IdBits)
  ) u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .boundary_i       (boundary),
      .profile_b_i      (profile_b),
      .commit_i         (commit),
      .commit_id_i      (commit_id),
      .commit_max_i     (commit_max),
      .commit_shots_i   (commit_shots),
      .frame_adapt_i    (frame_adapt),
      .frame_low_i      (frame_low),
      .frame_high_i     (frame_high),
      .frame_conf_i     (frame_conf),
      .frame_mask_i     (frame_mask),
      .frame_shifts_i   (frame_shifts),
      .frame_complete_i (frame_complete),
      .item_valid_i     (item_valid),
      .item_echo_i      (item_echo),
      .item_intensity_i (item_intensity),
      .item_confidence_i(item_confidence),
      .item_saturated_i (item_saturated),
      .item_ue_i        (item_ue)
  );

  int unsigned seed;
  int unsigned cycle = 0;
  int unsigned boundaries = 0;
  int unsigned moves = 0;
  int unsigned stale_drops = 0;
  int unsigned old_id_drops = 0;
  int unsigned seeds_over_results = 0;
  int unsigned shared_cycles = 0;

  function automatic shift_t draw_shift();
    return $urandom_range(3) == 0 ? shift_t'($urandom) : shift_t'($urandom_range(2));
  endfunction

  // STIMULUS
  // Thresholds sit in a narrow range, so echoes land on both sides of each.
  always @(negedge clk) begin
    if (rst_n) begin
      boundary = $urandom_range(99) < 4;
      profile_b = 1'($urandom);
      commit = $urandom_range(99) < 2;
      commit_id = IdBits'($urandom);
      for (int p = 0; p < NumProfiles; p++) begin
        commit_max[p] = $urandom_range(1) ? 3'd7 : shift_t'($urandom);
      end
      for (int c = 0; c < Channels; c++) begin
        commit_shots[c] = draw_shift();
      end
      case ($urandom_range(
          9
      ))
        0: frame_adapt = AdaptOff;
        1: frame_adapt = AdaptManual;
        default: frame_adapt = AdaptAuto;
      endcase
      frame_low = IntensityWidth'($urandom_range(40));
      frame_high = frame_low + IntensityWidth'($urandom_range(40));
      frame_conf = ConfidenceWidth'($urandom_range(40));
      frame_mask = $urandom_range(3) == 0 ? Channels'($urandom) : '1;
      frame_complete = $urandom_range(4) == 0 ? ~((NumShifts'(1) << $urandom_range(8)) - 1'b1) : '1;
      item_valid = $urandom_range(99) < 70;
      item_echo = $urandom_range(99) < 55;
      item_intensity = IntensityWidth'($urandom_range(90));
      item_confidence = ConfidenceWidth'($urandom_range(50));
      item_saturated = $urandom_range(99) < 4;
      item_ue = $urandom_range(99) < 6;

      // Most AUTO frames run the shifts that the unit offers, as the register file writes them.
      #0.1;
      for (int c = 0; c < Channels; c++) begin
        frame_shifts[c] = (frame_adapt == AdaptAuto && $urandom_range(9) != 0) ?
            u_harness.auto_shifts[c] : draw_shift();
      end
    end
  end

  // TALLIES
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_harness.boundary) begin
      boundaries++;
      if (!u_harness.ref_seed && u_harness.moved) moves++;
      if (!u_harness.ref_seed && u_harness.stale_drop) stale_drops++;
      if (!u_harness.ref_seed && u_harness.result_waiting &&
          u_harness.staged.id != u_harness.ref_seed_id_q) begin
        old_id_drops++;
      end
      if (u_harness.ref_seeded_q && u_harness.ref_seed && u_harness.result_waiting) begin
        seeds_over_results++;
      end
      if (u_harness.point_valid) shared_cycles++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    boundary = 1'b0;
    profile_b = 1'b0;
    commit = 1'b0;
    commit_id = '0;
    commit_max = '0;
    commit_shots = '0;
    frame_adapt = AdaptOff;
    frame_low = '0;
    frame_high = '0;
    frame_conf = '0;
    frame_mask = '0;
    frame_shifts = '0;
    frame_complete = '0;
    item_valid = 1'b0;
    item_echo = 1'b0;
    item_intensity = '0;
    item_confidence = '0;
    item_saturated = 1'b0;
    item_ue = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned run = 0; run < Cycles / ResetEvery; run++) begin
      repeat (ResetEvery) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (Cycles % ResetEvery) @(negedge clk);
    $display("boundaries %0d, moves %0d, stale drops %0d, older ID drops %0d", boundaries, moves,
             stale_drops, old_id_drops);
    $display("seeds over waiting results %0d, boundaries beside an item %0d", seeds_over_results,
             shared_cycles);
    if (moves == 0 || stale_drops == 0 || old_id_drops == 0 || seeds_over_results == 0 ||
        shared_cycles == 0) begin
      $display("FAIL tb_lrp_adapt_formal too few cases");
      $fatal(1, "coverage of the harness");
    end
    $display("PASS tb_lrp_adapt_formal %0d cycles", cycle);
    $finish;
  end

endmodule
