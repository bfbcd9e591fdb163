module tb_lrp_cfgchain;
  timeunit 1ns; timeprecision 1ps;

  import lrp_pkg::*;
  import lrp_regs_pkg::*;

  localparam int unsigned Cycles = 200_000;
  localparam int unsigned WatchdogCycles = 2 * Cycles;
  localparam int unsigned WindowCycles = 8;
  localparam int unsigned RingDepth = 4;
  localparam logic [3:0] FullStrobe = 4'hF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // Frames as short as in the proof
  defparam u_regs.u_bank.u_validate.MinFrameCycles = 4;

  // UNITS
  logic                   [    ApbAddrWidth-1:0]                     paddr;
  logic                                                              psel;
  logic                                                              penable;
  logic                                                              pwrite;
  logic                   [    ApbDataWidth-1:0]                     pwdata;
  logic                   [                 3:0]                     pstrb;
  logic                                                              pready;
  logic                   [    ApbDataWidth-1:0]                     prdata;
  logic                                                              pslverr;
  logic                                                              irq;
  logic                                                              enable_next;
  channel_mask_t                                                     first_gates_next;
  logic                                                              cfg_valid;
  logic                   [  SafetyCapWidth-1:0]                     safety_cap;
  profile_t                                                          next_profile;
  snapshot_t                                                         next_snapshot;
  snapshot_t              [      NumBuffers-1:0]                     snapshots;
  frame_flags_t           [      NumBuffers-1:0]                     frame_flags;
  dma_ctrl_t                                                         dma_ctrl;
  logic                                                              desc_valid;
  dma_desc_t                                                         desc;
  logic                                                              boundary;
  buffer_t                                                           boundary_buffer;
  logic                                                              held;
  buffer_state_e          [      NumBuffers-1:0]                     buffer_state;
  logic                                                              init_done;
  frame_done_t                                                       frame_done;
  logic                                                              laser_trig;
  channel_mask_t                                                     spad_gate;
  logic                                                              frame_sync;
  logic                                                              shot_push;
  shot_ctx_t                                                         shot_ctx;
  logic                                                              shot_close;
  logic                                                              frame_close_valid;
  frame_close_t                                                      frame_close;
  shot_counts_t                                                      shot_counts;
  logic                                                              tdc_start_valid;
  tick_t                                                             tdc_start_time;
  logic                   [        NumLanes-1:0]                     tdc_ev_valid;
  logic                   [        NumLanes-1:0][  ChannelWidth-1:0] tdc_ev_channel;
  logic                   [        NumLanes-1:0][     TickWidth-1:0] tdc_ev_time;
  hist_update_t           [        NumLanes-1:0]                     updates;
  logic                                                              close_valid;
  frame_close_t                                                      close;
  logic                   [OutOfWindowWidth-1:0]                     oow_read_count;
  logic                   [      NumWindows-1:0][PreWindowWidth-1:0] prewin_read_counts;
  ingress_counts_t                                                   ingress_counts;
  ingress_global_counts_t                                            ingress_global_counts;
  adapt_next_t                                                       adapt_next;
  shift_table_t                                                      auto_shifts;
  shift_table_t           [     NumProfiles-1:0]                     adapt_state;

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
      .auto_windows_i         ('0),
      .adapt_next_o           (adapt_next),
      .auto_shifts_i          (auto_shifts),
      .adapt_state_i          (adapt_state),
      .next_snapshot_o        (next_snapshot),
      .snapshots_o            (snapshots),
      .boundary_i             (boundary),
      .boundary_buffer_i      (boundary_buffer),
      .held_i                 (held),
      .buffer_state_i         (buffer_state),
      .init_done_i            (init_done),
      .frame_done_i           (frame_done),
      .shot_counts_i          (shot_counts),
      .ingress_counts_i       (ingress_counts),
      .ingress_global_counts_i(ingress_global_counts),
      .hist_counts_i          ('0),
      .frame_flags_o          (frame_flags),
      .ecc_events_i           ('0),
      .ecc_capture_i          ('0),
      .ecc_ue_flags_i         ('0),
      .ecc_inject_o           (),
      .ecc_inject_fired_i     (1'b0),
      .dma_ctrl_o             (dma_ctrl),
      .desc_valid_o           (desc_valid),
      .desc_ready_i           (1'b1),
      .desc_o                 (desc),
      .load_result_valid_i    (1'b0),
      .load_result_i          ('0),
      .dma_error_i            ('0),
      .age_lower_hist_i       ('0),
      .age_higher_hist_i      ('0),
      .age_lower_points_i     ('0),
      .age_higher_points_i    ('0)
  );

  lrp_shot #(
      .WindowCycles(WindowCycles),
      .RingDepth   (RingDepth)
  ) u_shot (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enable_next_i      (enable_next),
      .cfg_valid_i        (cfg_valid),
      .init_done_i        (init_done),
      .buffer_state_i     (buffer_state),
      .frame_done_i       (frame_done),
      .first_gates_next_i (first_gates_next),
      .next_snapshot_i    (next_snapshot),
      .safety_cap_i       (safety_cap),
      .laser_trig_o       (laser_trig),
      .spad_gate_o        (spad_gate),
      .frame_sync_o       (frame_sync),
      .boundary_o         (boundary),
      .boundary_buffer_o  (boundary_buffer),
      .held_o             (held),
      .shot_push_o        (shot_push),
      .shot_ctx_o         (shot_ctx),
      .shot_close_o       (shot_close),
      .frame_close_valid_o(frame_close_valid),
      .frame_close_o      (frame_close),
      .shot_counts_o      (shot_counts)
  );

  lrp_ingress u_ingress (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tdc_start_valid_i   (tdc_start_valid),
      .tdc_start_time_i    (tdc_start_time),
      .tdc_ev_valid_i      (tdc_ev_valid),
      .tdc_ev_channel_i    (tdc_ev_channel),
      .tdc_ev_time_i       (tdc_ev_time),
      .snapshots_i         (snapshots),
      .boundary_i          (boundary),
      .boundary_buffer_i   (boundary_buffer),
      .shot_push_i         (shot_push),
      .shot_ctx_i          (shot_ctx),
      .shot_close_i        (shot_close),
      .frame_close_valid_i (frame_close_valid),
      .frame_close_i       (frame_close),
      .updates_o           (updates),
      .close_valid_o       (close_valid),
      .close_o             (close),
      .oow_read_buffer_i   ('0),
      .oow_read_channel_i  ('0),
      .oow_read_count_o    (oow_read_count),
      .prewin_read_counts_o(prewin_read_counts),
      .counts_o            (ingress_counts),
      .global_counts_o     (ingress_global_counts)
  );

  lrp_cfgchain_check u_check (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boundary_i         (boundary),
      .boundary_buffer_i  (boundary_buffer),
      .next_snapshot_i    (next_snapshot),
      .snapshots_i        (snapshots),
      .buffer_state_i     (buffer_state),
      .laser_trig_i       (laser_trig),
      .spad_gate_i        (spad_gate),
      .shot_ctx_i         (shot_ctx),
      .shot_counts_i      (shot_counts),
      .frame_close_valid_i(frame_close_valid),
      .frame_close_i      (frame_close),
      .updates_i          (updates),
      .close_valid_i      (close_valid),
      .close_i            (close)
  );

  // RANDOM SOURCE
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  `include "tb_lrp_apb_master.svh"

  // HISTOGRAM BUFFERS
  // The same buffer states as in the proof, with random drain and processing times
  buffer_state_e [NumBuffers-1:0] state;
  int unsigned init_count = 0;

  assign buffer_state = state;
  assign init_done = init_count >= 20;

  always @(posedge clk) begin
    buffer_t done_buffer;
    logic done;
    if (!rst_n) begin
      state <= {NumBuffers{BufferFree}};
      frame_done <= '0;
      init_count = 0;
    end else begin
      if (init_count < 20) begin
        init_count++;
      end
      done_buffer = buffer_t'(random_word());
      done = state[done_buffer] == BufferProcessing && below(6) == 0 &&
          !(frame_done.valid && frame_done.buffer == done_buffer);
      frame_done <= '{
          valid: done,
          buffer: done_buffer,
          point_count: '0,
          dma_error: 1'b0,
          dump_written: 1'b0,
          dump_format: DumpRaw,
          dump_cut: 1'b0,
          dump_length: '0
      };
      for (int b = 0; b < NumBuffers; b++) begin
        if (boundary && boundary_buffer == buffer_t'(b)) begin
          state[b] <= BufferAccumulating;
        end else if (close_valid && close.buffer == buffer_t'(b)) begin
          state[b] <= BufferDraining;
        end else if (state[b] == BufferDraining && below(4) == 0) begin
          state[b] <= BufferProcessing;
        end else if (frame_done.valid && frame_done.buffer == buffer_t'(b)) begin
          state[b] <= BufferFree;
        end
      end
    end
  end

  // AUTO SHIFTS
  // The shifts of an AUTO frame and the state tables are free inputs here, as in the proof.
  always @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      auto_shifts[c] <= shift_t'(below(4) == 0 ? random_word() : below(3));
      adapt_state[0][c] <= shift_t'(random_word());
      adapt_state[1][c] <= shift_t'(random_word());
    end
  end

  // TDC
  // Most fired shots get a marker in the next few cycles and events around their gate. Stray
  // markers and events outside any shot come now and then.
  int unsigned marker_wait = 0;
  always @(posedge clk) begin
    logic  marker;
    tick_t start;
    if (!rst_n) begin
      marker_wait = 0;
    end else if (laser_trig && below(10) < 8) begin
      marker_wait = 1 + below(3);
    end
    marker = marker_wait == 1 || below(64) == 0;
    if (marker_wait != 0) begin
      marker_wait--;
    end
    start = tick_t'(below(32));
    tdc_start_valid <= rst_n && marker;
    tdc_start_time  <= start;
    for (int l = 0; l < NumLanes; l++) begin
      tdc_ev_valid[l] <= rst_n && below(3) == 0;
      tdc_ev_channel[l] <= below(4) == 0 ? ChannelWidth'(random_word()) : ChannelWidth'(below(2));
      tdc_ev_time[l] <= tick_t'(below(1200));
    end
  end


  // A word of a short profile that passes validation, with the sequencing fields drawn
  function automatic int unsigned good_word(profile_index_t index);
    unique case (index)
      ProfileBinning: return (below(2) << 8) | (below(2) << 9);
      // Adaptive shot counts need at least 16 selected slots, so a third of the profiles are longer
      ProfileShots: return below(3) == 0 ? 16 + below(50) : 4 + below(5);
      ProfilePeriod: return (12 + below(10)) | (below(3) << 16) | (below(2) << 31);
      ProfileChmaskLo, ProfileChmaskHi: return below(4) == 0 ? 32'hFFFF_FFFF : random_word();
      ProfileSpad: return below(3) | ((3 + below(3)) << 16);
      ProfileGate: return below(40) | ((200 + below(800)) << 16);
      ProfileRange: return 1000 | (below(4) << 16);
      ProfileAmbient: return 64 << 16;
      ProfilePileup: return below(2) | (40 << 8);
      ProfileDetect: return (32'h30 << 8) | (2 << 16);
      ProfileDump: return below(4);
      // SPATIAL in one profile write of four, so that FRAME_SHORT leaves most short frames valid
      ProfileSpatial: return below(4) == 0 ? random_word() : random_word() & ~32'h1;
      // OFF, MANUAL or AUTO with SHIFT_MAX up to 2, and marks that AUTO accepts
      ProfileAdapt: return below(3) | (below(3) << 4) | ((8'h30 + below(100)) << 8);
      ProfileMarks: return below(100) | ((400 + below(1000)) << 16);
      default: return random_word();
    endcase
  endfunction


  // One transfer drawn from the mix: profile, mode, window and control writes, commits, reads
  // and erroneous accesses.
  int unsigned commits = 0;
  task automatic random_transfer();
    int unsigned kind;
    word_addr_t  base;
    kind = below(100);
    base = below(2) == 0 ? RegProfileA : RegProfileB;
    if (kind < 30) begin
      int unsigned index;
      index = below(ProfileWords);
      // A random word in a sequencing field is mostly refused, or makes a frame far too long
      write_word(
          base + word_addr_t'(index), below(16
          ) == 0 && !(index inside {ProfileShots, ProfilePeriod}) ? random_word() : good_word(
          profile_index_t'(index)));
    end else if (kind < 36) begin
      write_word(RegMode, below(10) == 0 ? 3 : below(3));
    end else if (kind < 40) begin
      write_word(RegCalAddr, below(2) == 0 ? (CalShots << 8) | below(64) : (2 << 8) | below(4));
    end else if (kind < 46) begin
      write_word(RegCalData, (below(2) << 31) | below(600));
    end else if (kind < 68) begin
      commits++;
      write_word(RegCommit, below(8) == 0 ? 0 : 1);
    end else if (kind < 72) begin
      write_word(RegCtrl, below(8) != 0);
    end else if (kind < 90) begin
      apb(below(1 << ApbAddrWidth), 1'b0, 0, 4'h0);
    end else begin
      apb(below(1 << ApbAddrWidth), 1'b1, random_word(), 4'(random_word()));
    end
  endtask

  // STATISTICS
  int unsigned boundaries = 0;
  int unsigned boundary_commits = 0;
  int unsigned accepted = 0;
  int unsigned triggers = 0;
  int unsigned update_count = 0;
  int unsigned closes = 0;
  int unsigned checks = 0;
  int unsigned shift_frames = 0;
  int unsigned unselected_triggers = 0;
  int unsigned shift_updates = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      checks += NumBuffers + 5 + 3 * NumLanes;
      if (u_regs.u_bank.commit_accepted_o) begin
        accepted++;
      end
      if (boundary) begin
        boundaries++;
        if (u_regs.u_bank.commit_accepted_o) begin
          boundary_commits++;
        end
        if (next_snapshot.shifts != '0) begin
          shift_frames++;
        end
      end
      if (laser_trig) begin
        triggers++;
        if (u_check.gates_now != u_check.profile_now.channel_mask) begin
          unselected_triggers++;
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (updates[l].valid) begin
          update_count++;
          if (snapshots[updates[l].buffer].shifts[updates[l].channel] != '0) begin
            shift_updates++;
          end
        end
      end
      if (close_valid) begin
        closes++;
      end
    end
  end

  // WATCHDOG
  int unsigned cycle_count = 0;
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WatchdogCycles) begin
      $display("FAIL tb_lrp_cfgchain watchdog after %0d cycles", cycle_count);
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
    write_word(RegCtrl, 1);
    while (cycle_count < Cycles) begin
      random_transfer();
      if (below(4) == 0) begin
        repeat (below(4)) @(posedge clk);
      end
    end
    repeat (16) @(posedge clk);
    $display("boundaries %0d, with an accepted commit %0d, accepted commits %0d of %0d",
             boundaries, boundary_commits, accepted, commits);
    $display("triggers %0d, updates %0d, ingress closes %0d", triggers, update_count, closes);
    $display(
        "frames with a shift %0d, triggers with unselected channels %0d, updates with a shift %0d",
        shift_frames, unselected_triggers, shift_updates);
    if (u_check.errors != 0 || boundaries < 100 || boundary_commits == 0 || accepted < 100
        || update_count == 0 || closes < 100 || shift_frames < 10 || unselected_triggers == 0
        || shift_updates == 0) begin
      $display("FAIL tb_lrp_cfgchain %0d errors, first %s", u_check.errors, u_check.first_failure);
      $fatal(1, "configuration chain properties");
    end
    $display("PASS tb_lrp_cfgchain %0d checks", checks);
    $finish;
  end

endmodule
