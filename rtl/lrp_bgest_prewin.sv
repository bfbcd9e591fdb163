// Pre-window detection rates of the fine-window correction, one channel ahead of the stream.
module lrp_bgest_prewin
  import lrp_pkg::*;
#(
    localparam int unsigned TauWidth = $clog2(DeadTimeMax + 1),
    localparam int unsigned SpanWidth = TauWidth + (1 << ZoomShiftWidth) - 1,  // s_w in ticks
    localparam int unsigned SpreadFracBits = 16,
    localparam int unsigned SpreadWidth = PreWindowWidth + SpreadFracBits  // Q_w
) (
    input logic clk_i,
    input logic rst_ni,

    input snapshot_t [NumBuffers-1:0] snapshots_i,

    // REQUESTS
    input logic     demand_i,            // held while the input stage waits for this channel
    input buffer_t  demand_buffer_i,
    input channel_t demand_channel_i,
    input logic     prefetch_i,
    input buffer_t  prefetch_buffer_i,
    input channel_t prefetch_channel_i,
    input logic     flush_i,             // frame end, every slot is stale

    // PRE-WINDOW COUNTS
    input  logic                                          port_free_i,
    output buffer_t                                       read_buffer_o,
    output channel_t                                      read_channel_o,
    input  logic     [NumWindows-1:0][PreWindowWidth-1:0] read_counts_i,

    // LOOKUP BY THE INPUT STAGE
    input  buffer_t                    lookup_buffer_i,
    input  channel_t                   lookup_channel_i,
    input  logic                       lookup_window_i,
    output logic                       lookup_known_o,
    output logic                       lookup_ready_o,
    output logic     [SpreadWidth-1:0] lookup_spread_o,
    output logic     [  SpanWidth-1:0] lookup_span_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumSlots = 2;  // by channel parity

  typedef enum logic [2:0] {
    StateIdle,
    StateRead,
    StateSpan,
    StateStart,
    StateDivide
  } state_e;

  typedef logic [SpreadWidth-1:0] spread_t;
  typedef logic [SpanWidth-1:0] span_t;

  state_e state_q;

  // SLOTS
  // Channel c and channel c + 1 sit in different slots, so the prefetch for the next channel
  // never overwrites the rates that the current channel still needs.
  logic slot_valid_q[NumSlots];
  buffer_t slot_buffer_q[NumSlots];
  channel_t slot_channel_q[NumSlots];
  logic [NumWindows-1:0] slot_ready_q[NumSlots];
  spread_t slot_spread_q[NumSlots][NumWindows];
  span_t slot_span_q[NumSlots][NumWindows];

  // JOB
  logic pending_q;
  buffer_t pending_buffer_q;
  channel_t pending_channel_q;
  buffer_t job_buffer_q;
  channel_t job_channel_q;
  logic job_slot;
  logic window_q;
  logic [NumWindows-1:0] window_valid_q;
  tick_t window_start_q[NumWindows];
  logic [TickWidth-1:0] reach_q;  // tau_f << zoom_shift
  logic [PreWindowWidth-1:0] count_q[NumWindows];
  span_t span_q[NumWindows];

  logic take;
  logic take_demand;
  buffer_t take_buffer;
  channel_t take_channel;
  /* verilator lint_off UNUSEDSIGNAL */
  snapshot_t job_snapshot;  // profile and window fields only
  /* verilator lint_on UNUSEDSIGNAL */
  channel_windows_t job_windows;
  logic [TauWidth-1:0] job_tau;

  assign take_demand  = state_q == StateIdle && demand_i;
  assign take         = state_q == StateIdle && (demand_i || pending_q);
  assign take_buffer  = demand_i ? demand_buffer_i : pending_buffer_q;
  assign take_channel = demand_i ? demand_channel_i : pending_channel_q;
  assign job_slot     = job_channel_q[0];

  assign job_snapshot = snapshots_i[job_buffer_q];
  assign job_windows  = job_snapshot.windows[job_channel_q];
  assign job_tau      = TauWidth'(job_snapshot.profile.fine_dead_time);

  // DIVIDER
  logic                      divide_start;
  logic                      divider_busy;
  logic                      divider_done;
  logic    [SpreadWidth-1:0] quotient;
  logic    [  SpanWidth-1:0] remainder;
  spread_t                   spread;

  assign divide_start = state_q == StateStart && span_q[window_q] != '0;
  assign spread = quotient + SpreadWidth'(remainder != '0);

  lrp_divider #(
      .DividendWidth(SpreadWidth),
      .DivisorWidth (SpanWidth)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (divide_start),
      .dividend_i ({count_q[window_q], SpreadFracBits'(0)}),
      .divisor_i  (span_q[window_q]),
      .busy_o     (divider_busy),
      .done_o     (divider_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // CONTROL
  logic window_done;

  assign window_done = (state_q == StateStart && !divide_start) ||
      (state_q == StateDivide && divider_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StateIdle;
      window_q <= 1'b0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (take) begin
            state_q <= StateRead;
          end
        end
        StateRead: begin
          if (port_free_i) begin
            state_q <= StateSpan;
          end
        end
        StateSpan: begin
          state_q  <= StateStart;
          window_q <= 1'b0;
        end
        StateStart: begin
          if (divide_start) begin
            state_q <= StateDivide;
          end
        end
        StateDivide: ;
        default: state_q <= StateIdle;
      endcase
      if (window_done) begin
        state_q  <= window_q ? StateIdle : StateStart;
        window_q <= !window_q;
      end
    end
  end

  // PENDING PREFETCH
  // A demand for the channel that waits as a prefetch also serves the prefetch, which must not
  // run again and clear the rates behind it.
  logic pending_same;

  assign pending_same = pending_q && pending_buffer_q == demand_buffer_i &&
      pending_channel_q == demand_channel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (flush_i) begin
      pending_q <= 1'b0;
    end else if (prefetch_i) begin
      pending_q <= 1'b1;
    end else if (take && (!take_demand || pending_same)) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prefetch_i) begin
      pending_buffer_q  <= prefetch_buffer_i;
      pending_channel_q <= prefetch_channel_i;
    end
  end

  // JOB CAPTURE AND SPANS
  // A job reads its snapshot fields in the read state, through its registered buffer and
  // channel. Read at the take, they put the demand of a held beat ahead of a 64:1 select of
  // several hundred pins. The snapshot of a buffer does not change while the buffer is read.
  span_t span_next[NumWindows];

  always_comb begin
    for (int window = 0; window < NumWindows; window++) begin
      if (!window_valid_q[window]) begin
        span_next[window] = '0;
      end else if (reach_q < window_start_q[window]) begin
        span_next[window] = SpanWidth'(reach_q);
      end else begin
        span_next[window] = SpanWidth'(window_start_q[window]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      job_buffer_q  <= take_buffer;
      job_channel_q <= take_channel;
    end
    if (state_q == StateRead && port_free_i) begin
      reach_q <= TickWidth'(job_tau) << job_snapshot.profile.zoom_shift;
      for (int window = 0; window < NumWindows; window++) begin
        window_valid_q[window] <= job_windows[window].valid;
        window_start_q[window] <= job_windows[window].start;
        count_q[window] <= job_windows[window].valid ? read_counts_i[window] : '0;
      end
    end
    if (state_q == StateSpan) begin
      span_q <= span_next;
    end
  end

  // SLOT WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        slot_valid_q[slot]   <= 1'b0;
        slot_buffer_q[slot]  <= '0;
        slot_channel_q[slot] <= '0;
        slot_ready_q[slot]   <= '0;
        for (int window = 0; window < NumWindows; window++) begin
          slot_spread_q[slot][window] <= '0;
          slot_span_q[slot][window]   <= '0;
        end
      end
    end else begin
      if (take) begin
        slot_valid_q[take_channel[0]]   <= 1'b1;
        slot_buffer_q[take_channel[0]]  <= take_buffer;
        slot_channel_q[take_channel[0]] <= take_channel;
        slot_ready_q[take_channel[0]]   <= '0;
      end
      if (state_q == StateSpan) begin
        for (int window = 0; window < NumWindows; window++) begin
          slot_span_q[job_slot][window] <= span_next[window];
        end
      end
      if (window_done) begin
        slot_ready_q[job_slot][window_q]  <= 1'b1;
        slot_spread_q[job_slot][window_q] <= divider_done ? spread : '0;
      end
      if (flush_i) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  // LOOKUP
  logic lookup_slot;

  assign lookup_slot = lookup_channel_i[0];
  assign lookup_known_o = slot_valid_q[lookup_slot] && slot_buffer_q[lookup_slot] ==
      lookup_buffer_i && slot_channel_q[lookup_slot] == lookup_channel_i;
  assign lookup_ready_o = lookup_known_o && slot_ready_q[lookup_slot][lookup_window_i];
  assign lookup_spread_o = slot_spread_q[lookup_slot][lookup_window_i];
  assign lookup_span_o = slot_span_q[lookup_slot][lookup_window_i];

  assign read_buffer_o = job_buffer_q;
  assign read_channel_o = job_channel_q;

  // ASSERTIONS
  `LRP_ASSERT_INIT(SpanHoldsReach, SpanWidth >= TauWidth + (1 << ZoomShiftWidth) - 1)
  `LRP_ASSERT(DividerIdleOnStart, divide_start |-> !divider_busy, clk_i, rst_ni)
  `LRP_ASSERT(
      NoRetake,
      take |-> !(slot_valid_q[take_channel[0]] && slot_buffer_q[take_channel[0]] == take_buffer && slot_channel_q[take_channel[0]] == take_channel),
      clk_i, rst_ni)
  `LRP_ASSERT(DoneOnlyWhileDividing, divider_done |-> state_q == StateDivide, clk_i, rst_ni)
  `LRP_ASSERT(CeilingFits, divider_done |-> quotient != '1, clk_i, rst_ni)
  // The ceiling puts R_w[0] at most 3/256 above P_w, because s_w is below 1,024.
  logic [63:0] share_excess;  // R_w[0] - (P_w << 8)

  assign share_excess = ((64'(spread) * span_q[window_q]) >> (SpreadFracBits - ShareFracBits)) -
      (64'(count_q[window_q]) << ShareFracBits);

  `LRP_ASSERT(SpreadRestoresCount, divider_done |-> share_excess <= 64'd3, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)

endmodule
