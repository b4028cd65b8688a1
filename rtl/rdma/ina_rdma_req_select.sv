// Select stage: which operation enters the pipeline
//
// QP commands go first and fetch errors second, from a small queue because
// the transmit path cannot wait. ACKs, expiries, completion operations, posts
// and sends then take turns in round-robin order, so none of them can hold
// off the others. A completion operation is picked only with credit, for the
// next QP whose completion flag is set, and a post only with credit, which it
// reserves for a refusal. A post waits while stage 2 holds an operation that
// can complete, because the completion queue takes one credit a cycle from us
// and a reserve in every such cycle could starve the completion.
module ina_rdma_req_select
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ctrl_req_cmd_valid,
    input  logic                                tx_req_fetch_error_valid,
    input  ina_rdma_fetch_error_t               tx_req_fetch_error,
    input  logic                                rx_req_ack_valid,
    input  logic                                timers_req_expiry_valid,
    input  logic                                s_wr_valid,
    input  logic                                tx_req_send_valid,
    input  logic                                ctrl_req_credit_ok,
    input  logic                                post_hold,
    input  logic                  [NUM_QPS-1:0] cq_due,
    output logic                  [NUM_OPS-1:0] pick,
    output logic                                pick_valid,
    output req_op_e                             pick_kind,
    output logic                                other_valid,
    output req_op_e                             other_kind,
    output ina_rdma_fetch_error_t               fetch_head,
    output logic                  [   QP_W-1:0] completion_qp,
    output logic                                fetch_full
);

  localparam int unsigned SHARED = 5;
  localparam int unsigned SHARED_W = 3;
  localparam int unsigned SHARED_POST = 3;
  localparam int unsigned SHARED_SPAN = 1 << SHARED_W;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FETCH_W = $bits(ina_rdma_fetch_error_t);

  // Round robin over ACK, expiry, completion, post and send
  logic [     SHARED-1:0]              shared_request;
  logic [     SHARED-1:0]              shared_grant;
  logic [SHARED_SPAN-1:0]              shared_request_wide;
  // Only the five real slots can be granted
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHARED_SPAN-1:0]              shared_grant_wide;
  logic [SHARED_SPAN-1:0]              other_grant_wide;
  // The post's slot of the pick without the post is never granted
  logic [     SHARED-1:0]              other_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHARED_SPAN-1:0]              other_request_wide;
  logic [    NUM_OPS-1:0]              other_pick;
  logic [   SHARED_W-1:0]              shared_last_q;
  logic                                shared_any;

  // Fetch errors, of which only the head is read
  logic [FETCH_DEPTH-1:0]              fetch_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FETCH_DEPTH-1:0][FETCH_W-1:0] fetch_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                fetch_pop;

  // Completion QP
  logic [    NUM_QPS-1:0]              cq_after;
  logic [       QP_W-1:0]              cq_pick_after;
  logic [       QP_W-1:0]              cq_pick_first;
  logic [       QP_W-1:0]              cq_last_q;
  logic                                completion_valid;

  // Fetch error queue
  assign fetch_pop = pick[REQ_FETCH];

  ina_shift_queue #(
      .DEPTH     (FETCH_DEPTH),
      .WIDTH     (FETCH_W),
      .DATA_RESET(1'b0)
  ) u_fetch_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (tx_req_fetch_error_valid),
      .push_data  (tx_req_fetch_error),
      .pop        (fetch_pop),
      .entry_valid(fetch_valid),
      .entry_data (fetch_data)
  );

  assign fetch_head = ina_rdma_fetch_error_t'(fetch_data[0]);
  assign fetch_full = fetch_valid[FETCH_DEPTH-1];

  // Completion QP, round robin after the one picked last
  always_comb begin
    for (int unsigned qp = 0; qp < NUM_QPS; qp++) begin
      cq_after[qp] = cq_due[qp] && (QP_W'(qp) > cq_last_q);
    end
  end

  always_comb begin
    cq_pick_after = '0;
    for (int qp = NUM_QPS - 1; qp >= 0; qp--) begin
      if (cq_after[qp]) begin
        cq_pick_after = QP_W'(qp);
      end
    end
  end

  always_comb begin
    cq_pick_first = '0;
    for (int qp = NUM_QPS - 1; qp >= 0; qp--) begin
      if (cq_due[qp]) begin
        cq_pick_first = QP_W'(qp);
      end
    end
  end

  assign completion_qp = (|cq_after) ? cq_pick_after : cq_pick_first;
  assign completion_valid = (|cq_due) && ctrl_req_credit_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_last_q <= '0;
    end else if (pick[REQ_COMPLETION]) begin
      cq_last_q <= completion_qp;
    end
  end

  // Shared slots
  assign shared_request = {
    tx_req_send_valid,
    s_wr_valid && ctrl_req_credit_ok && !post_hold,
    completion_valid,
    timers_req_expiry_valid,
    rx_req_ack_valid
  };

  // The requests are widened to a power of two, so that no index of the
  // search reads past them, and the index is one bit wider than the pointer,
  // so that the sum cannot wrap
  assign shared_request_wide = {{(SHARED_SPAN - SHARED) {1'b0}}, shared_request};

  function automatic logic [SHARED_SPAN-1:0] round_robin(input logic [SHARED_SPAN-1:0] request,
                                                         input logic [SHARED_W-1:0] last);
    logic [SHARED_SPAN-1:0] grant;
    logic [     SHARED_W:0] index;
    logic                   found;
    grant = '0;
    found = 1'b0;
    for (int unsigned step = 1; step <= SHARED; step++) begin
      index = {1'b0, last} + (SHARED_W + 1)'(step);
      if (index >= (SHARED_W + 1)'(SHARED)) begin
        index = index - (SHARED_W + 1)'(SHARED);
      end
      if (!found && request[index[SHARED_W-1:0]]) begin
        grant[index[SHARED_W-1:0]] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  assign shared_grant_wide = round_robin(shared_request_wide, shared_last_q);
  assign shared_grant = shared_grant_wide[SHARED-1:0];

  // The same pick without the post, which comes late from the host port. The
  // pick equals it whenever no post is taken, so the state read can start
  // from it.
  assign other_request_wide = shared_request_wide & ~(SHARED_SPAN'(1) << SHARED_POST);
  assign other_grant_wide = round_robin(other_request_wide, shared_last_q);
  assign other_grant = other_grant_wide[SHARED-1:0];

  assign shared_any = |shared_request;

  // Priority: commands, then fetch errors, then the shared slots
  always_comb begin
    pick = '0;
    if (ctrl_req_cmd_valid) begin
      pick[REQ_CMD] = 1'b1;
    end else if (fetch_valid[0]) begin
      pick[REQ_FETCH] = 1'b1;
    end else begin
      pick[REQ_ACK]        = shared_grant[0];
      pick[REQ_EXPIRY]     = shared_grant[1];
      pick[REQ_COMPLETION] = shared_grant[2];
      pick[REQ_POST]       = shared_grant[3];
      pick[REQ_SEND]       = shared_grant[4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_last_q <= SHARED_W'(SHARED - 1);
    end else if (!ctrl_req_cmd_valid && !fetch_valid[0] && shared_any) begin
      for (int unsigned index = 0; index < SHARED; index++) begin
        if (shared_grant[index]) begin
          shared_last_q <= SHARED_W'(index);
        end
      end
    end
  end

  always_comb begin
    other_pick = '0;
    if (ctrl_req_cmd_valid) begin
      other_pick[REQ_CMD] = 1'b1;
    end else if (fetch_valid[0]) begin
      other_pick[REQ_FETCH] = 1'b1;
    end else begin
      other_pick[REQ_ACK]        = other_grant[0];
      other_pick[REQ_EXPIRY]     = other_grant[1];
      other_pick[REQ_COMPLETION] = other_grant[2];
      other_pick[REQ_SEND]       = other_grant[4];
    end
  end

  assign pick_valid  = |pick;
  assign other_valid = |other_pick;

  always_comb begin
    pick_kind  = REQ_CMD;
    other_kind = REQ_CMD;
    for (int unsigned kind = 0; kind < NUM_OPS; kind++) begin
      if (pick[kind]) begin
        pick_kind = req_op_e'(kind);
      end
      if (other_pick[kind]) begin
        other_kind = req_op_e'(kind);
      end
    end
  end

endmodule
