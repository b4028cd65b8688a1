// Clear and saturation rule of the counters, from any counter value

/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_counters
  import ina_pkg::*;
#(
  parameter int unsigned NUM_COUNTERS = 12,
  parameter int unsigned COUNTER_W = 32
) (
  input logic                                              clk,
  input logic                                              rst_n,
  input logic            [   NUM_LANES-1:0]                ingress_ctrl_drop_valid,
  input ina_drop_e       [   NUM_LANES-1:0]                ingress_ctrl_drop,
  input logic                                              commit_ctrl_drop_valid,
  input ina_drop_e                                         commit_ctrl_drop,
  input ina_send_event_t                                   egress_ctrl_event,
  input logic            [NUM_COUNTERS-1:0]                ctrl_counters_clear,
  input logic            [NUM_COUNTERS-1:0][COUNTER_W-1:0] counters_ctrl_value
);

  localparam int unsigned NUM_DROP_COUNTERS = 8;
  localparam int unsigned INC_W = 2;
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  // The proof starts from any state, so the counters hold any value. Our own
  // copies of the increments become valid two cycles in. This module never
  // runs in the simulator, so the initial value is safe here.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] armed_q = 2'b00;
  /* verilator lint_on PROCASSINIT */
  logic [NUM_COUNTERS-1:0][INC_W-1:0] report_inc;
  logic [NUM_COUNTERS-1:0][INC_W-1:0] report_inc_s1;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] expected_s2;

  // Reset stays released
  assume property (@(posedge clk) rst_n);

  // Events of each counter in one cycle
  always_comb begin
    report_inc = '0;
    for (int unsigned counter = 0; counter < NUM_DROP_COUNTERS; counter++) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        report_inc[counter] = report_inc[counter]
            + INC_W'(ingress_ctrl_drop_valid[lane] && (ingress_ctrl_drop[lane] == ina_drop_e'(counter + 1)));
      end
      report_inc[counter] = report_inc[counter]
          + INC_W'(commit_ctrl_drop_valid && (commit_ctrl_drop == ina_drop_e'(counter + 1)));
    end
    report_inc[NUM_DROP_COUNTERS]   = INC_W'(egress_ctrl_event.result);
    report_inc[NUM_DROP_COUNTERS+1] = INC_W'(egress_ctrl_event.aborted);
    report_inc[NUM_DROP_COUNTERS+2] = INC_W'(egress_ctrl_event.resend);
    report_inc[NUM_DROP_COUNTERS+3] = INC_W'(egress_ctrl_event.invalid);
  end

  // Expected value: the add of the events reported two cycles back, on top of
  // the old value or, with a clear in the add cycle, on top of zero
  always_ff @(posedge clk) begin
    armed_q       <= {armed_q[0], 1'b1};
    report_inc_s1 <= report_inc;
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (ctrl_counters_clear[counter]) begin
        expected_s2[counter] <= COUNTER_W'(report_inc_s1[counter]);
      end else if ({1'b0, counters_ctrl_value[counter]} + (COUNTER_W + 1)'(report_inc_s1[counter])
                   > (COUNTER_W + 1)'(COUNTER_MAX)) begin
        expected_s2[counter] <= COUNTER_MAX;
      end else begin
        expected_s2[counter] <= counters_ctrl_value[counter] + COUNTER_W'(report_inc_s1[counter]);
      end
    end
  end

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    assert property (@(posedge clk) !armed_q[1] || (counters_ctrl_value[counter] == expected_s2[counter]));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind ina_ctrl_counters ina_formal_counters #(
  .NUM_COUNTERS(NUM_COUNTERS),
  .COUNTER_W   (COUNTER_W)
) u_formal_counters (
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
