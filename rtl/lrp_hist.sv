// Histogram unit: two buffers of banked counts, updated four lanes a cycle and read out in order.
module lrp_hist
  import lrp_pkg::*;
#(
    parameter int unsigned ChannelCount = lrp_pkg::NumChannels,
    parameter int unsigned BinCount = lrp_pkg::NumBins,
    parameter int unsigned BankCount = lrp_pkg::NumBanks,
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned SkidDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // FRAMES
    input logic                        boundary_i,
    input buffer_t                     boundary_buffer_i,
    input hist_update_t [NumLanes-1:0] updates_i,
    input logic                        close_valid_i,
    input frame_close_t                close_i,
    input frame_done_t                 frame_done_i,

    // STATUS AND COUNTS
    output buffer_state_e [NumBuffers-1:0] buffer_state_o,
    output logic                           init_done_o,
    output frame_shots_t  [NumBuffers-1:0] frame_shots_o,
    output hist_counts_t  [NumBuffers-1:0] counts_o,

    // READOUT
    output logic          readout_valid_o,
    input  logic          readout_ready_i,
    output logic          dump_valid_o,
    input  logic          dump_ready_i,
    output readout_beat_t readout_o,

    // ROW CODE
    output ecc_events_t                                    ecc_events_o,
    output ecc_capture_t                                   ecc_capture_o,
    output logic         [NumBuffers-1:0][NumChannels-1:0] ecc_ue_flags_o,
    input  ecc_inject_t                                    ecc_inject_i,
    output logic                                           ecc_inject_fired_o
);
  `include "lrp_assert.svh"

  localparam int unsigned ChannelBits = $clog2(ChannelCount);
  localparam int unsigned BinBits = $clog2(BinCount);
  localparam int unsigned BankBits = $clog2(BankCount);
  localparam int unsigned AddrBits = ChannelBits + BinBits - BankBits;
  localparam int unsigned RowBits = AddrBits - RowLaneWidth;
  localparam int unsigned Rows = 1 << RowBits;
  localparam int unsigned LaneIncrementBits = $clog2(NumLanes + 1);
  localparam int unsigned BankLostBits = $clog2(RowLanes * 2 * NumLanes + 1);
  localparam int unsigned PushCountBits = $clog2(NumLanes + 1);
  localparam int unsigned LostBits = $bits(counts_o[0].saturation_lost);
  localparam int unsigned DropBits = $bits(counts_o[0].dropped);

  // CONTROL
  logic [NumBuffers-1:0] accepting;
  logic [NumBuffers-1:0] drained_q;
  logic readout_active;
  logic readout_start;
  buffer_t readout_start_buffer;
  logic init_active;
  logic [RowBits-1:0] init_row;

  lrp_hist_ctrl #(
      .Rows(Rows)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .boundary_i       (boundary_i),
      .boundary_buffer_i(boundary_buffer_i),
      .close_valid_i    (close_valid_i),
      .close_i          (close_i),
      .frame_done_i     (frame_done_i),
      .drained_i        (drained_q),
      .readout_active_i (readout_active),
      .readout_start_o  (readout_start),
      .readout_buffer_o (readout_start_buffer),
      .init_active_o    (init_active),
      .init_row_o       (init_row),
      .buffer_state_o   (buffer_state_o),
      .accepting_o      (accepting),
      .init_done_o      (init_done_o),
      .frame_shots_o    (frame_shots_o)
  );

  // LANE COMBINER
  logic [NumLanes-1:0] lane_valid;
  buffer_t [NumLanes-1:0] lane_buffer;
  logic [NumLanes-1:0][BankBits-1:0] lane_bank;
  logic [NumLanes-1:0][AddrBits-1:0] lane_addr;
  logic [NumLanes-1:0][LaneIncrementBits-1:0] lane_increment;

  lrp_hist_combine #(
      .ChannelCount(ChannelCount),
      .BinCount    (BinCount),
      .BankCount   (BankCount)
  ) u_combine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .updates_i  (updates_i),
      .accepting_i(accepting),
      .valid_o    (lane_valid),
      .buffer_o   (lane_buffer),
      .bank_o     (lane_bank),
      .addr_o     (lane_addr),
      .increment_o(lane_increment)
  );

  // CROSSBAR AND QUEUES
  logic [BankCount-1:0] head_valid;
  buffer_t [BankCount-1:0] head_buffer;
  logic [BankCount-1:0][AddrBits-1:0] head_addr;
  logic [BankCount-1:0][LaneIncrementBits-1:0] head_increment;
  logic [BankCount-1:0][NumBuffers-1:0][PushCountBits-1:0] push_count;
  logic [NumBuffers-1:0][DropBits-1:0] dropped;

  lrp_hist_xbar #(
      .BankCount (BankCount),
      .AddrBits  (AddrBits),
      .QueueDepth(QueueDepth)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lane_valid_i    (lane_valid),
      .lane_buffer_i   (lane_buffer),
      .lane_bank_i     (lane_bank),
      .lane_addr_i     (lane_addr),
      .lane_increment_i(lane_increment),
      .head_valid_o    (head_valid),
      .head_buffer_o   (head_buffer),
      .head_addr_o     (head_addr),
      .head_increment_o(head_increment),
      .head_ready_i    ({BankCount{1'b1}}),
      .push_count_o    (push_count),
      .dropped_o       (dropped)
  );

  // BANK PIPELINES AND RAMS
  // Each buffer has its own RAMs, so the readout of a PROCESSING buffer never competes with the
  // updates of the other buffer for a port.
  logic [BankCount-1:0] bank_read_valid;
  buffer_t [BankCount-1:0] bank_read_buffer;
  logic [BankCount-1:0][RowBits-1:0] bank_read_row;
  logic [BankCount-1:0] bank_write_valid;
  buffer_t [BankCount-1:0] bank_write_buffer;
  logic [BankCount-1:0][RowBits-1:0] bank_write_row;
  ecc_word_t [BankCount-1:0] bank_write_data;
  logic [BankCount-1:0] bank_write_younger;
  ecc_read_t [BankCount-1:0] bank_ecc_read;
  logic [BankCount-1:0][NumBuffers-1:0] bank_idle;
  logic [BankCount-1:0] bank_saturated;
  buffer_t [BankCount-1:0] bank_saturated_buffer;
  logic [BankCount-1:0][ChannelBits-1:0] bank_saturated_channel;
  logic [BankCount-1:0][BankLostBits-1:0] bank_saturated_lost;

  ecc_word_t [NumBuffers-1:0][BankCount-1:0] ram_read_data;
  logic [NumBuffers-1:0][BankCount-1:0] ram_read_enable;
  logic [NumBuffers-1:0][BankCount-1:0][RowBits-1:0] ram_read_row;
  logic [NumBuffers-1:0][BankCount-1:0] ram_write_enable;
  logic [NumBuffers-1:0][BankCount-1:0][RowBits-1:0] ram_write_row;
  ecc_word_t [NumBuffers-1:0][BankCount-1:0] ram_write_data;

  // Writes that match the armed injection, and those that may not take it
  logic [NumBuffers-1:0][BankCount-1:0] inject_match;
  logic [NumBuffers-1:0][BankCount-1:0] inject_refused;
  logic [NumBuffers-1:0][BankCount-1:0] inject_fire;
  ecc_word_t inject_mask;

  buffer_t readout_buffer;
  logic [BankCount-1:0] readout_bank_enable;
  logic [RowBits-1:0] readout_row;
  ecc_word_t readout_clear_word;

  // Zero code word of the swept row in each buffer
  ecc_word_t [NumBuffers-1:0] init_word;

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      init_word[buffer] = {
        ecc_check('0, ecc_addr_of(buffer_t'(buffer), hist_row_t'(init_row))), ecc_data_t'(0)
      };
    end
  end

  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_bank
    ecc_word_t [NumBuffers-1:0] bank_read_data;

    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_read_data
      assign bank_read_data[buffer] = ram_read_data[buffer][bank];
    end

    lrp_hist_bank #(
        .AddrBits   (AddrBits),
        .ChannelBits(ChannelBits),
        .CountBits  (CountWidth),
        .QueueDepth (QueueDepth),
        .Bank       (bank_t'(bank))
    ) u_bank (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .head_valid_i       (head_valid[bank]),
        .head_buffer_i      (head_buffer[bank]),
        .head_addr_i        (head_addr[bank]),
        .head_increment_i   (head_increment[bank]),
        .push_count_i       (push_count[bank]),
        .idle_o             (bank_idle[bank]),
        .read_valid_o       (bank_read_valid[bank]),
        .read_buffer_o      (bank_read_buffer[bank]),
        .read_row_o         (bank_read_row[bank]),
        .read_data_i        (bank_read_data),
        .write_valid_o      (bank_write_valid[bank]),
        .write_buffer_o     (bank_write_buffer[bank]),
        .write_row_o        (bank_write_row[bank]),
        .write_data_o       (bank_write_data[bank]),
        .write_younger_o    (bank_write_younger[bank]),
        .ecc_read_o         (bank_ecc_read[bank]),
        .saturated_o        (bank_saturated[bank]),
        .saturated_buffer_o (bank_saturated_buffer[bank]),
        .saturated_channel_o(bank_saturated_channel[bank]),
        .saturated_lost_o   (bank_saturated_lost[bank])
    );

    for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : gen_ram
      logic readout_owns;
      logic update_reads;
      logic update_writes;
      ecc_word_t write_word;

      assign readout_owns = readout_active && (readout_buffer == buffer_t'(buffer));
      assign update_reads = bank_read_valid[bank] && (bank_read_buffer[bank] == buffer_t'(buffer));
      assign update_writes = bank_write_valid[bank]
          && (bank_write_buffer[bank] == buffer_t'(buffer));

      // PORT SELECTION
      always_comb begin
        if (init_active) begin
          ram_read_enable[buffer][bank] = 1'b0;
          ram_read_row[buffer][bank] = init_row;
          ram_write_enable[buffer][bank] = 1'b1;
          ram_write_row[buffer][bank] = init_row;
          write_word = init_word[buffer];
        end else if (readout_owns) begin
          ram_read_enable[buffer][bank] = readout_bank_enable[bank];
          ram_read_row[buffer][bank] = readout_row;
          ram_write_enable[buffer][bank] = readout_bank_enable[bank];
          ram_write_row[buffer][bank] = readout_row;
          write_word = readout_clear_word;
        end else begin
          ram_read_enable[buffer][bank] = update_reads;
          ram_read_row[buffer][bank] = bank_read_row[bank];
          ram_write_enable[buffer][bank] = update_writes;
          ram_write_row[buffer][bank] = bank_write_row[bank];
          write_word = bank_write_data[bank];
        end
      end

      // INJECTION
      // An update write whose row a younger update is still rebuilding from the forwarded word
      // is passed over, because that update would overwrite the flip before any read. The init
      // sweep never takes an injection, which firmware can arm while the sweep runs.
      always_comb begin
        inject_match[buffer][bank] = ecc_inject_i.armed && ram_write_enable[buffer][bank]
            && (ecc_inject_i.bank == bank_t'(bank)) && (ecc_inject_i.any_row
            || (ecc_inject_i.row == hist_row_t'(ram_write_row[buffer][bank])));
        inject_refused[buffer][bank] = init_active || (!readout_owns && bank_write_younger[bank]);
      end

      assign ram_write_data[buffer][bank] = inject_fire[buffer][bank] ? write_word ^ inject_mask
          : write_word;

      lrp_hist_ram #(
          .Rows(Rows)
      ) u_ram (
          .clk_i         (clk_i),
          .read_enable_i (ram_read_enable[buffer][bank]),
          .read_row_i    (ram_read_row[buffer][bank]),
          .read_data_o   (ram_read_data[buffer][bank]),
          .write_enable_i(ram_write_enable[buffer][bank]),
          .write_row_i   (ram_write_row[buffer][bank]),
          .write_data_i  (ram_write_data[buffer][bank])
      );

      `LRP_ASSERT(NoUpdateDuringReadout,
                  readout_owns |-> !(bank_read_valid[bank] && bank_read_buffer[bank] == buffer)
                  && !(bank_write_valid[bank] && bank_write_buffer[bank] == buffer),
                  clk_i, rst_ni)
      `LRP_ASSERT(NoUpdateDuringInit,
                  init_active |-> !bank_read_valid[bank] && !bank_write_valid[bank], clk_i, rst_ni)
    end
  end

  // INJECTION CHOICE
  // Only the armed bank can match, and of its two buffers buffer 0 takes the flip.
  always_comb begin
    inject_mask = ecc_inject_mask(ecc_inject_i);
    inject_fire = '0;
    for (int unsigned bank = 0; bank < BankCount; bank++) begin
      if (inject_match[0][bank] && !inject_refused[0][bank]) begin
        inject_fire[0][bank] = 1'b1;
      end else if (inject_match[1][bank] && !inject_refused[1][bank]) begin
        inject_fire[1][bank] = 1'b1;
      end
    end
  end

  assign ecc_inject_fired_o = inject_fire != '0;

  // DRAIN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '1;
    end else begin
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        drained_q[buffer] <= 1'b1;
        for (int unsigned bank = 0; bank < BankCount; bank++) begin
          if (!bank_idle[bank][buffer]) begin
            drained_q[buffer] <= 1'b0;
          end
        end
      end
    end
  end

  // SATURATION FLAGS
  // A channel is flagged when one of its bins lost counts, and the flag clears at the buffer's
  // next boundary.
  logic [NumBuffers-1:0][ChannelCount-1:0] saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        if (boundary_i && (boundary_buffer_i == buffer_t'(buffer))) begin
          saturated_q[buffer] <= '0;
        end
      end
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        if (bank_saturated[bank]) begin
          saturated_q[bank_saturated_buffer[bank]][bank_saturated_channel[bank]] <= 1'b1;
        end
      end
    end
  end

  // CODE REPORTS
  // The readout reports one row read per decoder. A UE flags the row's channel for the frame of
  // the row's buffer, beside the saturation flags and cleared with them.
  ecc_read_t [BinsPerGroup-1:0] readout_ecc_read;
  ecc_read_t [BankCount+BinsPerGroup-1:0] reads;
  logic [NumBuffers-1:0][ChannelCount-1:0] ue_flags_q;
  ecc_events_t events_d;
  ecc_events_t events_q;
  ecc_capture_t capture_d;
  ecc_capture_t capture_q;

  assign reads = {readout_ecc_read, bank_ecc_read};

  always_comb begin
    events_d = '0;
    for (int unsigned read = 0; read < BankCount + BinsPerGroup; read++) begin
      if (reads[read].valid && (reads[read].ecc_class == EccCorrected)) begin
        events_d.ce[reads[read].buffer] = events_d.ce[reads[read].buffer] + EccStepWidth'(1);
      end
      if (reads[read].valid && (reads[read].ecc_class == EccUncorrectable)) begin
        events_d.ue[reads[read].buffer] = events_d.ue[reads[read].buffer] + EccStepWidth'(1);
      end
    end
  end

  // CAPTURE CHOICE
  // Each bank and buffer has at most one read a cycle, because the readout reads four distinct
  // banks of the buffer that no update touches. The slots are ordered by bank and then buffer,
  // and the lowest UE slot is picked with a one-hot mask rather than a chain of compares.
  localparam int unsigned Slots = BankCount * NumBuffers;

  logic [Slots-1:0][BankCount+BinsPerGroup-1:0] slot_reads;
  logic [Slots-1:0] slot_ue;
  logic [Slots-1:0] slot_first;
  ecc_capture_t [Slots-1:0] slot_capture;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_capture[slot] = '0;
      for (int unsigned read = 0; read < BankCount + BinsPerGroup; read++) begin
        logic hit;
        slot_reads[slot][read] = reads[read].valid &&
            (reads[read].bank == bank_t'(slot >> $clog2(NumBuffers))) &&
            (reads[read].buffer == buffer_t'(slot & (NumBuffers - 1)));
        hit = slot_reads[slot][read] && (reads[read].ecc_class == EccUncorrectable);
        slot_capture[slot].valid = slot_capture[slot].valid || hit;
        slot_capture[slot].buffer = slot_capture[slot].buffer | (hit ? reads[read].buffer : '0);
        slot_capture[slot].bank = slot_capture[slot].bank | (hit ? reads[read].bank : '0);
        slot_capture[slot].row = slot_capture[slot].row | (hit ? reads[read].row : '0);
        slot_capture[slot].syndrome = slot_capture[slot].syndrome
            | (hit ? reads[read].syndrome : '0);
      end
      slot_ue[slot] = slot_capture[slot].valid;
    end
    slot_first = slot_ue & (~slot_ue + Slots'(1));
    capture_d  = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (slot_first[slot]) begin
        capture_d = capture_d | slot_capture[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q   <= '0;
      capture_q  <= '0;
      ue_flags_q <= '0;
    end else begin
      events_q  <= events_d;
      capture_q <= capture_d;
      for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
        if (boundary_i && (boundary_buffer_i == buffer_t'(buffer))) begin
          ue_flags_q[buffer] <= '0;
        end
      end
      for (int unsigned read = 0; read < BankCount + BinsPerGroup; read++) begin
        if (reads[read].valid && (reads[read].ecc_class == EccUncorrectable)) begin
          ue_flags_q[reads[read].buffer][reads[read].row[RowBits-1-:ChannelBits]] <= 1'b1;
        end
      end
    end
  end

  assign ecc_events_o  = events_q;
  assign ecc_capture_o = capture_q;

  always_comb begin
    ecc_ue_flags_o = '0;
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      ecc_ue_flags_o[buffer][ChannelCount-1:0] = ue_flags_q[buffer];
    end
  end

  // COUNTS
  logic [NumBuffers-1:0][LostBits-1:0] lost_d;
  logic [NumBuffers-1:0][LostBits-1:0] lost_q;

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      lost_d[buffer] = '0;
      for (int unsigned bank = 0; bank < BankCount; bank++) begin
        if (bank_saturated[bank] && (bank_saturated_buffer[bank] == buffer_t'(buffer))) begin
          lost_d[buffer] = lost_d[buffer] + LostBits'(bank_saturated_lost[bank]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_d;
    end
  end

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
      counts_o[buffer].dropped = dropped[buffer];
      counts_o[buffer].saturation_lost = lost_q[buffer];
    end
  end

  // READOUT
  lrp_hist_readout #(
      .ChannelCount(ChannelCount),
      .BinCount    (BinCount),
      .BankCount   (BankCount),
      .SkidDepth   (SkidDepth)
  ) u_readout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (readout_start),
      .start_buffer_i (readout_start_buffer),
      .active_o       (readout_active),
      .buffer_o       (readout_buffer),
      .bank_enable_o  (readout_bank_enable),
      .row_o          (readout_row),
      .clear_word_o   (readout_clear_word),
      .read_data_i    (ram_read_data),
      .saturated_i    (saturated_q),
      .ue_i           (ue_flags_q),
      .ecc_read_o     (readout_ecc_read),
      .readout_valid_o(readout_valid_o),
      .readout_ready_i(readout_ready_i),
      .dump_valid_o   (dump_valid_o),
      .dump_ready_i   (dump_ready_i),
      .readout_o      (readout_o)
  );

  // ASSERTIONS
  for (genvar bank = 0; bank < BankCount; bank++) begin : gen_saturation_checks
    `LRP_ASSERT(SaturationBeforeProcessing,
                bank_saturated[bank] |-> buffer_state_o[bank_saturated_buffer[bank]]
                inside {BufferAccumulating, BufferDraining},
                clk_i, rst_ni)
  end
  `LRP_ASSERT(InitDoneHolds, init_done_o |=> init_done_o, clk_i, rst_ni)
  `LRP_ASSERT(NoReadoutDuringInit, init_active |-> !readout_active, clk_i, rst_ni)
  `LRP_ASSERT(OneInjectionFires, $onehot0(inject_fire), clk_i, rst_ni)
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot_checks
    `LRP_ASSERT(OneReadPerSlot, $onehot0(slot_reads[slot]), clk_i, rst_ni)
  end
  `LRP_ASSERT(FireOnlyWhenArmed, ecc_inject_fired_o |-> ecc_inject_i.armed, clk_i, rst_ni)
  `LRP_ASSERT(NoInjectionDuringInit, init_active |-> !ecc_inject_fired_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(CodeEventsKnown, {ecc_events_o, ecc_capture_o.valid, ecc_inject_fired_o},
                    clk_i, rst_ni)

  // COVER
  `LRP_COVER(InjectionRefused,
             ecc_inject_i.armed && (inject_match & inject_refused) != '0 && !ecc_inject_fired_o,
             clk_i, rst_ni)
  `LRP_COVER(InjectionFired, ecc_inject_fired_o, clk_i, rst_ni)
  `LRP_COVER(TwoUncorrectableReads,
             (EccStepWidth + 1)'(events_d.ue[0]) + (EccStepWidth + 1)'(events_d.ue[1]) > 1, clk_i,
             rst_ni)
  `LRP_ASSERT_KNOWN(StateKnown, buffer_state_o, clk_i, rst_ni)
  `LRP_ASSERT_KNOWN(CountsKnown, counts_o, clk_i, rst_ni)

  `LRP_ASSERT_INIT(GroupFitsBanks, BankCount >= BinsPerGroup)
  `LRP_ASSERT_INIT(BanksFitReport, BankCount <= NumBanks)
  `LRP_ASSERT_INIT(GeometryFitsPackage,
                   ChannelCount <= lrp_pkg::NumChannels && BinCount <= lrp_pkg::NumBins)

endmodule
