// Control port at register level: strobes, timed accesses, commands and the interrupt line

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_WO
} register_access_e;

localparam int unsigned INT_BIT_OP_DONE = 0;
localparam int unsigned INT_BIT_OP_ERROR = 1;
localparam int unsigned INT_BIT_TEARDOWN_DONE = 2;

class ina_register_entry;
  bit [11:0] address;
  string name;
  register_access_e access;
  bit [31:0] reset_value;
  bit [31:0] field_mask;

  function new(bit [11:0] address, string name, register_access_e access, bit [31:0] reset_value,
               bit [31:0] field_mask);
    this.address = address;
    this.name = name;
    this.access = access;
    this.reset_value = reset_value;
    this.field_mask = field_mask;
  endfunction
endclass

// Register map as specified
class ina_register_map;
  ina_register_entry entries[$];

  function new();
    add(REG_ID, "ID", ACCESS_RO, ID_VALUE, '1);
    add(REG_VERSION, "VERSION", ACCESS_RO, VERSION_VALUE, '1);
    add(REG_PARAMS, "PARAMS", ACCESS_RO, PARAMS_VALUE, '1);
    add(REG_CFG_BASE, "CFG_BASE", ACCESS_RW, 0, 32'h0000_007F);
    add(REG_CFG_LOG2_WINDOW, "CFG_LOG2_WINDOW", ACCESS_RW, 0, 32'h0000_0007);
    add(REG_CFG_MASK_LO, "CFG_MASK_LO", ACCESS_RW, 0, 32'hFFFF_FFFF);
    add(REG_CFG_MASK_HI, "CFG_MASK_HI", ACCESS_RW, 0, 32'hFFFF_FFFF);
    add(REG_CFG_GROUP_TAG, "CFG_GROUP_TAG", ACCESS_RW, 0, 32'h0000_00FF);
    add(REG_CFG_START, "CFG_START", ACCESS_RW, 0, 32'h00FF_FFFF);
    add(REG_CMD, "CMD", ACCESS_WO, 0, 32'h0000_033F);
    add(REG_CMD_STATUS, "CMD_STATUS", ACCESS_RO, 0, 32'h0007_3F31);
    add(REG_FLOW_ACTIVE_LO, "FLOW_ACTIVE_LO", ACCESS_RO, 0, '1);
    add(REG_FLOW_ACTIVE_HI, "FLOW_ACTIVE_HI", ACCESS_RO, 0, '1);
    add(REG_FLOW_DRAINING_LO, "FLOW_DRAINING_LO", ACCESS_RO, 0, '1);
    add(REG_FLOW_DRAINING_HI, "FLOW_DRAINING_HI", ACCESS_RO, 0, '1);
    add(REG_TEARDOWN_FLOW, "TEARDOWN_FLOW", ACCESS_RO, 0, 32'h0000_003F);
    add(REG_INT_STATUS, "INT_STATUS", ACCESS_W1C, 0, 32'h0000_0007);
    add(REG_INT_ENABLE, "INT_ENABLE", ACCESS_RW, 0, 32'h0000_0007);
    add(REG_CNT_CLEAR, "CNT_CLEAR", ACCESS_WO, 0, 32'h0000_0FFF);
    for (int n = 0; n < int'(COUNTERS); n++) add(REG_CNT_BASE + 12'(4 * n), $sformatf("CNT_%0d", n), ACCESS_RO, 0, '1);
  endfunction

  function void add(bit [11:0] address, string name, register_access_e access, bit [31:0] reset_value,
                    bit [31:0] field_mask);
    ina_register_entry entry = new(address, name, access, reset_value, field_mask);
    entries.push_back(entry);
  endfunction

  function ina_register_entry find(bit [11:0] address);
    foreach (entries[i]) if (entries[i].address == {address[11:2], 2'b00}) return entries[i];
    return null;
  endfunction
endclass

function automatic bit [31:0] strobe_merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strobe);
  bit [31:0] merged = old_value;
  for (int b = 0; b < 4; b++) if (strobe[b]) merged[b*8+:8] = new_value[b*8+:8];
  return merged;
endfunction

function automatic string status_name(int unsigned code);
  setup_status_e status;
  if (code > int'(SETUP_STATE)) return $sformatf("code %0d", code);
  status = setup_status_e'(code);
  return status.name();
endfunction

// The control tests keep their own scoreboard and counts, so this register layer has no
// monitor or scoreboard, and never checks the counters itself.
class ina_ctrl_port extends ina_registers;
  localparam int unsigned WAIT_LIMIT = 16;

  virtual ina_apb_if vif;
  ina_register_map map;
  int unsigned poll_limit = 4000;

  // Interrupt line, sampled on every rising edge, and the number of that edge
  longint unsigned irq_rises[$];
  bit irq_level;
  longint unsigned last_edge;

  function new(virtual ina_apb_if vif, ina_model model);
    super.new(null, model, null, null);
    this.vif = vif;
    apb = new(vif);
    apb.wait_limit = WAIT_LIMIT;
    apb.expect_no_wait = 1;
    apb.read_noise = 1;
    map = new();
  endfunction

  task watch_irq();
    forever begin
      @(posedge vif.clk);
      last_edge = tb_cycle;
      if (vif.irq === 1'b1 && !irq_level) irq_rises.push_back(tb_cycle);
      irq_level = vif.irq === 1'b1;
    end
  endtask

  function longint unsigned irq_rise_after(longint unsigned cycle);
    foreach (irq_rises[i]) if (irq_rises[i] > cycle) return irq_rises[i];
    return 0;
  endfunction

  task write_refused(bit [11:0] address, bit [31:0] data, bit [3:0] strobe, string what);
    bit [31:0] unused;
    bit error;
    access (1'b1, address, data, strobe, unused, error);
    ina_report::check(error, $sformatf(
                      "%s: write %03h = %08h strobe %04b accepted, expected pslverr", what, address, data, strobe));
  endtask

  task read_check(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    read(address, value);
    ina_report::check(value == expected, $sformatf("%s: %03h reads %08h, expected %08h", what, address, value, expected
                      ));
  endtask

  task read_refused(bit [11:0] address, string what);
    bit [31:0] value;
    bit error;
    access (1'b0, address, 32'h0, 4'h0, value, error);
    ina_report::check(
        error && value == 0, $sformatf(
        "%s: read of %03h gave pslverr %0d data %08h, expected pslverr and zero", what, address, error, value));
  endtask

  // Called on a falling edge, returns on the falling edge from which an access
  // has its access phase on rising edge number cycle
  task align_access(longint unsigned cycle);
    if (cycle == last_edge + 2) return;
    if (cycle < last_edge + 2) begin
      ina_report::fail($sformatf("access wanted at cycle %0d, too late after cycle %0d", cycle, last_edge));
      return;
    end
    forever begin
      @(posedge vif.clk);
      if (tb_cycle + 2 == cycle) break;
    end
    @(negedge vif.clk);
  endtask

  task command_write(input int unsigned op, input int flow, output bit error);
    bit [31:0] unused;
    access (1'b1, REG_CMD, (op << 8) | (flow & 32'h3F), 4'hF, unused, error);
  endtask

  // CMD_STATUS until busy clears
  task wait_idle(output bit [31:0] value);
    int unsigned polls = 0;
    do begin
      read(REG_CMD_STATUS, value);
      polls++;
    end while (value[0] && polls < poll_limit);
    if (value[0]) ina_report::fail($sformatf("command port still busy after %0d polls", polls));
  endtask

  // One op from its CMD write to its outcome; the model follows accepted setups
  task setup(input int flow, input ina_flow_config settings, output int unsigned code);
    bit error;
    bit [31:0] value;
    int unsigned expected;
    stage(settings);
    command_write(1, flow, error);
    if (error) begin
      ina_report::fail($sformatf("setup CMD write for flow %0d refused with pslverr", flow));
      code = '1;
      return;
    end
    expected = int'(model.setup(flow, settings));
    wait_idle(value);
    code = value[18:16];
    ina_report::check(
        value[5:4] == 1 && value[13:8] == flow, $sformatf(
        "CMD_STATUS %08h after setup of flow %0d names op %0d flow %0d", value, flow, value[5:4], value[13:8]));
    ina_report::check(code == expected, $sformatf(
                      "setup of flow %0d (%s) gave %s, the model %s",
                      flow,
                      settings.describe(),
                      status_name(
                          code
                      ),
                      status_name(
                          expected
                      )
                      ));
  endtask

  task setup_ok(int flow, ina_flow_config settings);
    int unsigned code;
    setup(flow, settings, code);
    if (code != SETUP_OK)
      ina_report::fail($sformatf("setup of flow %0d (%s) refused with %s", flow, settings.describe(), status_name(code)
                       ));
  endtask

  // The flow must have no frame between the lanes and its commit
  task teardown(input int flow, output int unsigned code);
    bit error;
    bit [31:0] value;
    int unsigned expected;
    command_write(2, flow, error);
    if (error) begin
      ina_report::fail($sformatf("teardown CMD write for flow %0d refused with pslverr", flow));
      code = '1;
      return;
    end
    expected = model.teardown(flow, tb_cycle) ? SETUP_OK : SETUP_STATE;
    wait_idle(value);
    code = value[18:16];
    ina_report::check(
        value[5:4] == 2 && value[13:8] == flow, $sformatf(
        "CMD_STATUS %08h after teardown of flow %0d names op %0d flow %0d", value, flow, value[5:4], value[13:8]));
    ina_report::check(code == expected, $sformatf(
                      "teardown of flow %0d gave %s, expected %s", flow, status_name(code), status_name(expected)));
  endtask

  task flow_bits(output bit [63:0] active, output bit [63:0] draining);
    bit [31:0] low;
    bit [31:0] high;
    read(REG_FLOW_ACTIVE_LO, low);
    read(REG_FLOW_ACTIVE_HI, high);
    active = {high, low};
    read(REG_FLOW_DRAINING_LO, low);
    read(REG_FLOW_DRAINING_HI, high);
    draining = {high, low};
  endtask

  // Both flow bitmaps against the model
  task check_flow_bits(string when);
    bit [63:0] active;
    bit [63:0] draining;
    bit [63:0] model_active = '0;
    bit [63:0] model_draining = '0;
    flow_bits(active, draining);
    for (int f = 0; f < int'(FLOWS); f++) begin
      model_active[f]   = model.flow_state[f] == FLOW_ACTIVE;
      model_draining[f] = model.flow_state[f] == FLOW_DRAINING;
    end
    ina_report::check(active == model_active && draining == model_draining, $sformatf(
                      "%s: flows active %016h draining %016h, model %016h and %016h",
                      when,
                      active,
                      draining,
                      model_active,
                      model_draining
                      ));
  endtask

  // Polls until the flow is neither active nor draining, then lets the model free its slots
  task wait_drained(input int flow, input int unsigned limit, output bit done);
    bit [63:0] active;
    bit [63:0] draining;
    longint unsigned start = tb_cycle;
    done = 0;
    while (tb_cycle - start < limit) begin
      flow_bits(active, draining);
      if (!active[flow] && !draining[flow]) begin
        done = 1;
        break;
      end
    end
    if (!done) begin
      ina_report::fail($sformatf("flow %0d still %s after %0d cycles", flow, active[flow] ? "active" : "draining", limit
                       ));
      return;
    end
    model.teardown_done(flow);
  endtask

  task read_counters(output bit [31:0] values[COUNTERS]);
    foreach (values[n]) read(REG_CNT_BASE + 12'(4 * n), values[n]);
  endtask
endclass
