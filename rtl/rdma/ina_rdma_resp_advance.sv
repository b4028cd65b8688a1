// Advance of rcv_nxt over placed PSNs
// The run of passed slots is a parallel prefix around the ring of 64 slots that
// starts at rcv_nxt mod 64, so there is no rotate on the way. It stops at the
// first slot that is not placed or is the end of a message with an immediate
// that may not be passed. With credit the first pending such end is passed, and
// the next one is found off the critical path.
module ina_rdma_resp_advance
  import ina_rdma_pkg::*;
  import ina_rdma_resp_pkg::*;
(
    input  logic [   PSN_W-1:0] rcv_nxt,
    input  logic [   SLOTS-1:0] placed,
    input  logic [   SLOTS-1:0] imm_end,
    input  logic                first_valid,
    input  logic [  SLOT_W-1:0] first_slot,
    input  logic [RECORD_W-1:0] first_record,
    input  logic [ RECORDS-1:0] record_valid,
    input  logic                credit_ok,
    output logic [   SLOTS-1:0] run,
    output logic [   PSN_W-1:0] rcv_nxt_next,
    output logic                held_next,
    output logic                passed_first,
    output logic                first_valid_next,
    output logic [  SLOT_W-1:0] first_slot_next,
    output logic [RECORD_W-1:0] first_record_next,
    output logic [ RECORDS-1:0] record_valid_next
);

  localparam int unsigned UPPER_W = PSN_W - SLOT_W;

  logic [  SLOTS-1:0] start;
  logic [  SLOTS-1:0] first_onehot;
  logic [  SLOTS-1:0] passable;
  logic [  SLOTS-1:0] stop;
  logic               full;
  logic [ SLOT_W-1:0] end_slot;
  logic               carry;
  logic [UPPER_W-1:0] upper_plus_one;
  logic [  SLOTS-1:0] rest;
  logic [  SLOTS-1:0] next_onehot;
  logic [RECORDS-1:0] records_left;

  function automatic logic [SLOTS-1:0] rotate_left(input logic [SLOTS-1:0] value,
                                                   input int unsigned amount);
    return (value << amount) | (value >> (SLOTS - amount));
  endfunction

  // Slots from start up to each slot, around the ring, that all pass
  function automatic logic [SLOTS-1:0] ring_run(input logic [SLOTS-1:0] pass,
                                                input logic [SLOTS-1:0] from);
    logic [SLOTS-1:0] generate_bits;
    logic [SLOTS-1:0] propagate_bits;
    generate_bits  = pass & from;
    propagate_bits = pass & ~from;
    for (int unsigned level = 0; level < SLOT_W; level++) begin
      generate_bits  = generate_bits | (propagate_bits & rotate_left(generate_bits, 1 << level));
      propagate_bits = propagate_bits & rotate_left(propagate_bits, 1 << level);
    end
    return generate_bits;
  endfunction

  // First set slot at or after start, around the ring
  function automatic logic [SLOTS-1:0] ring_first(input logic [SLOTS-1:0] value,
                                                  input logic [SLOTS-1:0] from);
    logic [SLOTS-1:0] seen_bits;
    logic [SLOTS-1:0] open_bits;
    seen_bits = value;
    open_bits = ~from;
    for (int unsigned level = 0; level < SLOT_W; level++) begin
      seen_bits = seen_bits | (open_bits & rotate_left(seen_bits, 1 << level));
      open_bits = open_bits & rotate_left(open_bits, 1 << level);
    end
    return value & ~(rotate_left(seen_bits, 1) & ~from);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_of(input logic [SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (onehot[slot]) begin
        index = index | SLOT_W'(slot);
      end
    end
    return index;
  endfunction

  // Run of passed slots
  assign start          = SLOTS'(1) << rcv_nxt[SLOT_W-1:0];
  assign first_onehot   = first_valid ? (SLOTS'(1) << first_slot) : '0;
  assign passable       = placed & ~(imm_end & ~(credit_ok ? first_onehot : '0));
  assign run            = ring_run(passable, start);
  assign full           = &run;

  // New rcv_nxt from the slot where the run stopped, with a carry upwards
  assign stop           = ~run & (start | rotate_left(run, 1));
  assign end_slot       = full ? rcv_nxt[SLOT_W-1:0] : slot_of(stop);
  assign carry          = full || (end_slot < rcv_nxt[SLOT_W-1:0]);
  assign upper_plus_one = rcv_nxt[PSN_W-1:SLOT_W] + UPPER_W'(1);
  assign rcv_nxt_next   = {carry ? upper_plus_one : rcv_nxt[PSN_W-1:SLOT_W], end_slot};

  // A run that stops on a placed slot stops at an immediate end
  assign held_next      = |(placed & stop);
  assign passed_first   = credit_ok && |(run & first_onehot);

  // Next pending immediate end and its record after a pass
  assign rest           = imm_end & ~first_onehot;
  assign next_onehot    = ring_first(rest, start);

  always_comb begin
    records_left = record_valid;
    if (passed_first) begin
      records_left[first_record] = 1'b0;
    end
  end

  always_comb begin
    first_valid_next  = first_valid;
    first_slot_next   = first_slot;
    first_record_next = first_record;
    record_valid_next = records_left;
    if (passed_first) begin
      first_valid_next = |rest;
      first_slot_next  = slot_of(next_onehot);
      for (int unsigned step = RECORDS - 1; step > 0; step--) begin
        if (records_left[first_record+RECORD_W'(step)]) begin
          first_record_next = first_record + RECORD_W'(step);
        end
      end
    end
  end

endmodule
