module tb_lrp_cfg_formal;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;
  import lrp_regs_pkg::*;

  localparam int unsigned Cycles = 100_000;
  localparam int unsigned WatchdogCycles = 2 * Cycles;
  localparam logic [3:0] FullStrobe = 4'hF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // UNIT
  logic                   [   ApbAddrWidth-1:0] paddr;
  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic                   [   ApbDataWidth-1:0] pwdata;
  logic                   [                3:0] pstrb;
  logic                                         pready;
  logic                   [   ApbDataWidth-1:0] prdata;
  logic                                         pslverr;
  logic                                         irq;
  logic                                         enable_next;
  channel_mask_t                                first_gates_next;
  logic                                         cfg_valid;
  logic                   [ SafetyCapWidth-1:0] safety_cap;
  profile_t                                     next_profile;
  window_table_t                                auto_windows;
  snapshot_t                                    next_snapshot;
  snapshot_t              [     NumBuffers-1:0] snapshots;
  adapt_next_t                                  adapt_next;
  shift_table_t                                 auto_shifts = '0;
  shift_table_t           [                1:0] adapt_state = '0;
  logic                                         boundary;
  buffer_t                                      boundary_buffer;
  logic                                         held;
  buffer_state_e          [     NumBuffers-1:0] buffer_state;
  logic                                         init_done;
  frame_done_t                                  frame_done;
  shot_counts_t                                 shot_counts;
  ingress_counts_t                              ingress_counts;
  ingress_global_counts_t                       ingress_global_counts;
  hist_counts_t           [     NumBuffers-1:0] hist_counts;
  frame_flags_t           [     NumBuffers-1:0] frame_flags;
  dma_ctrl_t                                    dma_ctrl;
  logic                                         desc_valid;
  logic                                         desc_ready;
  dma_desc_t                                    desc;
  logic                                         load_result_valid;
  dma_load_result_t                             load_result;
  dma_error_t                                   dma_error;
  logic                   [AgeCounterWidth-1:0] age_lower_hist;
  logic                   [AgeCounterWidth-1:0] age_higher_hist;
  logic                   [AgeCounterWidth-1:0] age_lower_points;
  logic                   [AgeCounterWidth-1:0] age_higher_points;

  lrp_regs u_regs (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .paddr_i                (paddr),
      .psel_i                 (psel),
      .penable_i              (penable),
      .pwrite_i               (pwrite),
      .pwdata_i               (pwdata),
      .pstrb_i                (pstrb),
      .pprot_i                (3'b000),
      .pready_o               (pready),
      .prdata_o               (prdata),
      .pslverr_o              (pslverr),
      .irq_o                  (irq),
      .enable_next_o          (enable_next),
      .first_gates_next_o     (first_gates_next),
      .cfg_valid_o            (cfg_valid),
      .safety_cap_o           (safety_cap),
      .next_profile_o         (next_profile),
      .auto_windows_i         (auto_windows),
      .next_snapshot_o        (next_snapshot),
      .snapshots_o            (snapshots),
      .adapt_next_o           (adapt_next),
      .auto_shifts_i          (auto_shifts),
      .adapt_state_i          (adapt_state),
      .boundary_i             (boundary),
      .boundary_buffer_i      (boundary_buffer),
      .held_i                 (held),
      .buffer_state_i         (buffer_state),
      .init_done_i            (init_done),
      .frame_done_i           (frame_done),
      .shot_counts_i          (shot_counts),
      .ingress_counts_i       (ingress_counts),
      .ingress_global_counts_i(ingress_global_counts),
      .hist_counts_i          (hist_counts),
      .frame_flags_o          (frame_flags),
      .ecc_events_i           ('0),
      .ecc_capture_i          ('0),
      .ecc_ue_flags_i         ('0),
      .ecc_inject_o           (),
      .ecc_inject_fired_i     (1'b0),
      .dma_ctrl_o             (dma_ctrl),
      .desc_valid_o           (desc_valid),
      .desc_ready_i           (desc_ready),
      .desc_o                 (desc),
      .load_result_valid_i    (load_result_valid),
      .load_result_i          (load_result),
      .dma_error_i            (dma_error),
      .age_lower_hist_i       (age_lower_hist),
      .age_higher_hist_i      (age_higher_hist),
      .age_lower_points_i     (age_lower_points),
      .age_higher_points_i    (age_higher_points)
  );

  // OBSERVED STATE
  cfg_bank_t shadow;
  cfg_bank_t committed;
  cfg_id_t   committed_id;
  logic      commit_accepted;
  logic      commit_complete;

  assign shadow = u_regs.u_bank.shadow_q;
  assign committed = u_regs.u_bank.committed_q;
  assign committed_id = u_regs.u_bank.committed_id_q;
  assign commit_accepted = u_regs.u_bank.commit_accepted_o;
  assign commit_complete = psel && penable && pwrite && pready
      && paddr[ApbAddrWidth-1:2] == RegCommit && pstrb == FullStrobe && pwdata[0];

  // PROPERTIES
  int unsigned errors = 0;

  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_buffer
    SnapshotHeld :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(boundary && boundary_buffer == buffer) |=> snapshots[buffer] == $past(
        snapshots[buffer]
    ))
    else begin
      errors++;
      $error("snapshot %0d changed outside its boundary", buffer);
    end
  end

  SnapshotTaken :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |=> snapshots[$past(
      boundary_buffer
  )] == $past(
      next_snapshot
  ))
  else begin
    errors++;
    $error("snapshot differs from the next snapshot of its boundary");
  end

  SnapshotId :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |=> snapshots[$past(
      boundary_buffer
  )].cfg_id == $past(
      committed_id
  ))
  else begin
    errors++;
    $error("snapshot ID differs from the committed ID of its boundary");
  end

  AcceptedOnCompletion :
  assert property (@(posedge clk) disable iff (!rst_n) commit_accepted |-> commit_complete)
  else begin
    errors++;
    $error("commit accepted without a completing commit write");
  end

  CommittedHeld :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_accepted |=> committed == $past(
      committed
  ) && committed_id == $past(
      committed_id
  ))
  else begin
    errors++;
    $error("committed bank changed without an accepted commit");
  end

  CommittedFromShadow :
  assert property (@(posedge clk) disable iff (!rst_n) commit_accepted |=> committed == $past(
      shadow
  ) && committed_id != $past(
      committed_id
  ))
  else begin
    errors++;
    $error("accepted commit did not take the shadow with a new ID");
  end

  shift_table_t manual_shifts;
  logic         shifts_ok;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      manual_shifts[channel] = committed.shots_table[channel] < next_snapshot.profile.shift_max
          ? committed.shots_table[channel] : next_snapshot.profile.shift_max;
    end
    unique case (next_snapshot.profile.adapt)
      AdaptManual: shifts_ok = next_snapshot.shifts == manual_shifts;
      AdaptAuto: shifts_ok = next_snapshot.shifts == auto_shifts;
      default: shifts_ok = next_snapshot.shifts == '0;
    endcase
  end

  AdaptNext :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_next.cfg_id == committed_id
      && adapt_next.profile_b == next_snapshot.profile_b
      && adapt_next.shift_max_a == committed.profile_a.shift_max
      && adapt_next.shift_max_b == committed.profile_b.shift_max
      && adapt_next.shots_table == committed.shots_table)
  else begin
    errors++;
    $error("adapt_next differs from the committed bank or the next frame's profile");
  end

  NextShifts :
  assert property (@(posedge clk) disable iff (!rst_n) shifts_ok)
  else begin
    errors++;
    $error("next snapshot shifts differ from the rule of its ADAPT");
  end

  // RANDOM SOURCE
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  `include "tb_lrp_apb_master.svh"

  // FRAME AND COUNTER EVENTS
  // Frames follow the sequencer's contract, which the register file asserts: a boundary needs a
  // committed configuration and a buffer with no frame in flight, and a frame completes only
  // after its boundary. Load results come only while a load waits, for its own stream.
  logic [$bits(window_table_t)-1:0] window_bits;
  logic [NumBuffers-1:0] busy;
  logic result_draw;
  int unsigned boundaries = 0;
  int unsigned id_changes = 0;
  int unsigned shifted_boundaries = 0;

  always @(posedge clk) begin
    buffer_t start_buffer;
    buffer_t done_buffer;
    logic start;
    logic done;
    if (!rst_n) begin
      busy = '0;
    end else begin
      if (frame_done.valid) begin
        busy[frame_done.buffer] = 1'b0;
      end
      if (boundary) begin
        busy[boundary_buffer] = 1'b1;
        boundaries++;
        if (next_snapshot.shifts != '0) begin
          shifted_boundaries++;
        end
        if (snapshots[boundary_buffer].cfg_id != next_snapshot.cfg_id) begin
          id_changes++;
        end
      end
    end
    done_buffer = buffer_t'(random_word());
    done = rst_n && busy[done_buffer] && below(6) == 0;
    start_buffer = buffer_t'(random_word());
    start = rst_n && cfg_valid && !busy[start_buffer] && !(done && done_buffer == start_buffer)
        && below(3) == 0;
    boundary <= start;
    boundary_buffer <= start_buffer;
    frame_done <= '{
        valid: done,
        buffer: done_buffer,
        point_count: 9'(random_word()),
        dma_error: 1'(random_word()),
        dump_written: 1'b0,
        dump_format: DumpRaw,
        dump_cut: 1'b0,
        dump_length: '0
    };
    for (int unsigned bit_index = 0; bit_index < $bits(window_bits); bit_index += 32) begin
      window_bits[bit_index+:32] <= random_word();
    end
    held <= below(8) == 0;
    buffer_state <= (NumBuffers * 2)'(random_word());
    init_done <= 1'(random_word());
    // A fired slot sets the shift bits 0 to s together
    shot_counts <= '{
        fired: below(2) == 0 ? 8'((2 << below(NumShifts)) - 1) : 8'd0,
        suppressed: 1'(random_word()),
        buffer: buffer_t'(random_word())
    };
    if (below(4) == 0) begin
      for (int unsigned bit_index = 0; bit_index < $bits(shift_table_t); bit_index += 32) begin
        auto_shifts[bit_index+:32] <= random_word();
        adapt_state[0][bit_index+:32] <= random_word();
        adapt_state[1][bit_index+:32] <= random_word();
      end
    end
    ingress_counts <= $bits(ingress_counts_t)'(random_word());
    ingress_global_counts <= $bits(ingress_global_counts_t)'(random_word());
    hist_counts <= below(16) == 0 ? $bits(hist_counts)'({random_word(), random_word()}) : '0;
    desc_ready <= 1'(random_word());
    result_draw <= below(8) == 0;
    load_result.refused <= 1'(random_word());
    load_result.reason <= dma_reason_e'(random_word());
    dma_error <= $bits(dma_error_t)'({below(32) == 0, random_word(), random_word()});
    age_lower_hist <= random_word();
    age_higher_hist <= random_word();
    age_lower_points <= random_word();
    age_higher_points <= random_word();
  end

  assign load_result_valid = result_draw && u_regs.u_dma.waiting_q;
  assign load_result.stream = u_regs.u_dma.load_stream_q;
  assign auto_windows = window_table_t'(window_bits);


  // A word of a profile that passes validation, with the free fields drawn
  function automatic int unsigned good_word(profile_index_t index);
    unique case (index)
      ProfileBinning:
      return 4 | (1 << 4) | (below(2) << 8) | (below(4) == 0 ? 1 << 9 : 0) | (3 << 12);
      ProfileShots: return 40 + below(200);
      ProfilePeriod: return 834 | (20 << 16) | (1 << 31);
      ProfileChmaskLo, ProfileChmaskHi: return random_word();
      ProfileSpad: return 2 | (500 << 16);
      ProfileGate: return 100 | (9000 << 16);
      ProfileRange: return 10000 | (50 << 16);
      ProfileAmbient: return 64 << 16;
      ProfilePileup: return below(2) | (40 << 8);
      ProfileDetect: return below(4) | (32'h30 << 8) | (2 << 16);
      ProfileDump: return below(4);
      // SPATIAL in one profile write of four, so that FRAME_SHORT leaves most short frames valid
      ProfileSpatial: return below(4) == 0 ? random_word() : random_word() & ~32'h1;
      // ADAPT with at least 16 selected slots, and marks that pass
      ProfileAdapt: return below(3) | (below(2) << 4) | ((32'h30 + below(32'hD0)) << 8);
      ProfileMarks: begin
        int unsigned int_low;
        int_low = below(32'h4000);
        return int_low | ((4 * int_low + below(32'h10000 - 4 * int_low)) << 16);
      end
      default: return random_word();
    endcase
  endfunction


  // One transfer drawn from the mix: profile, mode, kernel, calibration, commit, DMA and
  // interrupt writes, reads, and erroneous accesses.
  int unsigned commits = 0;
  task automatic random_transfer();
    int unsigned kind;
    word_addr_t  base;
    kind = below(100);
    base = below(2) == 0 ? RegProfileA : RegProfileB;
    if (kind < 25) begin
      int unsigned index;
      index = below(ProfileWords);
      write_word(base + word_addr_t'(index), below(12) == 0 ? random_word() : good_word(
                 profile_index_t'(index)));
    end else if (kind < 30) begin
      write_word(RegMode, below(10) == 0 ? 3 : below(3));
    end else if (kind < 34) begin
      int unsigned length;
      length = 1 + below(16);
      write_word(RegKernelMeta + word_addr_t'(below(NumKernels)), length | (below(length) << 8));
    end else if (kind < 38) begin
      write_word(RegCalAddr, random_word() & 32'h3FF);
    end else if (kind < 50) begin
      write_word(RegCalData, random_word());
    end else if (kind < 60) begin
      commits++;
      write_word(RegCommit, below(8) == 0 ? 0 : 1);
    end else if (kind < 64) begin
      apb(32'({RegCommit, 2'b00}), 1'b1, 1, 4'(below(15)));
    end else if (kind < 68) begin
      write_word(RegDmaLoad, random_word());
    end else if (kind < 74) begin
      write_word(word_addr_t'(RegDmaCtrl + word_addr_t'(below(11))), random_word());
    end else if (kind < 78) begin
      write_word(below(2) == 0 ? RegIrqStatus : RegCtrl, random_word());
    end else if (kind < 92) begin
      apb(below(1 << ApbAddrWidth), 1'b0, 0, 4'h0);
    end else begin
      apb(below(1 << ApbAddrWidth), 1'b1, random_word(), 4'(random_word()));
    end
  endtask

  // CHECK COUNT
  // Every property is evaluated in every cycle out of reset, and the count takes those whose
  // antecedent held.
  int unsigned checks = 0;
  int unsigned accepted = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      checks += NumBuffers - (boundary ? 1 : 0);
      checks += boundary ? 2 : 0;
      checks += 3;
      if (commit_accepted) begin
        accepted++;
      end
    end
  end

  // WATCHDOG
  int unsigned cycle_count = 0;
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WatchdogCycles) begin
      $display("FAIL tb_lrp_cfg_formal watchdog after %0d cycles", cycle_count);
      $fatal(1, "watchdog");
    end
  end

  // STIMULUS
  int unsigned seed;
  initial begin
    // The simulator's seed feeds the generator unless a seed is given as a plusarg.
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom();
    end
    rng_state = rng_state ^ (longint'(seed) << 21) ^ longint'(seed);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    write_word(RegMode, 2);
    write_profile(RegProfileA);
    write_profile(RegProfileB);
    write_word(RegCommit, 1);
    while (cycle_count < Cycles) begin
      random_transfer();
      if (below(4) == 0) begin
        repeat (below(4)) @(posedge clk);
      end
    end
    repeat (4) @(posedge clk);
    $display("boundaries %0d, with a new ID %0d, with shifts %0d, commits %0d, accepted %0d",
             boundaries, id_changes, shifted_boundaries, commits, accepted);
    if (errors != 0 || boundaries == 0 || id_changes == 0 || shifted_boundaries == 0
        || accepted < 2) begin
      $display("FAIL tb_lrp_cfg_formal %0d errors, %0d boundaries, %0d accepted commits", errors,
               boundaries, accepted);
      $fatal(1, "configuration properties");
    end
    $display("PASS tb_lrp_cfg_formal %0d checks", checks);
    $finish;
  end

endmodule
