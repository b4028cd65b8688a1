// Clear and saturation rule of the counters, from any counter value

/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_counters
  import ina_pkg::*;
  import ina_ctrl_counter_chk::*;
(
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

  // The proof starts from any state, so the counters hold any value. Our own
  // copies of the increments become valid two cycles in. This module never
  // runs in the simulator, so the initial value is safe here.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] armed_q = 2'b00;
  /* verilator lint_on PROCASSINIT */
  counter_inc_t report_inc;
  counter_inc_t report_inc_s1;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] expected_s2;

  // Reset stays released
  assume property (@(posedge clk) rst_n);

  // Events of each counter in one cycle
  assign report_inc = counter_events(
      ingress_ctrl_drop_valid,
      ingress_ctrl_drop,
      commit_ctrl_drop_valid,
      commit_ctrl_drop,
      egress_ctrl_event
  );

  // Expected value: the add of the events reported two cycles back, on top of
  // the old value or, with a clear in the add cycle, on top of zero
  always_ff @(posedge clk) begin
    armed_q       <= {armed_q[0], 1'b1};
    report_inc_s1 <= report_inc;
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      expected_s2[counter] <= counter_after_add(
          counters_ctrl_value[counter], report_inc_s1[counter], ctrl_counters_clear[counter]);
    end
  end

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    assert property (@(posedge clk) !armed_q[1] || (counters_ctrl_value[counter] == expected_s2[counter]));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind ina_ctrl_counters ina_formal_counters u_formal_counters (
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
