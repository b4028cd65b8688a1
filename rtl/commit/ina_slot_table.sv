// Per-slot state in flops. The commit pipeline writes one slot per cycle, a
// setup marks its range fresh and a finished teardown frees its range, each in
// one cycle. These three never meet on a slot, because a setup takes only free
// slots and a range is freed only after every commit of its flow has left the
// pipeline.
module ina_slot_table
  import ina_pkg::*;
#(
    // These shadow the package sizes on purpose, so that the formal build can
    // shrink the tables.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_SLOTS = ina_pkg::NUM_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Commit write
    input  logic                            commit_slots_write_valid,
    input  logic            [   SLOT_W-1:0] commit_slots_write_slot,
    input  ina_slot_entry_t                 commit_slots_write_entry,
    // Setup range check and fill
    input  logic            [   SLOT_W-1:0] commit_slots_setup_base,
    input  logic            [  LOG2W_W-1:0] commit_slots_setup_log2_window,
    output logic                            slots_commit_setup_overlap,
    input  logic                            commit_slots_setup_decode,
    input  logic                            commit_slots_setup_valid,
    // Teardown release
    input  logic            [   SLOT_W-1:0] walker_slots_release_base,
    input  logic            [  LOG2W_W-1:0] walker_slots_release_log2_window,
    input  logic                            walker_slots_release_decode,
    input  logic                            walker_slots_release_valid,
    // Commit read
    input  logic            [NUM_SLOTS-1:0] commit_slots_read_select,
    output ina_slot_entry_t                 slots_commit_read_entry,
    // Every slot's entry
    output ina_slot_entry_t [NUM_SLOTS-1:0] slots_commit_entries
);

  localparam int unsigned RANGE_W = SLOT_W + 2;

  ina_slot_entry_t [NUM_SLOTS-1:0] slot_entry_q;
  logic            [NUM_SLOTS-1:0] setup_range;
  logic            [NUM_SLOTS-1:0] release_range;
  logic            [NUM_SLOTS-1:0] setup_range_q;
  logic            [NUM_SLOTS-1:0] release_range_q;
  logic            [NUM_SLOTS-1:0] slot_free;
  ina_slot_entry_t                 commit_read_entry;

  // Slots base .. base + 2^log2_window - 1
  function automatic logic [NUM_SLOTS-1:0] range_decode(input logic [SLOT_W-1:0] base,
                                                        input logic [LOG2W_W-1:0] log2_window);
    logic [RANGE_W-1:0] first;
    logic [RANGE_W-1:0] limit;
    first = RANGE_W'(base);
    limit = first + (RANGE_W'(1'b1) << log2_window);
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      range_decode[slot] = (RANGE_W'(slot) >= first) && (RANGE_W'(slot) < limit);
    end
  endfunction

  assign setup_range   = range_decode(commit_slots_setup_base, commit_slots_setup_log2_window);
  assign release_range = range_decode(walker_slots_release_base, walker_slots_release_log2_window);

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_free[slot] = (slot_entry_q[slot].state == SLOT_FREE);
    end
  end

  assign slots_commit_setup_overlap = |(setup_range & ~slot_free);

  // The fills use ranges decoded ahead, which keeps the decode out of the
  // write enables. A range is taken in the op's check cycle or in the walker's
  // egress step, while its base and window already stand in their registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_range_q <= '0;
    end else if (commit_slots_setup_decode) begin
      setup_range_q <= setup_range;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_range_q <= '0;
    end else if (walker_slots_release_decode) begin
      release_range_q <= release_range;
    end
  end

  // Slot updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_entry_q[slot] <= '{state: SLOT_FREE, default: '0};
      end
    end else begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        if (walker_slots_release_valid && release_range_q[slot]) begin
          slot_entry_q[slot] <= '{state: SLOT_FREE, default: '0};
        end else if (commit_slots_setup_valid && setup_range_q[slot]) begin
          slot_entry_q[slot] <= '{state: SLOT_FRESH, default: '0};
        end else if (commit_slots_write_valid && (commit_slots_write_slot == SLOT_W'(slot))) begin
          slot_entry_q[slot] <= commit_slots_write_entry;
        end
      end
    end
  end

  // Commit read, AND-OR with a one-hot select decoded a stage earlier
  always_comb begin
    commit_read_entry = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (commit_slots_read_select[slot]) begin
        commit_read_entry = commit_read_entry | slot_entry_q[slot];
      end
    end
  end

  assign slots_commit_read_entry = commit_read_entry;
  assign slots_commit_entries    = slot_entry_q;

endmodule
