// Decision of one responder operation, the work of stage S2
// A data packet is classified by d = psn - rcv_nxt against the window and its
// slot's seen and placed bits, and an accepted one is checked before it is
// marked seen. A placed report marks its slot placed and runs the advance, as
// does a completion operation. Commands write a fresh state or reset the mode.
module ina_rdma_resp_decide
  import ina_rdma_pkg::*;
  import ina_rdma_resp_pkg::*;
(
    input  resp_op_t                  op,
    input  resp_state_t               state,
    input  logic                      header_invalid,
    input  logic                      region_ok,
    input  logic                      credit_ok,
    output resp_state_t               state_next,
    output resp_outcome_t             outcome,
    output logic                      place,
    output logic                      completion,
    output logic          [SLOTS-1:0] passed_last
);

  logic [   SLOTS-1:0] slot_onehot;
  logic [   PSN_W-1:0] distance;
  logic [   PSN_W-1:0] window_mask;
  logic                in_window;
  logic                below_window;
  logic                seen_bit;
  logic                placed_bit;
  logic                ack_bit;
  logic                accept;
  logic                is_last;
  logic                is_imm_end;
  logic [  SLOT_W-1:0] new_distance;
  logic [  SLOT_W-1:0] first_distance;
  logic                advance;
  logic [   SLOTS-1:0] placed_now;
  logic [   SLOTS-1:0] run;
  logic [   PSN_W-1:0] rcv_nxt_next;
  logic                held_next;
  logic                passed_first;
  logic                first_valid_next;
  logic [  SLOT_W-1:0] first_slot_next;
  logic [RECORD_W-1:0] first_record_next;
  logic [ RECORDS-1:0] record_valid_next;

  // Slot of the packet or the report
  assign slot_onehot = SLOTS'(1) << op.pkt.psn[SLOT_W-1:0];
  assign seen_bit = |(state.track.seen & slot_onehot);
  assign placed_bit = |(state.view.placed & slot_onehot);
  assign ack_bit = |(state.track.ack_on_place & slot_onehot);

  // Classification against the window
  assign distance = op.pkt.psn - state.view.rcv_nxt;
  assign window_mask = (PSN_W'(1) << state.view.log2_window) - PSN_W'(1);
  assign in_window = (distance & ~window_mask) == '0;
  assign below_window = distance[PSN_W-1] && ((distance | window_mask) == '1);

  assign is_last = (op.pkt.opcode == OP_WRITE_LAST) || (op.pkt.opcode == OP_WRITE_LAST_IMM)
      || (op.pkt.opcode == OP_WRITE_ONLY) || (op.pkt.opcode == OP_WRITE_ONLY_IMM);
  assign is_imm_end = (op.pkt.opcode == OP_WRITE_LAST_IMM) || (op.pkt.opcode == OP_WRITE_ONLY_IMM);

  // An immediate end that arrives ahead of the first pending one replaces it
  assign new_distance = op.pkt.psn[SLOT_W-1:0] - state.view.rcv_nxt[SLOT_W-1:0];
  assign first_distance = state.track.first_slot - state.view.rcv_nxt[SLOT_W-1:0];

  // Advance
  assign advance = (state.view.mode == MODE_READY)
      && (((op.kind == RESP_PLACED) && !op.write_error) || (op.kind == RESP_COMPLETION));
  assign placed_now = state.view.placed | ((op.kind == RESP_PLACED) ? slot_onehot : '0);

  ina_rdma_resp_advance u_advance (
      .rcv_nxt          (state.view.rcv_nxt),
      .placed           (placed_now),
      .imm_end          (state.track.imm_end),
      .first_valid      (state.track.first_valid),
      .first_slot       (state.track.first_slot),
      .first_record     (state.track.first_record),
      .record_valid     (state.track.record_valid),
      .credit_ok        (credit_ok),
      .run              (run),
      .rcv_nxt_next     (rcv_nxt_next),
      .held_next        (held_next),
      .passed_first     (passed_first),
      .first_valid_next (first_valid_next),
      .first_slot_next  (first_slot_next),
      .first_record_next(first_record_next),
      .record_valid_next(record_valid_next)
  );

  assign accept = (op.kind == RESP_DATA) && (state.view.mode == MODE_READY) && in_window
      && !seen_bit && !header_invalid && region_ok;

  always_comb begin
    state_next  = state;
    outcome     = '0;
    place       = 1'b0;
    completion  = 1'b0;
    passed_last = '0;

    case (op.kind)
      RESP_SETUP: begin
        state_next.view.mode        = MODE_READY;
        state_next.view.held        = 1'b0;
        state_next.view.rcv_nxt     = op.recv_psn;
        state_next.view.placed      = '0;
        state_next.view.log2_window = op.log2_window;
        state_next.view.nak_invalid = 1'b0;
        state_next.view.nak_psn     = '0;
        state_next.view.remote_qpn  = op.remote_qpn;
        state_next.track            = '0;
        outcome.clear_ack           = 1'b1;
      end

      RESP_RESET: begin
        state_next.view.mode = MODE_RESET;
        state_next.view.held = 1'b0;
        outcome.clear_ack    = 1'b1;
      end

      RESP_DATA: begin
        outcome.free = !accept;
        case (state.view.mode)
          MODE_READY: begin
            if (in_window && !seen_bit) begin
              if (header_invalid || !region_ok) begin
                state_next.view.mode           = MODE_ERROR;
                state_next.view.nak_invalid    = header_invalid;
                state_next.view.nak_psn        = op.pkt.psn;
                outcome.events[CNT_RECV_ERROR] = 1'b1;
                outcome.error                  = 1'b1;
                outcome.due                    = 1'b1;
              end
            end else if (in_window) begin
              outcome.events[CNT_DROP_DUPLICATE] = 1'b1;
              outcome.due = placed_bit;
            end else if (below_window) begin
              outcome.events[CNT_DROP_DUPLICATE] = 1'b1;
              outcome.due = 1'b1;
            end else if (!distance[PSN_W-1]) begin
              outcome.events[CNT_DROP_TOO_NEW] = 1'b1;
              outcome.due = 1'b1;
            end else begin
              outcome.events[CNT_DROP_STALE] = 1'b1;
              outcome.due = 1'b1;
            end
          end
          MODE_ERROR: begin
            outcome.events[CNT_DROP_ERROR_STATE] = 1'b1;
            outcome.due = 1'b1;
          end
          default: begin
            outcome.events[CNT_DROP_QP_STATE] = 1'b1;
          end
        endcase

        // Accepted packet
        if (accept) begin
          place = 1'b1;
          state_next.view.outstanding = state.view.outstanding + OUTSTANDING_W'(1);
          state_next.track.seen = state.track.seen | slot_onehot;
          state_next.track.last = state.track.last | (is_last ? slot_onehot : '0);
          state_next.track.imm_end = state.track.imm_end | (is_imm_end ? slot_onehot : '0);
          state_next.track.ack_on_place  = state.track.ack_on_place
              | ((op.pkt.ack_req || (distance != '0)) ? slot_onehot : '0);
          if (is_imm_end) begin
            outcome.record_write = 1'b1;
            state_next.track.record_valid[op.pkt.msn[RECORD_W-1:0]] = 1'b1;
            if (!state.track.first_valid || (new_distance < first_distance)) begin
              state_next.track.first_valid  = 1'b1;
              state_next.track.first_slot   = op.pkt.psn[SLOT_W-1:0];
              state_next.track.first_record = op.pkt.msn[RECORD_W-1:0];
            end
          end
        end
      end

      RESP_PLACED: begin
        if (state.view.outstanding != '0) begin
          state_next.view.outstanding = state.view.outstanding - OUTSTANDING_W'(1);
        end
        if (state.view.mode != MODE_RESET) begin
          if (op.write_error) begin
            if (state.view.mode == MODE_READY) begin
              state_next.view.mode           = MODE_ERROR;
              state_next.view.nak_invalid    = 1'b0;
              state_next.view.nak_psn        = op.pkt.psn;
              outcome.events[CNT_RECV_ERROR] = 1'b1;
              outcome.error                  = 1'b1;
              outcome.due                    = 1'b1;
            end
          end else begin
            state_next.view.placed     = placed_now;
            outcome.events[CNT_PLACED] = 1'b1;
            outcome.placed_count       = 1'b1;
            outcome.due                = ack_bit;
          end
        end
      end

      default: begin
      end
    endcase

    // Passed slots are cleared, so the slot is clean when PSN + 64 arrives
    if (advance) begin
      state_next.view.rcv_nxt       = rcv_nxt_next;
      state_next.view.held          = held_next;
      state_next.view.placed        = placed_now & ~run;
      state_next.track.seen         = state.track.seen & ~run;
      state_next.track.last         = state.track.last & ~run;
      state_next.track.imm_end      = state.track.imm_end & ~run;
      state_next.track.ack_on_place = state.track.ack_on_place & ~run;
      state_next.track.first_valid  = first_valid_next;
      state_next.track.first_slot   = first_slot_next;
      state_next.track.first_record = first_record_next;
      state_next.track.record_valid = record_valid_next;
      passed_last                   = state.track.last & run;
      completion                    = passed_first;
      if (state.view.held && (run != '0)) begin
        outcome.due = 1'b1;
      end
    end
  end

endmodule
