// Bound checker of the transport's control port
module ina_rdma_ctrl_chk
  import ina_rdma_pkg::*;
#(
    parameter int unsigned INT_W = 3
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               psel,
    input logic                                               penable,
    input logic                                               pwrite,
    input logic             [  APB_ADDR_W-1:0]                paddr,
    input logic             [  APB_DATA_W-1:0]                pwdata,
    input logic             [  APB_STRB_W-1:0]                pstrb,
    input logic             [             2:0]                pprot,
    input logic                                               pready,
    input logic             [  APB_DATA_W-1:0]                prdata,
    input logic                                               pslverr,
    input logic                                               irq,
    input ina_rdma_qp_cmd_t                                   ctrl_pipes_cmd,
    input logic                                               ctrl_req_cmd_valid,
    input logic                                               req_ctrl_cmd_ready,
    input logic                                               ctrl_resp_cmd_valid,
    input logic                                               resp_ctrl_cmd_ready,
    input logic             [     NUM_QPS-1:0]                req_ctrl_quiet,
    input logic             [     NUM_QPS-1:0]                resp_ctrl_quiet,
    input logic                                               ctrl_timers_cfg_valid,
    input logic             [        QP_W-1:0]                ctrl_timers_cfg_qp,
    input logic                                               ctrl_req_credit_ok,
    input logic                                               req_ctrl_credit_reserve,
    input logic                                               req_ctrl_credit_release,
    input logic                                               ctrl_resp_credit_ok,
    input logic                                               req_ctrl_cqe_valid,
    input ina_rdma_cqe_t                                      req_ctrl_cqe,
    input logic                                               resp_ctrl_cqe_valid,
    input ina_rdma_cqe_t                                      resp_ctrl_cqe,
    input logic                                               m_cqe_valid,
    input logic                                               m_cqe_ready,
    input ina_rdma_cqe_t                                      m_cqe_data,
    input logic                                               req_ctrl_error_valid,
    input logic             [        QP_W-1:0]                req_ctrl_error_qp,
    input logic                                               resp_ctrl_error_valid,
    input logic             [        QP_W-1:0]                resp_ctrl_error_qp,
    input ina_rdma_events_t                                   rx_ctrl_events,
    input ina_rdma_events_t                                   resp_ctrl_events,
    input ina_rdma_events_t                                   req_ctrl_events,
    input ina_rdma_events_t                                   tx_ctrl_events,
    input logic                                               cmd_busy,
    input logic                                               cmd_done,
    input logic             [     NUM_QPS-1:0]                qp_ready,
    input logic             [     NUM_QPS-1:0]                send_error,
    input logic             [     NUM_QPS-1:0]                recv_error,
    input logic             [       INT_W-1:0]                int_status_q,
    input logic             [       INT_W-1:0]                int_enable_q,
    input logic             [NUM_COUNTERS-1:0]                counter_clear,
    input logic             [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_value
);

  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h040;
  localparam int unsigned INT_CMD_DONE = 0;
  localparam int unsigned INT_SEND_ERROR = 1;
  localparam int unsigned INT_RECV_ERROR = 2;
  localparam int unsigned SETTLE_MIN = 5;
  localparam int unsigned MODEL_DEPTH = 64;
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;
  localparam logic [COUNTER_W-1:0] COUNTER_ONE = 1;

  logic                                               apb_setup;
  logic                                               apb_access;
  logic                                               apb_complete;
  logic                                               apb_open;
  logic                                               cmd_write;

  // Offers and takes
  logic                                               req_take;
  logic                                               resp_take;
  logic                                               req_taken_q;
  logic                                               resp_taken_q;
  logic                                               both_taken;
  logic                                               req_issued;
  logic                                               resp_issued;
  int unsigned                                        since_taken_q;
  logic                                               quiet_prev_q;

  // Completion order
  ina_rdma_cqe_t                                      model_entry_q    [MODEL_DEPTH];
  int unsigned                                        model_write_q;
  int unsigned                                        model_read_q;
  int unsigned                                        model_count_q;
  int unsigned                                        model_reserved_q;
  int unsigned                                        push_count;
  int unsigned                                        staged_count_q;
  logic                                               pop;
  ina_rdma_cqe_t                                      model_head;
  int unsigned                                        count_after;
  logic                                               single_credit;
  logic                                               single_seen_q;
  logic                                               single_req_q;

  // Counters
  ina_rdma_events_t                                   events_s1;
  logic             [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_next;

  function automatic logic reset_done_here(input logic [QP_W-1:0] qp);
    return cmd_done && (ctrl_pipes_cmd.op == QP_CMD_RESET) && (ctrl_pipes_cmd.qp == qp);
  endfunction

  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign apb_complete = apb_access && pready;
  assign apb_open = psel && !apb_complete;
  assign cmd_write = apb_complete && pwrite && (paddr[APB_ADDR_W-1:2] == ADDR_CMD[APB_ADDR_W-1:2]);

  // Takes of the current command
  assign req_take = ctrl_req_cmd_valid && req_ctrl_cmd_ready;
  assign resp_take = ctrl_resp_cmd_valid && resp_ctrl_cmd_ready;
  assign req_issued = req_taken_q || req_take;
  assign resp_issued = resp_taken_q || resp_take;
  assign both_taken = req_issued && resp_issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_taken_q   <= 1'b0;
      resp_taken_q  <= 1'b0;
      since_taken_q <= 0;
      quiet_prev_q  <= 1'b0;
    end else begin
      if (cmd_done) begin
        req_taken_q  <= 1'b0;
        resp_taken_q <= 1'b0;
      end else begin
        req_taken_q  <= req_taken_q || req_take;
        resp_taken_q <= resp_taken_q || resp_take;
      end
      if ((req_take || resp_take) && both_taken) begin
        since_taken_q <= 0;
      end else begin
        since_taken_q <= since_taken_q + 1;
      end
      quiet_prev_q <= req_ctrl_quiet[ctrl_pipes_cmd.qp] && resp_ctrl_quiet[ctrl_pipes_cmd.qp];
    end
  end

  // Completion model
  assign pop = m_cqe_valid && m_cqe_ready;
  assign push_count = 32'(req_ctrl_cqe_valid) + 32'(resp_ctrl_cqe_valid);
  assign model_head = model_entry_q[model_read_q];
  assign count_after = model_count_q + model_reserved_q + push_count - 32'(pop)
      + 32'(req_ctrl_credit_reserve) - 32'(req_ctrl_credit_release);
  assign single_credit = ctrl_req_credit_ok != ctrl_resp_credit_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_seen_q <= 1'b0;
      single_req_q  <= 1'b0;
    end else if (single_credit) begin
      single_seen_q <= 1'b1;
      single_req_q  <= ctrl_req_credit_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_q <= 0;
      model_read_q <= 0;
      model_count_q <= 0;
      model_reserved_q <= 0;
      staged_count_q <= 0;
    end else begin
      model_reserved_q <= model_reserved_q + 32'(req_ctrl_credit_reserve)
          - 32'(req_ctrl_credit_release);
      staged_count_q <= push_count;
      if (req_ctrl_cqe_valid) begin
        model_entry_q[model_write_q] <= req_ctrl_cqe;
      end
      if (resp_ctrl_cqe_valid) begin
        model_entry_q[(model_write_q+32'(req_ctrl_cqe_valid))%MODEL_DEPTH] <= resp_ctrl_cqe;
      end
      model_write_q <= (model_write_q + push_count) % MODEL_DEPTH;
      model_read_q  <= (model_read_q + 32'(pop)) % MODEL_DEPTH;
      model_count_q <= model_count_q + push_count - 32'(pop);
    end
  end

  // Counter rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_s1 <= '0;
    end else begin
      events_s1 <= rx_ctrl_events | resp_ctrl_events | req_ctrl_events | tx_ctrl_events;
    end
  end

  always_comb begin
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (counter_clear[counter]) begin
        counter_next[counter] = COUNTER_W'(events_s1[counter]);
      end else if (events_s1[counter] && (counter_value[counter] != COUNTER_MAX)) begin
        counter_next[counter] = counter_value[counter] + COUNTER_ONE;
      end else begin
        counter_next[counter] = counter_value[counter];
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  // Reset
  // The check starts at the second edge in reset, because a reset that is low
  // from time zero gives the flops no negedge before the first edge.
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |->
      !pready && !irq && !m_cqe_valid && !ctrl_req_cmd_valid && !ctrl_resp_cmd_valid
      && !ctrl_req_credit_ok && !ctrl_resp_credit_ok && !ctrl_timers_cfg_valid);
  /* verilator lint_on SYNCASYNCNET */

  // APB4 requester
  a_enable_with_select :
  assert property (penable |-> psel);

  a_setup_then_access :
  assert property (apb_setup |=> apb_access);

  a_request_stable :
  assert property (apb_open |=> $stable(paddr) && $stable(pwrite) && $stable(pprot));

  a_write_data_stable :
  assert property (apb_open && pwrite |=> $stable(pwdata) && $stable(pstrb));

  // APB4 completer
  a_no_wait_state :
  assert property (apb_setup && rst_n |=> pready);

  a_error_only_on_busy_command :
  assert property (pslverr |-> cmd_write && cmd_busy);

  a_response_known :
  assert property (apb_complete |-> !$isunknown(prdata) && !$isunknown(pslverr));

  // Command offers
  a_req_offer_held :
  assert property (ctrl_req_cmd_valid && !req_ctrl_cmd_ready |=> ctrl_req_cmd_valid);

  a_resp_offer_held :
  assert property (ctrl_resp_cmd_valid && !resp_ctrl_cmd_ready |=> ctrl_resp_cmd_valid);

  a_command_stable :
  assert property (ctrl_req_cmd_valid || ctrl_resp_cmd_valid |=> $stable(ctrl_pipes_cmd));

  a_offers_together :
  assert property ($rose(
      ctrl_req_cmd_valid
  ) || $rose(
      ctrl_resp_cmd_valid
  ) |-> ctrl_req_cmd_valid && ctrl_resp_cmd_valid && !req_taken_q && !resp_taken_q);

  a_offer_while_busy :
  assert property (ctrl_req_cmd_valid || ctrl_resp_cmd_valid || ctrl_timers_cfg_valid |-> cmd_busy);

  a_timers_cfg_on_setup :
  assert property (ctrl_timers_cfg_valid |->
      (ctrl_pipes_cmd.op == QP_CMD_SETUP) && (ctrl_timers_cfg_qp == ctrl_pipes_cmd.qp));

  // A reset that went to the pipelines is done only on quiet flags sampled at
  // least four cycles after the later take.
  a_reset_waits_for_quiet :
  assert property (cmd_done && (ctrl_pipes_cmd.op == QP_CMD_RESET) && req_issued |->
      (since_taken_q >= SETTLE_MIN) && quiet_prev_q && resp_taken_q);

  a_done_after_takes :
  assert property (cmd_done && (req_issued || resp_issued) |-> both_taken);

  a_done_clears_busy :
  assert property (cmd_done |=> !cmd_busy);

  // QP bitmaps
  a_setup_only_in_reset :
  assert property (req_take && (ctrl_pipes_cmd.op == QP_CMD_SETUP) |->
      !qp_ready[ctrl_pipes_cmd.qp]);

  a_ready_after_setup :
  assert property (cmd_done && (ctrl_pipes_cmd.op == QP_CMD_SETUP) && req_issued |=> qp_ready[$past(
      ctrl_pipes_cmd.qp
  )]);

  a_not_ready_after_reset :
  assert property (cmd_done && (ctrl_pipes_cmd.op == QP_CMD_RESET) |=> !qp_ready[$past(
      ctrl_pipes_cmd.qp
  )] && !send_error[$past(
      ctrl_pipes_cmd.qp
  )] && !recv_error[$past(
      ctrl_pipes_cmd.qp
  )]);

  a_send_error_set :
  assert property (req_ctrl_error_valid && !reset_done_here(
      req_ctrl_error_qp
  ) |=> send_error[$past(
      req_ctrl_error_qp
  )]);

  a_recv_error_set :
  assert property (resp_ctrl_error_valid && !reset_done_here(
      resp_ctrl_error_qp
  ) |=> recv_error[$past(
      resp_ctrl_error_qp
  )]);

  // Interrupt
  a_irq_follows_status :
  assert property (irq == |(int_status_q & int_enable_q));

  a_cmd_done_source :
  assert property ($rose(int_status_q[INT_CMD_DONE]) |-> $past(cmd_done));

  a_send_error_source :
  assert property ($rose(int_status_q[INT_SEND_ERROR]) |-> $past(req_ctrl_error_valid));

  a_recv_error_source :
  assert property ($rose(int_status_q[INT_RECV_ERROR]) |-> $past(resp_ctrl_error_valid));

  // Completion credits
  a_req_push_with_credit :
  assert property (req_ctrl_cqe_valid && !req_ctrl_credit_release |-> ctrl_req_credit_ok);

  a_req_reserve_with_credit :
  assert property (req_ctrl_credit_reserve |-> ctrl_req_credit_ok);

  a_req_one_take :
  assert property (!(req_ctrl_credit_reserve && req_ctrl_cqe_valid && !req_ctrl_credit_release));

  a_release_reserved :
  assert property (req_ctrl_credit_release |-> model_reserved_q > 0);

  a_resp_push_with_credit :
  assert property (resp_ctrl_cqe_valid |-> ctrl_resp_credit_ok);

  a_credits_within_room :
  assert property (32'(ctrl_req_credit_ok) + 32'(ctrl_resp_credit_ok) + model_count_q
      + model_reserved_q <= CQ_DEPTH);

  a_no_overflow :
  assert property (model_count_q <= CQ_DEPTH);

  // Flags offer every entry left after this cycle, up to two, and a single
  // entry goes to the two producers in turn.
  a_credits_offered :
  assert property ($past(rst_n) |-> 32'(ctrl_req_credit_ok) + 32'(ctrl_resp_credit_ok)
      == ((CQ_DEPTH - $past(
      count_after
  ) >= 2) ? 2 : CQ_DEPTH - $past(
      count_after
  )));

  a_single_credit_alternates :
  assert property (single_credit && single_seen_q |-> ctrl_req_credit_ok != single_req_q);

  // Completion order, the requester's push first in a shared cycle. A push is
  // offered on the port from the next cycle on.
  a_valid_when_held :
  assert property (m_cqe_valid == (model_count_q != staged_count_q));

  a_order :
  assert property (m_cqe_valid |-> m_cqe_data == model_head);

  a_cqe_held :
  assert property (m_cqe_valid && !m_cqe_ready |=> m_cqe_valid && $stable(m_cqe_data));

  // Event sources never overlap
  a_events_disjoint :
  assert property (((rx_ctrl_events & resp_ctrl_events) == '0)
      && ((rx_ctrl_events & req_ctrl_events) == '0)
      && ((rx_ctrl_events & tx_ctrl_events) == '0)
      && ((resp_ctrl_events & req_ctrl_events) == '0)
      && ((resp_ctrl_events & tx_ctrl_events) == '0)
      && ((req_ctrl_events & tx_ctrl_events) == '0));

  // Counters saturate, and a clear keeps the add of its cycle
  for (genvar idx = 0; idx < NUM_COUNTERS; idx++) begin : g_counter
    a_counter_rule :
    assert property (1'b1 |=> counter_value[idx] == $past(counter_next[idx]));
  end

  // Cases the tests should reach
  c_two_pushes :
  cover property (req_ctrl_cqe_valid && resp_ctrl_cqe_valid);

  c_queue_full :
  cover property (model_count_q == CQ_DEPTH);

  c_single_credit_req :
  cover property (ctrl_req_credit_ok && !ctrl_resp_credit_ok);

  c_single_credit_resp :
  cover property (!ctrl_req_credit_ok && ctrl_resp_credit_ok);

  c_reset_waits :
  cover property (cmd_done && (ctrl_pipes_cmd.op == QP_CMD_RESET) && req_taken_q
      && (since_taken_q > SETTLE_MIN));

endmodule

bind ina_rdma_ctrl ina_rdma_ctrl_chk #(
    .INT_W(INT_W)
) u_ctrl_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .paddr                  (paddr),
    .pwdata                 (pwdata),
    .pstrb                  (pstrb),
    .pprot                  (pprot),
    .pready                 (pready),
    .prdata                 (prdata),
    .pslverr                (pslverr),
    .irq                    (irq),
    .ctrl_pipes_cmd         (ctrl_pipes_cmd),
    .ctrl_req_cmd_valid     (ctrl_req_cmd_valid),
    .req_ctrl_cmd_ready     (req_ctrl_cmd_ready),
    .ctrl_resp_cmd_valid    (ctrl_resp_cmd_valid),
    .resp_ctrl_cmd_ready    (resp_ctrl_cmd_ready),
    .req_ctrl_quiet         (req_ctrl_quiet),
    .resp_ctrl_quiet        (resp_ctrl_quiet),
    .ctrl_timers_cfg_valid  (ctrl_timers_cfg_valid),
    .ctrl_timers_cfg_qp     (ctrl_timers_cfg_qp),
    .ctrl_req_credit_ok     (ctrl_req_credit_ok),
    .req_ctrl_credit_reserve(req_ctrl_credit_reserve),
    .req_ctrl_credit_release(req_ctrl_credit_release),
    .ctrl_resp_credit_ok    (ctrl_resp_credit_ok),
    .req_ctrl_cqe_valid     (req_ctrl_cqe_valid),
    .req_ctrl_cqe           (req_ctrl_cqe),
    .resp_ctrl_cqe_valid    (resp_ctrl_cqe_valid),
    .resp_ctrl_cqe          (resp_ctrl_cqe),
    .m_cqe_valid            (m_cqe_valid),
    .m_cqe_ready            (m_cqe_ready),
    .m_cqe_data             (m_cqe_data),
    .req_ctrl_error_valid   (req_ctrl_error_valid),
    .req_ctrl_error_qp      (req_ctrl_error_qp),
    .resp_ctrl_error_valid  (resp_ctrl_error_valid),
    .resp_ctrl_error_qp     (resp_ctrl_error_qp),
    .rx_ctrl_events         (rx_ctrl_events),
    .resp_ctrl_events       (resp_ctrl_events),
    .req_ctrl_events        (req_ctrl_events),
    .tx_ctrl_events         (tx_ctrl_events),
    .cmd_busy               (cmd_ctrl_busy),
    .cmd_done               (cmd_ctrl_done),
    .qp_ready               (cmd_ctrl_qp_ready),
    .send_error             (cmd_ctrl_send_error),
    .recv_error             (cmd_ctrl_recv_error),
    .int_status_q           (int_status_q),
    .int_enable_q           (int_enable_q),
    .counter_clear          (ctrl_counters_clear),
    .counter_value          (counters_ctrl_value)
);
