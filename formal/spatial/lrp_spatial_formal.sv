// Beat order, slot tags and slot reuse of a small lrp_spatial under free stalls and data.
module lrp_spatial_formal
  import lrp_pkg::*;
#(
    parameter int unsigned Channels = 16,
    parameter int unsigned Groups = 4,
    parameter int unsigned ColsLimit = 4,
    localparam int unsigned ChannelBits = $clog2(Channels),
    localparam int unsigned GroupBits = $clog2(Groups),
    localparam int unsigned SettingsWidth = 3 * SpatialWeightWidth + GateFactorWidth
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   in_valid_i,
    input value_t  [BinsPerGroup-1:0]                             in_values_i,
    input logic                                                   in_windowed_i,
    input buffer_t                                                start_buffer_i,
    input logic                                                   info_valid_i,
    input ambient_t                                               info_ambient_i,
    input logic    [             2:0]                             info_flags_i,
    input logic                                                   out_ready_i,
    input logic                                                   info_ready_i,
    input logic    [  NumBuffers-1:0]                             spatial_i,
    input cols_e   [  NumBuffers-1:0]                             cols_i,
    input logic    [  NumBuffers-1:0]                             zoom_i,
    input logic    [  NumBuffers-1:0][     Channels-1:0]          mask_i,
    input logic    [  NumBuffers-1:0][     Channels-1:0]          windowed_i,
    input logic    [  NumBuffers-1:0][SettingsWidth-1:0]          settings_i,
    input logic    [ ChannelBits-1:0]                             watch_channel_i,
    input logic    [   GroupBits-1:0]                             watch_group_i
);
  `include "lrp_assert.svh"

  localparam int unsigned Slots = 2 * ColsLimit + 3;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned CountBits = ChannelBits + 2;  // channel plus reach, unwrapped
  localparam int unsigned SeqBits = 2;
  localparam int unsigned NumNeighbours = 8;
  localparam int unsigned NumTaps = NumNeighbours + 1;
  localparam int unsigned Newest = NumNeighbours - 1;
  localparam int unsigned Centre = NumNeighbours;
  localparam int unsigned SumLatency = 7;
  localparam int unsigned FlightBits = 8;
  localparam logic [GroupBits-1:0] LastGroup = GroupBits'(Groups - 1);
  localparam logic [ChannelBits-1:0] LastChannel = ChannelBits'(Channels - 1);

  // Positions NW, N, NE, W, E, SW, S, SE, as rows and columns
  localparam int RowStep[NumNeighbours] = '{-1, -1, -1, 0, 0, 1, 1, 1};
  localparam int ColumnStep[NumNeighbours] = '{-1, 0, 1, -1, 1, -1, 0, 1};

  typedef logic [CountBits-1:0] count_t;
  typedef logic [SeqBits-1:0] seq_t;
  typedef value_t [BinsPerGroup-1:0] word_t;

  typedef struct packed {
    logic                spatial;
    cols_e               cols;
    logic                zoom;
    logic [Channels-1:0] mask;
    logic [Channels-1:0] windowed;
  } setup_t;

  typedef struct packed {
    buffer_t  buffer;
    channel_t channel;
    group_t   group;
    logic     windowed;
    logic     last_in_channel;
    logic     last_in_frame;
  } tag_t;

  function automatic tag_t beat_tag(value_beat_t beat);
    return '{beat.buffer, beat.channel, beat.group, beat.windowed, beat.last_in_channel,
             beat.last_in_frame};
  endfunction

  function automatic logic [1:0] cols_log(cols_e cols);
    return (cols == Cols8) ? 2'd3 : 2'(cols - 1'b1);
  endfunction

  // SNAPSHOTS
  // Only the fields the unit reads are driven, the rest stay zero.
  snapshot_t [NumBuffers-1:0] snapshots;
  setup_t [NumBuffers-1:0] setup;

  always_comb begin
    snapshots = '0;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      setup[buffer] = '{spatial_i[buffer], cols_i[buffer], zoom_i[buffer], mask_i[buffer],
                        windowed_i[buffer]};
      snapshots[buffer].profile.spatial = spatial_i[buffer];
      snapshots[buffer].profile.channel_mask = channel_mask_t'(mask_i[buffer]);
      {snapshots[buffer].profile.weight_centre, snapshots[buffer].profile.weight_edge,
       snapshots[buffer].profile.weight_corner, snapshots[buffer].profile.spatial_gate} =
          settings_i[buffer];
      snapshots[buffer].cols = cols_i[buffer];
      snapshots[buffer].binning = binning_e'(zoom_i[buffer]);
      for (int channel = 0; channel < Channels; channel++) begin
        snapshots[buffer].windows[channel][0].valid = windowed_i[buffer][channel];
      end
    end
  end

  // STREAM POSITIONS
  // Frames are numbered modulo four. Headers are made here, so every input is in order.
  seq_t in_frames_q;  // frames whose input is complete
  logic in_open_q;
  logic [ChannelBits-1:0] in_channel_q;
  logic [GroupBits-1:0] in_group_q;
  buffer_t [3:0] frame_buffer_q;
  seq_t out_frames_q;
  logic [ChannelBits-1:0] out_channel_q;
  logic [GroupBits-1:0] out_group_q;
  seq_t info_in_frames_q;
  logic [ChannelBits-1:0] info_in_channel_q;
  seq_t info_out_frames_q;
  logic [ChannelBits-1:0] info_out_channel_q;
  logic [NumBuffers-1:0] beats_pending_q;
  logic [NumBuffers-1:0] infos_pending_q;

  value_beat_t in_beat;
  channel_info_t info_beat;
  buffer_t in_buffer;
  logic in_ready;
  logic in_fire;
  logic in_start;
  logic out_valid;
  value_beat_t out_beat;
  logic out_fire;
  logic info_ready;
  logic info_fire;
  logic info_out_valid;
  channel_info_t info_out;
  logic info_out_fire;

  assign in_buffer = in_open_q ? frame_buffer_q[in_frames_q] : start_buffer_i;

  always_comb begin
    in_beat                 = '0;
    in_beat.buffer          = in_buffer;
    in_beat.channel         = channel_t'(in_channel_q);
    in_beat.group           = group_t'(in_group_q);
    in_beat.values          = in_values_i;
    in_beat.windowed        = in_windowed_i;
    in_beat.last_in_channel = in_group_q == LastGroup;
    in_beat.last_in_frame   = in_group_q == LastGroup && in_channel_q == LastChannel;

    info_beat                = '0;
    info_beat.buffer         = frame_buffer_q[info_in_frames_q];
    info_beat.channel        = channel_t'(info_in_channel_q);
    info_beat.ambient        = info_ambient_i;
    info_beat.ambient_var    = info_ambient_i;
    {info_beat.windowed, info_beat.saturated, info_beat.pileup_clamped} = info_flags_i;
    info_beat.last_in_frame  = info_in_channel_q == LastChannel;
  end

  assign in_fire = in_valid_i && in_ready;
  assign in_start = in_fire && !in_open_q;
  assign out_fire = out_valid && out_ready_i;
  assign info_fire = info_valid_i && info_ready;
  assign info_out_fire = info_out_valid && info_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frames_q        <= '0;
      in_open_q          <= 1'b0;
      in_channel_q       <= '0;
      in_group_q         <= '0;
      frame_buffer_q     <= '0;
      out_frames_q       <= '0;
      out_channel_q      <= '0;
      out_group_q        <= '0;
      info_in_frames_q   <= '0;
      info_in_channel_q  <= '0;
      info_out_frames_q  <= '0;
      info_out_channel_q <= '0;
      beats_pending_q    <= '0;
      infos_pending_q    <= '0;
    end else begin
      if (in_fire) begin
        in_open_q  <= !in_beat.last_in_frame;
        in_group_q <= in_group_q + 1'b1;
        if (in_beat.last_in_channel) begin
          in_channel_q <= in_channel_q + 1'b1;
        end
        if (in_beat.last_in_frame) begin
          in_frames_q <= in_frames_q + 1'b1;
        end
      end
      if (in_start) begin
        frame_buffer_q[in_frames_q]     <= start_buffer_i;
        beats_pending_q[start_buffer_i] <= 1'b1;
        infos_pending_q[start_buffer_i] <= 1'b1;
      end
      if (out_fire) begin
        out_group_q <= out_group_q + 1'b1;
        if (out_group_q == LastGroup) begin
          out_channel_q <= out_channel_q + 1'b1;
          if (out_channel_q == LastChannel) begin
            out_frames_q <= out_frames_q + 1'b1;
            beats_pending_q[frame_buffer_q[out_frames_q]] <= 1'b0;
          end
        end
      end
      if (info_fire) begin
        info_in_channel_q <= info_in_channel_q + 1'b1;
        if (info_in_channel_q == LastChannel) begin
          info_in_frames_q <= info_in_frames_q + 1'b1;
        end
      end
      if (info_out_fire) begin
        info_out_channel_q <= info_out_channel_q + 1'b1;
        if (info_out_channel_q == LastChannel) begin
          info_out_frames_q <= info_out_frames_q + 1'b1;
          infos_pending_q[frame_buffer_q[info_out_frames_q]] <= 1'b0;
        end
      end
    end
  end

  // UNIT
  lrp_spatial #(
      .Channels (Channels),
      .Groups   (Groups),
      .ColsLimit(ColsLimit)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .snapshots_i (snapshots),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready),
      .in_i        (in_beat),
      .info_valid_i(info_valid_i),
      .info_ready_o(info_ready),
      .info_i      (info_beat),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready_i),
      .out_o       (out_beat),
      .info_valid_o(info_out_valid),
      .info_ready_i(info_ready_i),
      .info_o      (info_out)
  );

  // INPUT CONTRACT
  // Beats and infos are held until taken. A frame starts only on a buffer that no frame in the
  // unit uses, and a buffer's settings hold while one does or while its first beat waits. An
  // info follows its channel's last beat, as the background unit sends it.
  logic in_wait_q;
  logic info_wait_q;
  value_beat_t in_beat_q;
  channel_info_t info_beat_q;
  setup_t [NumBuffers-1:0] setup_q;
  logic [NumBuffers-1:0] buffer_busy;
  logic in_legal;
  logic info_due;  // the next info's channel has passed
  logic info_legal;
  logic setup_legal;

  always_ff @(posedge clk_i) begin
    in_wait_q   <= rst_ni && in_valid_i && !in_ready;
    info_wait_q <= rst_ni && info_valid_i && !info_ready;
    in_beat_q   <= in_beat;
    info_beat_q <= info_beat;
    setup_q     <= setup;
  end

  assign buffer_busy = beats_pending_q | infos_pending_q;
  assign info_due = info_in_frames_q != in_frames_q ||
      in_open_q && in_channel_q > info_in_channel_q;

  always_comb begin
    in_legal = !in_wait_q || (in_valid_i && in_beat == in_beat_q);
    if (in_valid_i && !in_open_q && buffer_busy[start_buffer_i]) begin
      in_legal = 1'b0;
    end

    info_legal = !info_wait_q || (info_valid_i && info_beat == info_beat_q);
    if (info_valid_i && !info_due) begin
      info_legal = 1'b0;
    end

    setup_legal = 1'b1;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      if ((buffer_busy[buffer] || in_wait_q && in_beat_q.buffer == buffer_t'(buffer)) &&
          setup[buffer] != setup_q[buffer]) begin
        setup_legal = 1'b0;
      end
      if (cols_i[buffer] == Cols8 && ColsLimit < 8 || cols_i[buffer] == Cols4 && ColsLimit < 4 ||
          cols_i[buffer] == Cols2 && ColsLimit < 2) begin
        setup_legal = 1'b0;
      end
    end
  end

  // RING FRAME
  // The harness counts the issues and ring infos of the frame that holds the ring on its own,
  // and compares the unit's positions with them.
  logic ring_open_q;  // a spatial frame's issues are not all made
  logic ring_serial_q;
  buffer_t ring_buffer_q;
  seq_t ring_frame_q;
  count_t issue_channel_q;
  logic [GroupBits-1:0] issue_group_q;
  count_t ring_info_in_q;
  count_t ring_info_out_q;
  count_t ring_out_channels_q;
  setup_t ring_setup;
  logic [1:0] ring_cols_log;
  count_t reach;
  logic ring_start;
  logic ring_serial;
  logic issue;
  logic ring_write;
  logic [SlotBits-1:0] write_slot;
  logic [GroupBits-1:0] write_group;

  assign ring_setup = setup[ring_buffer_q];
  assign ring_cols_log = cols_log(ring_setup.cols);
  assign reach = (count_t'(1) << ring_cols_log) + 1'b1;
  assign ring_start = in_start && spatial_i[start_buffer_i];
  assign ring_serial = ring_start ? !ring_serial_q : ring_serial_q;
  assign issue = u_dut.issue;
  assign ring_write = u_dut.u_ring.write_enable_i;
  assign write_slot = u_dut.u_ring.write_slot_i;
  assign write_group = GroupBits'(u_dut.u_ring.write_group_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_open_q         <= 1'b0;
      ring_serial_q       <= 1'b0;
      ring_buffer_q       <= '0;
      ring_frame_q        <= '0;
      issue_channel_q     <= '0;
      issue_group_q       <= '0;
      ring_info_in_q      <= '0;
      ring_info_out_q     <= '0;
      ring_out_channels_q <= '0;
    end else begin
      if (ring_start) begin
        ring_open_q         <= 1'b1;
        ring_serial_q       <= !ring_serial_q;
        ring_buffer_q       <= start_buffer_i;
        ring_frame_q        <= in_frames_q;
        ring_info_in_q      <= '0;
        ring_info_out_q     <= '0;
        ring_out_channels_q <= '0;
      end else begin
        if (info_fire && !u_dut.info_pass) begin
          ring_info_in_q <= ring_info_in_q + 1'b1;
        end
        if (u_dut.ring_info_valid && info_ready_i) begin
          ring_info_out_q <= ring_info_out_q + 1'b1;
        end
        if (out_fire && out_frames_q == ring_frame_q && out_group_q == LastGroup) begin
          ring_out_channels_q <= ring_out_channels_q + 1'b1;
        end
      end
      if (issue) begin
        issue_group_q <= issue_group_q + 1'b1;
        if (issue_group_q == LastGroup) begin
          issue_channel_q <= issue_channel_q + 1'b1;
          if (issue_channel_q == count_t'(Channels - 1)) begin
            issue_channel_q <= '0;
            ring_open_q     <= 1'b0;
          end
        end
      end
    end
  end

  // NEIGHBOURS
  // The grid is worked out here from rows and columns, apart from the unit's own table.
  logic [NumNeighbours-1:0] expected_present;
  logic [NumTaps-1:0][ChannelBits-1:0] expected_channel;
  logic centre_filtered;

  function automatic logic filterable(setup_t frame, int channel);
    return frame.spatial && frame.mask[channel] && !(frame.zoom && frame.windowed[channel]);
  endfunction

  always_comb begin
    int row;
    int column;
    int columns;
    int rows;
    int neighbour_row;
    int neighbour_column;
    int neighbour;
    columns = 1 << ring_cols_log;
    rows = Channels >> ring_cols_log;
    row = int'(issue_channel_q) >> ring_cols_log;
    column = int'(issue_channel_q) & (columns - 1);
    centre_filtered = filterable(ring_setup, int'(issue_channel_q[ChannelBits-1:0]));
    expected_channel[Centre] = issue_channel_q[ChannelBits-1:0];
    for (int position = 0; position < NumNeighbours; position++) begin
      neighbour_row = row + RowStep[position];
      neighbour_column = column + ColumnStep[position];
      neighbour = neighbour_row * columns + neighbour_column;
      expected_channel[position] = ChannelBits'(neighbour);
      expected_present[position] = centre_filtered && neighbour_row >= 0 &&
          neighbour_row < rows && neighbour_column >= 0 && neighbour_column < columns &&
          filterable(ring_setup, neighbour & (Channels - 1));
    end
  end

  // WATCHED WORD
  // One word, chosen freely and held, is kept as it entered. Every tap that stands for it must
  // return it two pipeline steps after its issue.
  word_t watched_q;
  logic [NumTaps-1:0] watch_now;
  logic [NumTaps-1:0] watch_1_q;
  logic [NumTaps-1:0] watch_2_q;
  logic advance;

  assign advance = u_dut.advance;

  always_comb begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      watch_now[tap] = issue && issue_group_q == watch_group_i &&
          expected_channel[tap] == watch_channel_i &&
          (tap == Centre || expected_present[tap]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_1_q <= '0;
      watch_2_q <= '0;
    end else if (advance) begin
      watch_1_q <= watch_now;
      watch_2_q <= watch_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_write && in_channel_q == watch_channel_i && in_group_q == watch_group_i) begin
      watched_q <= in_values_i;
    end
  end

  // CHECKS
  logic [FlightBits-1:0] beats_in_unit_q;
  logic out_wait_q;
  logic info_out_wait_q;
  logic [$bits(value_beat_t)-$bits(word_t)-1:0] out_header_q;
  channel_info_t info_out_q;
  logic [$bits(value_beat_t)-$bits(word_t)-1:0] out_header;

  // A pass frame's first beat leaves in the cycle its buffer is recorded
  buffer_t out_buffer;

  assign out_buffer = (out_frames_q == in_frames_q && !in_open_q) ? start_buffer_i :
      frame_buffer_q[out_frames_q];

  assign out_header = {out_beat.buffer, out_beat.channel, out_beat.group, out_beat.windowed,
                       out_beat.last_in_channel, out_beat.last_in_frame};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_in_unit_q <= '0;
      out_wait_q      <= 1'b0;
      info_out_wait_q <= 1'b0;
    end else begin
      beats_in_unit_q <= beats_in_unit_q + FlightBits'(in_fire) - FlightBits'(out_fire);
      out_wait_q      <= out_valid && !out_ready_i;
      info_out_wait_q <= info_out_valid && !info_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    out_header_q <= out_header;
    info_out_q   <= info_out;
  end

  // Order: every beat leaves once, in input order, and infos follow their beats
  logic out_in_order;
  logic out_held;
  logic info_out_in_order;
  logic info_out_held;
  logic frame_after_ring;

  assign out_in_order = !out_fire || (beats_in_unit_q != '0 || in_fire) &&
      out_beat.buffer == out_buffer &&
      out_beat.channel == channel_t'(out_channel_q) && out_beat.group == group_t'(out_group_q) &&
      out_beat.last_in_channel == (out_group_q == LastGroup) &&
      out_beat.last_in_frame == (out_group_q == LastGroup && out_channel_q == LastChannel);
  assign out_held = !out_wait_q || out_valid && out_header == out_header_q;
  assign info_out_in_order = !info_out_fire ||
      info_out.buffer == frame_buffer_q[info_out_frames_q] &&
      info_out.channel == channel_t'(info_out_channel_q) &&
      info_out.last_in_frame == (info_out_channel_q == LastChannel) &&
      (out_frames_q != info_out_frames_q || out_channel_q > info_out_channel_q);
  assign info_out_held = !info_out_wait_q || info_out_valid && info_out == info_out_q;

  // A frame's first beat is taken only once every beat of the frame before it has left
  assign frame_after_ring = !in_start || beats_pending_q == '0;

  // Slot tags: each tap that is used reads a slot that holds the neighbour it stands for, of
  // this frame, complete. The SE neighbour is the input beat of the same group.
  logic issue_in_step;
  logic taps_own_frame;

  always_comb begin
    int slot;
    issue_in_step = !issue || ring_open_q && u_dut.buffer_q == ring_buffer_q &&
        int'(u_dut.out_channel_q) == int'(issue_channel_q) &&
        u_dut.out_group_q == group_t'(issue_group_q) &&
        u_dut.issue_meta.present == expected_present &&
        u_dut.issue_meta.filtered == centre_filtered &&
        u_dut.issue_meta.tag.channel == channel_t'(expected_channel[Centre]) &&
        u_dut.issue_meta.tag.group == group_t'(issue_group_q) &&
        u_dut.issue_meta.tag.buffer == ring_buffer_q;

    taps_own_frame = 1'b1;
    for (int tap = 0; tap < NumTaps; tap++) begin
      slot = int'(u_dut.read_slots[tap]);
      if (issue && (tap == Centre || expected_present[tap])) begin
        if (tap == Newest) begin
          if (!(ring_write && in_channel_q == expected_channel[tap] &&
                in_group_q == issue_group_q)) begin
            taps_own_frame = 1'b0;
          end
        end else if (!(slot < Slots && u_dut.slot_valid_q[slot] &&
                       u_dut.slot_epoch_q[slot] == u_dut.epoch_q &&
                       u_dut.slot_buffer_q[slot] == ring_buffer_q &&
                       u_dut.slot_complete_q[slot] &&
                       u_dut.slot_channel_q[slot] == channel_t'(expected_channel[tap]))) begin
          taps_own_frame = 1'b0;
        end
      end
    end
  end

  // Slot reuse: a write of group g over channel c of this frame comes only after output channel
  // c + COLS + 1, the last that reads c, has issued group g
  logic written_after_last_read;

  always_comb begin
    int last_reader;
    written_after_last_read = 1'b1;
    for (int slot = 0; slot < Slots; slot++) begin
      last_reader = int'(u_dut.slot_channel_q[slot]) + int'(reach);
      if (ring_write && write_slot == SlotBits'(slot) && u_dut.slot_valid_q[slot] &&
          u_dut.slot_epoch_q[slot] == ring_serial &&
          u_dut.slot_channel_q[slot] != channel_t'(in_channel_q) &&
          !(int'(issue_channel_q) > last_reader ||
            int'(issue_channel_q) == last_reader && issue_group_q > write_group)) begin
        written_after_last_read = 1'b0;
      end
    end
  end

  // LEMMAS
  // Invariants that close the induction. They tie the unit's state to the stream positions
  // counted here and hold in every simulation too.
  logic ring_held_q;  // from a spatial frame's first beat to its last info
  logic ring_fresh_q;  // the unit samples the frame's settings one cycle late
  logic [3:0] frame_ring_q;
  logic ring_input;
  count_t ring_in_channel;
  logic [GroupBits-1:0] ring_in_group;
  int in_position;
  int issue_position;
  int issued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_held_q  <= 1'b0;
      ring_fresh_q <= 1'b0;
      frame_ring_q <= '0;
    end else begin
      ring_fresh_q <= ring_start;
      if (in_start) begin
        frame_ring_q[in_frames_q] <= spatial_i[start_buffer_i];
      end
      if (ring_start) begin
        ring_held_q <= 1'b1;
      end else if (u_dut.ring_end) begin
        ring_held_q <= 1'b0;
      end
    end
  end

  assign ring_input = ring_held_q && in_frames_q == ring_frame_q;
  assign ring_in_channel = ring_input ? count_t'(in_channel_q) : count_t'(Channels);
  assign ring_in_group = ring_input ? in_group_q : '0;
  assign in_position = int'(ring_in_channel) * Groups + int'(ring_in_group);
  assign issue_position = int'(issue_channel_q) * Groups + int'(issue_group_q);
  assign issued = ring_open_q ? issue_position : (ring_held_q ? Channels * Groups : 0);

  function automatic int slot_of(int channel);
    return channel % Slots;
  endfunction

  // Mode and position registers
  logic control_lemma;
  logic modes_lemma;

  always_comb begin
    int reach_beats;
    reach_beats = int'(reach) * Groups;
    control_lemma = u_dut.ring_busy_q == ring_held_q && u_dut.epoch_q == ring_serial_q &&
        u_dut.active_q == in_open_q &&
        (!in_open_q || u_dut.spatial_q == ring_input) &&
        (!ring_open_q || ring_held_q) &&
        (!ring_held_q || u_dut.buffer_q == ring_buffer_q && setup[ring_buffer_q].spatial &&
         buffer_busy[ring_buffer_q] && frame_buffer_q[ring_frame_q] == ring_buffer_q &&
         (ring_fresh_q || u_dut.cols_log_q == ring_cols_log));
    if (ring_held_q) begin
      if (!(int'(u_dut.in_channel_q) == int'(ring_in_channel) &&
            int'(u_dut.in_slot_q) == slot_of(int'(ring_in_channel)) &&
            u_dut.input_done_q == !ring_input &&
            (ring_input || int'(u_dut.last_channel_q) == Channels - 1))) begin
        control_lemma = 1'b0;
      end
      if (ring_open_q) begin
        if (!(int'(u_dut.out_channel_q) == int'(issue_channel_q) &&
              u_dut.out_group_q == group_t'(issue_group_q) &&
              int'(u_dut.out_slot_q) == slot_of(int'(issue_channel_q)) && !u_dut.out_done_q &&
              issue_channel_q < count_t'(Channels))) begin
          control_lemma = 1'b0;
        end
        if (ring_input && issue_position != ((in_position > reach_beats) ?
                                             in_position - reach_beats : 0)) begin
          control_lemma = 1'b0;
        end
        if (!ring_input && issue_position < Channels * Groups - reach_beats) begin
          control_lemma = 1'b0;
        end
      end else if (!(u_dut.out_done_q && u_dut.out_group_q == '0 &&
                     int'(u_dut.out_channel_q) == Channels &&
                     int'(u_dut.out_slot_q) == slot_of(Channels) && !ring_input)) begin
        control_lemma = 1'b0;
      end
    end else if (!(u_dut.in_channel_q == '0 && u_dut.in_slot_q == '0 && !u_dut.input_done_q &&
                   u_dut.out_channel_q == '0 && u_dut.out_slot_q == '0 &&
                   u_dut.out_group_q == '0 && !u_dut.out_done_q && issue_channel_q == '0 &&
                   issue_group_q == '0)) begin
      control_lemma = 1'b0;
    end
    if (!ring_open_q && (issue_channel_q != '0 || issue_group_q != '0)) begin
      control_lemma = 1'b0;
    end

    // Frame modes queued for the infos
    modes_lemma = int'(u_dut.modes_count_q) == int'(seq_t'(in_frames_q + seq_t'(in_open_q) -
                                                      info_in_frames_q)) &&
        u_dut.modes_tail_q == (u_dut.modes_head_q ^ u_dut.modes_count_q[0]) &&
        u_dut.modes_count_q <= 2'd2;
    if (u_dut.modes_count_q != '0 &&
        u_dut.modes_q[u_dut.modes_head_q] != frame_ring_q[info_in_frames_q]) begin
      modes_lemma = 1'b0;
    end
    if (u_dut.modes_count_q == 2'd2 &&
        u_dut.modes_q[!u_dut.modes_head_q] != frame_ring_q[seq_t'(info_in_frames_q + 1'b1)]) begin
      modes_lemma = 1'b0;
    end
  end

  // Slot tags as the stream positions predict them. Every frame has more channels than the
  // ring has slots, so a slot not yet written in this frame holds the frame before.
  logic slot_lemma;

  always_comb begin
    int written;
    int holder;
    slot_lemma = 1'b1;
    written = (ring_in_group != '0) ? int'(ring_in_channel) : int'(ring_in_channel) - 1;
    for (int slot = 0; slot < Slots; slot++) begin
      holder = -1;
      for (int turn = 0; turn * Slots < Channels; turn++) begin
        if (slot + turn * Slots <= written && slot + turn * Slots < Channels) begin
          holder = slot + turn * Slots;
        end
      end
      if (!ring_held_q) begin
        if (u_dut.slot_valid_q[slot] && u_dut.slot_epoch_q[slot] != u_dut.epoch_q) begin
          slot_lemma = 1'b0;
        end
      end else if (holder < 0) begin
        if (u_dut.slot_valid_q[slot] && u_dut.slot_epoch_q[slot] == u_dut.epoch_q) begin
          slot_lemma = 1'b0;
        end
      end else if (!(u_dut.slot_valid_q[slot] && u_dut.slot_epoch_q[slot] == u_dut.epoch_q &&
                     u_dut.slot_buffer_q[slot] == ring_buffer_q &&
                     int'(u_dut.slot_channel_q[slot]) == holder &&
                     u_dut.slot_complete_q[slot] == (holder < int'(ring_in_channel)) &&
                     u_dut.slot_last_q[slot] == (holder < int'(ring_in_channel) &&
                                                 holder == Channels - 1))) begin
        slot_lemma = 1'b0;
      end
    end
  end

  // Beats between the issue and the output, youngest first: two ring stages, the sum stages
  // and the output queue. Each holds the position just before the next younger one.
  localparam int unsigned Stages = 2 + SumLatency + 2;

  logic [Stages-1:0] stage_valid;
  tag_t [Stages-1:0] stage_tag;
  logic pipe_lemma;
  int in_pipe;

  always_comb begin
    logic head;
    head = u_dut.out_head_q;
    stage_valid[0] = u_dut.ring_valid_q[1];
    stage_tag[0] = tag_t'(u_dut.ring_meta_q[0].tag);
    stage_valid[1] = u_dut.ring_valid_q[2];
    stage_tag[1] = tag_t'(u_dut.ring_meta_q[1].tag);
    for (int stage = 0; stage < SumLatency; stage++) begin
      stage_valid[2+stage] = u_dut.u_sum.valid_q[stage+1];
      stage_tag[2+stage] = tag_t'(u_dut.u_sum.meta_q[stage].tag);
    end
    stage_valid[Stages-2] = u_dut.out_count_q == 2'd2;
    stage_tag[Stages-2] = beat_tag(u_dut.out_entry_q[!head]);
    stage_valid[Stages-1] = u_dut.out_count_q != '0;
    stage_tag[Stages-1] = beat_tag(u_dut.out_entry_q[head]);

    pipe_lemma = u_dut.out_count_q <= 2'd2 &&
        u_dut.out_tail_q == (u_dut.out_head_q ^ u_dut.out_count_q[0]);
    in_pipe = 0;
    for (int stage = 0; stage < Stages; stage++) begin
      if (stage_valid[stage]) begin
        in_pipe = in_pipe + 1;
        if (!(stage_tag[stage].buffer == ring_buffer_q && ring_held_q &&
              int'(stage_tag[stage].channel) * Groups + int'(stage_tag[stage].group) ==
              issued - in_pipe && int'(stage_tag[stage].group) < Groups &&
              stage_tag[stage].last_in_channel ==
              (stage_tag[stage].group == group_t'(LastGroup)) &&
              stage_tag[stage].last_in_frame == (stage_tag[stage].last_in_channel &&
              stage_tag[stage].channel == channel_t'(LastChannel)))) begin
          pipe_lemma = 1'b0;
        end
      end
    end
  end

  // Beats in the unit and the frames in flight
  localparam int unsigned FlowChecks = 20;

  logic flow_lemma;
  logic [FlowChecks-1:0] flow_failed;

  assign flow_lemma = flow_failed == '0;

  always_comb begin
    int out_position;
    seq_t open_frames;
    out_position = int'(out_channel_q) * Groups + int'(out_group_q);
    open_frames = seq_t'(in_frames_q + seq_t'(in_open_q));
    flow_failed = '0;
    flow_failed[FlowChecks-1] = int'(beats_in_unit_q) !=
        (ring_held_q ? in_position - issued + in_pipe : 0);
    if (!(int'(u_dut.out_expected_channel_q) == int'(out_channel_q) &&
          u_dut.out_expected_group_q == group_t'(out_group_q))) begin
      flow_failed[0] = 1'b1;
    end
    if (ring_held_q) begin
      if (out_frames_q == ring_frame_q) begin
        if (!(beats_pending_q[ring_buffer_q] && out_position == issued - in_pipe)) begin
          flow_failed[1] = 1'b1;
        end
      end else if (!(!beats_pending_q[ring_buffer_q] && issued == Channels * Groups &&
                     in_pipe == 0 && out_frames_q == seq_t'(ring_frame_q + 1'b1))) begin
        flow_failed[2] = 1'b1;
      end
    end
    // Beats: outside the ring frame the output keeps step with the input
    if (!(ring_held_q && out_frames_q == ring_frame_q) &&
        !(out_frames_q == in_frames_q && out_channel_q == in_channel_q &&
          out_group_q == in_group_q)) begin
      flow_failed[3] = 1'b1;
    end
    if (ring_held_q && in_open_q && !ring_input) begin
      flow_failed[4] = 1'b1;
    end
    // Beats: at most one frame owes beats, and it is the open one or the ring frame
    if (seq_t'(open_frames - out_frames_q) > seq_t'(1)) begin
      flow_failed[5] = 1'b1;
    end
    if (beats_pending_q != ((open_frames != out_frames_q) ?
                            (NumBuffers'(1) << frame_buffer_q[out_frames_q]) : '0)) begin
      flow_failed[6] = 1'b1;
    end
    if (open_frames == out_frames_q && (out_channel_q != '0 || out_group_q != '0)) begin
      flow_failed[7] = 1'b1;
    end
    if (in_open_q && out_frames_q == in_frames_q &&
        out_position > int'(in_channel_q) * Groups + int'(in_group_q)) begin
      flow_failed[8] = 1'b1;
    end
    if (in_open_q == (in_channel_q == '0 && in_group_q == '0)) begin
      flow_failed[9] = 1'b1;
    end
    // Infos: in behind the beats, out behind the infos in and the beats out
    if (seq_t'(open_frames - info_out_frames_q) > seq_t'(2) ||
        seq_t'(info_in_frames_q - info_out_frames_q) > seq_t'(in_frames_q - info_out_frames_q) ||
        seq_t'(out_frames_q - info_out_frames_q) > seq_t'(open_frames - info_out_frames_q)) begin
      flow_failed[10] = 1'b1;
    end
    if (!(ring_held_q && info_out_frames_q == ring_frame_q) &&
        !(info_in_frames_q == info_out_frames_q && info_in_channel_q == info_out_channel_q)) begin
      flow_failed[11] = 1'b1;
    end
    if (info_in_frames_q == info_out_frames_q && info_out_channel_q > info_in_channel_q) begin
      flow_failed[12] = 1'b1;
    end
    if (info_in_frames_q == in_frames_q && !(in_open_q ? in_channel_q >= info_in_channel_q :
                                             info_in_channel_q == '0)) begin
      flow_failed[13] = 1'b1;
    end
    if (out_frames_q == info_out_frames_q && info_out_channel_q > out_channel_q) begin
      flow_failed[14] = 1'b1;
    end
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      logic owed;
      owed = 1'b0;
      for (int ahead = 0; ahead < 2; ahead++) begin
        if (seq_t'(ahead) < seq_t'(open_frames - info_out_frames_q) &&
            frame_buffer_q[seq_t'(info_out_frames_q + ahead)] == buffer_t'(buffer)) begin
          owed = 1'b1;
        end
      end
      if (infos_pending_q[buffer] != owed) begin
        flow_failed[15] = 1'b1;
      end
    end
    for (int ahead = 0; ahead < 2; ahead++) begin
      if (seq_t'(ahead) < seq_t'(open_frames - info_out_frames_q) &&
          frame_ring_q[seq_t'(info_out_frames_q + ahead)] !=
          (ring_held_q && seq_t'(info_out_frames_q + ahead) == ring_frame_q)) begin
        flow_failed[18] = 1'b1;
      end
    end
    if (seq_t'(open_frames - info_out_frames_q) == seq_t'(2) &&
        frame_buffer_q[info_out_frames_q] == frame_buffer_q[seq_t'(info_out_frames_q + 1'b1)]) begin
      flow_failed[16] = 1'b1;
    end
    // Ring frame counts against the stream positions
    if (ring_held_q) begin
      if (!(ring_info_in_q == ((info_in_frames_q == ring_frame_q) ?
                               count_t'(info_in_channel_q) :
                               (info_in_frames_q == seq_t'(ring_frame_q + 1'b1)) ?
                               count_t'(Channels) : '0) &&
            ring_info_out_q == ((info_out_frames_q == ring_frame_q) ?
                                count_t'(info_out_channel_q) : '0) &&
            ring_out_channels_q == ((out_frames_q == ring_frame_q) ? count_t'(out_channel_q) :
                                    count_t'(Channels)) &&
            (info_out_frames_q == ring_frame_q ||
             info_out_frames_q == seq_t'(ring_frame_q - 1'b1)) &&
            seq_t'(in_frames_q - ring_frame_q) <= seq_t'(1))) begin
        flow_failed[17] = 1'b1;
      end
    end
  end

  // Watched word in the RAM and in the read stage
  logic [Slots-1:0] watched_ram;
  logic [Slots-1:0] watched_read;
  logic word_lemma;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_watch
    word_t ram_word;
    word_t read_word;
    assign ram_word = u_dut.u_ring.g_slot[slot].u_ram.memory_q[watch_group_i];
    assign read_word = u_dut.u_ring.g_slot[slot].u_ram.read_data_q;
    assign watched_ram[slot] = ram_word == watched_q;
    assign watched_read[slot] = read_word == watched_q;
  end

  always_comb begin
    int watch_slot;
    logic watch_written;
    watch_slot = slot_of(int'(watch_channel_i));
    watch_written = ring_held_q && (count_t'(watch_channel_i) < ring_in_channel ||
                                    count_t'(watch_channel_i) == ring_in_channel &&
                                    watch_group_i < ring_in_group);
    word_lemma = 1'b1;
    if (watch_written && (int'(watch_channel_i) + Slots > int'(ring_in_channel) ||
                          int'(watch_channel_i) + Slots == int'(ring_in_channel) &&
                          watch_group_i >= ring_in_group) && !watched_ram[watch_slot]) begin
      word_lemma = 1'b0;
    end
    for (int tap = 0; tap < NumTaps; tap++) begin
      if (watch_1_q[tap]) begin
        if (tap == Newest) begin
          if (u_dut.u_ring.newest_1_q != watched_q) begin
            word_lemma = 1'b0;
          end
        end else if (!(int'(u_dut.u_ring.read_slots_1_q[tap]) == watch_slot &&
                       watched_read[watch_slot])) begin
          word_lemma = 1'b0;
        end
      end
    end
    if ((watch_1_q != '0 || watch_2_q != '0) && !watch_written) begin
      word_lemma = 1'b0;
    end
    for (int tap = 0; tap < NumTaps; tap++) begin
      int offset;
      offset = (tap == Centre) ? 0 : RowStep[tap] * (1 << ring_cols_log) + ColumnStep[tap];
      if (watch_1_q[tap] && !(u_dut.ring_valid_q[1] &&
                              u_dut.ring_meta_q[0].tag.group == group_t'(watch_group_i) &&
                              int'(u_dut.ring_meta_q[0].tag.channel) + offset ==
                              int'(watch_channel_i) &&
                              (tap == Centre || u_dut.ring_meta_q[0].present[tap]))) begin
        word_lemma = 1'b0;
      end
      if (watch_2_q[tap] && !(u_dut.ring_valid_q[2] &&
                              u_dut.ring_meta_q[1].tag.group == group_t'(watch_group_i) &&
                              int'(u_dut.ring_meta_q[1].tag.channel) + offset ==
                              int'(watch_channel_i) &&
                              (tap == Centre || u_dut.ring_meta_q[1].present[tap]))) begin
        word_lemma = 1'b0;
      end
    end
  end
  // Taps: the watched word comes back unchanged wherever it is read
  logic taps_hold_word;

  always_comb begin
    taps_hold_word = 1'b1;
    for (int tap = 0; tap < NumTaps; tap++) begin
      if (watch_2_q[tap] && u_dut.taps[tap] != watched_q) begin
        taps_hold_word = 1'b0;
      end
    end
  end

  // INFO UNIT CONTRACT
  // The proof cuts the info unit at its ports. What the ring relies on from it is stated here:
  // assumed by the proof, checked in simulation against the real unit. The clamp queue fills
  // only by a push, so a waiting beat is never withdrawn.
  logic ring_info_legal;
  logic ring_info_wait_q;
  channel_info_t ring_info_q;

  logic clamp_full_q;
  logic clamp_push_q;

  always_ff @(posedge clk_i) begin
    ring_info_wait_q <= rst_ni && u_dut.ring_info_valid && !info_ready_i;
    ring_info_q      <= u_dut.ring_info;
    clamp_full_q     <= u_dut.clamp_full;
    clamp_push_q     <= u_dut.clamp_push;
  end

  assign ring_info_legal =
      u_dut.ring_end == (u_dut.ring_info_valid && info_ready_i && u_dut.ring_info.last_in_frame) &&
      (!u_dut.ring_info_ready || u_dut.ring_busy_q) &&
      (!u_dut.clamp_full || clamp_full_q || clamp_push_q) &&
      (!ring_info_wait_q || u_dut.ring_info_valid && u_dut.ring_info == ring_info_q) &&
      (!u_dut.ring_info_valid || u_dut.ring_busy_q &&
       u_dut.ring_info.buffer == ring_buffer_q &&
       int'(u_dut.ring_info.channel) == int'(ring_info_out_q) &&
       u_dut.ring_info.last_in_frame == (u_dut.ring_info.channel == channel_t'(LastChannel)) &&
       ring_info_in_q > ring_info_out_q && ring_out_channels_q > ring_info_out_q);

  `LRP_ASSUME(InputHeld, in_legal, clk_i, rst_ni)
  `LRP_ASSUME(InfoHeldAndAfterBeats, info_legal, clk_i, rst_ni)
  `LRP_ASSUME(SetupHeld, setup_legal, clk_i, rst_ni)
  `LRP_ASSUME(WatchHeld, $stable({watch_channel_i, watch_group_i}), clk_i, rst_ni)
  `LRP_ASSERT(RingInfoContract, ring_info_legal, clk_i, rst_ni)
  `LRP_ASSERT(OutInOrder, out_in_order, clk_i, rst_ni)
  `LRP_ASSERT(OutHeld, out_held, clk_i, rst_ni)
  `LRP_ASSERT(InfoOutInOrder, info_out_in_order, clk_i, rst_ni)
  `LRP_ASSERT(InfoOutHeld, info_out_held, clk_i, rst_ni)
  `LRP_ASSERT(FrameAfterRing, frame_after_ring, clk_i, rst_ni)
  `LRP_ASSERT(IssueInStep, issue_in_step, clk_i, rst_ni)
  `LRP_ASSERT(TapsOwnFrame, taps_own_frame, clk_i, rst_ni)
  `LRP_ASSERT(WrittenAfterLastRead, written_after_last_read, clk_i, rst_ni)
  `LRP_ASSERT(TapsHoldWord, taps_hold_word, clk_i, rst_ni)
  `LRP_ASSERT(ControlLemma, control_lemma, clk_i, rst_ni)
  `LRP_ASSERT(ModesLemma, modes_lemma, clk_i, rst_ni)
  `LRP_ASSERT(SlotLemma, slot_lemma, clk_i, rst_ni)
  `LRP_ASSERT(PipeLemma, pipe_lemma, clk_i, rst_ni)
  `LRP_ASSERT(FlowLemma, flow_lemma, clk_i, rst_ni)
  `LRP_ASSERT(WordLemma, word_lemma, clk_i, rst_ni)

`ifdef FORMAL
  logic started_q = 1'b0;
  logic [ChannelBits-1:0] watch_channel_q;
  logic [GroupBits-1:0] watch_group_q;

  always_ff @(posedge clk_i) begin
    started_q       <= 1'b1;
    watch_channel_q <= watch_channel_i;
    watch_group_q   <= watch_group_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (watch_channel_i == watch_channel_q && watch_group_i == watch_group_q);
      assume (in_legal);
      assume (info_legal);
      assume (setup_legal);
      assume (ring_info_legal);
    end
    if (started_q && rst_ni) begin
      assert (out_in_order);
      assert (out_held);
      assert (info_out_in_order);
      assert (info_out_held);
      assert (frame_after_ring);
      assert (issue_in_step);
      assert (taps_own_frame);
      assert (written_after_last_read);
      assert (taps_hold_word);
      assert (control_lemma);
      assert (modes_lemma);
      assert (slot_lemma);
      assert (pipe_lemma);
      assert (flow_lemma);
      assert (word_lemma);
      cover (issue && u_dut.drain_issue);
      cover (u_dut.ring_end && out_frames_q == seq_t'(ring_frame_q + 1'b1));
      cover (advance && watch_2_q[Centre] && watch_group_i != '0);
      cover (advance && watch_2_q[0] && ring_cols_log == 2'd1);
      cover (ring_start && ring_serial_q && frame_ring_q[seq_t'(in_frames_q - 1'b1)]);
      cover (in_start && !spatial_i[start_buffer_i] && ring_serial_q);
    end
  end
`endif

endmodule
