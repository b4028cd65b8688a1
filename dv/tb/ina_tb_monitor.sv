// Port monitor: lane commits in tlast order and result packets with their rules

// Anything that wants to see the classification of every frame
virtual class ina_commit_listener;
  pure virtual function void frame_committed(ina_frame frame, outcome_e outcome);
endclass

class ina_port_monitor;
  virtual ina_axis_in_if lanes[2];
  virtual ina_axis_out_if egress;
  ina_model model;
  ina_scoreboard scoreboard;
  ina_commit_listener commit_listeners[$];

  // Lane state
  bit [BEAT_BITS-1:0] lane_beats[2][$];
  longint unsigned beats_seen[2];
  longint unsigned frames_seen[2];
  longint unsigned last_end_cycle[2];
  longint unsigned outcomes[outcome_e];
  bit count_ready;
  longint unsigned ready_low[2];
  longint unsigned ready_low_with_valid[2];
  longint unsigned counted_cycles;
  longint unsigned first_ready_low[2][$];
  int unsigned first_ready_limit = 8;

  // Result state
  ina_packet packet;
  int unsigned result_beat;
  string packet_errors;
  bit previous_stalled;
  bit [BEAT_BITS-1:0] previous_data;
  bit [99:0] previous_user;
  bit [7:0] previous_dest;
  bit previous_last;
  bit allow_abandon;
  longint unsigned result_beats;
  longint unsigned packets_seen[3];
  longint unsigned invalid_seen;

  function new(virtual ina_axis_in_if lane0, virtual ina_axis_in_if lane1,
               virtual ina_axis_out_if egress);
    lanes[0] = lane0;
    lanes[1] = lane1;
    this.egress = egress;
  endfunction

  task run();
    forever begin
      @(posedge egress.clk);
      // Lane 0 commits first when both lanes end a frame in one cycle
      sample_lane(0);
      sample_lane(1);
      sample_egress();
    end
  endtask

  // Partial frames and packets are forgotten when the block is reset
  function void flush();
    foreach (lane_beats[l]) lane_beats[l].delete();
    packet = null;
    result_beat = 0;
    previous_stalled = 0;
  endfunction

  function void start_ready_count();
    count_ready = 1;
    counted_cycles = 0;
    foreach (ready_low[l]) begin
      ready_low[l] = 0;
      ready_low_with_valid[l] = 0;
      first_ready_low[l].delete();
    end
  endfunction

  function void sample_lane(int lane);
    virtual ina_axis_in_if port = lanes[lane];
    if (count_ready) begin
      if (lane == 0) counted_cycles++;
      if (port.tready !== 1'b1) begin
        ready_low[lane]++;
        if (port.tvalid === 1'b1) ready_low_with_valid[lane]++;
        if (first_ready_low[lane].size() < first_ready_limit) begin
          first_ready_low[lane].push_back(tb_cycle);
          ina_report::note($sformatf(
                           "lane %0d tready low, tvalid %b, %0d results awaited, result port %s",
                           lane,
                           port.tvalid,
                           scoreboard.outstanding,
                           packet == null ? "between packets" : $sformatf(
                               "on beat %0d of %s", result_beat, packet.describe()
                           )
                           ));
        end
      end
    end
    if (port.tvalid !== 1'b1 || port.tready !== 1'b1) return;

    tb_progress++;
    beats_seen[lane]++;
    lane_beats[lane].push_back(port.tdata);
    if (port.tlast === 1'b1) end_frame(lane, port.tuser === 1'b1);
  endfunction

  function void end_frame(int lane, bit bad);
    ina_frame frame = new();
    bit [BEAT_BITS-1:0] header = lane_beats[lane][0];
    int unsigned beats = lane_beats[lane].size();
    outcome_e outcome;

    frame.flow = header[7:0];
    frame.seq  = header[31:8];
    frame.rank = header[39:32];
    for (int b = 1; b <= int'(PAYLOAD_BEATS); b++) begin
      bit [BEAT_BITS-1:0] data = b < int'(beats) ? lane_beats[lane][b] : '0;
      for (int j = 0; j < int'(ELEMENTS_PER_BEAT); j++)
      frame.values[(b-1)*ELEMENTS_PER_BEAT+j] = data[j*32+:32];
    end
    frame.lane = lane;
    frame.end_cycle = tb_cycle;
    last_end_cycle[lane] = tb_cycle;
    frame.beats = beats;
    frame.bad = bad;
    lane_beats[lane].delete();
    frames_seen[lane]++;

    outcome = model.commit(frame, beats, bad);
    outcomes[outcome]++;
    foreach (commit_listeners[i]) commit_listeners[i].frame_committed(frame, outcome);
  endfunction

  function void sample_egress();
    bit valid = egress.tvalid === 1'b1;
    bit ready = egress.tready === 1'b1;

    if ($isunknown(egress.tvalid)) ina_report::fail("result tvalid is unknown");

    // Outputs hold while the beat waits
    if (previous_stalled) begin
      if (!valid) ina_report::fail("result tvalid fell before its beat was taken");
      else if (egress.tdata !== previous_data || egress.tuser !== previous_user || egress.tdest !== previous_dest
               || egress.tlast !== previous_last)
        ina_report::fail("result beat changed while tready was low");
    end
    previous_stalled = valid && !ready;
    previous_data = egress.tdata;
    previous_user = egress.tuser;
    previous_dest = egress.tdest;
    previous_last = egress.tlast;

    if (packet != null && !valid && ready)
      note_error("gap inside the packet while tready was high");
    if (!valid || !ready) return;

    tb_progress++;
    result_beats++;
    take_result_beat();
  endfunction

  function void note_error(string what);
    if (packet_errors == "") packet_errors = what;
  endfunction

  function void take_result_beat();
    bit [99:0] user = egress.tuser;
    bit first = user[USER_FIRST];
    result_kind_e kind = result_kind_e'(int'(user[USER_KIND_LSB+:2]));
    bit [7:0] flow = user[USER_FLOW_LSB+:8];
    seq_t seq = user[USER_SEQ_LSB+:SEQ_BITS];
    rank_mask_t bitmap = user[USER_BITMAP_LSB+:RANKS];

    if ($isunknown(
            egress.tdata
        ) || $isunknown(
            egress.tuser
        ) || $isunknown(
            egress.tdest
        ) || $isunknown(
            egress.tlast
        ))
      note_error("unknown bits on a result beat");

    if (first && packet != null) begin
      if (allow_abandon) ina_report::note($sformatf("open packet %s abandoned", packet.describe()));
      else
        ina_report::fail($sformatf("packet %s cut short by a new first beat", packet.describe()));
      packet = null;
      result_beat = 0;
    end
    if (packet == null) begin
      if (!first) begin
        ina_report::fail("result beat outside a packet, tuser.first clear");
        return;
      end
      packet = new();
      packet.kind = kind;
      packet.flow = flow;
      packet.seq = seq;
      packet.bitmap = bitmap;
      packet.dest = egress.tdest;
      packet.first_cycle = tb_cycle;
      packet_errors = "";
      result_beat = 0;
      if (user[USER_KIND_LSB+:2] == 2'd3) note_error("kind 3 is not defined");
    end else begin
      if (kind != packet.kind || flow != packet.flow || seq != packet.seq || bitmap != packet.bitmap
          || egress.tdest != packet.dest)
        note_error($sformatf("sideband changed on beat %0d", result_beat));
    end

    for (int j = 0; j < int'(ELEMENTS_PER_BEAT); j++)
    packet.data[result_beat*ELEMENTS_PER_BEAT+j] = egress.tdata[j*32+:32];

    if (result_beat + 1 < PAYLOAD_BEATS) begin
      if (egress.tlast === 1'b1) note_error($sformatf("tlast on beat %0d", result_beat));
      if (user[USER_INVALID]) note_error($sformatf("invalid set on beat %0d", result_beat));
      result_beat++;
      return;
    end

    if (egress.tlast !== 1'b1) note_error("no tlast on the eighth beat");
    packet.invalid = user[USER_INVALID];
    packets_seen[int'(packet.kind)%3]++;
    if (packet.invalid) invalid_seen++;
    if (packet_errors == "") ina_report::pass();
    else ina_report::fail($sformatf("packet rules: %s in %s", packet_errors, packet.describe()));
    scoreboard.observe(packet);
    packet = null;
    result_beat = 0;
  endfunction
endclass
