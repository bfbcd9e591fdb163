module tb_lrp_laser_monitor
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  longint                   cycle_i,
    input  logic                     armed_i,
    input  logic                     active_i,
    input  logic                     laser_trig_i,
    input  logic                     frame_sync_i,
    input  logic   [NumChannels-1:0] spad_gate_i,
    output int                       frames_started_o,
    output int                       shots_fired_o
);

  localparam longint SpadWindow = longint'(SpadWindowMaxCycles);

  typedef enum int {
    GateIdle,
    GateWaitRise,
    GateHigh
  } gate_state_e;

  int                            sync_fd;
  int                            trig_fd;
  int                            gate_fd;
  logic        [NumChannels-1:0] gate_logged_q;
  logic                          trig_prev_q;
  logic                          sync_prev_q;

  // Gate window of the shot in flight and the first shot of the frame
  gate_state_e                   gate_state;
  longint                        shot_cycle;
  int                            shot_on;
  logic        [NumChannels-1:0] shot_mask;
  bit                            frame_ref_valid;
  int                            frame_on;
  int                            frame_off;
  logic        [NumChannels-1:0] frame_mask;

  // The channels of a shot depend on its slot and the channel shifts, so only the gate's on and
  // off cycles are held to the frame's first gated shot here, and the checker judges every mask.
  function automatic void close_shot(int on, int off, logic [NumChannels-1:0] mask);
    if (mask == '0) return;
    if (!frame_ref_valid) begin
      frame_ref_valid = 1'b1;
      frame_on        = on;
      frame_off       = off;
      frame_mask      = mask;
    end else begin
      score::check(on == frame_on && off == frame_off, $sformatf(
                   "gate of shot at cycle %0d (on %0d off %0d mask %016h) differs from %s",
                   shot_cycle,
                   on,
                   off,
                   mask,
                   $sformatf(
                       "the frame's first gated shot (on %0d off %0d mask %016h)",
                       frame_on,
                       frame_off,
                       frame_mask
                   )
                   ));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_started_o = 0;
      shots_fired_o    = 0;
      gate_state       = GateIdle;
      frame_ref_valid  = 1'b0;
    end else if (active_i) begin
      // SHOT IN FLIGHT ENDS AT THE NEXT SLOT
      // A gate must have risen and fallen before the next trigger or boundary.
      if (laser_trig_i || frame_sync_i) begin
        if (gate_state == GateHigh) begin
          score::fail($sformatf(
                      "gate of the shot at %0d still high at cycle %0d", shot_cycle, cycle_i));
        end else if (gate_state == GateWaitRise) begin
          close_shot(0, 0, '0);
        end
        gate_state = GateIdle;
      end

      // PULSES
      if (frame_sync_i) begin
        $fdisplay(sync_fd, "%0d", cycle_i);
        score::check(!sync_prev_q, $sformatf("frame_sync_o longer than one cycle at %0d", cycle_i));
        frames_started_o++;
        frame_ref_valid = 1'b0;
      end
      if (laser_trig_i) begin
        $fdisplay(trig_fd, "%0d", cycle_i);
        score::check(!trig_prev_q, $sformatf("laser_trig_o longer than one cycle at %0d", cycle_i));
        score::check(frames_started_o > 0, $sformatf(
                     "laser_trig_o at %0d before the first frame_sync_o", cycle_i));
        shots_fired_o++;
        gate_state = GateWaitRise;
        shot_cycle = cycle_i;
      end

      case (gate_state)
        GateIdle: begin
          if (spad_gate_i != '0) begin
            score::fail($sformatf(
                        "spad_gate_o %016h at %0d with no shot in flight", spad_gate_i, cycle_i));
          end
        end
        GateWaitRise: begin
          if (spad_gate_i != '0) begin
            gate_state = GateHigh;
            shot_on    = int'(cycle_i - shot_cycle);
            shot_mask  = spad_gate_i;
          end else if (cycle_i - shot_cycle >= SpadWindow) begin
            gate_state = GateIdle;
            close_shot(0, 0, '0);
          end
        end
        GateHigh: begin
          if (spad_gate_i == '0) begin
            gate_state = GateIdle;
            close_shot(shot_on, int'(cycle_i - shot_cycle), shot_mask);
          end else begin
            score::check(spad_gate_i == shot_mask, $sformatf(
                         "spad_gate_o changed from %016h to %016h inside a shot at %0d",
                         shot_mask,
                         spad_gate_i,
                         cycle_i
                         ));
            score::check(
                cycle_i - shot_cycle < SpadWindow, $sformatf(
                "gate of the shot at %0d open past %0d cycles", shot_cycle, SpadWindowMaxCycles));
          end
        end
        default: ;
      endcase
    end
  end

  // LOGS
  always @(posedge clk_i) begin
    if (armed_i) begin
      if (spad_gate_i !== gate_logged_q) begin
        $fdisplay(gate_fd, "%0d %016h", cycle_i, spad_gate_i);
        gate_logged_q <= spad_gate_i;
      end
    end
    trig_prev_q <= active_i && laser_trig_i;
    sync_prev_q <= active_i && frame_sync_i;
  end

  initial begin
    gate_logged_q = '0;
    trig_prev_q   = 1'b0;
    sync_prev_q   = 1'b0;
    gate_state    = GateIdle;
    sync_fd       = open_log("sync.txt");
    trig_fd       = open_log("trig.txt");
    gate_fd       = open_log("gate.txt");
  end

  final begin
    $fclose(sync_fd);
    $fclose(trig_fd);
    $fclose(gate_fd);
  end

endmodule
