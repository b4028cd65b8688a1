// Register map and command sequences of the control port

localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_VERSION = 12'h004;
localparam bit [11:0] REG_PARAMS = 12'h008;
localparam bit [11:0] REG_CFG_BASE = 12'h010;
localparam bit [11:0] REG_CFG_LOG2_WINDOW = 12'h014;
localparam bit [11:0] REG_CFG_MASK_LO = 12'h018;
localparam bit [11:0] REG_CFG_MASK_HI = 12'h01C;
localparam bit [11:0] REG_CFG_GROUP_TAG = 12'h020;
localparam bit [11:0] REG_CFG_START = 12'h024;
localparam bit [11:0] REG_CMD = 12'h030;
localparam bit [11:0] REG_CMD_STATUS = 12'h034;
localparam bit [11:0] REG_FLOW_ACTIVE_LO = 12'h040;
localparam bit [11:0] REG_FLOW_ACTIVE_HI = 12'h044;
localparam bit [11:0] REG_FLOW_DRAINING_LO = 12'h048;
localparam bit [11:0] REG_FLOW_DRAINING_HI = 12'h04C;
localparam bit [11:0] REG_TEARDOWN_FLOW = 12'h050;
localparam bit [11:0] REG_INT_STATUS = 12'h060;
localparam bit [11:0] REG_INT_ENABLE = 12'h064;
localparam bit [11:0] REG_CNT_CLEAR = 12'h080;
localparam bit [11:0] REG_CNT_BASE = 12'h100;

localparam bit [31:0] ID_VALUE = 32'h494E_4100;
localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
localparam bit [31:0] PARAMS_VALUE = 32'h4040_8040;

localparam int unsigned OP_SETUP = 1;
localparam int unsigned OP_TEARDOWN = 2;
localparam bit [31:0] INT_OP_DONE = 32'h1;
localparam bit [31:0] INT_OP_ERROR = 32'h2;
localparam bit [31:0] INT_TEARDOWN_DONE = 32'h4;

localparam int unsigned COUNTERS = 12;
localparam int unsigned COUNTER_RESULT = 8;
localparam int unsigned COUNTER_ABORTED = 9;
localparam int unsigned COUNTER_RESEND = 10;
localparam int unsigned COUNTER_INVALID = 11;

class ina_registers;
  ina_apb_driver apb;
  ina_model model;
  ina_port_monitor monitor;
  ina_scoreboard scoreboard;
  int unsigned command_timeout = 1000;
  int unsigned drain_timeout = 20000;

  // Packets sent since the counters were last cleared
  longint unsigned packets_at_clear[3];
  longint unsigned invalid_at_clear;

  function new(ina_apb_driver apb, ina_model model, ina_port_monitor monitor,
               ina_scoreboard scoreboard);
    this.apb = apb;
    this.model = model;
    this.monitor = monitor;
    this.scoreboard = scoreboard;
  endfunction

  // Every transfer of the layer, so that the control port can time it
  virtual task access (input bit write, input bit [11:0] address, input bit [31:0] write_data,
                       input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    apb.access(write, address, write_data, strobe, read_data, error);
  endtask

  task write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit error;
    access (1'b1, address, data, strobe, unused, error);
    ina_report::check(
        !error, $sformatf(
        "APB write %03h = %08h strobe %04b answered with pslverr", address, data, strobe));
  endtask

  task read(input bit [11:0] address, output bit [31:0] data);
    bit error;
    access (1'b0, address, 32'h0, 4'h0, data, error);
    ina_report::check(!error, $sformatf("APB read %03h answered with pslverr", address));
  endtask

  task expect_read(bit [11:0] address, bit [31:0] expected, string name);
    bit [31:0] value;
    read(address, value);
    ina_report::check(value == expected, $sformatf(
                      "%s reads %08h, expected %08h", name, value, expected));
  endtask

  task stage(ina_flow_config settings);
    write(REG_CFG_BASE, settings.base);
    write(REG_CFG_LOG2_WINDOW, settings.log2_window);
    write(REG_CFG_MASK_LO, settings.mask[31:0]);
    write(REG_CFG_MASK_HI, settings.mask[63:32]);
    write(REG_CFG_GROUP_TAG, settings.group_tag);
    write(REG_CFG_START, settings.start);
  endtask

  // One op: the CMD write, then CMD_STATUS until busy clears
  task command(input int unsigned op, input int flow, output int unsigned status);
    bit [31:0] value;
    int unsigned polls = 0;
    write(REG_CMD, (op << 8) | flow);
    do begin
      read(REG_CMD_STATUS, value);
      polls++;
    end while (value[0] && polls < command_timeout);
    ina_report::check(!value[0], $sformatf(
                      "op %0d on flow %0d still busy after %0d polls", op, flow, polls));
    ina_report::check(value[5:4] == op && value[13:8] == flow, $sformatf(
                      "CMD_STATUS %08h names op %0d flow %0d, expected op %0d flow %0d",
                      value,
                      value[5:4],
                      value[13:8],
                      op,
                      flow
                      ));
    status = value[18:16];
  endtask

  // The op interrupt of the latest command, cleared after the check
  task check_op_interrupt(bit ok, string what);
    bit [31:0] value;
    read(REG_INT_STATUS, value);
    ina_report::check(
        value[1:0] == (ok ? 2'b01 : 2'b10), $sformatf(
        "INT_STATUS %08h after %s, expected op_%s only", value, what, ok ? "done" : "error"));
    write(REG_INT_STATUS, INT_OP_DONE | INT_OP_ERROR);
  endtask

  task setup_flow(input int flow, input ina_flow_config settings, output setup_status_e status);
    setup_status_e expected;
    int unsigned   code;
    stage(settings);
    expected = model.setup(flow, settings);
    command(OP_SETUP, flow, code);
    status = setup_status_e'(code);
    ina_report::check(code == int'(expected), $sformatf(
                      "setup of flow %0d (%s) gave status %0d, expected %0d (%s)",
                      flow,
                      settings.describe(),
                      code,
                      int'(expected),
                      expected.name()
                      ));
    check_op_interrupt(expected == SETUP_OK, $sformatf("setup of flow %0d", flow));
  endtask

  // Teardown at this point of the commit order; the flow must be quiet
  task teardown_start(input int flow, output bit accepted);
    int unsigned code;
    accepted = model.teardown(flow, tb_cycle);
    command(OP_TEARDOWN, flow, code);
    ina_report::check(code == (accepted ? 0 : int'(SETUP_STATE)), $sformatf(
                      "teardown of flow %0d gave status %0d, expected %0d",
                      flow,
                      code,
                      accepted ? 0 : int'(SETUP_STATE)
                      ));
    check_op_interrupt(accepted, $sformatf("teardown of flow %0d", flow));
  endtask

  function bit [31:0] flow_bit_word(int flow);
    return 32'h1 << (flow % 32);
  endfunction

  task flow_state(input int flow, output bit active, output bit draining);
    bit [31:0] value;
    read(flow < 32 ? REG_FLOW_ACTIVE_LO : REG_FLOW_ACTIVE_HI, value);
    active = (value & flow_bit_word(flow)) != 0;
    read(flow < 32 ? REG_FLOW_DRAINING_LO : REG_FLOW_DRAINING_HI, value);
    draining = (value & flow_bit_word(flow)) != 0;
  endtask

  task teardown_wait(int flow);
    bit active;
    bit draining;
    bit [31:0] value;
    int unsigned polls = 0;
    do begin
      flow_state(flow, active, draining);
      polls++;
    end while ((active || draining) && polls < drain_timeout);
    ina_report::check(!active && !draining, $sformatf(
                      "flow %0d did not drain after %0d polls", flow, polls));
    model.teardown_done(flow);
    read(REG_INT_STATUS, value);
    ina_report::check(value[2], $sformatf(
                      "INT_STATUS %08h lacks teardown_done for flow %0d", value, flow));
    write(REG_INT_STATUS, INT_TEARDOWN_DONE);
  endtask

  task teardown_flow(int flow);
    bit accepted;
    teardown_start(flow, accepted);
    if (accepted) teardown_wait(flow);
  endtask

  task clear_counters();
    write(REG_CNT_CLEAR, 32'hFFF);
    model.clear_drops();
    clear_baseline();
  endtask

  // Counters start again from zero after a reset or a clear
  function void clear_baseline();
    foreach (packets_at_clear[k]) packets_at_clear[k] = monitor.packets_seen[k];
    invalid_at_clear = monitor.invalid_seen;
  endfunction

  // Every counter against the model and the monitor, once traffic has settled
  task check_counters();
    for (int n = 0; n < int'(COUNTERS); n++) begin
      bit [31:0] value;
      longint unsigned expected;
      if (n < int'(DROP_REASONS)) expected = model.drops[n];
      if (n == int'(DROP_RESEND_FULL) && model.resend_optional)
        expected = scoreboard.optional_outstanding;
      if (n == int'(COUNTER_RESULT)) expected = monitor.packets_seen[0] - packets_at_clear[0];
      if (n == int'(COUNTER_RESEND)) expected = monitor.packets_seen[1] - packets_at_clear[1];
      if (n == int'(COUNTER_ABORTED)) expected = monitor.packets_seen[2] - packets_at_clear[2];
      if (n == int'(COUNTER_INVALID)) expected = monitor.invalid_seen - invalid_at_clear;
      read(REG_CNT_BASE + 12'(4 * n), value);
      ina_report::check(value == 32'(expected), $sformatf(
                        "counter %0d reads %0d, expected %0d", n, value, expected));
    end
  endtask
endclass
