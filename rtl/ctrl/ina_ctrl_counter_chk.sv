// Counter rule of the control checker and the counter proof
package ina_ctrl_counter_chk;
  import ina_pkg::*;

  // Drop reasons first, in the order of ina_drop_e, then the egress events
  localparam int unsigned NUM_DROP_COUNTERS = 8;
  localparam int unsigned NUM_COUNTERS = 12;
  localparam int unsigned COUNTER_W = 32;

  // Both lanes and the commit can hit one drop counter in the same cycle
  localparam int unsigned INC_W = 2;

  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  typedef logic [NUM_COUNTERS-1:0][INC_W-1:0] counter_inc_t;

  // Events of each counter in one cycle
  function automatic counter_inc_t counter_events(
      input logic [NUM_LANES-1:0] ingress_drop_valid, input ina_drop_e [NUM_LANES-1:0] ingress_drop,
      input logic commit_drop_valid, input ina_drop_e commit_drop,
      input ina_send_event_t egress_event);
    counter_inc_t events = '0;

    for (int unsigned counter = 0; counter < NUM_DROP_COUNTERS; counter++) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        events[counter] = events[counter]
            + INC_W'(ingress_drop_valid[lane] && (ingress_drop[lane] == ina_drop_e'(counter + 1)));
      end
      events[counter] = events[counter]
          + INC_W'(commit_drop_valid && (commit_drop == ina_drop_e'(counter + 1)));
    end

    events[NUM_DROP_COUNTERS]   = INC_W'(egress_event.result);
    events[NUM_DROP_COUNTERS+1] = INC_W'(egress_event.aborted);
    events[NUM_DROP_COUNTERS+2] = INC_W'(egress_event.resend);
    events[NUM_DROP_COUNTERS+3] = INC_W'(egress_event.invalid);
    return events;
  endfunction

  // Saturating add, in which a clear keeps the add of its own cycle
  function automatic logic [COUNTER_W-1:0] counter_after_add(
      input logic [COUNTER_W-1:0] value, input logic [INC_W-1:0] increment, input logic clear);
    if (clear) begin
      return COUNTER_W'(increment);
    end
    if ({1'b0, value} + (COUNTER_W + 1)'(increment) > (COUNTER_W + 1)'(COUNTER_MAX)) begin
      return COUNTER_MAX;
    end
    return value + COUNTER_W'(increment);
  endfunction

endpackage
