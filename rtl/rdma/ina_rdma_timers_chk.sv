// Bound checker of the retransmission timers
module ina_rdma_timers_chk
  import ina_rdma_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                [   TICK_W-1:0] tick_cycles,
    input logic                                ctrl_timers_cfg_valid,
    input logic                [     QP_W-1:0] ctrl_timers_cfg_qp,
    input logic                [TIMEOUT_W-1:0] ctrl_timers_cfg_timeout,
    input logic                                req_timers_cmd_valid,
    input ina_rdma_timer_cmd_t                 req_timers_cmd,
    input logic                                timers_req_expiry_valid,
    input ina_rdma_expiry_t                    timers_req_expiry,
    input logic                                req_timers_expiry_ready,
    input logic                                timers_resp_tick,
    input logic                                post_valid,
    input ina_rdma_expiry_t                    post
);

  logic                [NUM_QPS-1:0]              running_q;
  logic                [NUM_QPS-1:0][EPOCH_W-1:0] epoch_q;
  longint unsigned                                start_q        [NUM_QPS];
  longint unsigned                                timeout_q      [NUM_QPS];
  longint unsigned                                ticks_q;
  logic                                           cmd_valid_q;
  ina_rdma_timer_cmd_t                            cmd_q;

  // Tick period
  int unsigned                                    period;
  int unsigned                                    since_tick_q;
  logic                                           period_known_q;

  // The model applies a command one cycle after the port, as the table does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else begin
      cmd_valid_q <= req_timers_cmd_valid;
      cmd_q       <= req_timers_cmd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticks_q <= 0;
    end else if (timers_resp_tick) begin
      ticks_q <= ticks_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
      epoch_q   <= '0;
      for (int qp = 0; qp < NUM_QPS; qp++) begin
        start_q[qp]   <= 0;
        timeout_q[qp] <= 0;
      end
    end else begin
      if (ctrl_timers_cfg_valid) begin
        timeout_q[ctrl_timers_cfg_qp] <= longint'(ctrl_timers_cfg_timeout);
      end
      if (post_valid) begin
        running_q[post.qp] <= 1'b0;
      end
      if (ctrl_timers_cfg_valid) begin
        running_q[ctrl_timers_cfg_qp] <= 1'b0;
      end
      if (cmd_valid_q) begin
        running_q[cmd_q.qp] <= cmd_q.run;
        epoch_q[cmd_q.qp]   <= cmd_q.epoch;
        start_q[cmd_q.qp]   <= ticks_q;
      end
    end
  end

  // Gaps between ticks
  assign period = (tick_cycles == '0) ? 1 : int'(tick_cycles);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick_q   <= 0;
      period_known_q <= 1'b0;
    end else begin
      since_tick_q <= timers_resp_tick ? 1 : since_tick_q + 1;
      if (!$stable(tick_cycles)) begin
        period_known_q <= 1'b0;
      end else if (timers_resp_tick) begin
        period_known_q <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  // Reset
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |->
      !timers_req_expiry_valid && !timers_resp_tick);
  /* verilator lint_on SYNCASYNCNET */

  // Tick every period
  a_tick_period :
  assert property (timers_resp_tick && period_known_q && $stable(
      tick_cycles
  ) |-> since_tick_q == period);

  a_tick_not_late :
  assert property (period_known_q && $stable(tick_cycles) |-> since_tick_q <= period);

  // Expiry handshake
  a_expiry_held :
  assert property (timers_req_expiry_valid && !req_timers_expiry_ready |=>
      timers_req_expiry_valid && $stable(
      timers_req_expiry
  ));

  // An expiry comes from a running timer of the current epoch, no earlier than
  // its timeout, and never in the cycle of a command for its QP.
  a_expiry_running :
  assert property (post_valid |-> running_q[post.qp] && (epoch_q[post.qp] == post.epoch));

  a_expiry_not_early :
  assert property (post_valid |-> ticks_q - start_q[post.qp] >= timeout_q[post.qp]);

  a_command_wins :
  assert property (post_valid |-> !(req_timers_cmd_valid && (req_timers_cmd.qp == post.qp))
      && !(cmd_valid_q && (cmd_q.qp == post.qp)));

  // Cases the tests should reach
  c_expiry :
  cover property (post_valid);

  c_expiry_stalled :
  cover property (timers_req_expiry_valid && !req_timers_expiry_ready);

  c_command_in_scan :
  cover property (cmd_valid_q && running_q[cmd_q.qp]);

endmodule

bind ina_rdma_timers ina_rdma_timers_chk u_timers_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .tick_cycles            (ctrl_units_settings.tick_cycles),
    .ctrl_timers_cfg_valid  (ctrl_timers_cfg_valid),
    .ctrl_timers_cfg_qp     (ctrl_timers_cfg_qp),
    .ctrl_timers_cfg_timeout(ctrl_timers_cfg_timeout),
    .req_timers_cmd_valid   (req_timers_cmd_valid),
    .req_timers_cmd         (req_timers_cmd),
    .timers_req_expiry_valid(timers_req_expiry_valid),
    .timers_req_expiry      (timers_req_expiry),
    .req_timers_expiry_ready(req_timers_expiry_ready),
    .timers_resp_tick       (timers_resp_tick),
    .post_valid             (scan_post_s1),
    .post                   (scan_expiry_s1)
);
