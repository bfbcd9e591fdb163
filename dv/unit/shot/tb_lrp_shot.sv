// Unit testbench of the shot sequencer against a cycle model of the specification.
module tb_lrp_shot;
  import lrp_pkg::*;
  import tb_lrp_pkg::*;

  // The window is typed as specified, 1 ms at the fastest clock of 333.5 MHz, and not taken from
  // the package, so the model checks the design's figure against the specification.
  localparam int unsigned Window = 333_500;
  localparam int unsigned CapLatency = 3;
  localparam longint unsigned WatchdogCycles = 64'd6_000_000;
  localparam int unsigned SafetyRingAddrCheck = $clog2(SafetyRingDepth);

  // DUT PORTS
  logic                               clk;
  logic                               rst_n;
  logic                               enable;  // ENABLE as it stands in the next cycle
  logic                               cfg_valid;
  logic                               init_done;
  buffer_state_e [    NumBuffers-1:0] buffer_state;
  frame_done_t                        frame_done;
  channel_mask_t                      first_gates_next;
  snapshot_t                          next_snapshot;
  logic          [SafetyCapWidth-1:0] safety_cap;
  logic                               laser_trig;
  logic          [   NumChannels-1:0] spad_gate;
  logic                               frame_sync;
  logic                               boundary;
  logic                               zoom_boundary;
  buffer_t                            boundary_buffer;
  logic                               held;
  logic                               shot_push;
  shot_ctx_t                          shot_ctx;
  logic                               shot_close;
  logic                               frame_close_valid;
  frame_close_t                       frame_close;
  shot_counts_t                       shot_counts;

  lrp_shot u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enable_next_i      (enable),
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
      .zoom_boundary_o    (zoom_boundary),
      .boundary_buffer_o  (boundary_buffer),
      .held_o             (held),
      .shot_push_o        (shot_push),
      .shot_ctx_o         (shot_ctx),
      .shot_close_o       (shot_close),
      .frame_close_valid_o(frame_close_valid),
      .frame_close_o      (frame_close),
      .shot_counts_o      (shot_counts)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CYCLE COUNT
  longint unsigned cycle;

  // MODEL STATE
  typedef struct {
    int unsigned            shots;
    int unsigned            period;
    bit                     dither_enable;
    int unsigned            amplitude;
    logic [NumChannels-1:0] mask;
    int unsigned            spad_on;
    int unsigned            spad_off;
    int unsigned            tdc_bound;
    int unsigned            cfg_id;
    shift_table_t           shifts;
  } model_profile_t;

  bit m_in_reset;
  longint unsigned m_release;  // first cycle after the reset release
  bit m_candidate;
  bit m_running;
  longint unsigned m_next_slot;
  bit m_next_is_boundary;
  int unsigned m_slot_index;
  model_profile_t m_frame;
  int unsigned m_frame_buffer;
  int unsigned m_next_buffer;
  int unsigned m_fired_count;
  logic [15:0] m_lfsr;
  longint unsigned m_fires[$];  // model fire cycles in the current window
  int unsigned m_cap_history[CapLatency+1];
  longint unsigned m_close_at;
  bit m_close_pending;
  bit m_close_fired;
  bit m_close_last;
  int unsigned m_close_buffer;
  int unsigned m_close_count;
  int unsigned m_shift_count[NumShifts];  // fired slots of the frame that are multiples of 2**s
  bit m_shift_missed[NumShifts];  // a refused slot of the frame is a multiple of 2**s
  int unsigned m_close_shift_count[NumShifts];
  bit m_close_shift_missed[NumShifts];
  longint unsigned m_gate_from;
  longint unsigned m_gate_to;
  logic [NumChannels-1:0] m_gate_mask;
  bit m_counts_pending;
  shot_counts_t m_counts;
  longint unsigned m_last_fire;

  // WINDOW CHECK, never reset
  longint unsigned w_fires[$];
  longint unsigned w_cap_change;
  int unsigned w_cap;
  int unsigned w_max_count;

  // COVERAGE OF THE DIRECTED CASES
  int unsigned cov_fired;
  int unsigned cov_suppressed;
  int unsigned cov_last_refused;
  int unsigned cov_dither_refused;
  int unsigned cov_zero_frames;
  int unsigned cov_held_cycles;
  int unsigned cov_holds;
  int unsigned cov_frames;
  int unsigned cov_spanning_windows;
  int unsigned cov_gate_on_zero;
  int unsigned cov_two_cycle_fires;
  int unsigned cov_close_after_last;
  int unsigned cov_unselected_gates;
  int unsigned cov_all_zero_shifts;
  int unsigned cov_partial_last;
  int unsigned cov_refused_selected;
  int unsigned cov_complete_split;
  int unsigned cov_high_shift;
  int unsigned cov_first_refusal_last;
  int unsigned cov_window_edges;
  bit prev_held;
  bit prev_enable;
  bit prev_cfg_valid;
  bit prev_init_done;
  bit prev_trigger;
  logic [SafetyRingAddrCheck-1:0] prev_write_pointer;
  logic pins_early_valid;
  logic [NumChannels+1:0] pins_early;
  int unsigned cov_stable_pin_cycles;
  int unsigned cov_late_commits;
  bit frame_refused_any;
  longint unsigned last_reset_cycle;

  function automatic logic [15:0] lfsr_advance(logic [15:0] s);
    return (s >> 1) ^ (s[0] ? LfsrTaps : 16'h0000);
  endfunction

  function automatic model_profile_t profile_of(snapshot_t s);
    model_profile_t p;
    p.shots         = s.profile.shots;
    p.period        = s.profile.period_cyc;
    p.dither_enable = s.profile.dither_enable;
    p.amplitude     = s.profile.dither_amplitude;
    p.mask          = s.profile.channel_mask;
    p.spad_on       = s.profile.spad_on_cyc;
    p.spad_off      = s.profile.spad_off_cyc;
    p.tdc_bound     = s.profile.tdc_bound_cyc;
    p.cfg_id        = s.cfg_id;
    p.shifts        = s.shifts;
    return p;
  endfunction

  // Bit s set when the slot index is a multiple of 2**s
  function automatic logic [NumShifts-1:0] slot_level(int unsigned index);
    logic [NumShifts-1:0] level;
    for (int s = 0; s < NumShifts; s++) level[s] = (index % (1 << s)) == 0;
    return level;
  endfunction

  // Enabled channels whose shift selects the slot
  function automatic logic [NumChannels-1:0] selected_mask(model_profile_t p, int unsigned index);
    logic [NumChannels-1:0] mask;
    for (int c = 0; c < NumChannels; c++) begin
      mask[c] = p.mask[c] && (index % (1 << p.shifts[c])) == 0;
    end
    return mask;
  endfunction

  task automatic model_reset();
    for (int k = 0; k < NumShifts; k++) begin
      m_shift_count[k]  = 0;
      m_shift_missed[k] = 1'b0;
    end
    m_in_reset     = 1'b1;
    m_candidate    = 1'b0;
    m_running      = 1'b0;
    m_next_buffer  = 0;
    m_frame_buffer = 0;
    m_slot_index   = 0;
    m_fired_count  = 0;
    m_lfsr         = LfsrSeed;
    m_fires.delete();
    m_close_pending    = 1'b0;
    m_gate_from        = 1;
    m_gate_to          = 0;
    m_counts_pending   = 1'b0;
    m_next_is_boundary = 1'b0;
  endtask

  // One cycle of the specification, evaluated at the falling edge on settled inputs
  task automatic model_step();
    bit                                start_ok;
    bit                                free;
    bit                                exp_boundary;
    bit                                exp_held;
    bit                                slot;
    bit                                permit;
    bit                                fire;
    model_profile_t                    p;
    int unsigned                       index;
    int                                dither;
    int unsigned                       cap_eff;
    int unsigned                       in_window;
    bit                                last;
    int unsigned                       slot_buffer;
    logic            [NumChannels-1:0] exp_gate;
    bit                                exp_shot_close;
    bit                                exp_frame_close;
    longint unsigned                   product;

    // cap pipeline, a new value applies three cycles later
    for (int i = CapLatency; i > 0; i--) m_cap_history[i] = m_cap_history[i-1];
    m_cap_history[0] = safety_cap;

    if (!rst_n) begin
      model_reset();
      prev_enable    = enable;
      prev_cfg_valid = cfg_valid;
      prev_init_done = init_done;
      check(
          !laser_trig && !frame_sync && !held && spad_gate == '0 && !shot_close &&
            !frame_close_valid && !shot_counts.fired && !shot_counts.suppressed,
          "outputs active in reset");
      return;
    end
    if (m_in_reset) begin
      m_in_reset = 1'b0;
      m_release  = cycle;
    end else if (!m_running) begin
      m_candidate = 1'b1;
    end

    // scheduled boundary time
    if (m_running && m_next_is_boundary && cycle == m_next_slot) begin
      m_running   = 1'b0;
      m_candidate = 1'b1;
    end

    // ENABLE arrives one cycle ahead. CFG_VALID and INIT_DONE are taken one cycle late.
    start_ok        = prev_enable && prev_cfg_valid && prev_init_done;
    prev_enable     = enable;
    prev_cfg_valid  = cfg_valid;
    prev_init_done  = init_done;
    free            = buffer_state[m_next_buffer] == BufferFree;
    exp_boundary    = m_candidate && start_ok && free;
    exp_held        = m_candidate && start_ok && !free;
    slot            = exp_boundary || (m_running && !m_next_is_boundary && cycle == m_next_slot);

    // closes of the previous slot
    exp_shot_close  = m_close_pending && cycle == m_close_at && m_close_fired;
    exp_frame_close = m_close_pending && cycle == m_close_at && m_close_last;
    if (m_close_pending && cycle == m_close_at) m_close_pending = 1'b0;

    fire = 1'b0;
    index = 0;
    slot_buffer = exp_boundary ? m_next_buffer : m_frame_buffer;
    if (slot) begin
      p = exp_boundary ? profile_of(next_snapshot) : m_frame;
      index = exp_boundary ? 0 : m_slot_index;
      if (m_close_pending) check(1'b0, "slot before the previous close");
      if (cycle == m_last_fire + 1) check(1'b0, "stimulus has slots one cycle apart");

      // limiter
      while (m_fires.size() > 0 && m_fires[0] + Window <= cycle) void'(m_fires.pop_front());
      in_window = m_fires.size();
      cap_eff = m_cap_history[CapLatency] > SafetyRingDepth ? SafetyRingDepth :
          m_cap_history[CapLatency];
      permit = (cycle >= m_release + Window) && (in_window < cap_eff);
      fire = permit;

      // dither from the state after this slot's advance
      m_lfsr = lfsr_advance(m_lfsr);
      product = longint'(m_lfsr) * longint'(2 * p.amplitude + 1);
      dither = p.dither_enable ? int'(product >> 16) - int'(p.amplitude) : 0;
      last = index == p.shots - 1;

      if (exp_boundary) begin
        m_frame        = p;
        m_frame_buffer = m_next_buffer;
        m_next_buffer  = 1 - m_next_buffer;
        m_fired_count  = 0;
        for (int k = 0; k < NumShifts; k++) begin
          m_shift_count[k]  = 0;
          m_shift_missed[k] = 1'b0;
        end
        if (p.shifts == '0) cov_all_zero_shifts++;
        for (int c = 0; c < NumChannels; c++) begin
          if (p.shifts[c] == shift_t'(NumShifts - 1)) begin
            cov_high_shift++;
            break;
          end
        end
        m_candidate = 1'b0;
        m_running   = 1'b1;
        cov_frames++;
        frame_refused_any = 1'b0;
      end
      m_next_slot        = cycle + longint'(int'(p.period) + dither);
      m_next_is_boundary = last;
      m_slot_index       = index + 1;
      if (last && !fire && !m_shift_missed[0] && p.spad_off + p.tdc_bound == 1) begin
        cov_first_refusal_last++;
      end
      for (int k = 0; k < NumShifts; k++) begin
        if (index % (1 << k) == 0) begin
          if (fire) m_shift_count[k]++;
          else m_shift_missed[k] = 1'b1;
        end
      end
      if (!fire && index % 2 == 0) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (p.shifts[c] != 0 && index % (1 << p.shifts[c]) == 0) begin
            cov_refused_selected++;
            break;
          end
        end
      end
      if (fire) begin
        m_fired_count++;
        m_fires.push_back(cycle);
        if (cycle == m_last_fire + 2) cov_two_cycle_fires++;
        m_last_fire = cycle;
        m_gate_from = cycle + p.spad_on;
        m_gate_to   = cycle + p.spad_off - 1;
        m_gate_mask = selected_mask(p, index);
        if (m_gate_mask != p.mask) cov_unselected_gates++;
        cov_fired++;
        if (p.spad_on == 0) cov_gate_on_zero++;
      end else begin
        cov_suppressed++;
        frame_refused_any = 1'b1;
        if (last && m_fired_count > 0) cov_last_refused++;
        // without dither this profile never reaches the cap, so the dither caused the refusal
        if (p.dither_enable && in_window == cap_eff && cap_eff > 0 &&
            longint'(cap_eff) * p.period >= Window) begin
          cov_dither_refused++;
        end
      end
      if (last && m_fired_count == 0) cov_zero_frames++;
      if (last && fire && p.spad_off + p.tdc_bound == 1) cov_close_after_last++;
      m_close_pending      = 1'b1;
      m_close_at           = cycle + p.spad_off + p.tdc_bound;
      m_close_fired        = fire;
      m_close_last         = last;
      m_close_buffer       = m_frame_buffer;
      m_close_count        = m_fired_count;
      m_close_shift_count  = m_shift_count;
      m_close_shift_missed = m_shift_missed;

      check(!fire || shot_ctx.shot_index == index, $sformatf(
            "shot index %0d, expected %0d", shot_ctx.shot_index, index));
      check(!fire || shot_ctx.buffer == slot_buffer, "shot buffer");
      check(!fire || shot_ctx.cfg_id == p.cfg_id, "shot configuration ID");
    end

    exp_gate = (cycle >= m_gate_from && cycle <= m_gate_to) ? m_gate_mask : '0;

    // compare
    check((spad_gate & ~exp_gate) == '0, $sformatf(
          "gate open outside its window: %h, window %h", spad_gate, exp_gate));
    check(!exp_held || spad_gate == '0, "gate open while held");
    check(frame_sync == exp_boundary, $sformatf(
          "frame_sync %0b, expected %0b", frame_sync, exp_boundary));
    check(boundary == exp_boundary, "boundary_o differs from the model");
    check(zoom_boundary == exp_boundary, "zoom_boundary_o differs from the model");
    check(!exp_boundary || boundary_buffer == slot_buffer, "boundary buffer");
    check(held == exp_held, $sformatf("held %0b, expected %0b", held, exp_held));
    check(laser_trig == fire, $sformatf("laser_trig %0b, expected %0b", laser_trig, fire));
    check(shot_push == fire, "shot_push");
    check(spad_gate == exp_gate, $sformatf("spad_gate %h, expected %h", spad_gate, exp_gate));
    check(shot_close == exp_shot_close, $sformatf(
          "shot_close %0b, expected %0b", shot_close, exp_shot_close));
    check(frame_close_valid == exp_frame_close, $sformatf(
          "frame_close %0b, expected %0b", frame_close_valid, exp_frame_close));
    if (exp_frame_close) begin
      check(frame_close.buffer == m_close_buffer, "frame close buffer");
      check(frame_close.shots.fired[0] == m_close_count, $sformatf(
            "frame close fired %0d, expected %0d", frame_close.shots.fired[0], m_close_count));
      for (int k = 0; k < NumShifts; k++) begin
        check(frame_close.shots.fired[k] == m_close_shift_count[k], $sformatf(
              "frame close count[%0d] %0d, expected %0d",
              k,
              frame_close.shots.fired[k],
              m_close_shift_count[k]
              ));
        check(frame_close.shots.complete[k] == !m_close_shift_missed[k], $sformatf(
              "frame close complete[%0d] %0b, expected %0b",
              k,
              frame_close.shots.complete[k],
              !m_close_shift_missed[k]
              ));
        if (k > 0 && m_frame.shots % (1 << k) != 0 && m_close_shift_count[k] != 0) begin
          cov_partial_last++;
        end
        if (k > 0 && m_close_shift_missed[k-1] && !m_close_shift_missed[k]) cov_complete_split++;
      end
    end
    if (m_counts_pending) begin
      check(shot_counts == m_counts, "shot counts");
    end else begin
      check(!shot_counts.fired && !shot_counts.suppressed, "shot counts without a slot");
    end
    m_counts_pending = slot;
    m_counts = '{
        fired: fire ? slot_level(index) : '0,
        suppressed: slot && !fire,
        buffer: slot_buffer
    };

    if (exp_held) cov_held_cycles++;
    if (exp_held && !prev_held) cov_holds++;
    prev_held = exp_held;
  endtask

  // Every window of Window cycles ending here, counted on the trigger port across resets
  // The limiter must record exactly the fires seen on the pin
  task automatic limiter_step();
    check(u_dut.u_safety.fire_i == laser_trig, "limiter fire differs from the trigger pin");
    if (rst_n && prev_write_pointer !== 'x) begin
      check(u_dut.u_safety.write_pointer_q == prev_write_pointer + prev_trigger,
            "limiter ring did not record the trigger of the previous cycle");
    end
    prev_write_pointer = u_dut.u_safety.write_pointer_q;
    prev_trigger = laser_trig && rst_n;
    // The pins are flops, so they hold from just after the clock edge to the falling edge, even
    // though every input of the unit changes in between.
    if (pins_early_valid && rst_n) begin
      check({laser_trig, frame_sync, spad_gate} == pins_early,
            "a pin changed after the clock edge");
      cov_stable_pin_cycles++;
    end
  endtask

  task automatic window_step();
    int unsigned cap_now;
    if (laser_trig) w_fires.push_back(cycle);
    while (w_fires.size() > 0 && w_fires[0] + Window <= cycle) void'(w_fires.pop_front());
    cap_now = safety_cap > SafetyRingDepth ? SafetyRingDepth : safety_cap;
    if (cap_now != w_cap) begin
      w_cap = cap_now;
      w_cap_change = cycle;
    end
    if (w_fires.size() > w_max_count) w_max_count = w_fires.size();
    // a fire is allowed only with fewer than the cap in force before it
    if (laser_trig) begin
      check(
          w_fires.size() <= m_cap_history[CapLatency] || m_cap_history[CapLatency] >
            SafetyRingDepth,
          $sformatf("%0d fires in one window, cap %0d", w_fires.size(), m_cap_history[CapLatency]));
    end
    // with the cap steady for a whole window, no window holds more than the cap
    if (cycle >= w_cap_change + Window + CapLatency) begin
      check(w_fires.size() <= w_cap, $sformatf(
            "window holds %0d fires, cap %0d", w_fires.size(), w_cap));
    end
    if (last_reset_cycle != 0 && cycle < last_reset_cycle + Window && w_fires.size() > 0 &&
        w_fires[0] < last_reset_cycle) begin
      cov_spanning_windows++;
    end
    check(w_fires.size() <= SafetyRingDepth, "window above the ring depth");
  endtask

  // STIMULUS
  int unsigned                      seed;
  string                            test_name;
  int unsigned                      release_min;
  int unsigned                      release_span;
  int unsigned                      period_min;
  int unsigned                      period_span;
  int unsigned                      amplitude_max;
  bit                               dither_on;
  int unsigned                      frame_gap         [NumBuffers];
  longint unsigned                  free_at           [NumBuffers];
  bit                               closed            [NumBuffers];
  buffer_state_e   [NumBuffers-1:0] buffer_state_next;
  frame_done_t                      frame_done_next;
  snapshot_t                        pending_snapshot;
  bit                               snapshot_pending;
  int unsigned                      cfg_id_next;
  bit                               fixed_profile;
  model_profile_t                   fixed;

  // Shifts that validation allows, at least 16 selected slots, mixed over the channels. Some
  // frames keep every shift at 0, and some put most channels on the largest shift.
  function automatic shift_table_t random_shifts(shot_count_t shots);
    shift_table_t shifts;
    int unsigned  largest;
    int unsigned  pick;
    largest = 0;
    while (largest < NumShifts - 1 &&
           (int'(shots) + (1 << (largest + 1)) - 1) >> (largest + 1) >= MinSelectedShots) begin
      largest++;
    end
    shifts = '0;
    pick   = $urandom % 4;
    if (pick == 0 || largest == 0) return shifts;
    for (int c = 0; c < NumChannels; c++) begin
      shifts[c] = shift_t'((pick == 1 && $urandom % 4 != 0) ? largest : urange(0, largest));
    end
    return shifts;
  endfunction

  // A profile that passes commit validation
  task automatic random_snapshot();
    snapshot_t   s;
    int unsigned minimum;
    int unsigned amplitude;
    int unsigned period;
    int unsigned spad_off;
    int unsigned spad_on;
    int unsigned bound;
    s = '0;
    if (fixed_profile) begin
      period = fixed.period;
      amplitude = fixed.amplitude;
      s.profile.dither_enable = fixed.dither_enable;
      spad_on = fixed.spad_on;
      spad_off = fixed.spad_off;
      bound = fixed.tdc_bound;
      s.profile.shots = shot_count_t'(fixed.shots);
      s.profile.channel_mask = {$urandom, $urandom};
    end else begin
      period = urange(period_min, period_min + period_span);
      amplitude = dither_on ? urange(0, (amplitude_max < period / 2) ? amplitude_max : period / 2) :
          0;
      s.profile.dither_enable = dither_on ? ($urandom % 4 != 0) : 1'b0;
      minimum = s.profile.dither_enable ? period - amplitude : period;
      spad_off = urange(1, (minimum - 1 < 682) ? minimum - 1 : 682);
      spad_on = ($urandom % 4 == 0) ? 0 : urange(0, spad_off - 1);
      bound = urange(0, minimum - 1 - spad_off);
      s.profile.shots = shot_count_t'((17000 + minimum - 1) / minimum + urange(0, 3));
      s.profile.channel_mask = ($urandom % 8 == 0) ? '1 : {$urandom, $urandom};
    end
    s.valid = 1'b1;
    s.cfg_id = cfg_id_t'(cfg_id_next);
    cfg_id_next = (cfg_id_next + 1) % 256;
    s.profile.period_cyc = PeriodWidth'(period);
    s.profile.dither_amplitude = DitherWidth'(amplitude);
    s.profile.spad_on_cyc = CycleFieldWidth'(spad_on);
    s.profile.spad_off_cyc = CycleFieldWidth'(spad_off);
    s.profile.tdc_bound_cyc = CycleFieldWidth'(bound);
    s.shifts = random_shifts(s.profile.shots);
    pending_snapshot = s;
    snapshot_pending = 1'b1;
  endtask

  // The register file announces the gates of a boundary's trigger cycle one cycle ahead
  function automatic channel_mask_t first_gates_of(snapshot_t s);
    return (s.profile.spad_on_cyc == '0) ? s.profile.channel_mask : '0;
  endfunction

  assign first_gates_next = first_gates_of(snapshot_pending ? pending_snapshot : next_snapshot);

  // Buffer states as the histogram would move them, released after a random delay
  task automatic hist_step();
    for (int b = 0; b < NumBuffers; b++) begin
      if (boundary && boundary_buffer == b) begin
        buffer_state_next[b] = BufferAccumulating;
        closed[b] = 1'b0;
      end
      if (frame_close_valid && frame_close.buffer == b) begin
        buffer_state_next[b] = BufferDraining;
        closed[b] = 1'b1;
        free_at[b] = cycle + urange(release_min, release_min + release_span);
        // one frame completes per cycle
        if (closed[1-b] && free_at[1-b] == free_at[b]) free_at[b]++;
      end
      // the frame completes one cycle before its buffer reads FREE
      if (closed[b] && cycle + 1 == free_at[b]) begin
        frame_done_next = '0;
        frame_done_next.valid = 1'b1;
        frame_done_next.buffer = buffer_t'(b);
      end
      if (closed[b] && cycle == free_at[b]) begin
        buffer_state_next[b] = BufferFree;
        closed[b] = 1'b0;
      end
      if (closed[b] && cycle == free_at[b] - 100) buffer_state_next[b] = BufferProcessing;
    end
  endtask

  // Returns just after a rising edge, where the stimulus changes
  task automatic run_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic apply_reset(int unsigned length);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    enable = 1'b0;
    cfg_valid = 1'b0;
    init_done = 1'b0;
    safety_cap = SafetyCapWidth'(SafetyRingDepth);
    buffer_state = {BufferFree, BufferFree};
    buffer_state_next = {BufferFree, BufferFree};
    frame_done = '0;
    frame_done_next = '0;
    closed = '{default: 1'b0};
    repeat (length) @(posedge clk);
    #2;
    rst_n = 1'b1;
    last_reset_cycle = cycle;
  endtask

  task automatic start_running(int unsigned init_cycles);
    repeat (init_cycles) @(posedge clk);
    #2;
    init_done = 1'b1;
    cfg_valid = 1'b1;
    enable = 1'b1;
  endtask

  // Each cycle: model and checks at the falling edge, stimulus just after the rising edge
  always @(negedge clk) begin
    if (rst_n !== 1'bx) begin
      model_step();
      limiter_step();
      window_step();
      if (rst_n) hist_step();
    end
  end

  // Stimulus changes 2 time units after the rising edge, the pins are sampled at 1
  always @(posedge clk) begin
    #1;
    pins_early = {laser_trig, frame_sync, spad_gate};
    pins_early_valid = rst_n === 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    check_cycle <= cycle + 1;
    #2;
    if (rst_n) begin
      buffer_state = buffer_state_next;
      frame_done = frame_done_next;
      frame_done_next = '0;
      if (snapshot_pending) begin
        next_snapshot = pending_snapshot;
        snapshot_pending = 1'b0;
      end
      // The committed bank changes now and then, also in the cycle before a boundary (a commit
      // completing there) and in boundary cycles.
      if ($urandom % 2000 == 0 || (boundary && $urandom % 3 == 0)) random_snapshot();
    end
    #1;
    if (rst_n && !snapshot_pending && u_dut.boundary_d && $urandom % 3 == 0) begin
      random_snapshot();
      cov_late_commits++;
    end
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("FAIL tb_lrp_shot watchdog");
      $finish;
    end
  end

  // TESTS
  task automatic test_dither();
    // short slots, dither, holds from slow buffer release, the window after reset refused
    dither_on = 1'b1;
    period_min = 40;
    period_span = 3000;
    amplitude_max = 255;
    release_min = 200;
    release_span = 40000;
    random_snapshot();
    start_running(200);
    run_cycles(Window + 20000);
    // clear and set ENABLE in the middle of a frame and between frames
    enable = 1'b0;
    run_cycles(60000);
    enable = 1'b1;
    run_cycles(150000);
    enable = 1'b0;
    run_cycles(7000);
    enable = 1'b1;
    run_cycles(100000);
  endtask

  task automatic test_cap();
    // dithered slots near the cap, so the dither decides which slots are refused
    dither_on = 1'b1;
    fixed_profile = 1'b1;
    fixed = '{
        shots: 7,
        period: 3335,
        dither_enable: 1'b1,
        amplitude: 255,
        mask: '1,
        spad_on: 2,
        spad_off: 30,
        tdc_bound: 40,
        cfg_id: 0,
        shifts: '0
    };
    release_min = 100;
    release_span = 2000;
    random_snapshot();
    start_running(100);
    run_cycles(Window + 10);
    safety_cap = 11'd100;
    run_cycles(3 * Window);
    // reset in the middle of a burst at the cap
    apply_reset(3);
    start_running(50);
    run_cycles(Window + 80000);
    // cap of zero refuses every slot and frames still close
    safety_cap = 11'd0;
    run_cycles(100000);
    fixed_profile = 1'b0;
  endtask

  task automatic test_last_slot();
    // a small cap with short frames refuses whole frames and last slots
    dither_on = 1'b0;
    fixed_profile = 1'b1;
    fixed = '{
        shots: 5,
        period: 3500,
        dither_enable: 1'b0,
        amplitude: 0,
        mask: '1,
        spad_on: 0,
        spad_off: 100,
        tdc_bound: 20,
        cfg_id: 0,
        shifts: '0
    };
    release_min = 50;
    release_span = 100;
    random_snapshot();
    start_running(100);
    safety_cap = 11'd13;
    run_cycles(Window + 200000);
    fixed_profile = 1'b0;
  endtask

  task automatic test_short_slots();
    // a close one cycle after each trigger, also on fired last slots
    fixed_profile = 1'b1;
    fixed = '{
        shots: 430,
        period: 40,
        dither_enable: 1'b1,
        amplitude: 1,
        mask: '1,
        spad_on: 0,
        spad_off: 1,
        tdc_bound: 0,
        cfg_id: 0,
        shifts: '0
    };
    release_min = 10;
    release_span = 30;
    random_snapshot();
    start_running(100);
    run_cycles(Window + 60000);
    // A cap of 0 for the last slot of one frame makes it the frame's only refusal, with the
    // frame close in the cycle after it.
    apply_reset(1);
    fixed.shots = 24;
    random_snapshot();
    start_running(100);
    run_cycles(Window + 100);
    while (!frame_close_valid) run_cycles(1);
    run_cycles(1);
    while (!(u_dut.running_q && !u_dut.slot_q && u_dut.slot_index_q == u_dut.frame_q.last_index))
    begin
      run_cycles(1);
    end
    safety_cap = '0;
    while (!frame_close_valid) run_cycles(1);
    safety_cap = SafetyCapWidth'(SafetyRingDepth);
    run_cycles(5000);
    // the shortest slots that validation allows, two cycles
    apply_reset(1);
    fixed = '{
        shots: 8500,
        period: 3,
        dither_enable: 1'b1,
        amplitude: 1,
        mask: '1,
        spad_on: 0,
        spad_off: 1,
        tdc_bound: 0,
        cfg_id: 0,
        shifts: '0
    };
    random_snapshot();
    start_running(100);
    run_cycles(Window + 20000);
    fixed_profile = 1'b0;
  endtask

  // Cycles from the reset release to the first boundary, with the cap written after Settle cycles
  // and ENABLE after Settle + start cycles
  localparam int unsigned Settle = 10;

  task automatic boundary_after_release(input longint unsigned release_cycle,
                                        input int unsigned start, output longint unsigned offset);
    run_cycles(Settle);
    safety_cap = 11'd1;
    random_snapshot();
    start_running(start);
    while (!frame_sync) run_cycles(1);
    offset = cycle - release_cycle;
  endtask

  // Fires of the trigger pin up to and including cycle last
  task automatic collect_fires(longint unsigned last, ref longint unsigned fires[$]);
    while (cycle <= last) begin
      if (laser_trig) fires.push_back(cycle);
      run_cycles(1);
    end
  endtask

  task automatic test_window_edge();
    // A cap of 1 with a slot every 333 cycles. The phase of the slots is set from a first start,
    // so that one run has a slot in the last refused cycle after the release and another in the
    // first permitted one.
    localparam int unsigned Period = 333;
    localparam int unsigned SlotsPerWindow = (Window + Period - 1) / Period;
    longint unsigned release_cycle;
    longint unsigned lead;
    longint unsigned offset;
    longint unsigned start;
    longint unsigned first_fire;
    longint unsigned fires[$];
    fixed_profile = 1'b1;
    fixed = '{
        shots: 2010,
        period: Period,
        dither_enable: 1'b0,
        amplitude: 0,
        mask: '1,
        spad_on: 0,
        spad_off: 200,
        tdc_bound: 40,
        cfg_id: 0,
        shifts: '0
    };
    release_min = 100;
    release_span = 1000;

    // lead of the boundary over the start delay
    apply_reset(2);
    boundary_after_release(last_reset_cycle, Period, offset);
    lead = offset - Period;

    // slot in cycle R + Window - 1 refused, the next one fired, then one fire per window
    apply_reset(2);
    release_cycle = last_reset_cycle;
    start = Period + (Window - 1 - lead) % Period;
    boundary_after_release(release_cycle, int'(start), offset);
    check(offset % Period == (Window - 1) % Period, $sformatf(
          "edge case: boundary %0d cycles after the release, phase not set", offset));
    first_fire = release_cycle + Window - 1 + Period;
    collect_fires(first_fire + Period * SlotsPerWindow + Period, fires);
    check(fires.size() > 0 && fires[0] == first_fire, $sformatf(
          "edge case: first fire %0d cycles after the release, expected %0d",
          (fires.size() > 0) ? fires[0] - release_cycle : 0,
          first_fire - release_cycle
          ));
    if (fires.size() > 1) begin
      check(fires[1] - fires[0] != Period * (SlotsPerWindow - 1), $sformatf(
            "edge case: fires %0d cycles apart with a cap of 1", fires[1] - fires[0]));
      check(fires[1] - fires[0] == Period * SlotsPerWindow, $sformatf(
            "edge case: second fire %0d cycles after the first, expected %0d",
            fires[1] - fires[0],
            Period * SlotsPerWindow
            ));
    end
    check(fires.size() == 2, $sformatf("edge case: %0d fires, expected 2", fires.size()));

    // slot in cycle R + Window fired
    apply_reset(2);
    release_cycle = last_reset_cycle;
    start = Period + (Window - lead) % Period;
    boundary_after_release(release_cycle, int'(start), offset);
    check(offset % Period == Window % Period, $sformatf(
          "edge case: boundary %0d cycles after the release, phase not set", offset));
    fires.delete();
    collect_fires(release_cycle + Window + Period, fires);
    check(fires.size() == 1 && fires[0] == release_cycle + Window, $sformatf(
          "edge case: %0d fires, the first %0d cycles after the release, expected 1 and %0d",
          fires.size(),
          (fires.size() > 0) ? fires[0] - release_cycle : 0,
          Window
          ));
    cov_window_edges++;
    fixed_profile = 1'b0;
  endtask

  initial begin
    // the simulator's seed drives the stimulus unless +seed gives one
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    cycle = 0;
    start_checks("tb_lrp_shot", 20);
    report_cycle = 1'b1;
    cfg_id_next = 1;
    fixed_profile = 1'b0;
    rst_n = 1'bx;
    enable = 1'b0;
    cfg_valid = 1'b0;
    init_done = 1'b0;
    safety_cap = SafetyCapWidth'(SafetyRingDepth);
    buffer_state = {BufferFree, BufferFree};
    buffer_state_next = {BufferFree, BufferFree};
    next_snapshot = '0;
    pending_snapshot = '0;
    snapshot_pending = 1'b0;
    frame_done = '0;
    frame_done_next = '0;
    pins_early_valid = 1'b0;
    prev_write_pointer = 'x;
    prev_trigger = 1'b0;
    m_last_fire = 0;
    last_reset_cycle = 0;
    w_cap = SafetyRingDepth;
    w_cap_change = 0;
    #2;
    rst_n = 1'b0;
    apply_reset(4);

    if (test_name == "all" || test_name == "dither") test_dither();
    if (test_name == "all") apply_reset(2);
    if (test_name == "all" || test_name == "cap") test_cap();
    if (test_name == "all") apply_reset(1);
    if (test_name == "all" || test_name == "last") test_last_slot();
    if (test_name == "all") apply_reset(2);
    if (test_name == "all" || test_name == "short") test_short_slots();
    if (test_name == "all" || test_name == "edge") test_window_edge();

    // every directed case must have happened
    if (test_name == "all" || test_name == "dither") begin
      check(cov_holds > 0, "no hold seen");
      check(cov_gate_on_zero > 0, "no gate opening in the trigger cycle");
    end
    if (test_name == "all" || test_name == "cap") begin
      check(cov_dither_refused > 0, "no dithered slot refused at the cap");
      check(cov_spanning_windows > 0, "no window spanning a reset held a fire");
      check(cov_zero_frames > 0, "no frame with every slot refused");
      check(cov_complete_split > 0, "no frame complete for one shift and not the one below");
    end
    if (test_name == "all" || test_name == "last") begin
      check(cov_last_refused > 0, "no refused last slot after fired ones");
    end
    if (test_name == "all" || test_name == "short") begin
      check(cov_two_cycle_fires > 0, "no fires two cycles apart");
      check(cov_close_after_last > 0, "no frame close in the cycle after a fired last slot");
      check(cov_high_shift > 0, "no frame with a shift of 7");
      check(cov_first_refusal_last > 0, "no frame whose only refusal was its last slot");
    end
    if (test_name == "all" || test_name == "edge") begin
      check(cov_window_edges > 0, "window edge case not run");
    end
    check(cov_unselected_gates > 0, "no fired slot that left an enabled channel unselected");
    check(cov_all_zero_shifts > 0, "no frame with every shift 0");
    check(cov_partial_last > 0, "no frame whose shots are not a multiple of 2**s");
    check(cov_refused_selected > 0, "no refused slot selected for a channel with a shift");

    check(cov_fired > 0 && cov_suppressed > 0, "no fired or no suppressed slot");
    check(cov_late_commits > 0, "no snapshot change in the cycle before a boundary");
    check(cov_stable_pin_cycles > 0, "pin stability never checked");

    $display("tb_lrp_shot: %0d frames, %0d fired, %0d suppressed, %0d holds (%0d cycles)",
             cov_frames, cov_fired, cov_suppressed, cov_holds, cov_held_cycles);
    $display(
        "tb_lrp_shot: %0d dithered refusals at the cap, %0d refused last slots, %0d empty frames",
        cov_dither_refused, cov_last_refused, cov_zero_frames);
    $display("tb_lrp_shot: most fires in one window %0d, %0d cycles with a window across a reset",
             w_max_count, cov_spanning_windows);
    $display("tb_lrp_shot: %0d snapshot changes in the cycle before a boundary", cov_late_commits);
    $display("tb_lrp_shot: %0d fires with unselected channels, %0d refused selected slots",
             cov_unselected_gates, cov_refused_selected);
    $display("tb_lrp_shot: %0d frames with all shifts 0, %0d complete splits, %0d shift-7 frames",
             cov_all_zero_shifts, cov_complete_split, cov_high_shift);
    finish_checks();
  end

endmodule
