// Buffer states, frame close ordering and the init sweep of the histogram.
module lrp_hist_ctrl
  import lrp_pkg::*;
#(
    parameter int unsigned Rows = BankRows,
    localparam int unsigned RowBits = $clog2(Rows)
) (
    input logic clk_i,
    input logic rst_ni,

    // FRAME EVENTS
    input logic         boundary_i,
    input buffer_t      boundary_buffer_i,
    input logic         close_valid_i,
    input frame_close_t close_i,
    // The point count and DMA flag of a frame done belong to the register unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_done_t  frame_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // DRAIN AND READOUT
    input  logic    [NumBuffers-1:0] drained_i,
    input  logic                     readout_active_i,
    output logic                     readout_start_o,
    output buffer_t                  readout_buffer_o,

    // INIT SWEEP
    output logic               init_active_o,
    output logic [RowBits-1:0] init_row_o,

    // STATUS
    output buffer_state_e [NumBuffers-1:0] buffer_state_o,
    output logic          [NumBuffers-1:0] accepting_o,
    output logic                           init_done_o,
    output frame_shots_t  [NumBuffers-1:0] frame_shots_o
);
  `include "lrp_assert.svh"

  // CLOSE DELAY
  // The close waits until the drain flags reflect the queue pushes of the frame's last updates:
  // one cycle for the lane combiner, one for the bank idle flags and one for their AND.
  localparam int unsigned CloseDelay = 3;

  logic [CloseDelay-1:0] close_valid_q;
  frame_close_t [CloseDelay-1:0] close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= '0;
    end else begin
      close_valid_q <= {close_valid_q[CloseDelay-2:0], close_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    close_q <= {close_q[CloseDelay-2:0], close_i};
  end

  logic close_valid;
  frame_close_t close;
  assign close_valid = close_valid_q[CloseDelay-1];
  assign close = close_q[CloseDelay-1];

  // INIT SWEEP
  logic init_done_q;
  logic [RowBits-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + RowBits'(1);
      if (init_row_q == {RowBits{1'b1}}) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_active_o = !init_done_q;
  assign init_row_o    = init_row_q;
  assign init_done_o   = init_done_q;

  // BUFFER STATES
  // Both buffers read PROCESSING during the init sweep, so neither is FREE before it ends.
  // Buffers enter PROCESSING in frame order, which alternates from buffer 0.
  buffer_state_e [NumBuffers-1:0] state_q;
  buffer_state_e [NumBuffers-1:0] state_d;
  frame_shots_t [NumBuffers-1:0] frame_shots_q;
  buffer_t process_next_q;
  logic readout_start;

  always_comb begin
    state_d = state_q;
    readout_start = 1'b0;
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      unique case (state_q[buffer])
        BufferFree: begin
          if (boundary_i && (boundary_buffer_i == buffer_t'(buffer))) begin
            state_d[buffer] = BufferAccumulating;
          end
        end
        BufferAccumulating: begin
          if (close_valid && (close.buffer == buffer_t'(buffer))) begin
            state_d[buffer] = BufferDraining;
          end
        end
        BufferDraining: begin
          if (drained_i[buffer] && !readout_active_i && (process_next_q == buffer_t'(buffer))) begin
            state_d[buffer] = BufferProcessing;
            readout_start   = 1'b1;
          end
        end
        BufferProcessing: begin
          if (init_done_q && frame_done_i.valid && (frame_done_i.buffer == buffer_t'(buffer))) begin
            state_d[buffer] = BufferFree;
          end
        end
        default: begin
          state_d[buffer] = state_q[buffer];
        end
      endcase
      if (!init_done_q) begin
        state_d[buffer] = (init_row_q == {RowBits{1'b1}}) ? BufferFree : BufferProcessing;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {NumBuffers{BufferProcessing}};
      frame_shots_q  <= '0;
      process_next_q <= '0;
    end else begin
      state_q <= state_d;
      if (close_valid && (state_q[close.buffer] == BufferAccumulating)) begin
        frame_shots_q[close.buffer] <= close.shots;
      end
      if (readout_start) begin
        process_next_q <= process_next_q + buffer_t'(1);
      end
    end
  end

  assign readout_start_o  = readout_start;
  assign readout_buffer_o = process_next_q;
  assign buffer_state_o   = state_q;
  assign frame_shots_o    = frame_shots_q;

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      accepting_o[buffer] = state_q[buffer] == BufferAccumulating;
    end
  end

  // ASSERTIONS
  `LRP_ASSERT(BoundaryOnFreeBuffer,
              boundary_i |-> init_done_q && state_q[boundary_buffer_i] == BufferFree, clk_i, rst_ni)
  `LRP_ASSERT(
      BoundaryTakesNextBuffer,
      boundary_i && state_q[~boundary_buffer_i] == BufferFree |-> boundary_buffer_i == process_next_q,
      clk_i, rst_ni)
  `LRP_ASSERT(CloseOnAccumulatingBuffer,
              close_valid |-> state_q[close.buffer] == BufferAccumulating, clk_i, rst_ni)
  `LRP_ASSERT(
      FrameDoneOnProcessingBuffer,
      frame_done_i.valid |-> init_done_q && state_q[frame_done_i.buffer] == BufferProcessing,
      clk_i, rst_ni)
  `LRP_ASSERT(FrameDoneAfterReadout,
              frame_done_i.valid |-> !(readout_active_i && frame_done_i.buffer != process_next_q),
              clk_i, rst_ni)
  `LRP_ASSERT(OneStartPerCycle, readout_start |-> !readout_active_i, clk_i, rst_ni)
  `LRP_ASSERT(OneBufferProcessingStarts,
              readout_start |-> state_q[~process_next_q] != BufferDraining, clk_i, rst_ni)
  `LRP_ASSERT(FreeOnlyAfterInit,
              !init_done_q |-> state_q[0] != BufferFree && state_q[1] != BufferFree, clk_i, rst_ni)
  `LRP_ASSERT(
      StatesMoveInOrder,
      state_q[0] != state_d[0] |-> state_d[0] == buffer_state_e'(state_q[0] + 2'd1) || !init_done_q,
      clk_i, rst_ni)

  `LRP_ASSERT_INIT(TwoBuffers, NumBuffers == 2)

endmodule
