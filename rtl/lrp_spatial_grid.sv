// Neighbours of one channel on the grid, their presence and their ring slots.
module lrp_spatial_grid
  import lrp_pkg::*;
#(
    parameter int unsigned Channels = NumChannels,
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned NumNeighbours = 8,
    localparam int unsigned ColsLogWidth = 2
) (
    input  channel_t                                    channel_i,
    input  logic     [    SlotWidth-1:0]                slot_i,
    input  logic     [ ColsLogWidth-1:0]                cols_log_i,
    input  logic     [     Channels-1:0]                filterable_i,
    output logic                                        filtered_o,
    output logic     [NumNeighbours-1:0]                present_o,
    output channel_t [NumNeighbours-1:0]                channels_o,
    output logic     [NumNeighbours-1:0][SlotWidth-1:0] slots_o
);
  `include "lrp_assert.svh"

  localparam int unsigned StepWidth = ChannelWidth + 2;  // signed, past both grid ends
  localparam int unsigned PaddedChannels = 1 << ChannelWidth;

  typedef logic signed [StepWidth-1:0] step_t;
  typedef logic signed [SlotWidth+1:0] slot_sum_t;

  // Positions NW, N, NE, W, E, SW, S, SE; the edges are N, W, E and S
  localparam logic signed [1:0] RowStep[NumNeighbours] = '{
      -2'sd1,
      -2'sd1,
      -2'sd1,
      2'sd0,
      2'sd0,
      2'sd1,
      2'sd1,
      2'sd1
  };
  localparam logic signed [1:0] ColumnStep[NumNeighbours] = '{
      -2'sd1,
      2'sd0,
      2'sd1,
      -2'sd1,
      2'sd1,
      -2'sd1,
      2'sd0,
      2'sd1
  };

  logic [PaddedChannels-1:0] filterable;
  logic [ChannelWidth-1:0] column;
  logic [ChannelWidth-1:0] column_max;
  logic [ChannelWidth:0] cols;

  assign filterable = PaddedChannels'(filterable_i);
  assign cols = (ChannelWidth + 1)'(1) << cols_log_i;
  assign column_max = ChannelWidth'(cols - 1'b1);
  assign column = channel_i & column_max;
  assign filtered_o = filterable[channel_i];

  // NEIGHBOURS
  step_t     step      [NumNeighbours];
  step_t     neighbour [NumNeighbours];
  slot_sum_t slot_sum  [NumNeighbours];
  logic      in_columns[NumNeighbours];
  logic      in_rows   [NumNeighbours];

  always_comb begin
    for (int position = 0; position < NumNeighbours; position++) begin
      step[position] = (StepWidth'(RowStep[position]) <<< cols_log_i) +
          StepWidth'(ColumnStep[position]);
      neighbour[position] = $signed({2'b00, channel_i}) + step[position];

      case (ColumnStep[position])
        -2'sd1:  in_columns[position] = column != '0;
        2'sd1:   in_columns[position] = column != column_max;
        default: in_columns[position] = 1'b1;
      endcase
      in_rows[position] = neighbour[position] >= 0 &&
          neighbour[position] < $signed(StepWidth'(Channels));

      channels_o[position] = channel_t'($unsigned(neighbour[position]));
      present_o[position] = filtered_o && in_columns[position] && in_rows[position] &&
          filterable[channels_o[position]];

      // Slot of the neighbour, one wrap either way because no step reaches a whole ring
      slot_sum[position] = $signed({2'b00, slot_i}) + slot_sum_t'(step[position]);
      if (slot_sum[position] < 0) begin
        slot_sum[position] = slot_sum[position] + slot_sum_t'(Slots);
      end else if (slot_sum[position] >= slot_sum_t'(Slots)) begin
        slot_sum[position] = slot_sum[position] - slot_sum_t'(Slots);
      end
      slots_o[position] = SlotWidth'(slot_sum[position]);
    end
  end

  `LRP_ASSERT_INIT(ChannelsFit, Channels <= PaddedChannels)
  `LRP_ASSERT_INIT(SlotsFitSum, Slots < (1 << (SlotWidth + 1)))

endmodule
