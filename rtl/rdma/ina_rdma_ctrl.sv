// Control port of the host transport: registers, QP commands, completions
//
// An APB4 slave with no wait states. We decode the address in the setup phase
// and register the select, so the access phase only muxes flops onto prdata
// and applies the write. QP commands run in the command unit, completions of
// both pipelines merge in the completion queue, and events count in a bank of
// counters.

// The slang waiver for the unused pprot port covers the whole module, because
// the formatter keeps no narrower scope for it. Verilator still checks every
// other port.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module ina_rdma_ctrl
  import ina_rdma_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // APB4 slave
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic               [APB_DATA_W-1:0] pwdata,
    input  logic               [APB_STRB_W-1:0] pstrb,
    // The protection type is ignored, and the low address bits select no byte
    // because every register is a whole word.
    // verilator lint_off UNUSEDSIGNAL
    input  logic               [APB_ADDR_W-1:0] paddr,
    input  logic               [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                pready,
    output logic               [APB_DATA_W-1:0] prdata,
    output logic                                pslverr,
    output logic                                irq,
    // QP commands and settings
    output ina_rdma_qp_cmd_t                    ctrl_pipes_cmd,
    output logic                                ctrl_req_cmd_valid,
    input  logic                                req_ctrl_cmd_ready,
    output logic                                ctrl_resp_cmd_valid,
    input  logic                                resp_ctrl_cmd_ready,
    input  logic               [   NUM_QPS-1:0] req_ctrl_quiet,
    input  logic               [   NUM_QPS-1:0] resp_ctrl_quiet,
    output ina_rdma_settings_t                  ctrl_units_settings,
    output logic                                ctrl_timers_cfg_valid,
    output logic               [      QP_W-1:0] ctrl_timers_cfg_qp,
    output logic               [ TIMEOUT_W-1:0] ctrl_timers_cfg_timeout,
    // Completions
    output logic                                ctrl_req_credit_ok,
    input  logic                                req_ctrl_credit_reserve,
    input  logic                                req_ctrl_credit_release,
    output logic                                ctrl_resp_credit_ok,
    input  logic                                req_ctrl_cqe_valid,
    input  ina_rdma_cqe_t                       req_ctrl_cqe,
    input  logic                                resp_ctrl_cqe_valid,
    input  ina_rdma_cqe_t                       resp_ctrl_cqe,
    output logic                                m_cqe_valid,
    input  logic                                m_cqe_ready,
    output ina_rdma_cqe_t                       m_cqe_data,
    // Errors
    input  logic                                req_ctrl_error_valid,
    input  logic               [      QP_W-1:0] req_ctrl_error_qp,
    input  logic                                resp_ctrl_error_valid,
    input  logic               [      QP_W-1:0] resp_ctrl_error_qp,
    // Counter events
    input  ina_rdma_events_t                    rx_ctrl_events,
    input  ina_rdma_events_t                    resp_ctrl_events,
    input  ina_rdma_events_t                    req_ctrl_events,
    input  ina_rdma_events_t                    tx_ctrl_events
);

  localparam int unsigned REG_W = APB_DATA_W;
  localparam int unsigned REG_BYTES = REG_W / 8;
  localparam int unsigned COUNTER_IDX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned COUNTER_LSB = COUNTER_IDX_W + 2;
  localparam int unsigned CMD_STATUS_W = 3;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAMS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_REMOTE_QPN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_SEND_PSN = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_RECV_PSN = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_LOG2_WINDOW = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_REGION_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_REGION_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_REGION_LIMIT_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_REGION_LIMIT_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_TIMEOUT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_RETRY_LIMIT = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_QP_READY_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_QP_READY_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEND_ERROR_LO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEND_ERROR_HI = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RECV_ERROR_LO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_RECV_ERROR_HI = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_REORDER_THRESHOLD = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACK_COALESCE = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACK_TIMEOUT = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_TICK_CYCLES = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_ENABLE = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLEAR = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BASE = 12'h100;

  // Constant registers
  localparam logic [REG_W-1:0] ID_VALUE = 32'h5244_4D41;
  localparam logic [REG_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [REG_W-1:0] PARAMS_VALUE = {
    8'(CQ_DEPTH), 8'(SQ_DEPTH), 8'(WINDOW_MAX), 8'(NUM_QPS)
  };

  // Settings at reset
  localparam logic [THRESHOLD_W-1:0] REORDER_THRESHOLD_RESET = 3;
  localparam logic [COALESCE_W-1:0] ACK_COALESCE_RESET = 8;
  localparam logic [TIMEOUT_W-1:0] ACK_TIMEOUT_RESET = 4;
  localparam logic [TICK_W-1:0] TICK_CYCLES_RESET = 256;

  // Field positions
  localparam int unsigned CMD_QP_LSB = 0;
  localparam int unsigned CMD_OP_BIT = 8;
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_OP_BIT = 4;
  localparam int unsigned STATUS_QP_LSB = 8;
  localparam int unsigned STATUS_CODE_LSB = 16;

  // Interrupt sources
  localparam int unsigned INT_CMD_DONE = 0;
  localparam int unsigned INT_SEND_ERROR = 1;
  localparam int unsigned INT_RECV_ERROR = 2;
  localparam int unsigned INT_W = 3;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_PARAMS,
    SEL_CFG_REMOTE_QPN,
    SEL_CFG_SEND_PSN,
    SEL_CFG_RECV_PSN,
    SEL_CFG_LOG2_WINDOW,
    SEL_CFG_REGION_BASE_LO,
    SEL_CFG_REGION_BASE_HI,
    SEL_CFG_REGION_LIMIT_LO,
    SEL_CFG_REGION_LIMIT_HI,
    SEL_CFG_TIMEOUT,
    SEL_CFG_RETRY_LIMIT,
    SEL_CMD,
    SEL_CMD_STATUS,
    SEL_QP_READY_LO,
    SEL_QP_READY_HI,
    SEL_SEND_ERROR_LO,
    SEL_SEND_ERROR_HI,
    SEL_RECV_ERROR_LO,
    SEL_RECV_ERROR_HI,
    SEL_REORDER_THRESHOLD,
    SEL_ACK_COALESCE,
    SEL_ACK_TIMEOUT,
    SEL_TICK_CYCLES,
    SEL_INT_STATUS,
    SEL_INT_ENABLE,
    SEL_CNT_CLEAR,
    SEL_COUNTER
  } reg_sel_e;

  // Setup phase
  logic                                               apb_capture_s0;
  reg_sel_e                                           apb_sel_s0;
  logic                                               apb_counter_block_s0;
  logic                [COUNTER_IDX_W-1:0]            apb_counter_idx_s0;

  // Access phase
  logic                                               apb_pending_s1;
  reg_sel_e                                           apb_sel_s1;
  logic                                               apb_read_s1;
  logic                                               apb_cmd_write_s1;
  logic                [COUNTER_IDX_W-1:0]            apb_counter_idx_s1;
  logic                [        REG_W-1:0]            apb_counter_data_s1;
  logic                [        REG_W-1:0]            apb_read_data_s1;
  logic                                               apb_write_s1;
  logic                [        REG_W-1:0]            apb_byte_mask_s1;
  logic                [        REG_W-1:0]            apb_write_bits_s1;

  // Staging and settings
  ina_rdma_qp_config_t                                cfg_q;
  ina_rdma_settings_t                                 settings_q;

  // Commands
  logic                                               ctrl_cmd_start;
  ina_rdma_qp_cmd_t                                   ctrl_cmd;
  logic                                               cmd_ctrl_busy;
  logic                                               cmd_ctrl_done;
  logic                                               cmd_ctrl_last_op;
  logic                [         QP_W-1:0]            cmd_ctrl_last_qp;
  logic                [ CMD_STATUS_W-1:0]            cmd_ctrl_last_status;
  logic                [      NUM_QPS-1:0]            cmd_ctrl_qp_ready;
  logic                [      NUM_QPS-1:0]            cmd_ctrl_send_error;
  logic                [      NUM_QPS-1:0]            cmd_ctrl_recv_error;
  logic                [        REG_W-1:0]            cmd_status_word;

  // Interrupt
  logic                [        INT_W-1:0]            int_set;
  logic                [        INT_W-1:0]            int_clear;
  logic                [        INT_W-1:0]            int_status_d;
  logic                [        INT_W-1:0]            int_status_q;
  logic                [        INT_W-1:0]            int_enable_d;
  logic                [        INT_W-1:0]            int_enable_q;
  logic                                               irq_q;

  // Counters
  ina_rdma_events_t                                   units_counters_events;
  logic                [ NUM_COUNTERS-1:0]            ctrl_counters_clear;
  logic                [ NUM_COUNTERS-1:0][REG_W-1:0] counters_ctrl_value;

  function automatic logic [REG_W-1:0] merge_bytes(input logic [REG_W-1:0] old_word,
                                                   input logic [REG_W-1:0] new_word,
                                                   input logic [REG_W-1:0] byte_mask);
    return (old_word & ~byte_mask) | (new_word & byte_mask);
  endfunction

  // Transfer phases
  // We capture a transfer in its setup phase, or in its first access cycle
  // when the setup phase fell in reset. pready is the capture flag, so it
  // stays low in reset.
  assign apb_capture_s0 = psel && !(penable && apb_pending_s1);
  assign apb_write_s1 = psel && penable && apb_pending_s1 && pwrite;

  // Address decode
  // The counters sit in a block aligned to its own size, so the low address
  // bits index them without a subtraction.
  assign apb_counter_block_s0 =
      (paddr[APB_ADDR_W-1:COUNTER_LSB] == ADDR_CNT_BASE[APB_ADDR_W-1:COUNTER_LSB]);
  assign apb_counter_idx_s0 = paddr[COUNTER_LSB-1:2];

  always_comb begin
    apb_sel_s0 = SEL_NONE;
    case ({
      paddr[APB_ADDR_W-1:2], 2'b00
    })
      ADDR_ID: apb_sel_s0 = SEL_ID;
      ADDR_VERSION: apb_sel_s0 = SEL_VERSION;
      ADDR_PARAMS: apb_sel_s0 = SEL_PARAMS;
      ADDR_CFG_REMOTE_QPN: apb_sel_s0 = SEL_CFG_REMOTE_QPN;
      ADDR_CFG_SEND_PSN: apb_sel_s0 = SEL_CFG_SEND_PSN;
      ADDR_CFG_RECV_PSN: apb_sel_s0 = SEL_CFG_RECV_PSN;
      ADDR_CFG_LOG2_WINDOW: apb_sel_s0 = SEL_CFG_LOG2_WINDOW;
      ADDR_CFG_REGION_BASE_LO: apb_sel_s0 = SEL_CFG_REGION_BASE_LO;
      ADDR_CFG_REGION_BASE_HI: apb_sel_s0 = SEL_CFG_REGION_BASE_HI;
      ADDR_CFG_REGION_LIMIT_LO: apb_sel_s0 = SEL_CFG_REGION_LIMIT_LO;
      ADDR_CFG_REGION_LIMIT_HI: apb_sel_s0 = SEL_CFG_REGION_LIMIT_HI;
      ADDR_CFG_TIMEOUT: apb_sel_s0 = SEL_CFG_TIMEOUT;
      ADDR_CFG_RETRY_LIMIT: apb_sel_s0 = SEL_CFG_RETRY_LIMIT;
      ADDR_CMD: apb_sel_s0 = SEL_CMD;
      ADDR_CMD_STATUS: apb_sel_s0 = SEL_CMD_STATUS;
      ADDR_QP_READY_LO: apb_sel_s0 = SEL_QP_READY_LO;
      ADDR_QP_READY_HI: apb_sel_s0 = SEL_QP_READY_HI;
      ADDR_SEND_ERROR_LO: apb_sel_s0 = SEL_SEND_ERROR_LO;
      ADDR_SEND_ERROR_HI: apb_sel_s0 = SEL_SEND_ERROR_HI;
      ADDR_RECV_ERROR_LO: apb_sel_s0 = SEL_RECV_ERROR_LO;
      ADDR_RECV_ERROR_HI: apb_sel_s0 = SEL_RECV_ERROR_HI;
      ADDR_REORDER_THRESHOLD: apb_sel_s0 = SEL_REORDER_THRESHOLD;
      ADDR_ACK_COALESCE: apb_sel_s0 = SEL_ACK_COALESCE;
      ADDR_ACK_TIMEOUT: apb_sel_s0 = SEL_ACK_TIMEOUT;
      ADDR_TICK_CYCLES: apb_sel_s0 = SEL_TICK_CYCLES;
      ADDR_INT_STATUS: apb_sel_s0 = SEL_INT_STATUS;
      ADDR_INT_ENABLE: apb_sel_s0 = SEL_INT_ENABLE;
      ADDR_CNT_CLEAR: apb_sel_s0 = SEL_CNT_CLEAR;
      default: begin
        if (apb_counter_block_s0 && (apb_counter_idx_s0 < COUNTER_IDX_W'(NUM_COUNTERS))) begin
          apb_sel_s0 = SEL_COUNTER;
        end
      end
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
      apb_sel_s1         <= SEL_NONE;
      apb_read_s1        <= 1'b0;
      apb_cmd_write_s1   <= 1'b0;
      apb_counter_idx_s1 <= '0;
    end else if (apb_capture_s0) begin
      apb_sel_s1         <= apb_sel_s0;
      apb_read_s1        <= !pwrite;
      apb_cmd_write_s1   <= pwrite && (apb_sel_s0 == SEL_CMD);
      apb_counter_idx_s1 <= apb_counter_idx_s0;
    end
  end

  // Read data
  assign cmd_status_word = (REG_W'(cmd_ctrl_busy) << STATUS_BUSY_BIT)
      | (REG_W'(cmd_ctrl_last_op) << STATUS_OP_BIT)
      | (REG_W'(cmd_ctrl_last_qp) << STATUS_QP_LSB)
      | (REG_W'(cmd_ctrl_last_status) << STATUS_CODE_LSB);

  always_comb begin
    apb_counter_data_s1 = '0;
    for (int unsigned idx = 0; idx < NUM_COUNTERS; idx++) begin
      apb_counter_data_s1 |= counters_ctrl_value[idx]
          & {REG_W{apb_counter_idx_s1 == COUNTER_IDX_W'(idx)}};
    end
  end

  always_comb begin
    apb_read_data_s1 = '0;
    case (apb_read_s1 ? apb_sel_s1 : SEL_NONE)
      SEL_ID: apb_read_data_s1 = ID_VALUE;
      SEL_VERSION: apb_read_data_s1 = VERSION_VALUE;
      SEL_PARAMS: apb_read_data_s1 = PARAMS_VALUE;
      SEL_CFG_REMOTE_QPN: apb_read_data_s1 = REG_W'(cfg_q.remote_qpn);
      SEL_CFG_SEND_PSN: apb_read_data_s1 = REG_W'(cfg_q.send_psn);
      SEL_CFG_RECV_PSN: apb_read_data_s1 = REG_W'(cfg_q.recv_psn);
      SEL_CFG_LOG2_WINDOW: apb_read_data_s1 = REG_W'(cfg_q.log2_window);
      SEL_CFG_REGION_BASE_LO: apb_read_data_s1 = cfg_q.region_base[REG_W-1:0];
      SEL_CFG_REGION_BASE_HI: apb_read_data_s1 = cfg_q.region_base[ADDR_W-1:REG_W];
      SEL_CFG_REGION_LIMIT_LO: apb_read_data_s1 = cfg_q.region_limit[REG_W-1:0];
      SEL_CFG_REGION_LIMIT_HI: apb_read_data_s1 = cfg_q.region_limit[ADDR_W-1:REG_W];
      SEL_CFG_TIMEOUT: apb_read_data_s1 = REG_W'(cfg_q.timeout);
      SEL_CFG_RETRY_LIMIT: apb_read_data_s1 = REG_W'(cfg_q.retry_limit);
      SEL_CMD_STATUS: apb_read_data_s1 = cmd_status_word;
      SEL_QP_READY_LO: apb_read_data_s1 = cmd_ctrl_qp_ready[REG_W-1:0];
      SEL_QP_READY_HI: apb_read_data_s1 = cmd_ctrl_qp_ready[NUM_QPS-1:REG_W];
      SEL_SEND_ERROR_LO: apb_read_data_s1 = cmd_ctrl_send_error[REG_W-1:0];
      SEL_SEND_ERROR_HI: apb_read_data_s1 = cmd_ctrl_send_error[NUM_QPS-1:REG_W];
      SEL_RECV_ERROR_LO: apb_read_data_s1 = cmd_ctrl_recv_error[REG_W-1:0];
      SEL_RECV_ERROR_HI: apb_read_data_s1 = cmd_ctrl_recv_error[NUM_QPS-1:REG_W];
      SEL_REORDER_THRESHOLD: apb_read_data_s1 = REG_W'(settings_q.reorder_threshold);
      SEL_ACK_COALESCE: apb_read_data_s1 = REG_W'(settings_q.ack_coalesce);
      SEL_ACK_TIMEOUT: apb_read_data_s1 = REG_W'(settings_q.ack_timeout);
      SEL_TICK_CYCLES: apb_read_data_s1 = REG_W'(settings_q.tick_cycles);
      SEL_INT_STATUS: apb_read_data_s1 = REG_W'(int_status_q);
      SEL_INT_ENABLE: apb_read_data_s1 = REG_W'(int_enable_q);
      SEL_COUNTER: apb_read_data_s1 = apb_counter_data_s1;
      SEL_NONE, SEL_CMD, SEL_CNT_CLEAR: apb_read_data_s1 = '0;
      default: apb_read_data_s1 = '0;
    endcase
  end

  // Write data
  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < REG_BYTES; byte_idx++) begin
      apb_byte_mask_s1[8*byte_idx+:8] = {8{pstrb[byte_idx]}};
    end
  end

  assign apb_write_bits_s1 = pwdata & apb_byte_mask_s1;

  // QP staging
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (apb_write_s1) begin
      case (apb_sel_s1)
        SEL_CFG_REMOTE_QPN:
        cfg_q.remote_qpn <= QPN_W'(merge_bytes(REG_W'(cfg_q.remote_qpn), pwdata, apb_byte_mask_s1));
        SEL_CFG_SEND_PSN:
        cfg_q.send_psn <= PSN_W'(merge_bytes(REG_W'(cfg_q.send_psn), pwdata, apb_byte_mask_s1));
        SEL_CFG_RECV_PSN:
        cfg_q.recv_psn <= PSN_W'(merge_bytes(REG_W'(cfg_q.recv_psn), pwdata, apb_byte_mask_s1));
        SEL_CFG_LOG2_WINDOW:
        cfg_q.log2_window <= LOG2W_W'(merge_bytes(
            REG_W'(cfg_q.log2_window), pwdata, apb_byte_mask_s1
        ));
        SEL_CFG_REGION_BASE_LO:
        cfg_q.region_base[REG_W-1:0] <= merge_bytes(
            cfg_q.region_base[REG_W-1:0], pwdata, apb_byte_mask_s1
        );
        SEL_CFG_REGION_BASE_HI:
        cfg_q.region_base[ADDR_W-1:REG_W] <= merge_bytes(
            cfg_q.region_base[ADDR_W-1:REG_W], pwdata, apb_byte_mask_s1
        );
        SEL_CFG_REGION_LIMIT_LO:
        cfg_q.region_limit[REG_W-1:0] <= merge_bytes(
            cfg_q.region_limit[REG_W-1:0], pwdata, apb_byte_mask_s1
        );
        SEL_CFG_REGION_LIMIT_HI:
        cfg_q.region_limit[ADDR_W-1:REG_W] <= merge_bytes(
            cfg_q.region_limit[ADDR_W-1:REG_W], pwdata, apb_byte_mask_s1
        );
        SEL_CFG_TIMEOUT:
        cfg_q.timeout <= TIMEOUT_W'(merge_bytes(REG_W'(cfg_q.timeout), pwdata, apb_byte_mask_s1));
        SEL_CFG_RETRY_LIMIT:
        cfg_q.retry_limit <= RETRY_W'(merge_bytes(
            REG_W'(cfg_q.retry_limit), pwdata, apb_byte_mask_s1
        ));
        default: ;
      endcase
    end
  end

  // Settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q.reorder_threshold <= REORDER_THRESHOLD_RESET;
      settings_q.ack_coalesce      <= ACK_COALESCE_RESET;
      settings_q.ack_timeout       <= ACK_TIMEOUT_RESET;
      settings_q.tick_cycles       <= TICK_CYCLES_RESET;
    end else if (apb_write_s1) begin
      case (apb_sel_s1)
        SEL_REORDER_THRESHOLD:
        settings_q.reorder_threshold <= THRESHOLD_W'(merge_bytes(
            REG_W'(settings_q.reorder_threshold), pwdata, apb_byte_mask_s1
        ));
        SEL_ACK_COALESCE:
        settings_q.ack_coalesce <= COALESCE_W'(merge_bytes(
            REG_W'(settings_q.ack_coalesce), pwdata, apb_byte_mask_s1
        ));
        SEL_ACK_TIMEOUT:
        settings_q.ack_timeout <= TIMEOUT_W'(merge_bytes(
            REG_W'(settings_q.ack_timeout), pwdata, apb_byte_mask_s1
        ));
        SEL_TICK_CYCLES:
        settings_q.tick_cycles <= TICK_W'(merge_bytes(
            REG_W'(settings_q.tick_cycles), pwdata, apb_byte_mask_s1
        ));
        default: ;
      endcase
    end
  end

  // Commands
  // Strobes apply to a command write as to any other, so a byte left out
  // reads as zero.
  assign ctrl_cmd_start = apb_write_s1 && (apb_sel_s1 == SEL_CMD) && !cmd_ctrl_busy;

  assign ctrl_cmd = '{
          qp_config: cfg_q,
          qp: apb_write_bits_s1[CMD_QP_LSB+:QP_W],
          op: ina_rdma_qp_op_e'(apb_write_bits_s1[CMD_OP_BIT])
      };

  ina_rdma_ctrl_cmd #(
      .CMD_STATUS_W(CMD_STATUS_W)
  ) u_cmd (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_cmd_start         (ctrl_cmd_start),
      .ctrl_cmd               (ctrl_cmd),
      .cmd_ctrl_busy          (cmd_ctrl_busy),
      .cmd_ctrl_done          (cmd_ctrl_done),
      .cmd_ctrl_last_op       (cmd_ctrl_last_op),
      .cmd_ctrl_last_qp       (cmd_ctrl_last_qp),
      .cmd_ctrl_last_status   (cmd_ctrl_last_status),
      .cmd_ctrl_qp_ready      (cmd_ctrl_qp_ready),
      .cmd_ctrl_send_error    (cmd_ctrl_send_error),
      .cmd_ctrl_recv_error    (cmd_ctrl_recv_error),
      .ctrl_pipes_cmd         (ctrl_pipes_cmd),
      .ctrl_req_cmd_valid     (ctrl_req_cmd_valid),
      .req_ctrl_cmd_ready     (req_ctrl_cmd_ready),
      .ctrl_resp_cmd_valid    (ctrl_resp_cmd_valid),
      .resp_ctrl_cmd_ready    (resp_ctrl_cmd_ready),
      .req_ctrl_quiet         (req_ctrl_quiet),
      .resp_ctrl_quiet        (resp_ctrl_quiet),
      .req_ctrl_error_valid   (req_ctrl_error_valid),
      .req_ctrl_error_qp      (req_ctrl_error_qp),
      .resp_ctrl_error_valid  (resp_ctrl_error_valid),
      .resp_ctrl_error_qp     (resp_ctrl_error_qp),
      .ctrl_timers_cfg_valid  (ctrl_timers_cfg_valid),
      .ctrl_timers_cfg_qp     (ctrl_timers_cfg_qp),
      .ctrl_timers_cfg_timeout(ctrl_timers_cfg_timeout)
  );

  // Completions
  ina_rdma_ctrl_cq u_cq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .req_ctrl_credit_reserve(req_ctrl_credit_reserve),
      .req_ctrl_credit_release(req_ctrl_credit_release),
      .req_ctrl_cqe_valid     (req_ctrl_cqe_valid),
      .req_ctrl_cqe           (req_ctrl_cqe),
      .resp_ctrl_cqe_valid    (resp_ctrl_cqe_valid),
      .resp_ctrl_cqe          (resp_ctrl_cqe),
      .ctrl_req_credit_ok     (ctrl_req_credit_ok),
      .ctrl_resp_credit_ok    (ctrl_resp_credit_ok),
      .m_cqe_valid            (m_cqe_valid),
      .m_cqe_ready            (m_cqe_ready),
      .m_cqe_data             (m_cqe_data)
  );

  // Interrupt
  // A source that fires in the cycle its bit is written with one stays set.
  assign int_set[INT_CMD_DONE] = cmd_ctrl_done;
  assign int_set[INT_SEND_ERROR] = req_ctrl_error_valid;
  assign int_set[INT_RECV_ERROR] = resp_ctrl_error_valid;

  assign int_clear = (apb_write_s1 && (apb_sel_s1 == SEL_INT_STATUS))
      ? apb_write_bits_s1[INT_W-1:0] : '0;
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
  // Each counter has one source unit, so the event vectors never overlap.
  assign units_counters_events = rx_ctrl_events | resp_ctrl_events | req_ctrl_events
      | tx_ctrl_events;

  assign ctrl_counters_clear = (apb_write_s1 && (apb_sel_s1 == SEL_CNT_CLEAR))
      ? apb_write_bits_s1[NUM_COUNTERS-1:0] : '0;

  ina_counter_bank #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .COUNTER_W   (COUNTER_W)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(units_counters_events),
      .clear      (ctrl_counters_clear),
      .count      (counters_ctrl_value)
  );

  // Outputs
  assign ctrl_units_settings = settings_q;

  assign pready              = apb_pending_s1;
  assign prdata              = apb_read_data_s1;
  assign pslverr             = apb_pending_s1 && apb_cmd_write_s1 && cmd_ctrl_busy;
  assign irq                 = irq_q;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
