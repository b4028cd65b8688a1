// Decide stage: the QP's window, send choice and mode
//
// Given the QP's state and one operation, we work out the new PSN window, the
// per-PSN states, the segmentation point and the mode, with the send choice,
// timer command and counter events that go with them. Every window operation
// is 64 position compares side by side, on positions PSN mod 64. Completions
// and read marks are handled after this, in the completion logic.
module ina_rdma_req_window
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    // Of the operation's fields each kind uses its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_op_t                               op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  req_qp_t                               state,
    output req_qp_t                               state_next,
    output logic                 [  FLIGHT_W-1:0] in_flight_after,
    output req_mode_e                             mode_after,
    output logic                                  error_entry,
    output req_timer_e                            timer,
    output logic                                  refuse,
    output ina_rdma_cqe_status_e                  refuse_status,
    output logic                                  post_accept,
    output req_send_t                             send,
    output logic                 [WINDOW_MAX-1:0] retransmit,
    output ina_rdma_events_t                      events
);

  localparam logic [PKT_IDX_W-1:0] FIRST_PACKET = '0;

  // Window positions of the current state
  logic                 [     POS_W-1:0]            una_pos;
  logic                 [     POS_W-1:0]            nxt_pos;
  logic                 [  FLIGHT_W-1:0]            window_size;
  logic                 [WINDOW_MAX-1:0][POS_W-1:0] una_offset;
  logic                 [WINDOW_MAX-1:0]            in_window;
  logic                 [WINDOW_MAX-1:0]            lost_bits;
  logic                 [WINDOW_MAX-1:0]            open_bits;
  logic                                             ready;

  // ACK checks
  logic                 [    FLIGHT_W:0]            cum_reach;
  logic                 [  FLIGHT_W-1:0]            cum_distance;
  logic                                             cum_in_range;
  logic                 [  FLIGHT_W-1:0]            cum_left;
  logic                                             sack_fits;
  logic                                             held;
  logic                                             nak;
  logic                                             ack_valid;
  logic                                             ack_advance;
  logic                 [     POS_W-1:0]            cum_pos;
  logic                 [    FLIGHT_W:0]            nak_reach;
  logic                                             nak_in_window;

  // Counters of the state plus one. The nets are kept, so that synthesis
  // builds each sum from the state alone and does not fold the late decision
  // that picks it into the carry chain.
  (* keep *)logic                 [     MSN_W-1:0]            tail_msn_plus_one;
  (* keep *)logic                 [     PSN_W-1:0]            snd_nxt_plus_one;
  (* keep *)logic                 [ PKT_IDX_W-1:0]            seg_packet_plus_one;

  // Expiry and fetch error checks
  logic                                             expiry_valid;
  logic                                             retry_exceeded;
  logic                 [    FLIGHT_W:0]            fetch_reach;
  logic                                             fetch_open;

  // Send choice
  logic                 [WINDOW_MAX-1:0][POS_W-1:0] pos_of_rel;
  logic                 [WINDOW_MAX-1:0]            lost_from_una;
  logic                                             lost_any;
  logic                 [     POS_W-1:0]            lost_index;
  logic                 [WINDOW_MAX-1:0]            lost_seen;
  logic                 [WINDOW_MAX-1:0]            lost_first;
  logic                 [  SQ_IDX_W-1:0]            lost_wr;
  logic                 [WINDOW_MAX-1:0]            lost_first_abs;
  logic                                             new_ok;
  logic                                             seg_last;

  // Post checks
  logic                                             sq_full;
  logic                                             wr_invalid;

  // Next state
  logic                                             error_now;
  ina_rdma_cqe_status_e                             error_status;
  logic                                             error_wr_valid;
  logic                 [  SQ_IDX_W-1:0]            error_wr;

  assign una_pos     = state.snd_una[POS_W-1:0];
  assign nxt_pos     = state.snd_nxt[POS_W-1:0];
  assign window_size = FLIGHT_W'(1) << state.log2_window;
  assign ready       = (state.mode == MODE_READY);

  // Window masks. Distances are taken modulo 64 before they are compared.
  always_comb begin
    for (int unsigned pos = 0; pos < WINDOW_MAX; pos++) begin
      una_offset[pos] = POS_W'(pos) - una_pos;
      in_window[pos]  = {1'b0, una_offset[pos]} < state.in_flight;
      lost_bits[pos]  = in_window[pos] && (state.psn_state[pos] == PSN_LOST);
      open_bits[pos]  = in_window[pos] && (state.psn_state[pos] != PSN_ACKED);
    end
  end

  // ACK validity
  assign held = (op.ack.syndrome == SYN_HELD);
  assign nak = (op.ack.syndrome == SYN_NAK_ACCESS) || (op.ack.syndrome == SYN_NAK_INVALID);
  assign cum_pos = op.ack.cum.psn[POS_W-1:0];

  // PSN distances from snd_una use a 7-bit subtract and an equality on the
  // upper part, prepared in the select stage, to stay off a 24-bit carry
  assign cum_reach = near_distance(op.ack.cum, state.snd_una);
  assign cum_distance = cum_reach[FLIGHT_W-1:0];
  assign cum_in_range = cum_reach[FLIGHT_W] && (cum_distance <= state.in_flight);
  assign cum_left = state.in_flight - cum_distance;
  assign sack_fits = !op.ack.sack_any || (op.ack.sack_top + FLIGHT_W'(1) < cum_left);
  assign ack_valid = ready && cum_in_range && sack_fits && (!held || (cum_left != '0));
  assign ack_advance = ack_valid && (cum_distance != '0);

  // The NAKed PSN is looked up in the window that the ACK part leaves
  assign nak_reach = near_distance(op.ack.nak, state.snd_una);
  assign nak_in_window = ack_valid ? ((op.ack.nak_from_cum[PSN_W-1:FLIGHT_W] == '0)
      && (op.ack.nak_from_cum[FLIGHT_W-1:0] < cum_left))
      : (nak_reach[FLIGHT_W] && (nak_reach[FLIGHT_W-1:0] < state.in_flight));

  // Expiry and fetch error
  assign expiry_valid = ready && (state.in_flight != '0) && (op.epoch == state.epoch);
  assign retry_exceeded = (state.retry == state.retry_limit);
  assign fetch_reach = near_distance(op.fetch, state.snd_una);
  assign fetch_open = fetch_reach[FLIGHT_W] && (fetch_reach[FLIGHT_W-1:0] < state.in_flight)
      && (state.psn_state[op.fetch.psn[POS_W-1:0]] != PSN_ACKED);

  // Lowest lost PSN from snd_una on
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < WINDOW_MAX; bit_index++) begin
      pos_of_rel[bit_index] = POS_W'(bit_index) + una_pos;
      lost_from_una[bit_index] = lost_bits[pos_of_rel[bit_index]];
    end
  end
  assign lost_any = |lost_bits;

  always_comb begin
    lost_index = '0;
    for (int bit_index = WINDOW_MAX - 1; bit_index >= 0; bit_index--) begin
      if (lost_from_una[bit_index]) begin
        lost_index = POS_W'(bit_index);
      end
    end
  end

  // The work request of that PSN, picked with a one-hot select from the same
  // rotation rather than through the index, which keeps it off the encoder
  assign lost_seen[0] = 1'b0;

  for (genvar bit_index = 1; bit_index < WINDOW_MAX; bit_index++) begin : g_lost_seen
    assign lost_seen[bit_index] = lost_seen[bit_index-1] || lost_from_una[bit_index-1];
  end

  assign lost_first = lost_from_una & ~lost_seen;

  // The same PSN as a window position, for its state change
  always_comb begin
    for (int unsigned pos = 0; pos < WINDOW_MAX; pos++) begin
      lost_first_abs[pos] = lost_first[una_offset[pos]];
    end
  end

  always_comb begin
    lost_wr = '0;
    for (int unsigned bit_index = 0; bit_index < WINDOW_MAX; bit_index++) begin
      lost_wr = lost_wr | (lost_first[bit_index] ? state.psn_wr[pos_of_rel[bit_index]] : '0);
    end
  end

  assign new_ok = (state.in_flight < window_size) && (state.seg != state.tail);
  assign seg_last = (state.seg_packet == state.wr_last_packet[state.seg[SQ_IDX_W-1:0]]);

  assign tail_msn_plus_one = state.tail_msn + MSN_W'(1);
  assign snd_nxt_plus_one = state.snd_nxt + PSN_W'(1);
  assign seg_packet_plus_one = state.seg_packet + PKT_IDX_W'(1);

  // Post checks
  assign sq_full = (state.tail[SQ_IDX_W-1:0] == state.head[SQ_IDX_W-1:0])
      && (state.tail[SQ_IDX_W] != state.head[SQ_IDX_W]);
  assign wr_invalid = (op.wr.length == '0) || (op.wr.length[BEAT_SHIFT-1:0] != '0)
      || (op.wr.local_addr[BEAT_SHIFT-1:0] != '0) || (op.wr.remote_addr[BEAT_SHIFT-1:0] != '0);

  // Operations
  always_comb begin
    state_next     = state;
    error_now      = 1'b0;
    error_status   = CQE_FLUSHED;
    error_wr_valid = 1'b0;
    error_wr       = '0;
    timer          = TIMER_KEEP;
    refuse         = 1'b0;
    refuse_status  = CQE_REFUSED_STATE;
    post_accept    = 1'b0;
    send           = '0;
    retransmit     = '0;
    events         = '0;

    case (op.kind)
      REQ_CMD: begin
        if (op.cmd.op == QP_CMD_SETUP) begin
          if (state.mode == MODE_RESET) begin
            state_next.mode           = MODE_READY;
            state_next.snd_una        = op.cmd.qp_config.send_psn;
            state_next.snd_nxt        = op.cmd.qp_config.send_psn;
            state_next.in_flight      = '0;
            state_next.log2_window    = op.cmd.qp_config.log2_window;
            state_next.retry_limit    = op.cmd.qp_config.retry_limit;
            state_next.retry          = '0;
            state_next.probe_due      = 1'b0;
            state_next.remote_qpn     = op.cmd.qp_config.remote_qpn;
            state_next.head           = '0;
            state_next.tail           = '0;
            state_next.seg            = '0;
            state_next.seg_packet     = '0;
            state_next.tail_msn       = '0;
            state_next.error_wr_valid = 1'b0;
            state_next.psn_state      = '0;
            state_next.wr_acked       = '0;
            state_next.wr_read_open   = '0;
          end
        end else begin
          state_next.mode           = MODE_RESET;
          state_next.head           = state.tail;
          state_next.seg            = state.tail;
          state_next.seg_packet     = '0;
          state_next.probe_due      = 1'b0;
          state_next.error_wr_valid = 1'b0;
          state_next.wr_acked       = '0;
          state_next.wr_read_open   = '0;
          timer                     = TIMER_STOP;
        end
      end

      REQ_POST: begin
        if (!ready) begin
          refuse        = 1'b1;
          refuse_status = CQE_REFUSED_STATE;
        end else if (sq_full) begin
          refuse        = 1'b1;
          refuse_status = CQE_REFUSED_FULL;
        end else if (wr_invalid) begin
          refuse        = 1'b1;
          refuse_status = CQE_REFUSED_INVALID;
        end else begin
          post_accept = 1'b1;
          state_next.tail = state.tail + SQ_PTR_W'(1);
          state_next.tail_msn = tail_msn_plus_one;
          state_next.wr_last_packet[state.tail[SQ_IDX_W-1:0]] =
              PKT_IDX_W'((op.wr.length - MSG_LEN_W'(1)) >> MTU_SHIFT);
          state_next.wr_read_open[state.tail[SQ_IDX_W-1:0]] = 1'b0;
          state_next.wr_acked[state.tail[SQ_IDX_W-1:0]] = 1'b0;
        end
        events[CNT_REFUSED_POST] = refuse;
      end

      REQ_ACK: begin
        events[CNT_DROP_ACK_STATE]   = !ready;
        events[CNT_DROP_ACK_INVALID] = ready && !ack_valid && !nak;
        if (ack_valid) begin
          state_next.snd_una   = op.ack.cum.psn;
          state_next.in_flight = cum_left;
          for (int unsigned pos = 0; pos < WINDOW_MAX; pos++) begin
            if (op.ack.sack_mask[pos] || (held && (POS_W'(pos) == cum_pos))) begin
              state_next.psn_state[pos] = PSN_ACKED;
            end else if ((state.psn_state[pos] == PSN_IN_FLIGHT) && op.ack.lost_mask[pos]) begin
              state_next.psn_state[pos] = PSN_LOST;
            end
          end
          if (ack_advance || held) begin
            state_next.retry = '0;
            timer = TIMER_START;
          end
          if (ack_advance) begin
            state_next.probe_due = 1'b0;
            if (cum_left == '0) begin
              timer = TIMER_STOP;
            end
          end
        end
        if (ready && nak) begin
          error_now = 1'b1;
          error_status = (op.ack.syndrome == SYN_NAK_ACCESS) ? CQE_REMOTE_ACCESS
              : CQE_REMOTE_INVALID;
          error_wr_valid = nak_in_window;
          error_wr = state.psn_wr[op.ack.nak.psn[POS_W-1:0]];
        end
      end

      REQ_EXPIRY: begin
        if (expiry_valid) begin
          events[CNT_TIMEOUT] = 1'b1;
          if (retry_exceeded) begin
            error_now = 1'b1;
            error_status = CQE_RETRY_EXCEEDED;
            error_wr_valid = 1'b1;
            error_wr = state.psn_wr[una_pos];
          end else begin
            state_next.retry = state.retry + RETRY_W'(1);
            for (int unsigned pos = 0; pos < WINDOW_MAX; pos++) begin
              if (open_bits[pos]) begin
                state_next.psn_state[pos] = PSN_LOST;
              end
            end
            state_next.probe_due = (open_bits == '0);
            timer = TIMER_START;
          end
        end
      end

      REQ_FETCH: begin
        if (ready) begin
          if (fetch_open) begin
            error_now = 1'b1;
            error_status = CQE_READ_ERROR;
            error_wr_valid = 1'b1;
            error_wr = state.psn_wr[op.fetch.psn[POS_W-1:0]];
          end else begin
            events[CNT_DROP_FETCH_LATE] = 1'b1;
          end
        end
      end

      REQ_SEND: begin
        if (ready) begin
          if (lost_any) begin
            send.sent = 1'b1;
            send.again = 1'b1;
            send.offset = FLIGHT_W'(lost_index);
            send.wr = lost_wr;
            retransmit = lost_first_abs;
          end else if (state.probe_due) begin
            send.sent = 1'b1;
            send.again = 1'b1;
            send.offset = '0;
            send.wr = state.psn_wr[una_pos];
            state_next.probe_due = 1'b0;
          end else if (new_ok) begin
            send.sent = 1'b1;
            send.offset = state.in_flight;
            send.wr = state.seg[SQ_IDX_W-1:0];
            send.packet = state.seg_packet;
            state_next.psn_state[nxt_pos] = PSN_IN_FLIGHT;
            state_next.psn_wr[nxt_pos] = state.seg[SQ_IDX_W-1:0];
            state_next.snd_nxt = snd_nxt_plus_one;
            state_next.in_flight = state.in_flight + FLIGHT_W'(1);
            if (state.seg_packet == FIRST_PACKET) begin
              state_next.wr_first_psn[state.seg[SQ_IDX_W-1:0]] = state.snd_nxt;
            end
            if (seg_last) begin
              state_next.seg = state.seg + SQ_PTR_W'(1);
              state_next.seg_packet = '0;
            end else begin
              state_next.seg_packet = seg_packet_plus_one;
            end
            if (state.in_flight == '0) begin
              timer = TIMER_START;
            end
          end
        end
        events[CNT_RETRANSMIT] = send.again;
        if (send.sent) begin
          state_next.reads_issued = state.reads_issued + READ_W'(1);
        end
      end

      default: ;
    endcase

    // Entry to the error state
    if (error_now) begin
      state_next.mode           = MODE_ERROR;
      state_next.probe_due      = 1'b0;
      state_next.error_status   = error_status;
      state_next.error_wr_valid = error_wr_valid;
      state_next.error_wr       = error_wr;
      timer                     = TIMER_STOP;
      events[CNT_SEND_ERROR]    = 1'b1;
    end

    if (timer == TIMER_START) begin
      state_next.epoch = state.epoch + EPOCH_W'(1);
    end
  end

  assign error_entry = error_now;

  // Window size and mode after the operation, for the completion logic. Only
  // an ACK changes the window of an operation that can complete, so these are
  // taken straight from the checks rather than from the state multiplexer.
  assign in_flight_after = ((op.kind == REQ_ACK) && ack_valid) ? cum_left : state.in_flight;
  assign mode_after = error_now ? MODE_ERROR : state.mode;

endmodule
