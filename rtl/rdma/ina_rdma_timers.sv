// Retransmission timers and the tick
//
// A tick divider drives a free-running tick count. Each QP has a deadline on
// that count, set by the requester's run commands, and a scan reads one QP a
// cycle and posts an expiry with the timer's epoch once the count has reached
// the deadline. Commands always win over the scan, so a restart just ahead of
// an expiry cancels it.
module ina_rdma_timers
  import ina_rdma_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Settings other than the tick length belong to the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  ina_rdma_settings_t                  ctrl_units_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                ctrl_timers_cfg_valid,
    input  logic                [     QP_W-1:0] ctrl_timers_cfg_qp,
    input  logic                [TIMEOUT_W-1:0] ctrl_timers_cfg_timeout,
    input  logic                                req_timers_cmd_valid,
    input  ina_rdma_timer_cmd_t                 req_timers_cmd,
    output logic                                timers_req_expiry_valid,
    output ina_rdma_expiry_t                    timers_req_expiry,
    input  logic                                req_timers_expiry_ready,
    output logic                                timers_resp_tick
);

  // One bit more than a timeout, so a deadline up to a full timeout ahead
  // reads as negative. The overdue bit covers a deadline far behind.
  localparam int unsigned NOW_W = TIMEOUT_W + 1;
  localparam int unsigned EXPIRY_DEPTH = 4;
  localparam int unsigned EXPIRY_W = $bits(ina_rdma_expiry_t);

  typedef struct packed {
    logic               running;
    logic               overdue;
    logic [EPOCH_W-1:0] epoch;
    logic [NOW_W-1:0]   deadline;
  } timer_t;

  // Tick
  logic                [      TICK_W-1:0]                cycle_count_q;
  logic                [      TICK_W-1:0]                tick_last;
  logic                                                  tick_q;
  logic                [       NOW_W-1:0]                now_q;

  // Timer table
  logic                [     NUM_QPS-1:0][TIMEOUT_W-1:0] timeout_q;
  timer_t              [     NUM_QPS-1:0]                timer_q;

  // Commands
  logic                                                  cmd_valid_s1;
  ina_rdma_timer_cmd_t                                   cmd_s1;
  logic                [       NOW_W-1:0]                cmd_deadline_s1;

  // Scan
  logic                [        QP_W-1:0]                scan_qp_s0;
  timer_t                                                scan_timer_s0;
  logic                [       NOW_W-1:0]                scan_elapsed_s0;
  logic                                                  scan_due_s0;
  logic                                                  scan_touched_s0;
  logic                                                  scan_due_s1;
  logic                                                  scan_touched_s1;
  logic                [        QP_W-1:0]                scan_qp_s1;
  logic                [     EPOCH_W-1:0]                scan_epoch_s1;
  logic                                                  scan_cancel_s1;
  logic                                                  scan_post_s1;
  logic                                                  scan_skip_s1;
  ina_rdma_expiry_t                                      scan_expiry_s1;

  // Expiry queue
  logic                [EXPIRY_DEPTH-1:0]                expiry_valid;
  // Only the head entry leaves the queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [EXPIRY_DEPTH-1:0][ EXPIRY_W-1:0] expiry_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  expiry_pop;

  // Tick divider
  // A tick length of zero counts as one.
  assign tick_last = (ctrl_units_settings.tick_cycles > TICK_W'(1))
      ? ctrl_units_settings.tick_cycles - TICK_W'(1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count_q <= '0;
      tick_q        <= 1'b0;
    end else begin
      cycle_count_q <= (cycle_count_q >= tick_last) ? '0 : cycle_count_q + TICK_W'(1);
      tick_q        <= (cycle_count_q >= tick_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (tick_q) begin
      now_q <= now_q + NOW_W'(1);
    end
  end

  // Command register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_s1 <= 1'b0;
    end else begin
      cmd_valid_s1 <= req_timers_cmd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s1 <= '0;
    end else if (req_timers_cmd_valid) begin
      cmd_s1 <= req_timers_cmd;
    end
  end

  assign cmd_deadline_s1 = now_q + NOW_W'(timeout_q[cmd_s1.qp]);

  // Timeouts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
    end else if (ctrl_timers_cfg_valid) begin
      timeout_q[ctrl_timers_cfg_qp] <= ctrl_timers_cfg_timeout;
    end
  end

  // Scan read
  // The scan reads the table one cycle before it acts. A command or setup
  // that writes the QP in that cycle, in the acting cycle, or at the input in
  // the acting cycle cancels the expiry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_qp_s0 <= '0;
    end else begin
      scan_qp_s0 <= scan_qp_s0 + QP_W'(1);
    end
  end

  assign scan_timer_s0 = timer_q[scan_qp_s0];
  assign scan_elapsed_s0 = now_q - scan_timer_s0.deadline;
  assign scan_due_s0 = scan_timer_s0.running
      && (scan_timer_s0.overdue || !scan_elapsed_s0[NOW_W-1]);
  assign scan_touched_s0 = (cmd_valid_s1 && (cmd_s1.qp == scan_qp_s0))
      || (ctrl_timers_cfg_valid && (ctrl_timers_cfg_qp == scan_qp_s0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_due_s1     <= 1'b0;
      scan_touched_s1 <= 1'b0;
      scan_qp_s1      <= '0;
      scan_epoch_s1   <= '0;
    end else begin
      scan_due_s1     <= scan_due_s0;
      scan_touched_s1 <= scan_touched_s0;
      scan_qp_s1      <= scan_qp_s0;
      scan_epoch_s1   <= scan_timer_s0.epoch;
    end
  end

  // Scan action
  // With the expiry queue full we mark the timer overdue and leave it
  // running, so it posts on a later pass however far the count has moved.
  assign scan_cancel_s1 = scan_touched_s1
      || (cmd_valid_s1 && (cmd_s1.qp == scan_qp_s1))
      || (req_timers_cmd_valid && (req_timers_cmd.qp == scan_qp_s1))
      || (ctrl_timers_cfg_valid && (ctrl_timers_cfg_qp == scan_qp_s1));
  assign scan_post_s1 = scan_due_s1 && !scan_cancel_s1 && !expiry_valid[EXPIRY_DEPTH-1];
  assign scan_skip_s1 = scan_due_s1 && !scan_cancel_s1 && expiry_valid[EXPIRY_DEPTH-1];

  // Timer table
  for (genvar qp = 0; qp < NUM_QPS; qp++) begin : g_timer
    logic   cmd_here;
    logic   cfg_here;
    logic   post_here;
    logic   skip_here;
    logic   timer_enable;
    timer_t timer_d;

    assign cmd_here = cmd_valid_s1 && (cmd_s1.qp == QP_W'(qp));
    assign cfg_here = ctrl_timers_cfg_valid && (ctrl_timers_cfg_qp == QP_W'(qp));
    assign post_here = scan_post_s1 && (scan_qp_s1 == QP_W'(qp));
    assign skip_here = scan_skip_s1 && (scan_qp_s1 == QP_W'(qp));
    assign timer_enable = cmd_here || cfg_here || post_here || skip_here;

    always_comb begin
      timer_d = timer_q[qp];
      if (cmd_here) begin
        timer_d.running  = cmd_s1.run;
        timer_d.overdue  = 1'b0;
        timer_d.epoch    = cmd_s1.epoch;
        timer_d.deadline = cmd_deadline_s1;
      end else if (cfg_here || post_here) begin
        timer_d.running = 1'b0;
        timer_d.overdue = 1'b0;
      end else if (skip_here) begin
        timer_d.overdue = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_q[qp] <= '0;
      end else if (timer_enable) begin
        timer_q[qp] <= timer_d;
      end
    end
  end

  // Expiry queue
  assign scan_expiry_s1 = '{epoch: scan_epoch_s1, qp: scan_qp_s1};
  assign expiry_pop = expiry_valid[0] && req_timers_expiry_ready;

  ina_shift_queue #(
      .DEPTH     (EXPIRY_DEPTH),
      .WIDTH     (EXPIRY_W),
      .DATA_RESET(1'b1)
  ) u_expiry_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (scan_post_s1),
      .push_data  (scan_expiry_s1),
      .pop        (expiry_pop),
      .entry_valid(expiry_valid),
      .entry_data (expiry_data)
  );

  // Outputs
  assign timers_req_expiry_valid = expiry_valid[0];
  assign timers_req_expiry       = expiry_data[0];
  assign timers_resp_tick        = tick_q;

endmodule
