// Bound checker of the control port
module ina_ctrl_chk
  import ina_pkg::*;
  import ina_ctrl_counter_chk::*;
#(
    parameter int unsigned INT_W = 3
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic            [            11:0]       paddr,
    input logic            [            31:0]       pwdata,
    input logic            [             3:0]       pstrb,
    input logic            [             2:0]       pprot,
    input logic                                     pready,
    input logic            [            31:0]       prdata,
    input logic                                     pslverr,
    input logic                                     irq,
    input logic                                     ctrl_commit_op_valid,
    input ina_op_req_t                              ctrl_commit_op,
    input logic                                     commit_ctrl_op_ready,
    input logic                                     commit_ctrl_op_resp_valid,
    input ina_op_resp_t                             commit_ctrl_op_resp,
    input logic                                     commit_ctrl_teardown_done_valid,
    input logic                                     cmd_busy_q,
    input logic            [       INT_W-1:0]       int_status_q,
    input logic            [       INT_W-1:0]       int_enable_q,
    input logic            [   NUM_LANES-1:0]       ingress_ctrl_drop_valid,
    input ina_drop_e       [   NUM_LANES-1:0]       ingress_ctrl_drop,
    input logic                                     commit_ctrl_drop_valid,
    input ina_drop_e                                commit_ctrl_drop,
    input ina_send_event_t                          egress_ctrl_event,
    input logic            [NUM_COUNTERS-1:0]       counter_clear,
    input logic            [NUM_COUNTERS-1:0][31:0] counter_value
);

  localparam logic [11:0] ADDR_CMD = 12'h030;
  localparam int unsigned INT_OP_DONE = 0;
  localparam int unsigned INT_OP_ERROR = 1;
  localparam int unsigned INT_TEARDOWN_DONE = 2;

  logic                                  apb_setup;
  logic                                  apb_access;
  logic                                  apb_complete;
  logic                                  apb_open;
  logic                                  cmd_write;
  logic                                  cmd_write_ok;
  logic                                  op_stall;
  logic                                  resp_ok;
  logic                                  resp_error;
  logic                                  teardown_done;
  logic                                  op_accept;
  logic                                  op_outstanding_q;
  ina_op_e                               op_req_op_q;
  logic         [      FLOW_W-1:0]       op_req_flow_q;
  counter_inc_t                          report_inc;
  counter_inc_t                          report_inc_s1;
  logic         [NUM_COUNTERS-1:0][31:0] counter_next;

  assign apb_setup     = psel && !penable;
  assign apb_access    = psel && penable;
  assign apb_complete  = apb_access && pready;
  assign apb_open      = psel && !apb_complete;
  assign cmd_write     = apb_complete && pwrite && (paddr[11:2] == ADDR_CMD[11:2]);
  assign cmd_write_ok  = cmd_write && !pslverr;
  assign op_accept     = ctrl_commit_op_valid && commit_ctrl_op_ready;
  assign op_stall      = ctrl_commit_op_valid && !commit_ctrl_op_ready;
  assign resp_ok       = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.status == OP_OK);
  assign resp_error    = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.status != OP_OK);
  assign teardown_done = commit_ctrl_teardown_done_valid;

  // Op waiting for its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_outstanding_q <= 1'b0;
    end else if (op_accept || commit_ctrl_op_resp_valid) begin
      op_outstanding_q <= op_accept && !commit_ctrl_op_resp_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_req_op_q   <= OP_SETUP;
      op_req_flow_q <= '0;
    end else if (op_accept) begin
      op_req_op_q   <= ctrl_commit_op.op;
      op_req_flow_q <= ctrl_commit_op.flow;
    end
  end

  // Events of each counter in one cycle, and the value that they give one
  // cycle after their add
  assign report_inc = counter_events(
      ingress_ctrl_drop_valid,
      ingress_ctrl_drop,
      commit_ctrl_drop_valid,
      commit_ctrl_drop,
      egress_ctrl_event
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_inc_s1 <= '0;
    end else begin
      report_inc_s1 <= report_inc;
    end
  end

  always_comb begin
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      counter_next[counter] =
          counter_after_add(counter_value[counter], report_inc_s1[counter], counter_clear[counter]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  // The checker samples rst_n on purpose, to see the outputs low in reset. It
  // starts at the second edge in reset, because a reset that is low from time
  // zero gives the flops no negedge and they clear only at the first edge.
  // verilator lint_off SYNCASYNCNET
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |->
      !pready && !irq && !ctrl_commit_op_valid);
  // verilator lint_on SYNCASYNCNET

  // APB4 requester
  a_enable_with_select :
  assert property (penable |-> psel);

  a_setup_then_access :
  assert property (apb_setup |=> apb_access);

  a_access_held :
  assert property (apb_access && !pready |=> apb_access);

  a_request_stable :
  assert property (apb_open |=> $stable(paddr) && $stable(pwrite) && $stable(pprot));

  a_write_data_stable :
  assert property (apb_open && pwrite |=> $stable(pwdata) && $stable(pstrb));

  // APB4 completer
  // The sampled reset in the antecedent covers a setup phase in the last
  // reset cycle, which the completer takes one cycle late by design.
  a_no_wait_state :
  assert property (apb_setup && rst_n |=> pready);

  a_error_in_access :
  assert property (pslverr |-> apb_access && pready);

  a_response_known :
  assert property (apb_complete |-> !$isunknown(prdata) && !$isunknown(pslverr));

  // One op outstanding
  a_op_held :
  assert property (op_stall |=> ctrl_commit_op_valid && $stable(ctrl_commit_op));

  a_op_from_command :
  assert property ($rose(ctrl_commit_op_valid) |-> $past(cmd_write_ok));

  a_op_single :
  assert property (ctrl_commit_op_valid |-> !op_outstanding_q);

  a_resp_expected :
  assert property (commit_ctrl_op_resp_valid |-> op_outstanding_q || op_accept);

  a_resp_matches :
  assert property (commit_ctrl_op_resp_valid && op_outstanding_q |->
      (commit_ctrl_op_resp.op == op_req_op_q) && (commit_ctrl_op_resp.flow == op_req_flow_q));

  a_busy_tracks_op :
  assert property (cmd_busy_q == (ctrl_commit_op_valid || op_outstanding_q));

  a_command_refused_when_busy :
  assert property (cmd_write && cmd_busy_q |-> pslverr);

  // Interrupt
  a_irq_follows_status :
  assert property (irq == |(int_status_q & int_enable_q));

  a_op_done_source :
  assert property ($rose(int_status_q[INT_OP_DONE]) |-> $past(resp_ok));

  a_op_error_source :
  assert property ($rose(int_status_q[INT_OP_ERROR]) |-> $past(resp_error));

  a_teardown_done_source :
  assert property ($rose(int_status_q[INT_TEARDOWN_DONE]) |-> $past(teardown_done));

  // Counters
  for (genvar idx = 0; idx < NUM_COUNTERS; idx++) begin : g_counter
    a_counter_monotonic :
    assert property (!counter_clear[idx] |=> counter_value[idx] >= $past(counter_value[idx]));

    // Saturation at 0xFFFFFFFF, and a clear keeps the add of its cycle
    a_counter_rule :
    assert property (1'b1 |=> counter_value[idx] == $past(counter_next[idx]));
  end

endmodule

bind ina_ctrl ina_ctrl_chk #(
    .INT_W(INT_W)
) u_ctrl_chk (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .psel                           (psel),
    .penable                        (penable),
    .pwrite                         (pwrite),
    .paddr                          (paddr),
    .pwdata                         (pwdata),
    .pstrb                          (pstrb),
    .pprot                          (pprot),
    .pready                         (pready),
    .prdata                         (prdata),
    .pslverr                        (pslverr),
    .irq                            (irq),
    .ctrl_commit_op_valid           (ctrl_commit_op_valid),
    .ctrl_commit_op                 (ctrl_commit_op),
    .commit_ctrl_op_ready           (commit_ctrl_op_ready),
    .commit_ctrl_op_resp_valid      (commit_ctrl_op_resp_valid),
    .commit_ctrl_op_resp            (commit_ctrl_op_resp),
    .commit_ctrl_teardown_done_valid(commit_ctrl_teardown_done_valid),
    .cmd_busy_q                     (cmd_busy_q),
    .int_status_q                   (int_status_q),
    .int_enable_q                   (int_enable_q),
    .ingress_ctrl_drop_valid        (ingress_ctrl_drop_valid),
    .ingress_ctrl_drop              (ingress_ctrl_drop),
    .commit_ctrl_drop_valid         (commit_ctrl_drop_valid),
    .commit_ctrl_drop               (commit_ctrl_drop),
    .egress_ctrl_event              (egress_ctrl_event),
    .counter_clear                  (ctrl_counters_clear),
    .counter_value                  (counters_ctrl_value)
);
