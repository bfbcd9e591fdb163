module tb_lrp_tdc_model
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  longint                                   cycle_i,
    input  logic                                     active_i,
    input  int                                       epoch_i,
    input  logic                                     laser_trig_i,
    input  logic                                     frame_sync_i,
    input  logic   [             NumChannels-1:0]    spad_gate_i,
    output logic                                     tdc_start_valid_o,
    output logic   [TickWidth-1:0]                   tdc_start_time_o,
    output logic   [ NumLanes-1:0]                   tdc_ev_valid_o,
    output logic   [ NumLanes-1:0][ChannelWidth-1:0] tdc_ev_channel_o,
    output logic   [ NumLanes-1:0][   TickWidth-1:0] tdc_ev_time_o
);

  typedef struct packed {
    logic                                  marker_valid;
    logic [TickWidth-1:0]                  marker_time;
    logic [NumLanes-1:0]                   valid;
    logic [NumLanes-1:0][ChannelWidth-1:0] channel;
    logic [NumLanes-1:0][TickWidth-1:0]    time_tick;
    logic [NumLanes-1:0]                   judged;     // S-block event, sent only through its gate
    int                                    shot_epoch;
    int                                    shot_frame;
    int                                    shot_ordinal;
  } beat_t;

  typedef struct packed {
    logic                    marker;     // M line, else X line
    int                      offset;
    logic [ChannelWidth-1:0] channel;
    logic [TickWidth-1:0]    time_tick;
  } injection_t;

  typedef struct packed {
    int                      epoch;
    longint                  offset;
    logic [ChannelWidth-1:0] channel;
    logic [TickWidth-1:0]    time_tick;
  } global_event_t;

  // SHOT TABLE
  int                               shot_first       [longint];
  int                               shot_events      [longint];
  int                               shot_start       [longint];
  int                               shot_close       [longint];
  int                               shot_inject_first[longint];
  int                               shot_inject_count[longint];
  int                               shot_marker_at   [longint];  // own marker moved to T + n
  bit                               shot_marker_drop [longint];
  bit                               shot_played      [longint];
  logic          [ChannelWidth-1:0] event_channel    [$];
  logic          [   TickWidth-1:0] event_time       [$];
  injection_t                       injections       [$];
  global_event_t                    global_events    [$];

  beat_t                            schedule         [longint];
  int                               marker_delay;
  int                               frame;
  int                               ordinal;
  longint                           last_event_cycle;
  bit                               rst_seen_low;

  // GATES OF THE SHOT IN FLIGHT
  logic          [ NumChannels-1:0] gate_seen;
  logic          [ NumChannels-1:0] withheld_channels;
  int                               withheld_fd;
  int                               withheld_count;

  // PRESENTED EVENTS
  logic          [    NumLanes-1:0] ev_judged;  // lanes on the pins that came from an S block
  logic          [ NumChannels-1:0] presented_gates;
  longint                           presented_count;

  function automatic longint shot_key(int epoch, int frame_number, int shot);
    return (longint'(epoch) << 48) | (longint'(frame_number) << 24) | longint'(shot);
  endfunction

  // A time past the TDC's ports would be cut silently, so it fails the case instead
  function automatic logic [TickWidth-1:0] tick_of(longint value, string where);
    if (value < 0 || value >= (1 << TickWidth)) begin
      score::fail($sformatf("%s: time %0d outside the TDC's %0d bits", where, value, TickWidth));
    end
    return value[TickWidth-1:0];
  endfunction

  // SHOTS.TXT
  task automatic load_shots();
    int     fd;
    string  line;
    string  where;
    words_t words;
    int     value       [6];
    int     epoch;
    int     line_number;
    int     events;
    longint key;
    bit     have_shot;

    epoch = 0;
    line_number = 0;
    have_shot = 1'b0;
    fd = $fopen({case_dir(), "/shots.txt"}, "r");
    if (fd == 0) begin
      score::fail("cannot open shots.txt");
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      where = $sformatf("shots.txt:%0d", line_number);
      words = split(line);
      if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
      foreach (value[i])
      value[i] = (i + 1 < words.size()) ? int'(number(words[i+1], 1'b0, where)) : -1;
      case (words[0])
        "E":     epoch = value[0];
        "S": begin
          if (words.size() < 5) score::fail({where, ": S needs frame, ordinal, start and count"});
          key = shot_key(epoch, value[0], value[1]);
          if (shot_first.exists(key)) score::fail({where, ": shot repeated"});
          events                 = (value[3] > 0) ? value[3] : 0;
          shot_first[key]        = event_channel.size();
          shot_events[key]       = events;
          shot_start[key]        = int'(tick_of(value[2], where));
          shot_close[key]        = value[4];
          shot_inject_first[key] = injections.size();
          shot_inject_count[key] = 0;
          have_shot              = 1'b1;
          for (int i = 0; i < events; i++) begin
            line = "";
            void'($fgets(line, fd));
            line_number++;
            where = $sformatf("shots.txt:%0d", line_number);
            words = split(line);
            if (words.size() != 2) begin
              score::fail({where, ": event line needs channel and time"});
              break;
            end
            event_channel.push_back(ChannelWidth'(number(words[0], 1'b0, where)));
            event_time.push_back(tick_of(number(words[1], 1'b0, where), where));
          end
        end
        "X", "M": begin
          if (!have_shot || words.size() < ((words[0] == "X") ? 4 : 3)) begin
            score::fail({where, ": bad ", words[0], " line"});
          end else begin
            injections.push_back(
                '{marker: words[0] == "M", offset: value[0],
                channel: (words[0] == "X") ? value[1][ChannelWidth-1:0] : '0,
                time_tick: tick_of((words[0] == "X") ? value[2] : value[1], where)});
            shot_inject_count[key]++;
          end
        end
        "D", "P": begin
          if (!have_shot || words.size() < ((words[0] == "P") ? 2 : 1)) begin
            score::fail({where, ": bad ", words[0], " line"});
          end else if (words[0] == "D") begin
            shot_marker_drop[key] = 1'b1;
          end else begin
            shot_marker_at[key] = value[0];
          end
        end
        "G": begin
          if (words.size() < 4) score::fail({where, ": G needs cycle, channel and time"});
          global_events.push_back('{epoch: epoch, offset: longint'(value[0]),
                                  channel: value[1][ChannelWidth-1:0],
                                  time_tick: tick_of(value[2], where)});
        end
        default: score::fail({where, ": unknown line ", words[0]});
      endcase
    end
    $fclose(fd);
  endtask

  // SCHEDULE
  function automatic void add_event(longint cycle, logic [ChannelWidth-1:0] channel,
                                    logic [TickWidth-1:0] time_tick, bit judged = 1'b0);
    beat_t beat;
    int    lane;
    if (cycle <= cycle_i) begin
      score::fail($sformatf("TDC event for cycle %0d scheduled too late", cycle));
      return;
    end
    beat = schedule.exists(cycle) ? schedule[cycle] : '0;
    lane = 0;
    while (lane < NumLanes && beat.valid[lane]) lane++;
    if (lane == NumLanes) begin
      score::fail($sformatf("more than %0d TDC events in cycle %0d", NumLanes, cycle));
      return;
    end
    beat.valid[lane]     = 1'b1;
    beat.channel[lane]   = channel;
    beat.time_tick[lane] = time_tick;
    beat.judged[lane]    = judged;
    if (judged) begin
      beat.shot_epoch   = epoch_i;
      beat.shot_frame   = frame;
      beat.shot_ordinal = ordinal;
    end
    schedule[cycle] = beat;
  endfunction

  function automatic void add_marker(longint cycle, logic [TickWidth-1:0] time_tick);
    beat_t beat;
    if (cycle <= cycle_i) begin
      score::fail($sformatf("TDC marker for cycle %0d scheduled too late", cycle));
      return;
    end
    beat = schedule.exists(cycle) ? schedule[cycle] : '0;
    if (beat.marker_valid) begin
      score::fail($sformatf("two TDC markers in cycle %0d", cycle));
      return;
    end
    beat.marker_valid = 1'b1;
    beat.marker_time  = time_tick;
    schedule[cycle]   = beat;
  endfunction

  // One fired shot, trigger in cycle T: marker and events from T + 1 + marker_delay
  function automatic void play_shot(longint trigger);
    longint     key;
    longint     first_cycle;
    longint     last_cycle;
    int         count;
    injection_t injection;

    key = shot_key(epoch_i, frame, ordinal);
    first_cycle = trigger + 1 + longint'(marker_delay);
    score::check(last_event_cycle < trigger, $sformatf(
                 "events of the previous shot run into the trigger at cycle %0d", trigger));
    if (!shot_first.exists(key)) begin
      add_marker(first_cycle, '0);
      last_event_cycle = first_cycle;
      return;
    end

    shot_played[key] = 1'b1;
    count = shot_events[key];

    // OWN MARKER, DROPPED OR MOVED WHEN THE CASE SAYS SO
    if (shot_marker_at.exists(key)) begin
      add_marker(trigger + longint'(shot_marker_at[key]), shot_start[key][TickWidth-1:0]);
    end else if (!shot_marker_drop.exists(key)) begin
      add_marker(first_cycle, shot_start[key][TickWidth-1:0]);
    end
    for (int i = 0; i < count; i++) begin
      add_event(first_cycle + longint'(i / NumLanes), event_channel[shot_first[key]+i],
                event_time[shot_first[key]+i], 1'b1);
    end
    last_cycle = first_cycle + longint'((count > 0) ? (count - 1) / NumLanes : 0);
    last_event_cycle = last_cycle;
    if (shot_close[key] >= 0) begin
      score::check(last_cycle <= trigger + longint'(shot_close[key]), $sformatf(
                   "shot %0d/%0d ends in cycle %0d, after its close at %0d",
                   frame,
                   ordinal,
                   last_cycle,
                   trigger + longint'(shot_close[key])
                   ));
    end

    for (int i = 0; i < shot_inject_count[key]; i++) begin
      injection = injections[shot_inject_first[key]+i];
      if (injection.marker) add_marker(trigger + longint'(injection.offset), injection.time_tick);
      else add_event(trigger + longint'(injection.offset), injection.channel, injection.time_tick);
    end
  endfunction

  // Global events count from cycle_high, the first edge that samples rst_ni high
  function automatic void schedule_global_events();
    foreach (global_events[i]) begin
      if (global_events[i].epoch == epoch_i) begin
        add_event(cycle_i + global_events[i].offset, global_events[i].channel,
                  global_events[i].time_tick);
      end
    end
  endfunction

  // SPAD GATES
  // An S-block event of channel c is withheld when spad_gate_o[c] stayed low from the shot's
  // trigger up to the cycle before the event. A gate that opens after an event of its channel was
  // withheld means the rule misjudged the shot (spad_on above marker_delay + 1).
  function automatic beat_t apply_gates(beat_t beat);
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (beat.valid[lane] && beat.judged[lane] && !gate_seen[beat.channel[lane]]) begin
        $fdisplay(withheld_fd, "%0d %0d %0d %0d %0d", beat.shot_epoch, beat.shot_frame,
                  beat.shot_ordinal, beat.channel[lane], beat.time_tick[lane]);
        withheld_channels[beat.channel[lane]] = 1'b1;
        withheld_count++;
        beat.valid[lane]     = 1'b0;
        beat.channel[lane]   = '0;
        beat.time_tick[lane] = '0;
      end
    end
    return beat;
  endfunction

  function automatic void follow_gates();
    if (laser_trig_i) begin
      gate_seen         = spad_gate_i;
      withheld_channels = '0;
    end else begin
      if ((spad_gate_i & withheld_channels & ~gate_seen) != '0) begin
        score::fail($sformatf(
                    "spad_gate_o %016h opens in cycle %0d after events of its shot were withheld",
                    spad_gate_i, cycle_i));
      end
      gate_seen |= spad_gate_i;
    end
  endfunction

  // PLAYBACK
  always @(posedge clk_i or negedge rst_ni) begin
    beat_t beat;
    if (!rst_ni) begin
      schedule.delete();
      frame            = -1;
      ordinal          = 0;
      last_event_cycle = -1;
      rst_seen_low     = 1'b1;
      gate_seen         = '0;
      withheld_channels = '0;
      tdc_start_valid_o <= 1'b0;
      tdc_start_time_o  <= '0;
      tdc_ev_valid_o    <= '0;
      tdc_ev_channel_o  <= '0;
      tdc_ev_time_o     <= '0;
      ev_judged         <= '0;
    end else begin
      if (rst_seen_low) begin
        rst_seen_low = 1'b0;
        schedule_global_events();
      end
      if (active_i && frame_sync_i) begin
        frame++;
        ordinal = 0;
      end
      if (active_i) follow_gates();
      if (active_i && laser_trig_i) begin
        if (frame < 0)
          score::fail($sformatf("trigger in cycle %0d before any frame_sync", cycle_i));
        else play_shot(cycle_i);
        ordinal++;
      end

      beat = schedule.exists(cycle_i + 1) ? apply_gates(schedule[cycle_i+1]) : '0;
      schedule.delete(cycle_i + 1);
      tdc_start_valid_o <= beat.marker_valid;
      tdc_start_time_o  <= beat.marker_time;
      tdc_ev_valid_o    <= beat.valid;
      tdc_ev_channel_o  <= beat.channel;
      tdc_ev_time_o     <= beat.time_tick;
      ev_judged         <= beat.valid & beat.judged;
    end
  end

  // PRESENTED EVENTS AGAINST THE GATES
  // Kept apart from apply_gates and taken from the pins, so that an S-block event that reaches the
  // block while its channel's gate stayed closed for the shot fails the run whatever the rule did.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_gates = '0;
    end else if (active_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (tdc_ev_valid_o[lane] && ev_judged[lane]) begin
          presented_count++;
          score::check(presented_gates[tdc_ev_channel_o[lane]], $sformatf(
                       "TDC event of channel %0d in cycle %0d, its gate closed for the shot",
                       tdc_ev_channel_o[lane],
                       cycle_i
                       ));
        end
      end
      presented_gates = laser_trig_i ? spad_gate_i : (presented_gates | spad_gate_i);
    end
  end

  initial begin
    marker_delay = plusarg_int("marker_delay", 2);
    frame = -1;
    ordinal = 0;
    last_event_cycle = -1;
    rst_seen_low = 1'b0;
    gate_seen = '0;
    withheld_channels = '0;
    withheld_count = 0;
    presented_gates = '0;
    presented_count = 0;
    withheld_fd = open_log("tdc_withheld.txt");
    load_shots();
  end

  final begin
    int unplayed;
    unplayed = 0;
    foreach (shot_first[key]) if (!shot_played.exists(key)) unplayed++;
    $display("tb_lrp_top: %0d of %0d shots in shots.txt were not fired", unplayed,
             shot_first.num());
    $display("tb_lrp_top: %0d events of shots.txt withheld outside their gates, %0d presented",
             withheld_count, presented_count);
    $fclose(withheld_fd);
  end

endmodule
