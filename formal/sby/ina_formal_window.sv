// No slot is reused before its window advances

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and read only some fields of the wide structs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_window
  import ina_pkg::*;
#(
  // These shadow the package sizes on purpose, as in the commit unit
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS,
  parameter int unsigned NUM_SLOTS = ina_pkg::NUM_SLOTS
  /* verilator lint_on VARHIDDEN */
) (
  input logic                            clk,
  input logic                            rst_n,
  input ina_slot_entry_t [NUM_SLOTS-1:0] slot_entries,
  input logic            [NUM_FLOWS-1:0] flow_owned,
  input ina_flow_cfg_t   [NUM_FLOWS-1:0] flow_cfg
);

  ina_slot_entry_t [NUM_SLOTS-1:0] slot_entries_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_entries_q <= '0;
    end else begin
      slot_entries_q <= slot_entries;
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    ina_slot_entry_t              current;
    ina_slot_entry_t              previous;
    logic                         owned;
    logic            [ SEQ_W-1:0] window;
    logic            [SLOT_W-1:0] base;
    logic            [ SEQ_W-1:0] start;
    logic                         held;

    assign current    = slot_entries[slot];
    assign previous = slot_entries_q[slot];
    assign held   = (current.state == SLOT_ACTIVE) || (current.state == SLOT_DONE);

    // Owner of the slot in the flow view
    always_comb begin
      owned  = 1'b0;
      window = '0;
      base   = '0;
      start  = '0;
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if (flow_owned[flow_index] && (SLOT_W'(slot) >= flow_cfg[flow_index].base)
            && ((SLOT_W + 1)'(slot) < (SLOT_W + 1)'(flow_cfg[flow_index].base)
                                     + ((SLOT_W + 1)'(1) << flow_cfg[flow_index].log2_window))) begin
          owned  = 1'b1;
          window = window | (SEQ_W'(1) << flow_cfg[flow_index].log2_window);
          base   = base | flow_cfg[flow_index].base;
          start  = start | flow_cfg[flow_index].start;
        end
      end
    end

    // A held slot belongs to a flow
    assert property (@(posedge clk) disable iff (!rst_n) !held || owned);

    // Free becomes fresh, and fresh comes only from free
    assert property (@(posedge clk) disable iff (!rst_n)
      (previous.state != SLOT_FREE) || (current.state == SLOT_FREE) || (current.state == SLOT_FRESH));
    assert property (@(posedge clk) disable iff (!rst_n)
      (current.state != SLOT_FRESH) || (previous.state == SLOT_FREE) || (previous.state == SLOT_FRESH));

    // First generation after setup
    assert property (@(posedge clk) disable iff (!rst_n)
      !((previous.state == SLOT_FRESH) && held)
      || (((current.tag - start) < window) && (base + SLOT_W'(current.tag & (window - SEQ_W'(1))) == SLOT_W'(slot))
          && (current.count == COUNT_W'(1)) && !current.prev_held));

    // An active slot keeps its generation until done or freed
    assert property (@(posedge clk) disable iff (!rst_n)
      !((previous.state == SLOT_ACTIVE) && (current.state != SLOT_FREE))
      || (held && (current.tag == previous.tag) && ((previous.bitmap & ~current.bitmap) == '0)));

    // A done slot changes only to the next generation, W further on
    assert property (@(posedge clk) disable iff (!rst_n)
      !((previous.state == SLOT_DONE) && (current.state != SLOT_FREE) && (current != previous))
      || (held && (current.tag == previous.tag + window) && (current.count == COUNT_W'(1)) && current.prev_held));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_window #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
) u_formal_window (
  .clk         (clk),
  .rst_n       (rst_n),
  .slot_entries(slot_entries),
  .flow_owned  (u_formal_env.flow_owned),
  .flow_cfg    (u_formal_env.flow_cfg)
);
