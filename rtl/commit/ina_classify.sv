// Classification of one commit against its flow and slot entries.
// The outcome follows the slot state and d = seq - tag in 24-bit serial
// arithmetic, and a new contribution also yields the slot's next entry. The
// read stage hands us d, seq - start and the two rank tests, so the forward loop
// of the commit pipeline holds neither a subtractor nor a 64:1 mux.
module ina_classify
  import ina_pkg::*;
(
    input  ina_flow_state_e               flow_state,
    input  logic            [LOG2W_W-1:0] flow_log2_window,
    input  logic            [ MASK_W-1:0] flow_mask,
    input  ina_slot_entry_t               slot_entry,
    input  logic            [  SEQ_W-1:0] seq,
    input  logic            [ RANK_W-1:0] rank,
    input  logic            [  SEQ_W-1:0] tag_diff,
    input  logic            [  SEQ_W-1:0] start_diff,
    input  logic                          rank_in_mask,
    input  logic                          rank_in_bitmap,
    output ina_class_e                    commit_class,
    output logic                          slot_write,
    output logic                          new_generation,
    output ina_slot_entry_t               slot_next,
    output logic            [COUNT_W-1:0] count,
    output logic                          complete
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
  assign window          = SEQ_W'(1'b1) << flow_log2_window;
  assign window_neg      = '0 - window;
  assign tag_same        = (tag_diff == '0);
  assign tag_next        = (tag_diff == window);
  assign tag_prev        = (tag_diff == window_neg);
  assign tag_negative    = tag_diff[SEQ_W-1];
  assign start_in_window = ((start_diff & window_neg) == '0);
  assign start_negative  = start_diff[SEQ_W-1];

  // Outcome
  always_comb begin
    commit_class   = CLASS_INACTIVE;
    new_generation = 1'b0;
    if (flow_state != FLOW_ACTIVE) begin
      commit_class = CLASS_INACTIVE;
    end else if (!rank_in_mask) begin
      commit_class = CLASS_RANK;
    end else begin
      case (slot_entry.state)
        SLOT_FRESH: begin
          if (start_in_window) begin
            commit_class   = CLASS_NEW;
            new_generation = 1'b1;
          end else if (start_negative) begin
            commit_class = CLASS_STALE;
          end else begin
            commit_class = CLASS_TOO_NEW;
          end
        end
        SLOT_ACTIVE: begin
          if (tag_same) begin
            commit_class = rank_in_bitmap ? CLASS_DUPLICATE : CLASS_NEW;
          end else if (tag_prev && slot_entry.prev_held) begin
            commit_class = CLASS_RETRANSMIT;
          end else if (tag_negative) begin
            commit_class = CLASS_STALE;
          end else begin
            commit_class = CLASS_TOO_NEW;
          end
        end
        SLOT_DONE: begin
          if (tag_same) begin
            commit_class = CLASS_RETRANSMIT;
          end else if (tag_next) begin
            commit_class   = CLASS_NEW;
            new_generation = 1'b1;
          end else if (tag_negative) begin
            commit_class = CLASS_STALE;
          end else begin
            commit_class = CLASS_TOO_NEW;
          end
        end
        // An active flow owns no free slot, so this only covers a broken table
        SLOT_FREE: begin
          commit_class = CLASS_INACTIVE;
        end
        default: begin
          commit_class = CLASS_INACTIVE;
        end
      endcase
    end
  end

  // Both completion tests run ahead of the outcome, which only picks one
  assign rank_bit       = MASK_W'(1'b1) << rank;
  assign bitmap_added   = slot_entry.bitmap | rank_bit;
  assign complete_added = (bitmap_added == flow_mask);
  assign complete_alone = (rank_bit == flow_mask);

  // Next slot entry of a new contribution
  assign slot_write     = (commit_class == CLASS_NEW);
  assign count          = new_generation ? '0 : slot_entry.count;
  assign complete       = new_generation ? complete_alone : complete_added;

  always_comb begin
    slot_next.state     = complete ? SLOT_DONE : SLOT_ACTIVE;
    slot_next.tag       = new_generation ? seq : slot_entry.tag;
    slot_next.bitmap    = new_generation ? rank_bit : bitmap_added;
    slot_next.count     = count + COUNT_W'(1'b1);
    slot_next.prev_held = new_generation ? (slot_entry.state == SLOT_DONE) : slot_entry.prev_held;
  end

endmodule
