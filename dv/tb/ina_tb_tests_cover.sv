// Directed tests for cover points and RTL branches that the other tests miss

class ina_cover_tests extends ina_tests;
  function new(ina_env environment);
    super.new(environment);
  endfunction

  task run_cover(string name);
    case (name)
      "cover_rows": cover_rows();
      "cover_wrap": cover_wrap();
      "cover_values": cover_values();
      "cover_egress": cover_egress();
      "cover_release": cover_release();
      default: ina_report::fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Flow with a chosen start, ranks 0 to group - 1
  task add_flow_at(int flow, int unsigned log2_window, int unsigned group, seq_t start);
    ina_flow_config settings = make_config(log2_window, group);
    settings.start = start;
    add_flow(flow, settings, 0);
  endtask

  // One frame on one lane, committed before the next is sent
  task send_one(int flow, seq_t seq, int rank, int lane);
    send(make_frame(flow, seq, rank), lane);
    wait_lanes();
  endtask

  // Two frames whose tlast handshakes fall in the same cycle
  task send_pair(ina_frame first, ina_frame second);
    wait_lanes();
    cycles(4);

    // Queue both between falling edges, so that both drivers start on the same one
    @(posedge env.result_port.clk);
    send(first, 0);
    send(second, 1);
    wait_lanes();
  endtask

  function ina_frame bad_frame(int flow, seq_t seq, int rank);
    ina_frame frame = make_frame(flow, seq, rank);
    frame.bad = 1;
    return frame;
  endfunction

  // Every row of the classification table on each lane
  task classification_rows(int flow, int flow_one, int lane);
    seq_t s = configs[flow].start;
    seq_t c = configs[flow_one].start;

    // Fresh slot
    send_one(flow, s - 1, 0, lane);
    send_one(flow, s + 4, 0, lane);
    send_one(flow, s, 0, lane);

    // Active slot
    send_one(flow, s, 0, lane);
    send_one(flow, s + 4, 0, lane);
    send_one(flow, s - 8, 0, lane);
    send_one(flow, s - 4, 0, lane);
    send_one(flow, s, 1, lane);
    send_one(flow, s, 2, lane);

    // Done slot
    send_one(flow, s, 0, lane);
    send_one(flow, s - 4, 1, lane);
    send_one(flow, s + 8, 1, lane);
    send_one(flow, s + 4, 0, lane);

    // Reused slot, previous result held
    send_one(flow, s, 1, lane);
    send_one(flow, s + 4, 1, lane);
    send_one(flow, s + 4, 2, lane);

    // Group of one, fresh and reused
    send_one(flow_one, c, 0, lane);
    send_one(flow_one, c + 2, 0, lane);

    // Dropped before the slot is read
    send_one(FLOWS - 1, s, 0, lane);
    send_one(flow, s + 1, 5, lane);
    send(bad_frame(flow, s + 1, 0), lane);
    wait_lanes();
    begin
      ina_frame short_frame = make_frame(flow, s + 1, 0);
      short_frame.beats = FRAME_BEATS - 1;
      send(short_frame, lane);
    end
    wait_results();
  endtask

  task cover_rows();
    int   flow_p = 20;
    int   flow_q = 21;
    seq_t p;
    seq_t q;

    add_flow_at(10, 2, 3, seq_t'($urandom));
    add_flow_at(11, 1, 1, seq_t'($urandom));
    add_flow_at(12, 2, 3, seq_t'($urandom));
    add_flow_at(13, 1, 1, seq_t'($urandom));
    classification_rows(10, 11, 0);
    classification_rows(12, 13, 1);

    // Both lanes end a frame in one cycle: same slot, same flow, other flows
    add_flow_at(flow_p, 2, 4, seq_t'($urandom));
    add_flow_at(flow_q, 2, 2, seq_t'($urandom));
    p = configs[flow_p].start;
    q = configs[flow_q].start;
    send_pair(make_frame(flow_p, p, 0), make_frame(flow_p, p, 1));
    send_pair(make_frame(flow_p, p, 2), make_frame(flow_p, p, 0));
    send_pair(make_frame(flow_p, p, 1), make_frame(flow_p, p, 3));
    send_pair(make_frame(flow_p, p, 0), make_frame(flow_p, p, 1));

    // Completing contribution on lane 0, retransmit of the same slot on lane 1
    send_one(flow_p, p + 1, 0, 0);
    send_one(flow_p, p + 1, 1, 1);
    send_one(flow_p, p + 1, 2, 0);
    send_pair(make_frame(flow_p, p + 1, 3), make_frame(flow_p, p + 1, 0));

    send_pair(make_frame(flow_p, p + 2, 0), make_frame(flow_p, p + 3, 0));
    send_pair(make_frame(flow_p, p + 2, 1), make_frame(flow_p, p + 3, 0));
    send_pair(make_frame(flow_p, p + 2, 1), make_frame(flow_p, p + 3, 1));
    send_pair(make_frame(flow_p, p + 2, 0), make_frame(flow_p, p + 3, 0));

    send_pair(make_frame(flow_p, p + 2, 2), make_frame(flow_q, q, 0));
    send_pair(make_frame(flow_p, p + 2, 3), make_frame(flow_q, q, 0));
    send_pair(make_frame(flow_p, p + 3, 1), make_frame(flow_q, q, 1));
    send_pair(bad_frame(flow_p, p + 3, 2), bad_frame(flow_q, q + 1, 0));
    send_one(flow_p, p + 3, 2, 0);
    send_one(flow_p, p + 3, 3, 1);
    wait_results();
    cycles(20);
    env.registers.check_counters();
  endtask

  // Sequence wrap at 2^24 inside the first window and at reuse
  task cover_wrap();
    int   flow = 30;
    seq_t top = seq_t'(-4);

    add_flow_at(flow, 3, 2, top);
    for (int k = 0; k < 8; k++) begin
      send(make_frame(flow, top + seq_t'(k), 0));
      send(make_frame(flow, top + seq_t'(k), 1));
    end
    wait_results();

    // Too new across the wrap, against a done slot tagged near the top
    send_one(flow, seq_t'(21), 0, 0);

    // Reuse of slots whose previous tags lie before the wrap
    for (int k = 4; k < 8; k++) send(make_frame(flow, top + seq_t'(k + 4), 0));
    wait_lanes();

    // Retransmit of the previous generation and a stale frame, both across the wrap
    send_one(flow, top, 1, 1);
    send_one(flow, seq_t'(-12), 0, 0);
    for (int k = 4; k < 8; k++) send(make_frame(flow, top + seq_t'(k + 4), 1));
    wait_results();
    cycles(20);
    env.registers.check_counters();

    // Reset with every port quiet, then the block starts again from idle
    reset_block();
    env.registers.check_counters();
    add_flow_at(flow, 1, 2, seq_t'($urandom));
    send(make_frame(flow, configs[flow].start, 0));
    send(make_frame(flow, configs[flow].start, 1));
    wait_results();
  endtask

  // Infinities, NaN, signed zeros in every element group, and invalid aborted results
  task cover_values();
    int flow = 40;
    int flow_abort = 41;
    int flow_alone = 42;
    int flow_wide = 43;
    int flow_widest = 44;
    ina_frame frames[2];
    seq_t s;
    seq_t t;

    add_flow_at(flow, 1, 2, seq_t'($urandom));
    add_flow_at(flow_abort, 2, 4, seq_t'($urandom));
    add_flow_at(flow_alone, 2, 4, seq_t'($urandom));
    add_flow_at(flow_wide, 5, 2, seq_t'($urandom));
    add_flow_at(flow_widest, 6, 2, seq_t'($urandom));
    s = configs[flow].start;

    for (int round = 0; round < 2; round++) begin
      foreach (frames[r]) begin
        frames[r] = make_frame(flow, s + seq_t'(round), r);
        for (int group = 0; group < int'(ELEMENTS / COVER_GROUP_ELEMENTS); group++) begin
          int base = group * COVER_GROUP_ELEMENTS + round * 8;
          frames[r].values[base+1] = r == 0 ? FP32_POS_INF : FP32_NEG_INF;
          frames[r].values[base+2] = r == 1 ? 32'h7FA0_0000 | 23'(group) : fp32_random(100, 150);
          frames[r].values[base+3] = FP32_NEG_ZERO;
          frames[r].values[base+4] = r == 0 ? FP32_POS_ZERO : FP32_NEG_ZERO;
          frames[r].values[base+5] = r == 0 ? FP32_NEG_INF : FP32_POS_INF;
        end
      end
      send_pair(frames[0], frames[1]);
      wait_results();
      expect_model_invalid(flow, s + seq_t'(round), 1, "inf - inf and NaN inputs set invalid");
    end

    // Re-send of a result with the invalid flag
    send_one(flow, s + 1, 0, 1);
    wait_results();

    // Results of the two widest windows
    for (int r = 0; r < 2; r++) begin
      send(make_frame(flow_wide, configs[flow_wide].start + 31, r));
      send(make_frame(flow_widest, configs[flow_widest].start + 63, r));
    end
    wait_results();

    // Teardown with one, several and all but one contributor, other flows active
    t = configs[flow_abort].start;
    for (int k = 0; k < 3; k++)
      for (int r = 0; r <= k; r++) begin
        ina_frame frame = make_frame(flow_abort, t + seq_t'(k), r);
        if (k == 2 && r < 2) frame.values[33] = r == 0 ? FP32_POS_INF : FP32_NEG_INF;
        send(frame);
      end
    wait_lanes();
    cycles(50);
    env.teardown_flow(flow_abort);
    wait_results();

    // The same with no other flow active
    foreach (configs[f]) if (f != flow_alone && f != flow_abort) env.teardown_flow(f);
    t = configs[flow_alone].start;
    for (int k = 0; k < 3; k++)
      for (int r = 0; r <= k; r++) send(make_frame(flow_alone, t + seq_t'(k), r));
    wait_lanes();
    cycles(50);
    env.teardown_flow(flow_alone);
    wait_results();
    cycles(20);
    env.registers.check_counters();
  endtask

  // Result port stalls on every kind of packet, retransmits against every port state
  task cover_egress();
    int   flow = 50;
    int   flow_other = 51;
    int   flow_abort = 52;
    seq_t s;
    seq_t o;

    add_flow_at(flow, 1, 2, seq_t'($urandom));
    add_flow_at(flow_other, 3, 2, seq_t'($urandom));
    add_flow_at(flow_abort, 3, 3, seq_t'($urandom));
    s = configs[flow].start;
    o = configs[flow_other].start;

    // Retransmits before and after reuse against an idle, a streaming and a stalled port
    for (int state = 0; state < 3; state++) begin
      for (int generation = 0; generation < 2; generation++) begin
        send_one(flow, s, 0, 0);
        send_one(flow, s, 1, 1);
        wait_results();
        if (generation == 1) send_one(flow, s + 2, 0, 0);

        // Results of another flow wait behind the stalled port
        if (state != 0) begin
          env.result_ready.ready_percent = 0;
          for (int k = 0; k < 3; k++) begin
            send(make_frame(flow_other, o, 0), 0);
            send(make_frame(flow_other, o, 1), 1);
            o = o + 1;
          end
          wait_lanes();
          cycles(40);
          if (state == 1) env.result_ready.ready_percent = 100;
        end
        send_one(flow, s, generation, 1);
        env.result_ready.ready_percent = 100;
        wait_results();
        if (generation == 1) send_one(flow, s + 2, 1, 1);
        wait_results();
        s = s + seq_t'(2 + 2 * generation);
      end
    end

    // Random stalls on results, re-sends and aborted results
    env.result_ready.ready_percent = 50;
    for (int k = 0; k < 6; k++) begin
      send(make_frame(flow, s, 0), 0);
      send(make_frame(flow, s, 1), 1);
      wait_lanes();
      send(make_frame(flow, s, 0), 0);
      send(make_frame(flow, s, 1), 1);
      wait_lanes();
      send_one(flow, s + 2, 0, 0);
      send_one(flow, s, 1, 1);
      send_one(flow, s + 2, 1, 0);
      wait_results();
      s = s + 4;
    end
    for (int k = 0; k < 8; k++)
      for (int r = 0; r < 1 + k % 2; r++)
        send(make_frame(flow_abort, configs[flow_abort].start + seq_t'(k), r));
    wait_lanes();
    cycles(50);
    env.teardown_flow(flow_abort);
    wait_results();
    env.result_ready.ready_percent = 100;
    cycles(20);
    env.registers.check_counters();
  endtask

  // A refused command checked in the cycles around the end of a teardown
  task cover_release();
    int flow = 60;
    int idle_flow = 61;
    ina_flow_config settings;
    int unsigned last_offset;
    if (!$value$plusargs("offsets=%d", last_offset)) last_offset = 48;

    settings = make_config(1, 2);
    for (int offset = 0; offset < int'(last_offset); offset++) begin
      bit accepted;
      int unsigned status;
      settings.start = settings.start + 1000;
      env.setup_flow(flow, settings);
      configs[flow] = settings;
      send_one(flow, settings.start, 0, offset % 2);
      cycles(20);

      // The abort waits behind the stalled port, then leaves
      env.result_ready.ready_percent = 0;
      env.registers.teardown_start(flow, accepted);
      ina_report::check(accepted, $sformatf("teardown of flow %0d refused", flow));
      cycles(10);
      env.result_ready.ready_percent = 100;
      cycles(offset);
      void'(env.model.teardown(idle_flow, tb_cycle));
      env.registers.command(OP_TEARDOWN, idle_flow, status);
      ina_report::check(
          status == int'(SETUP_STATE), $sformatf(
          "teardown of idle flow %0d at offset %0d gave status %0d", idle_flow, offset, status));
      env.registers.check_op_interrupt(0, $sformatf("refused teardown at offset %0d", offset));
      env.registers.teardown_wait(flow);
      wait_results();
    end
    cycles(20);
    env.registers.check_counters();
  endtask
endclass
