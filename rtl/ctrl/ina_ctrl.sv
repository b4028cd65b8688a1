// Control port: registers, flow commands, interrupt and counters
//
// An APB4 slave with no wait states. We decode the address and register the
// read data in the setup phase, so the access phase only applies the write and
// returns flops. A command write copies the staging registers into an op
// request for the commit unit, and the port stays busy until the op response.

// Slang is told to accept the unused pprot port here, because its waiver has
// no narrower scope that the formatter keeps. Verilator still reports any
// other unused port of this module.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module ina_ctrl
  import ina_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // APB4 slave
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic            [APB_DATA_W-1:0] pwdata,
    input  logic            [APB_STRB_W-1:0] pstrb,
    // The protection type is ignored, and the low address bits select no byte
    // because every register is a whole word.
    // verilator lint_off UNUSEDSIGNAL
    input  logic            [APB_ADDR_W-1:0] paddr,
    input  logic            [APB_PROT_W-1:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             pready,
    output logic            [APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    output logic                             irq,
    // Flow ops
    output logic                             ctrl_commit_op_valid,
    output ina_op_req_t                      ctrl_commit_op,
    input  logic                             commit_ctrl_op_ready,
    input  logic                             commit_ctrl_op_resp_valid,
    input  ina_op_resp_t                     commit_ctrl_op_resp,
    input  logic                             commit_ctrl_teardown_done_valid,
    input  logic            [    FLOW_W-1:0] commit_ctrl_teardown_done_flow,
    input  ina_flow_state_e [ NUM_FLOWS-1:0] commit_ctrl_flow_state,
    // Counter events
    input  logic            [ NUM_LANES-1:0] ingress_ctrl_drop_valid,
    input  ina_drop_e       [ NUM_LANES-1:0] ingress_ctrl_drop,
    input  logic                             commit_ctrl_drop_valid,
    input  ina_drop_e                        commit_ctrl_drop,
    input  ina_send_event_t                  egress_ctrl_event
);

  localparam int unsigned ADDR_W = APB_ADDR_W;
  localparam int unsigned REG_W = APB_DATA_W;
  localparam int unsigned REG_BYTES = REG_W / 8;
  localparam int unsigned WORD_ADDR_W = ADDR_W - 2;
  localparam int unsigned NUM_COUNTERS = 12;
  localparam int unsigned COUNTER_IDX_W = $clog2(NUM_COUNTERS);

  // Register offsets
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_PARAMS = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_CFG_BASE = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_CFG_LOG2_WINDOW = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_CFG_MASK_LO = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_CFG_MASK_HI = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_CFG_GROUP_TAG = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_CFG_START = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_CMD = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_CMD_STATUS = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_FLOW_ACTIVE_LO = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_FLOW_ACTIVE_HI = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_FLOW_DRAINING_LO = 12'h048;
  localparam logic [ADDR_W-1:0] ADDR_FLOW_DRAINING_HI = 12'h04C;
  localparam logic [ADDR_W-1:0] ADDR_TEARDOWN_FLOW = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_INT_STATUS = 12'h060;
  localparam logic [ADDR_W-1:0] ADDR_INT_ENABLE = 12'h064;
  localparam logic [ADDR_W-1:0] ADDR_CNT_CLEAR = 12'h080;
  localparam logic [ADDR_W-1:0] ADDR_CNT_BASE = 12'h100;

  // Constant registers
  localparam logic [REG_W-1:0] ID_VALUE = 32'h494E_4100;
  localparam logic [REG_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned PARAMS_FIELD_W = 8;
  localparam logic [REG_W-1:0] PARAMS_VALUE = {
    PARAMS_FIELD_W'(NUM_ELEMS),
    PARAMS_FIELD_W'(MAX_WORKERS),
    PARAMS_FIELD_W'(NUM_SLOTS),
    PARAMS_FIELD_W'(NUM_FLOWS)
  };

  // Field positions
  localparam int unsigned CMD_FLOW_LSB = 0;
  localparam int unsigned CMD_OP_LSB = 8;
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_OP_LSB = 4;
  localparam int unsigned STATUS_FLOW_LSB = 8;
  localparam int unsigned STATUS_CODE_LSB = 16;
  localparam int unsigned OP_W = $bits(ina_op_e);
  localparam int unsigned OP_STATUS_W = $bits(ina_op_status_e);

  // Interrupt sources
  localparam int unsigned INT_OP_DONE = 0;
  localparam int unsigned INT_OP_ERROR = 1;
  localparam int unsigned INT_TEARDOWN_DONE = 2;
  localparam int unsigned INT_W = 3;

  // Widest write-one-to-clear register
  localparam int unsigned W1C_W = NUM_COUNTERS;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_PARAMS,
    SEL_CFG_BASE,
    SEL_CFG_LOG2_WINDOW,
    SEL_CFG_MASK_LO,
    SEL_CFG_MASK_HI,
    SEL_CFG_GROUP_TAG,
    SEL_CFG_START,
    SEL_CMD,
    SEL_CMD_STATUS,
    SEL_FLOW_ACTIVE_LO,
    SEL_FLOW_ACTIVE_HI,
    SEL_FLOW_DRAINING_LO,
    SEL_FLOW_DRAINING_HI,
    SEL_TEARDOWN_FLOW,
    SEL_INT_STATUS,
    SEL_INT_ENABLE,
    SEL_CNT_CLEAR,
    SEL_COUNTER
  } reg_sel_e;

  // Setup phase decode
  logic                                         apb_capture_s0;
  reg_sel_e                                     apb_sel_s0;
  logic          [  WORD_ADDR_W-1:0]            apb_counter_word_s0;
  logic          [COUNTER_IDX_W-1:0]            apb_counter_idx_s0;
  logic                                         apb_read_only_s0;
  logic                                         apb_cmd_op_ok_s0;
  logic                                         apb_error_s0;
  logic          [        REG_W-1:0]            apb_counter_data_s0;
  logic          [        REG_W-1:0]            apb_read_data_s0;

  // Access phase
  logic                                         apb_pending_s1;
  reg_sel_e                                     apb_sel_s1;
  logic                                         apb_error_s1;
  logic                                         apb_cmd_write_s1;
  logic          [        REG_W-1:0]            apb_read_data_s1;
  logic                                         apb_complete_s1;
  logic                                         apb_write_s1;
  logic          [        REG_W-1:0]            apb_byte_mask_s1;
  logic          [        W1C_W-1:0]            apb_set_bits_s1;

  // Staging registers
  logic          [       SLOT_W-1:0]            cfg_base_q;
  logic          [      LOG2W_W-1:0]            cfg_log2_window_q;
  logic          [       MASK_W-1:0]            cfg_mask_q;
  logic          [       GTAG_W-1:0]            cfg_group_tag_q;
  logic          [        SEQ_W-1:0]            cfg_start_q;
  ina_flow_cfg_t                                cfg_stage;

  // Command
  logic                                         cmd_accept;
  logic                                         cmd_busy_q;
  logic                                         cmd_op_valid_q;
  ina_op_req_t                                  cmd_op_req_q;
  logic          [         OP_W-1:0]            cmd_op_q;
  logic          [       FLOW_W-1:0]            cmd_flow_q;
  logic          [  OP_STATUS_W-1:0]            cmd_status_q;
  logic          [        REG_W-1:0]            cmd_status_word;

  // Flow readback
  logic          [    NUM_FLOWS-1:0]            flow_active;
  logic          [    NUM_FLOWS-1:0]            flow_draining;
  logic          [       FLOW_W-1:0]            teardown_flow_q;

  // Interrupt
  logic          [        INT_W-1:0]            int_set;
  logic          [        INT_W-1:0]            int_clear;
  logic          [        INT_W-1:0]            int_status_d;
  logic          [        INT_W-1:0]            int_status_q;
  logic          [        INT_W-1:0]            int_enable_d;
  logic          [        INT_W-1:0]            int_enable_q;
  logic                                         irq_q;

  // Counters
  logic          [ NUM_COUNTERS-1:0]            ctrl_counters_clear;
  logic          [ NUM_COUNTERS-1:0][REG_W-1:0] counters_ctrl_value;

  function automatic logic [REG_W-1:0] merge_bytes(input logic [REG_W-1:0] old_word,
                                                   input logic [REG_W-1:0] new_word,
                                                   input logic [REG_W-1:0] byte_mask);
    return (old_word & ~byte_mask) | (new_word & byte_mask);
  endfunction

  // Transfer phases
  // A transfer is captured in its setup phase, or in its first access cycle
  // when the setup phase fell in reset. pready is the captured flag, so it is
  // low in reset and high in every access phase that follows a capture.
  assign apb_capture_s0 = psel && !(penable && apb_pending_s1);
  assign apb_complete_s1 = psel && penable && apb_pending_s1;
  assign apb_write_s1 = apb_complete_s1 && pwrite && !apb_error_s1;

  // Address decode
  assign apb_counter_word_s0 = paddr[ADDR_W-1:2] - ADDR_CNT_BASE[ADDR_W-1:2];
  assign apb_counter_idx_s0 = apb_counter_word_s0[COUNTER_IDX_W-1:0];

  always_comb begin
    apb_sel_s0 = SEL_NONE;
    case ({
      paddr[ADDR_W-1:2], 2'b00
    })
      ADDR_ID: apb_sel_s0 = SEL_ID;
      ADDR_VERSION: apb_sel_s0 = SEL_VERSION;
      ADDR_PARAMS: apb_sel_s0 = SEL_PARAMS;
      ADDR_CFG_BASE: apb_sel_s0 = SEL_CFG_BASE;
      ADDR_CFG_LOG2_WINDOW: apb_sel_s0 = SEL_CFG_LOG2_WINDOW;
      ADDR_CFG_MASK_LO: apb_sel_s0 = SEL_CFG_MASK_LO;
      ADDR_CFG_MASK_HI: apb_sel_s0 = SEL_CFG_MASK_HI;
      ADDR_CFG_GROUP_TAG: apb_sel_s0 = SEL_CFG_GROUP_TAG;
      ADDR_CFG_START: apb_sel_s0 = SEL_CFG_START;
      ADDR_CMD: apb_sel_s0 = SEL_CMD;
      ADDR_CMD_STATUS: apb_sel_s0 = SEL_CMD_STATUS;
      ADDR_FLOW_ACTIVE_LO: apb_sel_s0 = SEL_FLOW_ACTIVE_LO;
      ADDR_FLOW_ACTIVE_HI: apb_sel_s0 = SEL_FLOW_ACTIVE_HI;
      ADDR_FLOW_DRAINING_LO: apb_sel_s0 = SEL_FLOW_DRAINING_LO;
      ADDR_FLOW_DRAINING_HI: apb_sel_s0 = SEL_FLOW_DRAINING_HI;
      ADDR_TEARDOWN_FLOW: apb_sel_s0 = SEL_TEARDOWN_FLOW;
      ADDR_INT_STATUS: apb_sel_s0 = SEL_INT_STATUS;
      ADDR_INT_ENABLE: apb_sel_s0 = SEL_INT_ENABLE;
      ADDR_CNT_CLEAR: apb_sel_s0 = SEL_CNT_CLEAR;
      default: begin
        if (apb_counter_word_s0 < WORD_ADDR_W'(NUM_COUNTERS)) begin
          apb_sel_s0 = SEL_COUNTER;
        end
      end
    endcase
  end

  // Transfer errors
  always_comb begin
    case (apb_sel_s0)
      SEL_ID, SEL_VERSION, SEL_PARAMS, SEL_CMD_STATUS, SEL_FLOW_ACTIVE_LO, SEL_FLOW_ACTIVE_HI,
          SEL_FLOW_DRAINING_LO, SEL_FLOW_DRAINING_HI, SEL_TEARDOWN_FLOW, SEL_COUNTER:
      apb_read_only_s0 = 1'b1;
      SEL_NONE, SEL_CFG_BASE, SEL_CFG_LOG2_WINDOW, SEL_CFG_MASK_LO, SEL_CFG_MASK_HI,
          SEL_CFG_GROUP_TAG, SEL_CFG_START, SEL_CMD, SEL_INT_STATUS, SEL_INT_ENABLE, SEL_CNT_CLEAR:
      apb_read_only_s0 = 1'b0;
      default: apb_read_only_s0 = 1'b0;
    endcase
  end

  assign apb_cmd_op_ok_s0 = (ina_op_e'(pwdata[CMD_OP_LSB+:OP_W]) == OP_SETUP)
      || (ina_op_e'(pwdata[CMD_OP_LSB+:OP_W]) == OP_TEARDOWN);

  assign apb_error_s0 = (apb_sel_s0 == SEL_NONE)
      || (pwrite && apb_read_only_s0)
      || (pwrite && (apb_sel_s0 == SEL_CMD) && (!apb_cmd_op_ok_s0 || (pstrb != '1)));

  // Read data
  assign cmd_status_word = (REG_W'(cmd_busy_q) << STATUS_BUSY_BIT)
      | (REG_W'(cmd_op_q) << STATUS_OP_LSB)
      | (REG_W'(cmd_flow_q) << STATUS_FLOW_LSB)
      | (REG_W'(cmd_status_q) << STATUS_CODE_LSB);

  always_comb begin
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
      flow_active[flow]   = (commit_ctrl_flow_state[flow] == FLOW_ACTIVE);
      flow_draining[flow] = (commit_ctrl_flow_state[flow] == FLOW_DRAINING);
    end
  end

  always_comb begin
    apb_counter_data_s0 = '0;
    for (int unsigned idx = 0; idx < NUM_COUNTERS; idx++) begin
      if (apb_counter_idx_s0 == COUNTER_IDX_W'(idx)) begin
        apb_counter_data_s0 = counters_ctrl_value[idx];
      end
    end
  end

  always_comb begin
    apb_read_data_s0 = '0;
    case (apb_sel_s0)
      SEL_ID: apb_read_data_s0 = ID_VALUE;
      SEL_VERSION: apb_read_data_s0 = VERSION_VALUE;
      SEL_PARAMS: apb_read_data_s0 = PARAMS_VALUE;
      SEL_CFG_BASE: apb_read_data_s0 = REG_W'(cfg_base_q);
      SEL_CFG_LOG2_WINDOW: apb_read_data_s0 = REG_W'(cfg_log2_window_q);
      SEL_CFG_MASK_LO: apb_read_data_s0 = cfg_mask_q[REG_W-1:0];
      SEL_CFG_MASK_HI: apb_read_data_s0 = cfg_mask_q[MASK_W-1:REG_W];
      SEL_CFG_GROUP_TAG: apb_read_data_s0 = REG_W'(cfg_group_tag_q);
      SEL_CFG_START: apb_read_data_s0 = REG_W'(cfg_start_q);
      SEL_CMD_STATUS: apb_read_data_s0 = cmd_status_word;
      SEL_FLOW_ACTIVE_LO: apb_read_data_s0 = flow_active[REG_W-1:0];
      SEL_FLOW_ACTIVE_HI: apb_read_data_s0 = flow_active[NUM_FLOWS-1:REG_W];
      SEL_FLOW_DRAINING_LO: apb_read_data_s0 = flow_draining[REG_W-1:0];
      SEL_FLOW_DRAINING_HI: apb_read_data_s0 = flow_draining[NUM_FLOWS-1:REG_W];
      SEL_TEARDOWN_FLOW: apb_read_data_s0 = REG_W'(teardown_flow_q);
      SEL_INT_STATUS: apb_read_data_s0 = REG_W'(int_status_q);
      SEL_INT_ENABLE: apb_read_data_s0 = REG_W'(int_enable_q);
      SEL_COUNTER: apb_read_data_s0 = apb_counter_data_s0;
      SEL_NONE, SEL_CMD, SEL_CNT_CLEAR: apb_read_data_s0 = '0;
      default: apb_read_data_s0 = '0;
    endcase
  end

  // Capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pending_s1 <= 1'b0;
    end else begin
      apb_pending_s1 <= apb_capture_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_sel_s1       <= SEL_NONE;
      apb_error_s1     <= 1'b0;
      apb_cmd_write_s1 <= 1'b0;
      apb_read_data_s1 <= '0;
    end else if (apb_capture_s0) begin
      apb_sel_s1       <= apb_sel_s0;
      apb_error_s1     <= apb_error_s0;
      apb_cmd_write_s1 <= pwrite && (apb_sel_s0 == SEL_CMD);
      apb_read_data_s1 <= pwrite ? '0 : apb_read_data_s0;
    end
  end

  // Write data
  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < REG_BYTES; byte_idx++) begin
      apb_byte_mask_s1[8*byte_idx+:8] = {8{pstrb[byte_idx]}};
    end
  end

  assign apb_set_bits_s1 = pwdata[W1C_W-1:0] & apb_byte_mask_s1[W1C_W-1:0];

  // Staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_base_q <= '0;
    end else if (apb_write_s1 && (apb_sel_s1 == SEL_CFG_BASE)) begin
      cfg_base_q <= SLOT_W'(merge_bytes(REG_W'(cfg_base_q), pwdata, apb_byte_mask_s1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_log2_window_q <= '0;
    end else if (apb_write_s1 && (apb_sel_s1 == SEL_CFG_LOG2_WINDOW)) begin
      cfg_log2_window_q <=
          LOG2W_W'(merge_bytes(REG_W'(cfg_log2_window_q), pwdata, apb_byte_mask_s1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mask_q[REG_W-1:0] <= '0;
    end else if (apb_write_s1 && (apb_sel_s1 == SEL_CFG_MASK_LO)) begin
      cfg_mask_q[REG_W-1:0] <= merge_bytes(cfg_mask_q[REG_W-1:0], pwdata, apb_byte_mask_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mask_q[MASK_W-1:REG_W] <= '0;
    end else if (apb_write_s1 && (apb_sel_s1 == SEL_CFG_MASK_HI)) begin
      cfg_mask_q[MASK_W-1:REG_W] <=
          merge_bytes(cfg_mask_q[MASK_W-1:REG_W], pwdata, apb_byte_mask_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_group_tag_q <= '0;
    end else if (apb_write_s1 && (apb_sel_s1 == SEL_CFG_GROUP_TAG)) begin
      cfg_group_tag_q <= GTAG_W'(merge_bytes(REG_W'(cfg_group_tag_q), pwdata, apb_byte_mask_s1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_start_q <= '0;
    end else if (apb_write_s1 && (apb_sel_s1 == SEL_CFG_START)) begin
      cfg_start_q <= SEQ_W'(merge_bytes(REG_W'(cfg_start_q), pwdata, apb_byte_mask_s1));
    end
  end

  assign cfg_stage = '{
          base: cfg_base_q,
          log2_window: cfg_log2_window_q,
          mask: cfg_mask_q,
          group_tag: cfg_group_tag_q,
          start: cfg_start_q
      };

  // Command
  // The staging registers are copied when the command write is accepted, so
  // software may stage the next flow while this op is still in flight.
  assign cmd_accept = apb_write_s1 && (apb_sel_s1 == SEL_CMD) && !cmd_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_req_q <= '0;
    end else if (cmd_accept) begin
      cmd_op_req_q.op   <= ina_op_e'(pwdata[CMD_OP_LSB+:OP_W]);
      cmd_op_req_q.flow <= pwdata[CMD_FLOW_LSB+:FLOW_W];
      cmd_op_req_q.cfg  <= cfg_stage;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_valid_q <= 1'b0;
    end else if (cmd_accept || commit_ctrl_op_ready) begin
      cmd_op_valid_q <= cmd_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy_q <= 1'b0;
    end else if (cmd_accept || commit_ctrl_op_resp_valid) begin
      cmd_busy_q <= cmd_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_q     <= '0;
      cmd_flow_q   <= '0;
      cmd_status_q <= '0;
    end else if (cmd_accept) begin
      cmd_op_q     <= pwdata[CMD_OP_LSB+:OP_W];
      cmd_flow_q   <= pwdata[CMD_FLOW_LSB+:FLOW_W];
      cmd_status_q <= '0;
    end else if (commit_ctrl_op_resp_valid) begin
      cmd_op_q     <= commit_ctrl_op_resp.op;
      cmd_flow_q   <= commit_ctrl_op_resp.flow;
      cmd_status_q <= commit_ctrl_op_resp.status;
    end
  end

  assign ctrl_commit_op_valid = cmd_op_valid_q;
  assign ctrl_commit_op = cmd_op_req_q;

  // Teardown flow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      teardown_flow_q <= '0;
    end else if (commit_ctrl_teardown_done_valid) begin
      teardown_flow_q <= commit_ctrl_teardown_done_flow;
    end
  end

  // Interrupt
  // A source that fires in the cycle its bit is written with one stays set.
  assign int_set[INT_OP_DONE] = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.status == OP_OK);
  assign int_set[INT_OP_ERROR] = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.status != OP_OK);
  assign int_set[INT_TEARDOWN_DONE] = commit_ctrl_teardown_done_valid;

  assign int_clear = (apb_write_s1 && (apb_sel_s1 == SEL_INT_STATUS))
      ? apb_set_bits_s1[INT_W-1:0] : '0;
  assign int_status_d = (int_status_q & ~int_clear) | int_set;
  assign int_enable_d = (apb_write_s1 && (apb_sel_s1 == SEL_INT_ENABLE)) ? INT_W'(merge_bytes(
      REG_W'(int_enable_q), pwdata, apb_byte_mask_s1
  )) : int_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q        <= |(int_status_d & int_enable_d);
    end
  end

  // Counters
  assign ctrl_counters_clear = (apb_write_s1 && (apb_sel_s1 == SEL_CNT_CLEAR))
      ? apb_set_bits_s1 : '0;

  ina_ctrl_counters #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .COUNTER_W   (REG_W)
  ) u_counters (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_ctrl_drop_valid(ingress_ctrl_drop_valid),
      .ingress_ctrl_drop      (ingress_ctrl_drop),
      .commit_ctrl_drop_valid (commit_ctrl_drop_valid),
      .commit_ctrl_drop       (commit_ctrl_drop),
      .egress_ctrl_event      (egress_ctrl_event),
      .ctrl_counters_clear    (ctrl_counters_clear),
      .counters_ctrl_value    (counters_ctrl_value)
  );

  // Outputs
  assign pready  = apb_pending_s1;
  assign prdata  = apb_read_data_s1;
  assign pslverr = apb_pending_s1 && (apb_error_s1 || (apb_cmd_write_s1 && cmd_busy_q));
  assign irq     = irq_q;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
