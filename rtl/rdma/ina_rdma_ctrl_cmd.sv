// QP commands and the QP state bitmaps
//
// A command is checked against the QP's ready bit and the staged window, then
// offered to both state pipelines at once, each offer held until its pipeline
// takes it. A setup is done when both have taken it. A reset waits until both
// pipelines report the QP quiet, so nothing of the old QP is in flight.
module ina_rdma_ctrl_cmd
  import ina_rdma_pkg::*;
#(
    parameter int unsigned CMD_STATUS_W = 3
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Commands from the register file
    input  logic                                ctrl_cmd_start,
    input  ina_rdma_qp_cmd_t                    ctrl_cmd,
    output logic                                cmd_ctrl_busy,
    output logic                                cmd_ctrl_done,
    output logic                                cmd_ctrl_last_op,
    output logic             [        QP_W-1:0] cmd_ctrl_last_qp,
    output logic             [CMD_STATUS_W-1:0] cmd_ctrl_last_status,
    output logic             [     NUM_QPS-1:0] cmd_ctrl_qp_ready,
    output logic             [     NUM_QPS-1:0] cmd_ctrl_send_error,
    output logic             [     NUM_QPS-1:0] cmd_ctrl_recv_error,
    // State pipelines
    output ina_rdma_qp_cmd_t                    ctrl_pipes_cmd,
    output logic                                ctrl_req_cmd_valid,
    input  logic                                req_ctrl_cmd_ready,
    output logic                                ctrl_resp_cmd_valid,
    input  logic                                resp_ctrl_cmd_ready,
    input  logic             [     NUM_QPS-1:0] req_ctrl_quiet,
    input  logic             [     NUM_QPS-1:0] resp_ctrl_quiet,
    input  logic                                req_ctrl_error_valid,
    input  logic             [        QP_W-1:0] req_ctrl_error_qp,
    input  logic                                resp_ctrl_error_valid,
    input  logic             [        QP_W-1:0] resp_ctrl_error_qp,
    // Timeout of a QP being set up
    output logic                                ctrl_timers_cfg_valid,
    output logic             [        QP_W-1:0] ctrl_timers_cfg_qp,
    output logic             [   TIMEOUT_W-1:0] ctrl_timers_cfg_timeout
);

  // The pipelines update their quiet flags up to four cycles after they take
  // a reset, and the flag of the command's QP passes one more register here,
  // so we start sampling it five cycles after the later of the two takes.
  localparam int unsigned SETTLE_CYCLES = 5;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  localparam logic [CMD_STATUS_W-1:0] STATUS_OK = 0;
  localparam logic [CMD_STATUS_W-1:0] STATUS_ERR_STATE = 1;
  localparam logic [CMD_STATUS_W-1:0] STATUS_ERR_WINDOW = 2;

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_CHECK,
    CMD_ISSUE,
    CMD_SETTLE
  } cmd_state_e;

  cmd_state_e                          state_q;
  cmd_state_e                          state_d;
  ina_rdma_qp_cmd_t                    cmd_q;
  logic                                is_reset;
  logic             [     NUM_QPS-1:0] qp_select;
  logic                                qp_was_ready;
  logic                                window_ok;
  logic                                check_issue;
  logic             [CMD_STATUS_W-1:0] check_status;

  logic                                req_pending_q;
  logic                                resp_pending_q;
  logic                                req_take;
  logic                                resp_take;
  logic                                both_taken;
  logic             [    SETTLE_W-1:0] settle_count_q;
  logic                                quiet_q;

  logic                                done;
  logic             [CMD_STATUS_W-1:0] done_status;
  logic                                busy_q;
  logic             [CMD_STATUS_W-1:0] last_status_q;
  logic                                timers_cfg_q;

  logic                                reset_done;
  logic             [     NUM_QPS-1:0] qp_ready_q;
  logic             [     NUM_QPS-1:0] send_error_q;
  logic             [     NUM_QPS-1:0] recv_error_q;
  logic             [     NUM_QPS-1:0] send_error_set;
  logic             [     NUM_QPS-1:0] recv_error_set;
  logic             [     NUM_QPS-1:0] error_clear;

  // Command register
  // The staged configuration is copied at the start, so software can stage
  // the next QP while this command runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (ctrl_cmd_start) begin
      cmd_q <= ctrl_cmd;
    end
  end

  assign is_reset = (cmd_q.op == QP_CMD_RESET);
  assign qp_select = NUM_QPS'(1) << cmd_q.qp;

  // Check
  // A reset of a QP that is already in reset is done at once, with nothing
  // sent to the pipelines.
  assign qp_was_ready = |(qp_ready_q & qp_select);
  assign window_ok = (cmd_q.qp_config.log2_window >= LOG2W_W'(LOG2W_MIN))
      && (cmd_q.qp_config.log2_window <= LOG2W_W'(LOG2W_MAX));

  always_comb begin
    if (!is_reset && qp_was_ready) begin
      check_status = STATUS_ERR_STATE;
    end else if (!is_reset && !window_ok) begin
      check_status = STATUS_ERR_WINDOW;
    end else begin
      check_status = STATUS_OK;
    end
  end

  assign check_issue = (check_status == STATUS_OK) && (qp_was_ready || !is_reset);

  // Offers to the pipelines
  assign req_take = req_pending_q && req_ctrl_cmd_ready;
  assign resp_take = resp_pending_q && resp_ctrl_cmd_ready;
  assign both_taken = (req_take || !req_pending_q) && (resp_take || !resp_pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pending_q  <= 1'b0;
      resp_pending_q <= 1'b0;
    end else if (state_q == CMD_CHECK) begin
      req_pending_q  <= check_issue;
      resp_pending_q <= check_issue;
    end else if (state_q == CMD_ISSUE) begin
      req_pending_q  <= req_pending_q && !req_take;
      resp_pending_q <= resp_pending_q && !resp_take;
    end
  end

  // Quiet flags of the command's QP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= |(req_ctrl_quiet & resp_ctrl_quiet & qp_select);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (state_q == CMD_ISSUE) begin
      settle_count_q <= SETTLE_W'(SETTLE_CYCLES);
    end else if ((state_q == CMD_SETTLE) && (settle_count_q != '0)) begin
      settle_count_q <= settle_count_q - SETTLE_W'(1);
    end
  end

  // Sequence
  always_comb begin
    state_d     = state_q;
    done        = 1'b0;
    done_status = STATUS_OK;
    case (state_q)
      CMD_IDLE: begin
        if (ctrl_cmd_start) begin
          state_d = CMD_CHECK;
        end
      end
      CMD_CHECK: begin
        if (check_issue) begin
          state_d = CMD_ISSUE;
        end else begin
          state_d     = CMD_IDLE;
          done        = 1'b1;
          done_status = check_status;
        end
      end
      CMD_ISSUE: begin
        if (both_taken && is_reset) begin
          state_d = CMD_SETTLE;
        end else if (both_taken) begin
          state_d = CMD_IDLE;
          done    = 1'b1;
        end
      end
      CMD_SETTLE: begin
        if ((settle_count_q == '0) && quiet_q) begin
          state_d = CMD_IDLE;
          done    = 1'b1;
        end
      end
      default: state_d = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CMD_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      last_status_q <= STATUS_OK;
    end else if (ctrl_cmd_start || done) begin
      busy_q        <= ctrl_cmd_start;
      last_status_q <= done_status;
    end
  end

  // QP bitmaps
  // A setup marks its QP ready when it is done. A reset clears the ready bit
  // when it is offered and the error bits when it is done, and that clear wins
  // over an error of the same cycle, which can only come from the old QP.
  assign reset_done = done && is_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_ready_q <= '0;
    end else if ((state_q == CMD_CHECK) && check_issue && is_reset) begin
      qp_ready_q <= qp_ready_q & ~qp_select;
    end else if (done && !is_reset && (done_status == STATUS_OK)) begin
      qp_ready_q <= qp_ready_q | qp_select;
    end
  end

  assign send_error_set = req_ctrl_error_valid ? NUM_QPS'(1) << req_ctrl_error_qp : '0;
  assign recv_error_set = resp_ctrl_error_valid ? NUM_QPS'(1) << resp_ctrl_error_qp : '0;
  assign error_clear = reset_done ? qp_select : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_error_q <= '0;
    end else if (req_ctrl_error_valid || reset_done) begin
      send_error_q <= (send_error_q | send_error_set) & ~error_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_error_q <= '0;
    end else if (resp_ctrl_error_valid || reset_done) begin
      recv_error_q <= (recv_error_q | recv_error_set) & ~error_clear;
    end
  end

  // Timeout write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timers_cfg_q <= 1'b0;
    end else begin
      timers_cfg_q <= (state_q == CMD_CHECK) && check_issue && !is_reset;
    end
  end

  // Outputs
  assign cmd_ctrl_busy           = busy_q;
  assign cmd_ctrl_done           = done;
  assign cmd_ctrl_last_op        = cmd_q.op;
  assign cmd_ctrl_last_qp        = cmd_q.qp;
  assign cmd_ctrl_last_status    = last_status_q;
  assign cmd_ctrl_qp_ready       = qp_ready_q;
  assign cmd_ctrl_send_error     = send_error_q;
  assign cmd_ctrl_recv_error     = recv_error_q;

  assign ctrl_pipes_cmd          = cmd_q;
  assign ctrl_req_cmd_valid      = req_pending_q;
  assign ctrl_resp_cmd_valid     = resp_pending_q;

  assign ctrl_timers_cfg_valid   = timers_cfg_q;
  assign ctrl_timers_cfg_qp      = cmd_q.qp;
  assign ctrl_timers_cfg_timeout = cmd_q.qp_config.timeout;

endmodule
