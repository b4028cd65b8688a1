// Reference classification of the commit state checker and the forward proof
package ina_commit_reference_chk;
  import ina_pkg::*;

  typedef struct packed {
    ina_class_e verdict_class;
    logic       new_generation;
  } reference_class_t;

  // Class of one commit taken alone against its slot's entry, with no pipeline.
  // It reads only some fields of the configuration and the entry.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reference_class_t reference_classify(
      input logic active, input ina_flow_cfg_t cfg, input ina_slot_entry_t entry,
      input logic [SEQ_W-1:0] seq, input logic [MASK_W-1:0] rank_bit);
    logic [SEQ_W-1:0] window;
    logic [SEQ_W-1:0] tag_diff;
    logic [SEQ_W-1:0] start_diff;
    reference_class_t result;

    window     = SEQ_W'(1'b1) << cfg.log2_window;
    tag_diff   = seq - entry.tag;
    start_diff = seq - cfg.start;
    result     = '{verdict_class: CLASS_INACTIVE, new_generation: 1'b0};
    if (active) begin
      if ((cfg.mask & rank_bit) == '0) begin
        result.verdict_class = CLASS_RANK;
      end else if (entry.state == SLOT_FRESH) begin
        if (start_diff < window) begin
          result = '{verdict_class: CLASS_NEW, new_generation: 1'b1};
        end else begin
          result.verdict_class = start_diff[SEQ_W-1] ? CLASS_STALE : CLASS_TOO_NEW;
        end
      end else if (entry.state == SLOT_ACTIVE) begin
        if (tag_diff == '0) begin
          result.verdict_class = ((entry.bitmap & rank_bit) != '0) ? CLASS_DUPLICATE : CLASS_NEW;
        end else if ((tag_diff == '0 - window) && entry.prev_held) begin
          result.verdict_class = CLASS_RETRANSMIT;
        end else begin
          result.verdict_class = tag_diff[SEQ_W-1] ? CLASS_STALE : CLASS_TOO_NEW;
        end
      end else if (entry.state == SLOT_DONE) begin
        if (tag_diff == '0) begin
          result.verdict_class = CLASS_RETRANSMIT;
        end else if (tag_diff == window) begin
          result = '{verdict_class: CLASS_NEW, new_generation: 1'b1};
        end else begin
          result.verdict_class = tag_diff[SEQ_W-1] ? CLASS_STALE : CLASS_TOO_NEW;
        end
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot entry after a new contribution
  function automatic ina_slot_entry_t reference_update(
      input ina_slot_entry_t entry, input logic new_generation, input logic [SEQ_W-1:0] seq,
      input logic [MASK_W-1:0] rank_bit, input logic [MASK_W-1:0] mask);
    ina_slot_entry_t result;

    if (new_generation) begin
      result.tag       = seq;
      result.bitmap    = rank_bit;
      result.prev_held = (entry.state == SLOT_DONE);
      result.count     = COUNT_W'(1'b1);
    end else begin
      result.tag       = entry.tag;
      result.bitmap    = entry.bitmap | rank_bit;
      result.prev_held = entry.prev_held;
      result.count     = entry.count + COUNT_W'(1'b1);
    end
    result.state = (result.bitmap == mask) ? SLOT_DONE : SLOT_ACTIVE;
    return result;
  endfunction
endpackage
