// Channel infos of the ring frame, their gate levels and the filtered levels of each channel.
module lrp_spatial_info
  import lrp_pkg::*;
#(
    parameter int unsigned Channels = NumChannels,
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned FrameCountWidth = ChannelWidth + 1,
    localparam int unsigned RootWidth = (AmbientWidth + AmbientFracBits) / 2,
    localparam int unsigned GateLevelWidth = GateFactorWidth + RootWidth - 12,
    localparam int unsigned ColsLogWidth = 2
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   ring_busy_i,
    input  logic                                   epoch_i,
    input  buffer_t                                buffer_i,
    input  logic          [      ColsLogWidth-1:0] cols_log_i,
    input  logic          [   FrameCountWidth-1:0] reach_i,           // COLS + 1
    input  logic          [SpatialWeightWidth-1:0] weight_centre_i,
    input  logic          [SpatialWeightWidth-1:0] weight_edge_i,
    input  logic          [SpatialWeightWidth-1:0] weight_corner_i,
    input  logic          [   GateFactorWidth-1:0] gain_i,
    input  logic          [          Channels-1:0] filterable_i,
    input  logic                                   info_valid_i,
    output logic                                   info_ready_o,
    input  channel_t                               info_channel_i,
    input  ambient_t                               info_ambient_i,
    input  logic                                   info_windowed_i,
    input  logic                                   info_saturated_i,
    input  logic                                   info_clamped_i,
    input  logic                                   info_ue_i,
    input  logic                                   info_last_i,
    input  logic          [         SlotWidth-1:0] centre_slot_i,
    input  logic          [   FrameCountWidth-1:0] centre_channel_i,
    output logic                                   centre_ready_o,
    output logic          [    GateLevelWidth-1:0] centre_gate_o,
    input  logic                                   clamp_push_i,
    input  channel_t                               clamp_channel_i,
    input  logic                                   clamp_clamped_i,
    output logic                                   clamp_full_o,
    output logic                                   info_valid_o,
    input  logic                                   info_ready_i,
    output channel_info_t                          info_o,
    output logic                                   ring_end_o
);
  `include "lrp_assert.svh"

  localparam int unsigned NumNeighbours = 8;
  localparam int unsigned ClampDepth = 4;
  localparam int unsigned ClampPointerWidth = $clog2(ClampDepth);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [FrameCountWidth-1:0] frame_count_t;
  typedef logic [GateLevelWidth-1:0] gate_level_t;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == slot_t'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  typedef struct packed {
    channel_t channel;
    logic     clamped;
  } clamp_entry_t;

  logic                                 ring_end;
  logic                                 clamp_pop;
  clamp_entry_t [       ClampDepth-1:0] clamp_entry_q;
  logic         [ClampPointerWidth-1:0] clamp_head_q;
  logic         [ClampPointerWidth-1:0] clamp_tail_q;
  logic         [  ClampPointerWidth:0] clamp_count_q;

  // SLOT INFOS AND GATE LEVELS
  frame_count_t                         info_count_q;
  slot_t                                info_slot_q;
  logic                                 last_info_q;
  frame_count_t                         engine_channel_q;
  slot_t                                engine_slot_q;
  logic                                 slot_free;
  logic                                 ring_info_ready;
  logic                                 info_accept;
  logic                                 gate_busy;
  logic                                 gate_done;
  slot_t                                gate_slot;
  gate_level_t                          gate_level;

  ambient_t     [            Slots-1:0] slot_ambient_q;
  logic         [            Slots-1:0] slot_saturated_q;
  logic         [            Slots-1:0] slot_clamped_q;
  logic         [            Slots-1:0] slot_ue_q;
  logic         [            Slots-1:0] slot_info_windowed_q;
  logic         [            Slots-1:0] slot_info_last_q;
  logic         [            Slots-1:0] slot_info_epoch_q;
  channel_t     [            Slots-1:0] slot_info_channel_q;
  logic         [            Slots-1:0] slot_gate_valid_q;
  gate_level_t  [            Slots-1:0] slot_gate_q;

  // An info may replace the one of channel n - Slots only after the last level that reads it,
  // channel n - Slots + COLS + 1, has left.
  assign slot_free = info_count_q < frame_count_t'(Slots) ||
      engine_channel_q + frame_count_t'(Slots) >= info_count_q + reach_i + 1'b1;
  assign ring_info_ready = ring_busy_i && !gate_busy && slot_free;
  assign info_accept = info_valid_i && ring_info_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_count_q      <= '0;
      info_slot_q       <= '0;
      last_info_q       <= 1'b0;
      slot_gate_valid_q <= '0;
    end else begin
      if (ring_end) begin
        info_count_q <= '0;
        info_slot_q  <= '0;
        last_info_q  <= 1'b0;
      end else if (info_accept) begin
        info_count_q <= info_count_q + 1'b1;
        info_slot_q  <= next_slot(info_slot_q);
        last_info_q  <= info_last_i;
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (info_accept && info_slot_q == slot_t'(slot)) begin
          slot_gate_valid_q[slot] <= 1'b0;
        end else if (gate_done && gate_slot == slot_t'(slot)) begin
          slot_gate_valid_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (info_accept && info_slot_q == slot_t'(slot)) begin
        slot_ambient_q[slot]       <= info_ambient_i;
        slot_saturated_q[slot]     <= info_saturated_i;
        slot_clamped_q[slot]       <= info_clamped_i;
        slot_ue_q[slot]            <= info_ue_i;
        slot_info_windowed_q[slot] <= info_windowed_i;
        slot_info_last_q[slot]     <= info_last_i;
        slot_info_epoch_q[slot]    <= epoch_i;
        slot_info_channel_q[slot]  <= info_channel_i;
      end
      if (gate_done && gate_slot == slot_t'(slot)) begin
        slot_gate_q[slot] <= gate_level;
      end
    end
  end

  lrp_spatial_gate #(
      .Slots(Slots)
  ) u_gate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (info_accept),
      .ambient_i(info_ambient_i),
      .gain_i   (gain_i),
      .slot_i   (info_slot_q),
      .busy_o   (gate_busy),
      .done_o   (gate_done),
      .slot_o   (gate_slot),
      .level_o  (gate_level)
  );

  // LEVELS
  // The level of output channel c starts once the infos of every channel it reads are in.
  logic engine_idle;
  logic engine_done;
  logic engine_start;
  logic engine_accept;
  logic engine_filtered;
  logic [NumNeighbours-1:0] engine_present;
  channel_t [NumNeighbours-1:0] engine_channels;
  slot_t [NumNeighbours-1:0] engine_slots;
  channel_info_t engine_own;
  channel_info_t engine_result;
  logic ring_info_valid;
  channel_info_t ring_info;

  lrp_spatial_grid #(
      .Channels(Channels),
      .Slots   (Slots)
  ) u_level_grid (
      .channel_i   (channel_t'(engine_channel_q)),
      .slot_i      (engine_slot_q),
      .cols_log_i  (cols_log_i),
      .filterable_i(filterable_i),
      .filtered_o  (engine_filtered),
      .present_o   (engine_present),
      .channels_o  (engine_channels),
      .slots_o     (engine_slots)
  );

  always_comb begin
    engine_own = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (engine_slot_q == slot_t'(slot)) begin
        engine_own.buffer         = buffer_i;
        engine_own.channel        = slot_info_channel_q[slot];
        engine_own.ambient        = slot_ambient_q[slot];
        engine_own.ambient_var    = slot_ambient_q[slot];
        engine_own.windowed       = slot_info_windowed_q[slot];
        engine_own.saturated      = slot_saturated_q[slot];
        engine_own.pileup_clamped = slot_clamped_q[slot];
        engine_own.ue             = slot_ue_q[slot];
        engine_own.last_in_frame  = slot_info_last_q[slot];
      end
    end
  end

  assign engine_start = engine_idle && ring_busy_i &&
      info_count_q > engine_channel_q && (last_info_q || info_count_q > engine_channel_q + reach_i);

  lrp_spatial_level #(
      .Slots(Slots)
  ) u_level (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (engine_start),
      .filtered_i      (engine_filtered),
      .present_i       (engine_present),
      .slots_i         (engine_slots),
      .weight_centre_i (weight_centre_i),
      .weight_edge_i   (weight_edge_i),
      .weight_corner_i (weight_corner_i),
      .own_i           (engine_own),
      .slot_ambients_i (slot_ambient_q),
      .slot_saturated_i(slot_saturated_q),
      .slot_clamped_i  (slot_clamped_q),
      .slot_ue_i       (slot_ue_q),
      .idle_o          (engine_idle),
      .done_o          (engine_done),
      .accept_i        (engine_accept),
      .result_o        (engine_result)
  );

  assign ring_info_valid = engine_done && clamp_count_q != '0;
  assign engine_accept = ring_info_valid && info_ready_i;
  assign clamp_pop = engine_accept;
  assign ring_end = engine_accept && engine_result.last_in_frame;

  always_comb begin
    ring_info = engine_result;
    ring_info.saturated = engine_result.saturated || clamp_entry_q[clamp_head_q].clamped;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_channel_q <= '0;
      engine_slot_q    <= '0;
    end else if (ring_end) begin
      engine_channel_q <= '0;
      engine_slot_q    <= '0;
    end else if (engine_accept) begin
      engine_channel_q <= engine_channel_q + 1'b1;
      engine_slot_q    <= next_slot(engine_slot_q);
    end
  end

  // CLAMP QUEUE
  // A channel's clamp flag is queued as its last beat leaves, and its info leaves only once the
  // entry is there.
  assign clamp_full_o = clamp_count_q == (ClampPointerWidth + 1)'(ClampDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_head_q  <= '0;
      clamp_tail_q  <= '0;
      clamp_count_q <= '0;
    end else begin
      if (clamp_push_i) begin
        clamp_tail_q <= clamp_tail_q + 1'b1;
      end
      if (clamp_pop) begin
        clamp_head_q <= clamp_head_q + 1'b1;
      end
      clamp_count_q <= clamp_count_q + (ClampPointerWidth + 1)'(clamp_push_i) -
          (ClampPointerWidth + 1)'(clamp_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (clamp_push_i) begin
      clamp_entry_q[clamp_tail_q].channel <= clamp_channel_i;
      clamp_entry_q[clamp_tail_q].clamped <= clamp_clamped_i;
    end
  end

  // PORTS
  always_comb begin
    centre_gate_o  = '0;
    centre_ready_o = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (centre_slot_i == slot_t'(slot)) begin
        centre_gate_o  = slot_gate_q[slot];
        centre_ready_o = info_count_q > centre_channel_i && slot_gate_valid_q[slot];
      end
    end
  end

  assign info_ready_o = ring_info_ready;
  assign info_valid_o = ring_info_valid;
  assign info_o       = ring_info;
  assign ring_end_o   = ring_end;

  // ASSERTIONS
  // Levels read this frame's infos of the right channels
  logic [NumNeighbours-1:0] info_matches;

  always_comb begin
    for (int position = 0; position < NumNeighbours; position++) begin
      info_matches[position] = 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        if (engine_slots[position] == slot_t'(slot)) begin
          info_matches[position] = slot_info_epoch_q[slot] == epoch_i &&
              slot_info_channel_q[slot] == engine_channels[position];
        end
      end
    end
  end

  `LRP_ASSERT(ClampQueueBounded, clamp_count_q <= (ClampPointerWidth + 1)'(ClampDepth), clk_i,
              rst_ni)
  `LRP_ASSERT(ClampQueueNoOverflow, clamp_push_i |-> !clamp_full_o || clamp_pop, clk_i, rst_ni)
  `LRP_ASSERT(InfoAfterItsBeats,
              ring_info_valid |-> clamp_entry_q[clamp_head_q].channel == engine_result.channel,
              clk_i, rst_ni)
  `LRP_ASSERT(
      InfoSlotFree,
      info_accept && info_count_q >= frame_count_t'(Slots) |-> engine_channel_q + frame_count_t'(Slots) > info_count_q + reach_i,
      clk_i, rst_ni)
  `LRP_ASSERT(
      LevelReadsOwnFrame,
      engine_start |-> engine_own.channel == channel_t'(engine_channel_q) && (info_matches | ~engine_present) == '1,
      clk_i, rst_ni)

endmodule
