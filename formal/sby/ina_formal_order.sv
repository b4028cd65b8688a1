// Commit order, and one verdict for every request

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and read only some fields of the wide structs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_order
  import ina_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic            [NUM_LANES-1:0] ingress_commit_req_valid,
  input ina_commit_req_t [NUM_LANES-1:0] ingress_commit_req,
  input logic            [NUM_LANES-1:0] commit_ingress_verdict_valid,
  input ina_verdict_t    [NUM_LANES-1:0] commit_ingress_verdict
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned LATENCY_MAX = 5;

  typedef struct packed {
    logic [LANE_W-1:0]  lane;
    logic [ENTRY_W-1:0] entry;
    logic [AGE_W-1:0]   age;
  } order_item_t;

  order_item_t  [QUEUE_DEPTH-1:0] queue_q;
  logic         [      QUEUE_W:0] queue_count_q;
  logic                           queue_pop;
  logic         [      QUEUE_W:0] queue_kept;
  logic         [    STAMP_W-1:0] stamp_q;
  logic                           verdict_any;
  logic         [     LANE_W-1:0] verdict_lane;
  ina_verdict_t                   verdict;
  order_item_t                    head;

  assign verdict_any  = |commit_ingress_verdict_valid;
  assign verdict_lane = commit_ingress_verdict_valid[1] ? LANE_W'(1) : LANE_W'(0);
  assign verdict      = commit_ingress_verdict[verdict_lane];
  assign head         = queue_q[0];

  // Expected order: pop the head, age the rest, then push lane 0 and lane 1
  assign queue_pop    = verdict_any && (queue_count_q != '0);
  assign queue_kept   = queue_count_q - (QUEUE_W + 1)'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q       <= '0;
      queue_count_q <= '0;
    end else begin
      for (int unsigned item = 0; item < QUEUE_DEPTH; item++) begin
        if ((QUEUE_W + 1)'(item) < queue_kept) begin
          queue_q[item]     <= queue_q[QUEUE_W'(item+32'(queue_pop))];
          queue_q[item].age <= queue_q[QUEUE_W'(item+32'(queue_pop))].age + AGE_W'(1);
        end else if (((QUEUE_W + 1)'(item) == queue_kept) && ingress_commit_req_valid[0]) begin
          queue_q[item] <= '{lane: LANE_W'(0), entry: ingress_commit_req[0].entry, age: '0};
        end else if (((QUEUE_W + 1)'(item) == queue_kept) && ingress_commit_req_valid[1]) begin
          queue_q[item] <= '{lane: LANE_W'(1), entry: ingress_commit_req[1].entry, age: '0};
        end else if (((QUEUE_W + 1)'(item) == queue_kept + 1'b1) && (&ingress_commit_req_valid)) begin
          queue_q[item] <= '{lane: LANE_W'(1), entry: ingress_commit_req[1].entry, age: '0};
        end
      end
      queue_count_q <= queue_kept + (QUEUE_W + 1)'(ingress_commit_req_valid[0])
                     + (QUEUE_W + 1)'(ingress_commit_req_valid[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else if (verdict_any && verdict.applied) begin
      stamp_q <= stamp_q + STAMP_W'(1);
    end
  end

  // One verdict a cycle, for the oldest request
  assert property (@(posedge clk) disable iff (!rst_n) commit_ingress_verdict_valid != 2'b11);
  assert property (@(posedge clk) disable iff (!rst_n) !verdict_any || (queue_count_q != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
    !verdict_any || ((verdict_lane == head.lane) && (verdict.entry == head.entry)));

  // Every request answered in time, and the queue never fills
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_count_q == '0) || (head.age < AGE_W'(LATENCY_MAX)));
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= (QUEUE_W + 1)'(QUEUE_DEPTH - 2));

  // Stamps count the applied verdicts
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict.applied) || (verdict.stamp == stamp_q));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_order u_formal_order (
  .clk                         (clk),
  .rst_n                       (rst_n),
  .ingress_commit_req_valid    (ingress_commit_req_valid),
  .ingress_commit_req          (ingress_commit_req),
  .commit_ingress_verdict_valid(commit_ingress_verdict_valid),
  .commit_ingress_verdict      (commit_ingress_verdict)
);
