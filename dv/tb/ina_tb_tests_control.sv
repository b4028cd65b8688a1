// Top-level tests of the control port, drops, teardown, loss and reset

class ina_test_suite extends ina_tests;
  function new(ina_env env);
    super.new(env);
  endfunction

  virtual task dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "registers": registers();
      "drops": drops();
      "teardown": teardown();
      "loss": loss();
      "storm": storm();
      "backpressure": backpressure();
      "reset": reset();
      "loss_random", "loss_directed", "loss_collide", "loss_storm": begin
        ina_loss_tests loss_tests = new(env);
        loss_tests.run_loss(name);
      end
      "cover_rows", "cover_wrap", "cover_values", "cover_egress", "cover_release": begin
        ina_cover_tests cover_tests = new(env);
        cover_tests.run_cover(name);
      end
      "model_resend_race", "model_resend_tag", "model_forward", "model_fold_gap", "model_queue_hold",
          "model_order", "model_stale_done", "model_resend_active", "model_drops", "model_wrap": begin
        ina_model_tests model_tests = new(env);
        model_tests.run_model(name);
      end
      default: super.dispatch(name, found);
    endcase
  endtask

  // Register helpers
  task write_expect(bit [11:0] address, bit [31:0] data, bit error_expected, string what,
                    bit [3:0] strobe = 4'hF);
    bit error;
    env.apb.write(address, data, error, strobe);
    ina_report::check(
        error == error_expected, $sformatf(
        "%s: write %03h = %08h strobes %04b gave pslverr %0d", what, address, data, strobe, error));
  endtask

  task read_expect(bit [11:0] address, bit [31:0] expected, bit error_expected, string what);
    bit error;
    bit [31:0] value;
    env.apb.read(address, value, error);
    ina_report::check(error == error_expected && value == expected, $sformatf(
                      "%s: read %03h gave %08h pslverr %0d, expected %08h pslverr %0d",
                      what,
                      address,
                      value,
                      error,
                      expected,
                      error_expected
                      ));
  endtask

  task expect_irq(bit level, string what);
    cycles(1);
    ina_report::check(env.control_port.irq === level, $sformatf(
                      "irq is %b %s", env.control_port.irq, what));
  endtask

  task setup_expect(int flow, ina_flow_config settings, setup_status_e expected);
    setup_status_e status;
    env.registers.setup_flow(flow, settings, status);
    ina_report::check(
        status == expected, $sformatf(
        "setup of flow %0d gave %s, the test expects %s", flow, status.name(), expected.name()));
    if (status == SETUP_OK) configs[flow] = settings;
  endtask

  function ina_flow_config config_at(int unsigned base, int unsigned log2_window, rank_mask_t mask);
    ina_flow_config settings = new();
    if (!settings.randomize()) ina_report::fail("flow configuration does not randomize");
    settings.base = base;
    settings.log2_window = log2_window;
    settings.mask = mask;
    settings.group_size = $countones(mask);
    return settings;
  endfunction

  // Reset values, access rules, setup refusals and interrupts
  task registers();
    bit [11:0] zero_registers[$] = '{
        REG_CFG_BASE,
        REG_CFG_LOG2_WINDOW,
        REG_CFG_MASK_LO,
        REG_CFG_MASK_HI,
        REG_CFG_GROUP_TAG,
        REG_CFG_START,
        REG_CMD,
        REG_CMD_STATUS,
        REG_FLOW_ACTIVE_LO,
        REG_FLOW_ACTIVE_HI,
        REG_FLOW_DRAINING_LO,
        REG_FLOW_DRAINING_HI,
        REG_TEARDOWN_FLOW,
        REG_INT_STATUS,
        REG_INT_ENABLE,
        REG_CNT_CLEAR
    };
    bit [11:0] unmapped[$] = '{
        12'h00C,
        12'h028,
        12'h038,
        12'h054,
        12'h068,
        12'h084,
        12'h0FC,
        12'h130,
        12'hFFC
    };
    bit [11:0] read_only[$] = '{
        REG_ID,
        REG_VERSION,
        REG_PARAMS,
        REG_CMD_STATUS,
        REG_FLOW_ACTIVE_LO,
        REG_FLOW_DRAINING_HI,
        REG_TEARDOWN_FLOW,
        REG_CNT_BASE,
        REG_CNT_BASE + 12'h2C
    };
    ina_flow_config first;
    ina_flow_config settings;
    ina_flow_config drained;
    int flow_first = 7;
    int flow_edge = 40;
    int flow_drained = 33;
    int flow_other = 12;
    bit second_refused;
    bit error;
    bit [31:0] value;

    // Reset values
    read_expect(REG_ID, ID_VALUE, 0, "ID");
    read_expect(REG_VERSION, VERSION_VALUE, 0, "VERSION");
    read_expect(REG_PARAMS, PARAMS_VALUE, 0, "PARAMS");
    foreach (zero_registers[i]) read_expect(zero_registers[i], 0, 0, "reset value");
    for (int n = 0; n < int'(COUNTERS); n++)
      read_expect(REG_CNT_BASE + 12'(4 * n), 0, 0, "counter reset value");

    // Staging registers keep their listed bits, per strobed byte
    write_expect(REG_CFG_BASE, 32'hFFFF_FFFF, 0, "staging");
    read_expect(REG_CFG_BASE, 32'h7F, 0, "CFG_BASE keeps bits 6:0");
    write_expect(REG_CFG_LOG2_WINDOW, 32'hFFFF_FFFF, 0, "staging");
    read_expect(REG_CFG_LOG2_WINDOW, 32'h7, 0, "CFG_LOG2_WINDOW keeps bits 2:0");
    write_expect(REG_CFG_GROUP_TAG, 32'hFFFF_FFFF, 0, "staging");
    read_expect(REG_CFG_GROUP_TAG, 32'hFF, 0, "CFG_GROUP_TAG keeps bits 7:0");
    write_expect(REG_CFG_START, 32'hFFFF_FFFF, 0, "staging");
    read_expect(REG_CFG_START, 32'hFF_FFFF, 0, "CFG_START keeps bits 23:0");
    write_expect(REG_CFG_MASK_LO, 32'hA5A5_5A5A, 0, "staging");
    write_expect(REG_CFG_MASK_LO, 32'hFFFF_FFFF, 0, "strobed byte", 4'b0010);
    read_expect(REG_CFG_MASK_LO, 32'hA5A5_FF5A, 0, "CFG_MASK_LO writes strobed bytes only");
    write_expect(REG_CFG_MASK_HI, 32'h1234_5678, 0, "staging");
    write_expect(REG_CFG_MASK_HI, 32'hFFFF_FFFF, 0, "no strobes", 4'b0000);
    read_expect(REG_CFG_MASK_HI, 32'h1234_5678, 0, "CFG_MASK_HI with no strobes unchanged");
    write_expect(REG_INT_ENABLE, 32'hFFFF_FFF8, 0, "INT_ENABLE");
    read_expect(REG_INT_ENABLE, 0, 0, "INT_ENABLE keeps bits 2:0");

    // Refused transfers change nothing
    foreach (unmapped[i]) begin
      read_expect(unmapped[i], 0, 1, "unmapped read");
      write_expect(unmapped[i], 32'hFFFF_FFFF, 1, "unmapped write");
    end
    foreach (read_only[i])
      write_expect(read_only[i], 32'hFFFF_FFFF, 1, "write to a read-only register");
    read_expect(REG_ID, ID_VALUE, 0, "ID after a refused write");
    write_expect(REG_CMD, 32'h0000_0005, 1, "op code 0");
    write_expect(REG_CMD, 32'h0000_0305, 1, "op code 3");
    write_expect(REG_CMD, 32'h0000_0105, 1, "CMD without every strobe", 4'b0111);
    read_expect(REG_CMD_STATUS, 0, 0, "CMD_STATUS after refused commands");
    read_expect(REG_FLOW_ACTIVE_LO, 0, 0, "no flow after refused commands");
    read_expect(REG_CMD, 0, 0, "CMD reads zero");
    read_expect(REG_CNT_CLEAR, 0, 0, "CNT_CLEAR reads zero");

    // Setup and its refusals, in the order of the checks
    write_expect(REG_INT_ENABLE, 32'h7, 0, "INT_ENABLE");
    expect_irq(0, "with no event");
    first = config_at(8, 2, 64'hF);
    setup_expect(flow_first, first, SETUP_OK);
    setup_expect(flow_first, config_at(40, 7, 0), SETUP_BUSY);
    setup_expect(flow_other, config_at(40, 0, 64'h3), SETUP_WINDOW);
    setup_expect(flow_other, config_at(40, 7, 64'h3), SETUP_WINDOW);
    setup_expect(flow_other, config_at(126, 2, 0), SETUP_RANGE);
    setup_expect(flow_other, config_at(65, 6, 64'h3), SETUP_RANGE);
    setup_expect(flow_other, config_at(40, 2, 0), SETUP_MASK);
    setup_expect(flow_other, config_at(10, 2, 0), SETUP_MASK);
    setup_expect(flow_other, config_at(10, 1, 64'h3), SETUP_OVERLAP);
    setup_expect(flow_other, config_at(4, 3, 64'h3), SETUP_OVERLAP);

    // irq follows status and enable
    env.registers.stage(config_at(40, 0, 64'h1));
    env.registers.command(OP_SETUP, flow_other, value);
    read_expect(REG_INT_STATUS, INT_OP_ERROR, 0, "op_error after a refused setup");
    expect_irq(1, "with op_error enabled");
    write_expect(REG_INT_ENABLE, INT_OP_DONE, 0, "INT_ENABLE");
    expect_irq(0, "with op_error disabled");
    write_expect(REG_INT_ENABLE, 32'h7, 0, "INT_ENABLE");
    expect_irq(1, "with op_error enabled again");
    write_expect(REG_INT_STATUS, INT_OP_ERROR, 0, "INT_STATUS clear");
    expect_irq(0, "after op_error is cleared");

    // The top of the slot range, teardown refusals, and reuse of a freed range
    setup_expect(flow_edge, config_at(64, 6, 64'hFFFF_FFFF_FFFF_FFFF), SETUP_OK);
    read_expect(REG_FLOW_ACTIVE_LO, 32'h1 << flow_first, 0, "FLOW_ACTIVE_LO");
    read_expect(REG_FLOW_ACTIVE_HI, 32'h1 << (flow_edge - 32), 0, "FLOW_ACTIVE_HI");
    env.registers.teardown_flow(flow_other);
    env.registers.teardown_flow(flow_edge);
    read_expect(REG_TEARDOWN_FLOW, flow_edge, 0, "TEARDOWN_FLOW");
    setup_expect(flow_other, config_at(64, 5, 64'h3), SETUP_OK);

    // A draining flow keeps its range and its number
    drained = config_at(100, 1, 64'h3);
    setup_expect(flow_drained, drained, SETUP_OK);
    send(make_frame(flow_drained, drained.start, 0));
    wait_lanes();
    cycles(20);
    env.result_ready.ready_percent = 0;
    cycles(2);
    env.registers.teardown_start(flow_drained, error);
    read_expect(REG_FLOW_DRAINING_HI, 32'h1 << (flow_drained - 32), 0,
                "FLOW_DRAINING_HI while the abort waits");
    setup_expect(flow_drained, config_at(20, 1, 64'h3), SETUP_BUSY);
    setup_expect(flow_first + 1, config_at(101, 1, 64'h3), SETUP_OVERLAP);
    env.result_ready.ready_percent = 100;
    env.registers.teardown_wait(flow_drained);
    read_expect(REG_TEARDOWN_FLOW, flow_drained, 0, "TEARDOWN_FLOW");
    setup_expect(flow_first + 1, config_at(101, 1, 64'h3), SETUP_OK);

    // A second command while the first is in flight
    settings = config_at(110, 2, 64'h7);
    env.registers.stage(settings);
    void'(env.model.setup(20, settings));
    env.apb.write(REG_CMD, (OP_SETUP << 8) | 20, error);
    ina_report::check(!error, "first of two back-to-back commands refused");
    env.apb.write(REG_CMD, (OP_SETUP << 8) | 21, second_refused);
    do env.apb.read(REG_CMD_STATUS, value, error); while (value[0]);
    if (!second_refused) begin
      ina_report::note("the second command was accepted after the first completed");
      ina_report::check(value[13:8] == 21 && value[18:16] == SETUP_OVERLAP, $sformatf(
                        "CMD_STATUS %08h after the second setup on the same range", value));
    end else begin
      ina_report::check(value[13:8] == 20 && value[18:16] == SETUP_OK, $sformatf(
                        "CMD_STATUS %08h after a refused second command", value));
    end
    read_expect(
        REG_FLOW_ACTIVE_LO,
        (32'h1 << flow_first) | (32'h1 << flow_other) | (32'h1 << 20) | (32'h1 << (flow_first + 1)),
        0, "FLOW_ACTIVE_LO");
    write_expect(REG_INT_STATUS, 32'h7, 0, "INT_STATUS clear");
    read_expect(REG_INT_STATUS, 0, 0, "INT_STATUS after clear");
    expect_irq(0, "with nothing pending");
    env.registers.check_counters();
  endtask

  // Every drop reason, re-sends from both generations, and the counters
  task drops();
    int flow = 9;
    int flow_wide = 17;
    int idle_flow = 30;
    ina_flow_config narrow = config_at(0, 1, 64'h7);
    ina_flow_config wide = config_at(8, 2, 64'h3);
    seq_t s;
    seq_t w;
    ina_frame frame;

    setup_expect(flow, narrow, SETUP_OK);
    setup_expect(flow_wide, wide, SETUP_OK);
    s = narrow.start;
    w = wide.start;

    // A bad frame that would have completed the mask
    send(make_frame(flow, s, 0));
    send(make_frame(flow, s, 1));
    wait_lanes();
    frame = make_frame(flow, s, 2);
    frame.bad = 1;
    send(frame);
    wait_lanes();
    cycles(100);
    ina_report::check(env.scoreboard.matched[0] == 0, "a bad frame completed its slot");
    send(make_frame(flow, s, 2));
    wait_results();

    // Malformed frames, and bad ones that are also malformed
    for (int k = 0; k < 12; k++) begin
      frame = make_frame(flow, s + 1, 0);
      case (k % 6)
        0: frame.beats = 1 + k % 8;
        1: frame.beats = 8;
        2: frame.beats = 10 + k % 3;
        3: frame.flow = 8'(64 + k);
        4: frame.rank = 8'(64 + 16 * k);
        default: begin
          frame.beats = 5;
          frame.bad   = 1;
        end
      endcase
      send(frame);
    end
    wait_lanes();

    // Inactive flow, rank outside the group
    send(make_frame(idle_flow, s, 0));
    send(make_frame(flow, s + 1, 5));
    send(make_frame(flow, s + 1, 63));

    // Duplicate, then a retransmit after completion
    send(make_frame(flow, s + 1, 0), 0);
    wait_lanes();
    send(make_frame(flow, s + 1, 0), 1);
    send(make_frame(flow, s, 1));
    wait_results();

    // Stale at d = -W without a previous result, too new at d = W while active
    send(make_frame(flow, s - 1, 0));
    send(make_frame(flow, s + 3, 0));
    send(make_frame(flow, s + 1, 1));
    wait_lanes();
    send(make_frame(flow, s + 1, 2));
    wait_results();

    // Next generation; retransmits of the previous one are answered from the result memory
    send(make_frame(flow, s + 2, 0));
    wait_lanes();
    send(make_frame(flow, s, 2));
    send(make_frame(flow, s, 0));
    send(make_frame(flow, s - 2, 1));
    send(make_frame(flow, s + 5, 1));
    send(make_frame(flow, s + 4, 1));
    wait_results();
    send(make_frame(flow, s + 2, 1));
    send(make_frame(flow, s + 2, 2));
    wait_results();

    // Fresh slots: before the start, past the first window, far away
    send(make_frame(flow_wide, w - 1, 0));
    send(make_frame(flow_wide, w + 4, 1));
    send(make_frame(flow_wide, w + 7, 1));
    send(make_frame(flow_wide, w + seq_t'(1 << 23), 0));
    send(make_frame(flow_wide, w + 3, 0));
    wait_lanes();
    send(make_frame(flow_wide, w + 3, 1));
    wait_results();

    // Both lanes drop in the same cycle
    for (int k = 0; k < 3; k++) begin
      ina_frame pair[2];
      wait_lanes();
      cycles(4);
      foreach (pair[l]) begin
        pair[l] = make_frame(flow_wide, w + 1, l);
        if (k == 0) pair[l].bad = 1;
        if (k == 1) pair[l].beats = 7;
        if (k == 2) pair[l].flow = 8'(200 + l);
      end
      send(pair[0], 0);
      send(pair[1], 1);
    end
    wait_results();
    cycles(20);
    env.registers.check_counters();
    for (int r = 0; r < int'(DROP_REASONS); r++)
      ina_report::note($sformatf("%s: %0d", drop_reason_name(r), env.model.drops[r]));
  endtask

  // Teardown of half-full slots while other flows run, and reuse of the range
  task teardown();
    int flow_torn = 5;
    int flow_next = 6;
    int flow_queued = 50;
    int flow_after = 51;
    ina_flow_config torn = config_at(64, 3, 64'hF);
    ina_flow_config queued = config_at(80, 1, 64'h3);
    ina_flow_config settings;
    bit accepted;
    seq_t q;

    reserved_flows = '{5: 1, 6: 1, 50: 1, 51: 1};
    add_flow(new_flow_number(), make_config(2, 4));
    add_flow(new_flow_number(), make_config(2, 16));
    setup_expect(flow_torn, torn, SETUP_OK);
    setup_expect(flow_queued, queued, SETUP_OK);

    // Partial slots, some full ones, one slot left fresh
    env.generator.budget   = 64'hFFFF_FFFF;
    env.scoreboard.latency = new("teardown", 128, 0);
    env.generator.running  = 1;
    for (int k = 0; k < 7; k++) begin
      int ranks = k < 2 ? 4 : 1 + $urandom % 3;
      for (int r = 0; r < ranks; r++) send(make_frame(flow_torn, torn.start + seq_t'(k), r));
    end
    wait_lanes_pending();
    cycles(50);
    env.registers.teardown_flow(flow_torn);

    // A new flow on the freed range while the others keep running
    setup_expect(flow_next, torn, SETUP_OK);
    for (int k = 0; k < 8; k++)
      for (int r = 0; r < 4; r++) send(make_frame(flow_next, torn.start + seq_t'(k), r));
    wait_lanes_pending();
    cycles(200);
    env.generator.budget = env.generator.contributions + 1;
    env.drain();
    env.generator.running = 0;

    // An abort and a re-send queued behind a stalled result port
    q = queued.start;
    send(make_frame(flow_queued, q, 0));
    send(make_frame(flow_queued, q, 1));
    wait_results();
    send(make_frame(flow_queued, q + 2, 0));
    wait_lanes();
    cycles(20);
    env.result_ready.ready_percent = 0;
    send(make_frame(flow_queued, q, 1));
    wait_lanes();
    cycles(20);
    env.registers.teardown_start(flow_queued, accepted);
    setup_expect(flow_after, config_at(80, 1, 64'h3), SETUP_OVERLAP);
    cycles(100);
    env.result_ready.ready_percent = 100;
    env.registers.teardown_wait(flow_queued);
    settings = config_at(80, 1, 64'h3);
    setup_expect(flow_after, settings, SETUP_OK);
    for (int k = 0; k < 4; k++)
      for (int r = 0; r < 2; r++) send(make_frame(flow_after, settings.start + seq_t'(k), r));
    wait_results();
    cycles(20);
    env.registers.check_counters();
  endtask

  // Directed frames sent while the generator keeps the lanes busy
  task wait_lanes_pending();
    while (!env.lanes[0].directed_idle() || !env.lanes[1].directed_idle()) cycles(1);
  endtask

  // Loss, bad frames, duplicates and malformed frames on both lanes
  task loss();
    int unsigned groups [6] = '{2, 3, 4, 8, 16, 5};
    int unsigned budget;
    if (!$value$plusargs("contributions=%d", budget)) budget = 3000;
    foreach (groups[i]) add_flow(new_flow_number(), make_config(1 + $urandom % 3, groups[i]));
    env.model.resend_optional = 1;
    env.generator.result_loss_percent = 4;
    env.generator.bad_percent = 3;
    env.generator.duplicate_percent = 3;
    env.generator.malformed_percent = 2;
    env.generator.retransmit_timeout = 800;
    foreach (env.lanes[l]) begin
      env.lanes[l].gap_percent   = 10;
      env.lanes[l].stall_percent = 3;
    end
    run_generator(budget, "loss", 128, 0, 0);
    ina_report::check(env.generator.finished(), "some worker lacks a result");
    ina_report::note($sformatf(
                     "%0d retransmissions, %0d re-sends seen",
                     env.generator.retransmissions,
                     env.monitor.packets_seen[1]
                     ));
    cycles(20);
    env.registers.check_counters();
  endtask

  // A lost multicast in a 64-worker group while other flows run at rate
  task storm();
    int flow_wide = new_flow_number();
    ina_flow_config wide;
    int ranks[$];
    wide = make_config(1, 64);
    add_flow(flow_wide, wide, 0);
    add_flow(new_flow_number(), make_config(2, 2));
    add_flow(new_flow_number(), make_config(2, 8));
    env.model.resend_optional = 1;
    env.scoreboard.latency = new("storm", 128, 1);
    env.generator.budget = 64'hFFFF_FFFF;
    env.generator.running = 1;
    for (int round = 0; round < 3; round++) begin
      seq_t seq = wide.start + seq_t'(round);
      for (int r = 0; r < 64; r++) send(make_frame(flow_wide, seq, r));
      wait_lanes_pending();
      cycles(60);
      for (int r = 0; r < 64; r++) ranks.push_back(r);
      ranks.shuffle();
      foreach (ranks[i]) send(make_frame(flow_wide, seq, ranks[i]));
      ranks.delete();
      wait_lanes_pending();
      cycles(100);
    end
    env.generator.budget = env.generator.contributions + 1;
    env.drain();
    env.generator.running = 0;
    env.scoreboard.latency.report();
    ina_report::note($sformatf("%0d of 192 re-sends seen", env.monitor.packets_seen[1]));
    cycles(20);
    env.registers.check_counters();
  endtask

  // Random result backpressure, then a retransmit that meets its completing contribution
  task backpressure();
    int flows[$];
    int unsigned budget;
    ina_frame pair[2];
    seq_t seq;
    if (!$value$plusargs("contributions=%d", budget)) budget = 2000;
    for (int i = 0; i < 6; i++) begin
      flows.push_back(new_flow_number());
      add_flow(flows[i], make_config(2, i < 3 ? 2 : 2 + $urandom % 20));
    end
    env.result_ready.ready_percent = 40 + $urandom % 40;
    ina_report::note($sformatf("result tready high %0d%% of cycles", env.result_ready.ready_percent
                     ));
    run_generator(budget, "backpressure", 128, 0, 1);
    check_ready(0);

    // Fill the result queue with the port stalled
    env.result_ready.ready_percent = 0;
    for (int i = 0; i < 3; i++) begin
      int flow = flows[i];
      for (int k = 0; k < 2; k++) begin
        seq = env.generator.flows[flow].next_seq[0] + seq_t'(k);
        send(make_frame(flow, seq, 0), 0);
        send(make_frame(flow, seq, 1), 1);
      end
    end
    wait_lanes_pending();
    cycles(40);
    seq = env.generator.flows[flows[3]].next_seq[0];
    for (int r = 0; r < int'(RANKS); r++)
      if (configs[flows[3]].mask[r] && r != 0) send(make_frame(flows[3], seq, r), 0);
    wait_lanes_pending();
    cycles(40);

    // Completing contribution on lane 0 and a retransmit of another rank on lane 1
    pair[0] = make_frame(flows[3], seq, 0);
    for (int r = 1; r < int'(RANKS); r++)
      if (configs[flows[3]].mask[r]) begin
        pair[1] = make_frame(flows[3], seq, r);
        break;
      end
    send(pair[0], 0);
    send(pair[1], 1);
    wait_lanes_pending();
    ina_report::note($sformatf(
                     "completing contribution and retransmit ended in cycles %0d and %0d",
                     env.monitor.last_end_cycle[0],
                     env.monitor.last_end_cycle[1]
                     ));
    cycles(300);
    env.result_ready.ready_percent = 100;
    wait_results();
    cycles(20);
    env.registers.check_counters();
  endtask

  // Reset in mid-traffic, ports checked in reset, accesses right after it
  task reset();
    int unsigned rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
    for (int round = 0; round < int'(rounds); round++) begin
      int unsigned offset = $urandom % 4;
      ina_frame early;
      bit error;
      bit [31:0] value;
      for (int i = 0; i < 4; i++)
      add_flow(new_flow_number(), make_config(1 + $urandom % 3, 2 + $urandom % 30));
      env.generator.budget   = 64'hFFFF_FFFF;
      env.scoreboard.latency = null;
      env.generator.running  = 1;
      cycles(500 + $urandom % 1500);

      // Reset asserted on a falling edge in mid-traffic
      env.generator.running = 0;
      env.generator.flows.delete();
      env.generator.extra.delete();
      foreach (env.lanes[l]) begin
        env.lanes[l].pending.delete();
        env.lanes[l].abort_frame = 1;
      end
      env.reset_port.rst_n = 1'b0;
      env.monitor.flush();
      for (int k = 0; k < 5; k++) begin
        cycles(1);
        check_ports_in_reset($sformatf("cycle %0d of reset", k));
      end
      env.model.reset();
      env.model.clear_drops();
      env.scoreboard.clear();
      env.registers.clear_baseline();
      configs.delete();
      next_base = 0;

      // A frame waits from the release on, and an APB read starts 0 to 3 cycles after it
      early = make_frame(new_flow_number(), 0, 0);
      env.reset_port.rst_n = 1'b1;
      send(early, round % 2);
      cycles(1);
      check_ports_in_reset("first cycle after the release");
      repeat (offset) cycles(1);
      env.apb.read(REG_ID, value, error);
      ina_report::check(value == ID_VALUE && !error, $sformatf(
                        "ID read %0d cycles after reset gave %08h pslverr %0d", offset, value, error
                        ));
      wait_lanes();
      ina_report::check(env.lanes[round%2].frames_sent != 0, "frame after reset not taken");

      // Traffic again on new flows
      for (int i = 0; i < 3; i++)
      add_flow(new_flow_number(), make_config(1 + $urandom % 3, 2 + $urandom % 30));
      run_generator(600, $sformatf("after reset %0d", round), 128, 0, 0);
      cycles(20);
      env.registers.check_counters();
    end
  endtask

  task check_ports_in_reset(string when);
    ina_report::check(
        env.lane_ports[0].tready === 1'b0 && env.lane_ports[1].tready === 1'b0 &&
                      env.result_port.tvalid === 1'b0 && env.control_port.pready === 1'b0 &&
                      env.control_port.irq === 1'b0,
        $sformatf(
        "%s: tready %b %b, result tvalid %b, pready %b, irq %b",
        when,
        env.lane_ports[0].tready,
        env.lane_ports[1].tready,
        env.result_port.tvalid,
        env.control_port.pready,
        env.control_port.irq
        ));
  endtask
endclass
