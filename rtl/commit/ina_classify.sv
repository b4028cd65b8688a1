// Classification of one commit against its flow and slot entries.
// The outcome follows the slot state and d = seq - tag in 24-bit serial
// arithmetic, and a new contribution also yields the slot's next entry. The
// read stage hands us d, seq - start and the two rank tests, so the forward loop
// of the commit pipeline holds neither a subtractor nor a 64:1 mux.
module ina_classify
  import ina_pkg::*;
(
    input  ina_flow_state_e               commit_classify_flow_state,
    input  logic            [LOG2W_W-1:0] commit_classify_log2_window,
    input  logic            [ MASK_W-1:0] commit_classify_mask,
    input  ina_slot_entry_t               commit_classify_slot_entry,
    input  logic            [  SEQ_W-1:0] commit_classify_seq,
    input  logic            [ RANK_W-1:0] commit_classify_rank,
    input  logic            [  SEQ_W-1:0] commit_classify_tag_diff,
    input  logic            [  SEQ_W-1:0] commit_classify_start_diff,
    input  logic                          commit_classify_rank_in_mask,
    input  logic                          commit_classify_rank_in_bitmap,
    output ina_class_e                    classify_commit_class,
    output logic                          classify_commit_slot_write,
    output logic                          classify_commit_new_generation,
    output ina_slot_entry_t               classify_commit_slot_next,
    output logic            [COUNT_W-1:0] classify_commit_count,
    output logic                          classify_commit_complete
);

  logic [ SEQ_W-1:0] window;
  logic [ SEQ_W-1:0] window_neg;
  logic [MASK_W-1:0] rank_bit;
  logic              tag_same;
  logic              tag_next;
  logic              tag_prev;
  logic              tag_negative;
  logic              start_in_window;
  logic              start_negative;
  logic [MASK_W-1:0] bitmap_added;
  logic              complete_added;
  logic              complete_alone;

  // Sequence tests
  assign window          = SEQ_W'(1'b1) << commit_classify_log2_window;
  assign window_neg      = '0 - window;
  assign tag_same        = (commit_classify_tag_diff == '0);
  assign tag_next        = (commit_classify_tag_diff == window);
  assign tag_prev        = (commit_classify_tag_diff == window_neg);
  assign tag_negative    = commit_classify_tag_diff[SEQ_W-1];
  assign start_in_window = ((commit_classify_start_diff & window_neg) == '0);
  assign start_negative  = commit_classify_start_diff[SEQ_W-1];

  // Outcome
  always_comb begin
    classify_commit_class = CLASS_INACTIVE;
    classify_commit_new_generation = 1'b0;
    if (commit_classify_flow_state != FLOW_ACTIVE) begin
      classify_commit_class = CLASS_INACTIVE;
    end else if (!commit_classify_rank_in_mask) begin
      classify_commit_class = CLASS_RANK;
    end else begin
      case (commit_classify_slot_entry.state)
        SLOT_FRESH: begin
          if (start_in_window) begin
            classify_commit_class = CLASS_NEW;
            classify_commit_new_generation = 1'b1;
          end else if (start_negative) begin
            classify_commit_class = CLASS_STALE;
          end else begin
            classify_commit_class = CLASS_TOO_NEW;
          end
        end
        SLOT_ACTIVE: begin
          if (tag_same) begin
            classify_commit_class = commit_classify_rank_in_bitmap ? CLASS_DUPLICATE : CLASS_NEW;
          end else if (tag_prev && commit_classify_slot_entry.prev_held) begin
            classify_commit_class = CLASS_RETRANSMIT;
          end else if (tag_negative) begin
            classify_commit_class = CLASS_STALE;
          end else begin
            classify_commit_class = CLASS_TOO_NEW;
          end
        end
        SLOT_DONE: begin
          if (tag_same) begin
            classify_commit_class = CLASS_RETRANSMIT;
          end else if (tag_next) begin
            classify_commit_class = CLASS_NEW;
            classify_commit_new_generation = 1'b1;
          end else if (tag_negative) begin
            classify_commit_class = CLASS_STALE;
          end else begin
            classify_commit_class = CLASS_TOO_NEW;
          end
        end
        // An active flow owns no free slot, so this only covers a broken table
        SLOT_FREE: begin
          classify_commit_class = CLASS_INACTIVE;
        end
        default: begin
          classify_commit_class = CLASS_INACTIVE;
        end
      endcase
    end
  end

  // Both completion tests run ahead of the outcome, which only picks one
  assign rank_bit = MASK_W'(1'b1) << commit_classify_rank;
  assign bitmap_added = commit_classify_slot_entry.bitmap | rank_bit;
  assign complete_added = (bitmap_added == commit_classify_mask);
  assign complete_alone = (rank_bit == commit_classify_mask);

  // Next slot entry of a new contribution
  assign classify_commit_slot_write = (classify_commit_class == CLASS_NEW);
  assign classify_commit_count          = classify_commit_new_generation ? '0 : commit_classify_slot_entry.count;
  assign classify_commit_complete       = classify_commit_new_generation ? complete_alone : complete_added;

  always_comb begin
    classify_commit_slot_next.state = classify_commit_complete ? SLOT_DONE : SLOT_ACTIVE;
    classify_commit_slot_next.tag       = classify_commit_new_generation ? commit_classify_seq : commit_classify_slot_entry.tag;
    classify_commit_slot_next.bitmap = classify_commit_new_generation ? rank_bit : bitmap_added;
    classify_commit_slot_next.count = classify_commit_count + COUNT_W'(1'b1);
    classify_commit_slot_next.prev_held = classify_commit_new_generation ? (commit_classify_slot_entry.state == SLOT_DONE) : commit_classify_slot_entry.prev_held;
  end

endmodule
