// Drop and send counters, saturating
//
// Every drop pulse from a lane or the commit and every send event from the
// egress counts once. We register the per-counter increments first and add
// them in the next cycle, so a counter shows an event two cycles after its
// pulse. A clear in the cycle of an add keeps that add.
module ina_ctrl_counters
  import ina_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 12,
    parameter int unsigned COUNTER_W = 32
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic            [   NUM_LANES-1:0]                ingress_ctrl_drop_valid,
    input  ina_drop_e       [   NUM_LANES-1:0]                ingress_ctrl_drop,
    input  logic                                              commit_ctrl_drop_valid,
    input  ina_drop_e                                         commit_ctrl_drop,
    input  ina_send_event_t                                   egress_ctrl_event,
    input  logic            [NUM_COUNTERS-1:0]                ctrl_counters_clear,
    output logic            [NUM_COUNTERS-1:0][COUNTER_W-1:0] counters_ctrl_value
);

  // Counter order: drop reasons first, in the order of ina_drop_e
  localparam int unsigned NUM_DROP_COUNTERS = 8;
  localparam int unsigned CNT_RESULT = 8;
  localparam int unsigned CNT_ABORTED = 9;
  localparam int unsigned CNT_RESEND = 10;
  localparam int unsigned CNT_INVALID = 11;

  // Both lanes can hit one drop counter in the same cycle
  localparam int unsigned INC_W = 2;
  localparam logic [INC_W-1:0] INC_ONE = 1;

  logic [NUM_COUNTERS-1:0][INC_W-1:0] event_inc_s0;
  logic [NUM_COUNTERS-1:0][INC_W-1:0] event_inc_s1;

  // Increments
  always_comb begin
    event_inc_s0 = '0;

    for (int unsigned counter = 0; counter < NUM_DROP_COUNTERS; counter++) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (ingress_ctrl_drop_valid[lane] && (ingress_ctrl_drop[lane] == ina_drop_e'(counter + 1)))
        begin
          event_inc_s0[counter] = event_inc_s0[counter] + INC_ONE;
        end
      end

      if (commit_ctrl_drop_valid && (commit_ctrl_drop == ina_drop_e'(counter + 1))) begin
        event_inc_s0[counter] = event_inc_s0[counter] + INC_ONE;
      end
    end

    event_inc_s0[CNT_RESULT]  = INC_W'(egress_ctrl_event.result);
    event_inc_s0[CNT_ABORTED] = INC_W'(egress_ctrl_event.aborted);
    event_inc_s0[CNT_RESEND]  = INC_W'(egress_ctrl_event.resend);
    event_inc_s0[CNT_INVALID] = INC_W'(egress_ctrl_event.invalid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_inc_s1 <= '0;
    end else begin
      event_inc_s1 <= event_inc_s0;
    end
  end

  // Saturating add
  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    logic [COUNTER_W-1:0] count_q;
    logic [  COUNTER_W:0] count_sum;
    logic [COUNTER_W-1:0] count_d;

    assign count_sum = {1'b0, count_q} + (COUNTER_W + 1)'(event_inc_s1[counter]);

    always_comb begin
      if (ctrl_counters_clear[counter]) begin
        count_d = COUNTER_W'(event_inc_s1[counter]);
      end else if (count_sum[COUNTER_W]) begin
        count_d = '1;
      end else begin
        count_d = count_sum[COUNTER_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (ctrl_counters_clear[counter] || (event_inc_s1[counter] != '0)) begin
        count_q <= count_d;
      end
    end

    assign counters_ctrl_value[counter] = count_q;
  end

endmodule
