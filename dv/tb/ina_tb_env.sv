// Testbench environment: components, reset, flow control through the registers

class ina_env;
  virtual ina_axis_in_if lane_ports[2];
  virtual ina_axis_out_if result_port;
  virtual ina_apb_if control_port;
  virtual ina_reset_if reset_port;

  ina_lane_driver lanes[2];
  ina_ready_driver result_ready;
  ina_apb_driver apb;
  ina_port_monitor monitor;
  ina_model model;
  ina_scoreboard scoreboard;
  ina_worker_generator generator;
  ina_registers registers;
  ina_coverage coverage;
  int dump_file;

  function new(virtual ina_axis_in_if lane0, virtual ina_axis_in_if lane1,
               virtual ina_axis_out_if result_port, virtual ina_apb_if control_port,
               virtual ina_reset_if reset_port);
    lane_ports[0] = lane0;
    lane_ports[1] = lane1;
    this.result_port = result_port;
    this.control_port = control_port;
    this.reset_port = reset_port;
    lanes[0] = new(lane0, 0);
    lanes[1] = new(lane1, 1);
    result_ready = new(result_port);
    apb = new(control_port);
    model = new();
    scoreboard = new();
    model.scoreboard = scoreboard;
    monitor = new(lane0, lane1, result_port);
    monitor.model = model;
    monitor.scoreboard = scoreboard;
    generator = new();
    scoreboard.listeners.push_back(generator.listener);
    lanes[0].source = generator;
    lanes[1].source = generator;
    registers = new(apb, model, monitor, scoreboard);
    coverage = new(lane0, lane1, result_port, control_port, reset_port, model);
    monitor.commit_listeners.push_back(coverage);
  endfunction

  // Another generator in place of the default one, also as result listener
  function void use_generator(ina_worker_generator replacement);
    ina_packet_listener kept[$];
    foreach (scoreboard.listeners[i]) begin
      if (scoreboard.listeners[i] != generator.listener) kept.push_back(scoreboard.listeners[i]);
    end
    scoreboard.listeners = kept;
    scoreboard.listeners.push_back(replacement.listener);
    generator = replacement;
    lanes[0].source = replacement;
    lanes[1].source = replacement;
  endfunction

  function void open_dump(string path);
    dump_file = $fopen(path, "w");
    if (dump_file == 0) begin
      ina_report::fail($sformatf("cannot open dump file %s", path));
      return;
    end
    model.dump_file = dump_file;
    scoreboard.dump_file = dump_file;
  endfunction

  function void close_dump();
    if (dump_file != 0) $fclose(dump_file);
    dump_file = 0;
    model.dump_file = 0;
    scoreboard.dump_file = 0;
  endfunction

  task start();
    apb.drive_idle();
    fork
      lanes[0].run();
      lanes[1].run();
      result_ready.run();
      monitor.run();
      coverage.run();
    join_none
  endtask

  task cycles(int unsigned count);
    repeat (count) @(negedge result_port.clk);
  endtask

  function bit lanes_idle();
    return lanes[0].idle() && lanes[1].idle();
  endfunction

  // Wait until every frame is sent and every expected packet has left
  task drain(int unsigned settle = 200);
    while (!(lanes_idle() && (!generator.running || generator.sending_done()))) cycles(1);
    while (!scoreboard.idle() || !generator_finished()) cycles(1);
    cycles(settle);
  endtask

  function bit generator_finished();
    return !generator.running || generator.finished();
  endfunction

  // Flow configuration in one place for every test
  task setup_flow(int flow, ina_flow_config settings, bit expect_ok = 1);
    setup_status_e status;
    registers.setup_flow(flow, settings, status);
    if (expect_ok && status != SETUP_OK)
      ina_report::fail(
          $sformatf(
          "setup of flow %0d (%s) refused with %s", flow, settings.describe(), status.name()));
  endtask

  task teardown_flow(int flow);
    registers.teardown_flow(flow);
  endtask

  task check_counters();
    registers.check_counters();
  endtask
endclass
