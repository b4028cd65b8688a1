// Completion queue with two pushes a cycle and credit flags
//
// The requester and the responder can each push one completion a cycle, the
// requester's first when both push. Pushes are registered once and then
// written into a ring of flops, so neither the producers' valids nor the
// host's ready drive the wide entry enables directly. Each credit flag is
// registered for the next cycle from the entries left free after this cycle's
// pushes and pop, counting the registered pushes and the requester's
// reservations as held. A post reserves its credit when it issues, so that a
// refusal always has room, and gives it back when it is decided. A refused
// post pushes in that same cycle, which turns the reservation into an entry.
module ina_rdma_ctrl_cq
  import ina_rdma_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          req_ctrl_credit_reserve,
    input  logic          req_ctrl_credit_release,
    input  logic          req_ctrl_cqe_valid,
    input  ina_rdma_cqe_t req_ctrl_cqe,
    input  logic          resp_ctrl_cqe_valid,
    input  ina_rdma_cqe_t resp_ctrl_cqe,
    output logic          ctrl_req_credit_ok,
    output logic          ctrl_resp_credit_ok,
    output logic          m_cqe_valid,
    input  logic          m_cqe_ready,
    output ina_rdma_cqe_t m_cqe_data
);

  localparam int unsigned INDEX_W = $clog2(CQ_DEPTH);
  localparam logic [CQ_COUNT_W-1:0] CQ_ONE_FREE = CQ_COUNT_W'(CQ_DEPTH - 1);

  logic                           req_valid_s1;
  ina_rdma_cqe_t                  req_cqe_s1;
  logic                           resp_valid_s1;
  ina_rdma_cqe_t                  resp_cqe_s1;

  logic                           pop;
  logic                           first_push;
  ina_rdma_cqe_t                  first_data;
  logic                           second_push;
  logic          [   INDEX_W-1:0] first_index;
  logic          [   INDEX_W-1:0] second_index;

  ina_rdma_cqe_t [  CQ_DEPTH-1:0] entry_q;
  logic          [   INDEX_W-1:0] write_index_q;
  logic          [   INDEX_W-1:0] read_index_q;
  logic          [CQ_COUNT_W-1:0] ring_count_q;
  logic          [CQ_COUNT_W-1:0] ring_count_d;
  logic          [CQ_COUNT_W-1:0] count_d;
  logic          [CQ_COUNT_W-1:0] reserved_q;
  logic          [CQ_COUNT_W-1:0] reserved_d;
  logic                           head_valid_q;

  logic                           credit_turn_q;
  logic                           credit_two_d;
  logic                           credit_one_d;
  logic                           req_credit_q;
  logic                           resp_credit_q;

  // Push register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1  <= 1'b0;
      resp_valid_s1 <= 1'b0;
    end else begin
      req_valid_s1  <= req_ctrl_cqe_valid;
      resp_valid_s1 <= resp_ctrl_cqe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_ctrl_cqe_valid) begin
      req_cqe_s1 <= req_ctrl_cqe;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_ctrl_cqe_valid) begin
      resp_cqe_s1 <= resp_ctrl_cqe;
    end
  end

  // Push order
  assign pop          = head_valid_q && m_cqe_ready;
  assign first_push   = req_valid_s1 || resp_valid_s1;
  assign first_data   = req_valid_s1 ? req_cqe_s1 : resp_cqe_s1;
  assign second_push  = req_valid_s1 && resp_valid_s1;
  assign first_index  = write_index_q;
  assign second_index = write_index_q + INDEX_W'(1);

  // Ring
  // Entries carry no reset, because the port shows the head only while it is
  // valid.
  for (genvar index = 0; index < CQ_DEPTH; index++) begin : g_entry
    logic write_first;
    logic write_second;

    assign write_first  = first_push && (first_index == INDEX_W'(index));
    assign write_second = second_push && (second_index == INDEX_W'(index));

    always_ff @(posedge clk) begin
      if (write_first || write_second) begin
        entry_q[index] <= write_first ? first_data : resp_cqe_s1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
    end else if (first_push) begin
      write_index_q <= write_index_q + INDEX_W'(first_push) + INDEX_W'(second_push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
    end else if (pop) begin
      read_index_q <= read_index_q + INDEX_W'(1);
    end
  end

  // Occupancy
  // The credit count also holds the pushes of this cycle, which reach the
  // ring one cycle later.
  assign ring_count_d = ring_count_q + CQ_COUNT_W'(first_push) + CQ_COUNT_W'(second_push)
      - CQ_COUNT_W'(pop);
  assign reserved_d = reserved_q + CQ_COUNT_W'(req_ctrl_credit_reserve)
      - CQ_COUNT_W'(req_ctrl_credit_release);
  assign count_d = ring_count_d + reserved_d + CQ_COUNT_W'(req_ctrl_cqe_valid)
      + CQ_COUNT_W'(resp_ctrl_cqe_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count_q <= '0;
      reserved_q   <= '0;
      head_valid_q <= 1'b0;
    end else begin
      ring_count_q <= ring_count_d;
      reserved_q   <= reserved_d;
      head_valid_q <= (ring_count_d != '0);
    end
  end

  // Credit flags
  // With one entry left we offer it to one producer only, and swap the
  // producer every such cycle so that neither can be starved.
  assign credit_two_d = (count_d < CQ_ONE_FREE);
  assign credit_one_d = (count_d == CQ_ONE_FREE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_turn_q <= 1'b0;
    end else if (credit_one_d) begin
      credit_turn_q <= !credit_turn_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credit_q  <= 1'b0;
      resp_credit_q <= 1'b0;
    end else begin
      req_credit_q  <= credit_two_d || (credit_one_d && !credit_turn_q);
      resp_credit_q <= credit_two_d || (credit_one_d && credit_turn_q);
    end
  end

  // Outputs
  assign ctrl_req_credit_ok  = req_credit_q;
  assign ctrl_resp_credit_ok = resp_credit_q;
  assign m_cqe_valid         = head_valid_q;
  assign m_cqe_data          = head_valid_q ? entry_q[read_index_q] : '0;

endmodule
