// Reference of the responder's receive rules and the traffic of its peers
package ina_rdma_resp_tb_pkg;
  import ina_rdma_pkg::*;

  typedef enum int {
    MODE_RESET,
    MODE_READY,
    MODE_ERROR
  } mode_e;

  // What one operation must do at the ports
  typedef struct {
    bit                  place;
    ina_rdma_place_req_t place_req;
    bit                  free;
    bit [RX_ENTRY_W-1:0] free_entry;
    ina_rdma_events_t    events;
    bit                  error;
    bit                  due;
    bit                  placed_count;
    bit                  clear_ack;
    bit                  cqe_valid;
    ina_rdma_cqe_t       cqe;
  } outcome_t;

  // One accepted PSN of a QP
  typedef struct {
    bit               placed;
    bit               last;
    bit               imm;
    bit               ack_on_place;
    bit [IMM_W-1:0]   immediate;
    bit [MSG_LEN_W-1:0] msg_length;
    bit [MSN_W-1:0]   msn;
  } psn_info_t;

  typedef struct {
    mode_e              mode;
    bit [PSN_W-1:0]     rcv_nxt;
    int unsigned        log2w;
    bit [QPN_W-1:0]     remote_qpn;
    bit [ADDR_W-1:0]    region_base;
    bit [ADDR_W-1:0]    region_limit;
    bit [MSN_W-1:0]     msn_done;
    bit                 held;
    ina_rdma_syndrome_e nak_syndrome;
    bit [PSN_W-1:0]     nak_psn;
    int                 outstanding;
  } qp_t;

  function automatic bit opcode_last(ina_rdma_opcode_e opcode);
    return opcode inside {OP_WRITE_LAST, OP_WRITE_LAST_IMM, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM};
  endfunction

  function automatic bit opcode_first(ina_rdma_opcode_e opcode);
    return opcode inside {OP_WRITE_FIRST, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM};
  endfunction

  function automatic bit opcode_imm(ina_rdma_opcode_e opcode);
    return opcode inside {OP_WRITE_LAST_IMM, OP_WRITE_ONLY_IMM};
  endfunction

  // Header rules of the specification, section Receiving
  function automatic bit header_invalid(ina_rdma_rx_pkt_t pkt);
    longint unsigned packet_end;
    packet_end = longint'(pkt.offset) + longint'(pkt.pay_length);
    if (pkt.offset % MTU_BYTES != 0) return 1;
    if ((pkt.offset == 0) && (pkt.opcode inside {OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_LAST_IMM}))
      return 1;
    if ((pkt.offset != 0) && opcode_first(pkt.opcode)) return 1;
    if (!opcode_last(pkt.opcode)
        && ((pkt.pay_length != MTU_BYTES) || (packet_end >= longint'(pkt.msg_length))))
      return 1;
    if (opcode_last(pkt.opcode) && (packet_end != longint'(pkt.msg_length))) return 1;
    if ((pkt.msg_length == 0) || (pkt.msg_length % BEAT_BYTES != 0)) return 1;
    if (pkt.remote_addr % BEAT_BYTES != 0) return 1;
    return 0;
  endfunction

  class resp_ref;
    qp_t         qps        [NUM_QPS];
    psn_info_t   psns       [longint unsigned];
    int unsigned cqe_count  [NUM_QPS];
    int unsigned msn_mismatches;

    function new();
      foreach (qps[q]) begin
        cqe_count[q] = 0;
        qps[q].mode = MODE_RESET;
        qps[q].rcv_nxt = '0;
        qps[q].log2w = 1;
        qps[q].remote_qpn = '0;
        qps[q].region_base = '0;
        qps[q].region_limit = '0;
        qps[q].msn_done = '1;
        qps[q].held = 0;
        qps[q].nak_syndrome = SYN_ACK;
        qps[q].nak_psn = '0;
        qps[q].outstanding = 0;
      end
    endfunction

    function automatic longint unsigned key(int q, bit [PSN_W-1:0] psn);
      return (longint'(q) << PSN_W) | longint'(psn);
    endfunction

    function automatic int window(int q);
      return 1 << qps[q].log2w;
    endfunction

    function automatic int distance(int q, bit [PSN_W-1:0] psn);
      bit [PSN_W-1:0] diff;
      diff = psn - qps[q].rcv_nxt;
      return int'($signed(diff));
    endfunction

    function automatic bit is_placed(int q, bit [PSN_W-1:0] psn);
      longint unsigned k;
      k = key(q, psn);
      return psns.exists(k) && psns[k].placed;
    endfunction

    function automatic bit is_seen(int q, bit [PSN_W-1:0] psn);
      return psns.exists(key(q, psn));
    endfunction

    function automatic void forget(int q);
      longint unsigned k;
      if (psns.first(k)) begin
        do begin
          if (int'(k >> PSN_W) == q) psns.delete(k);
        end while (psns.next(k));
      end
    endfunction

    function automatic void setup(ina_rdma_qp_cmd_t cmd, ref outcome_t o);
      int q;
      q = cmd.qp;
      forget(q);
      qps[q].mode         = MODE_READY;
      qps[q].rcv_nxt      = cmd.qp_config.recv_psn;
      qps[q].log2w        = cmd.qp_config.log2_window;
      qps[q].remote_qpn   = cmd.qp_config.remote_qpn;
      qps[q].region_base  = cmd.qp_config.region_base;
      qps[q].region_limit = cmd.qp_config.region_limit;
      qps[q].msn_done     = '1;
      qps[q].held         = 0;
      qps[q].nak_syndrome = SYN_ACK;
      qps[q].nak_psn      = '0;
      o.clear_ack         = 1;
    endfunction

    function automatic void reset(int q, ref outcome_t o);
      qps[q].mode = MODE_RESET;
      qps[q].held = 0;
      o.clear_ack = 1;
    endfunction

    function automatic void enter_error(int q, ina_rdma_syndrome_e syndrome, bit [PSN_W-1:0] psn,
                                        ref outcome_t o);
      qps[q].mode = MODE_ERROR;
      qps[q].nak_syndrome = syndrome;
      qps[q].nak_psn = psn;
      o.events[CNT_RECV_ERROR] = 1;
      o.error = 1;
      o.due = 1;
    endfunction

    // rcv_nxt over placed PSNs, one completion at most
    function automatic void advance(int q, bit credit, ref outcome_t o);
      bit used;
      bit moved;
      bit was_held;
      longint unsigned k;
      used = 0;
      moved = 0;
      was_held = qps[q].held;
      forever begin
        k = key(q, qps[q].rcv_nxt);
        if (!psns.exists(k) || !psns[k].placed) break;
        if (psns[k].last && psns[k].imm) begin
          if (!credit || used) break;
          used = 1;
          o.cqe_valid = 1;
          cqe_count[q]++;
          o.cqe = '0;
          o.cqe.kind = CQE_RECV;
          o.cqe.qp = QP_W'(q);
          o.cqe.status = CQE_OK;
          o.cqe.msn = qps[q].msn_done + 1'b1;
          o.cqe.immediate = psns[k].immediate;
          o.cqe.length = psns[k].msg_length;
          if (psns[k].msn != o.cqe.msn) msn_mismatches++;
        end
        if (psns[k].last) qps[q].msn_done++;
        psns.delete(k);
        qps[q].rcv_nxt++;
        moved = 1;
      end
      qps[q].held = is_placed(q, qps[q].rcv_nxt);
      if (was_held && moved) o.due = 1;
    endfunction

    function automatic void data(ina_rdma_rx_pkt_t pkt, ref outcome_t o);
      int q;
      int d;
      int w;
      logic [ADDR_W:0] packet_end;
      q = pkt.qp;
      o.free = 1;
      o.free_entry = pkt.entry;
      case (qps[q].mode)
        MODE_RESET: begin
          o.events[CNT_DROP_QP_STATE] = 1;
        end
        MODE_ERROR: begin
          o.events[CNT_DROP_ERROR_STATE] = 1;
          o.due = 1;
        end
        default: begin
          d = distance(q, pkt.psn);
          w = window(q);
          packet_end = {1'b0, pkt.remote_addr} + (ADDR_W + 1)'(pkt.pay_length);
          if ((d >= 0) && (d < w)) begin
            if (!is_seen(q, pkt.psn)) begin
              if (header_invalid(pkt)) begin
                enter_error(q, SYN_NAK_INVALID, pkt.psn, o);
              end else if ((pkt.remote_addr < qps[q].region_base)
                           || (packet_end > {1'b0, qps[q].region_limit})) begin
                enter_error(q, SYN_NAK_ACCESS, pkt.psn, o);
              end else begin
                psn_info_t info;
                info.placed = 0;
                info.last = opcode_last(pkt.opcode);
                info.imm = opcode_imm(pkt.opcode);
                info.ack_on_place = pkt.ack_req || (d > 0);
                info.immediate = pkt.immediate;
                info.msg_length = pkt.msg_length;
                info.msn = pkt.msn;
                psns[key(q, pkt.psn)] = info;
                qps[q].outstanding++;
                o.free = 0;
                o.place = 1;
                o.place_req.entry = pkt.entry;
                o.place_req.qp = pkt.qp;
                o.place_req.psn = pkt.psn;
                o.place_req.remote_addr = pkt.remote_addr;
                o.place_req.beats = PKT_BEATS_W'(pkt.pay_length >> BEAT_SHIFT);
              end
            end else if (!is_placed(q, pkt.psn)) begin
              o.events[CNT_DROP_DUPLICATE] = 1;
            end else begin
              o.events[CNT_DROP_DUPLICATE] = 1;
              o.due = 1;
            end
          end else if ((d < 0) && (d >= -w)) begin
            o.events[CNT_DROP_DUPLICATE] = 1;
            o.due = 1;
          end else if (d >= w) begin
            o.events[CNT_DROP_TOO_NEW] = 1;
            o.due = 1;
          end else begin
            o.events[CNT_DROP_STALE] = 1;
            o.due = 1;
          end
        end
      endcase
    endfunction

    // A placement report, returns 0 when nothing was outstanding
    function automatic bit placed(ina_rdma_placed_t report, bit credit, ref outcome_t o);
      int q;
      longint unsigned k;
      q = report.qp;
      k = key(q, report.psn);
      if (qps[q].outstanding == 0) return 0;
      qps[q].outstanding--;
      if (qps[q].mode == MODE_RESET) return 1;
      if (!psns.exists(k) || psns[k].placed) return 0;
      if (report.write_error) begin
        if (qps[q].mode == MODE_READY) enter_error(q, SYN_NAK_ACCESS, report.psn, o);
        return 1;
      end
      psns[k].placed = 1;
      o.events[CNT_PLACED] = 1;
      o.placed_count = 1;
      if (psns[k].ack_on_place) o.due = 1;
      if (qps[q].mode == MODE_READY) advance(q, credit, o);
      return 1;
    endfunction

    // A completion operation the design ran on its own
    function automatic void completion(int q, ref outcome_t o);
      if (qps[q].mode == MODE_READY) advance(q, 1'b1, o);
    endfunction

    function automatic ina_rdma_ack_state_t ack_state(int q);
      ina_rdma_ack_state_t a;
      a = '0;
      a.remote_qpn = qps[q].remote_qpn;
      a.cum_psn = qps[q].rcv_nxt;
      a.msn = qps[q].msn_done;
      if (qps[q].mode == MODE_ERROR) begin
        a.syndrome = qps[q].nak_syndrome;
        a.nak_psn = qps[q].nak_psn;
      end else begin
        a.syndrome = qps[q].held ? SYN_HELD : SYN_ACK;
      end
      for (int i = 0; i < window(q) - 1; i++) begin
        a.sack[i] = is_placed(q, qps[q].rcv_nxt + PSN_W'(i + 1));
      end
      return a;
    endfunction

    function automatic bit quiet(int q);
      return (qps[q].mode == MODE_RESET) && (qps[q].outstanding == 0);
    endfunction
  endclass

  // Messages of one QP laid out from its first PSN, as a correct sender makes them
  typedef struct {
    bit [PSN_W-1:0]     first_psn;
    int                 packets;
    bit                 imm;
    bit [MSG_LEN_W-1:0] length;
    bit [ADDR_W-1:0]    addr;
    bit [IMM_W-1:0]     immediate;
  } message_t;

  class qp_stream;
    int              qp;
    bit [PSN_W-1:0]  first_psn;
    bit [ADDR_W-1:0] next_addr;
    int              max_packets;
    int              imm_percent;
    int              total;
    message_t        messages    [$];
    int              psn_message [int];

    function new(int qp, bit [PSN_W-1:0] first_psn, bit [ADDR_W-1:0] base, int max_packets,
                 int imm_percent);
      this.qp = qp;
      this.first_psn = first_psn;
      this.next_addr = base;
      this.max_packets = max_packets;
      this.imm_percent = imm_percent;
      total = 0;
    endfunction

    function automatic void grow();
      message_t m;
      int last_bytes;
      m.packets = 1 + ($urandom % max_packets);
      last_bytes = BEAT_BYTES * (1 + ($urandom % MTU_BEATS));
      m.first_psn = first_psn + PSN_W'(total);
      m.imm = ($urandom % 100) < imm_percent;
      m.length = MSG_LEN_W'((m.packets - 1) * MTU_BYTES + last_bytes);
      m.addr = next_addr;
      m.immediate = $urandom;
      next_addr += ADDR_W'((m.packets + 1) * MTU_BYTES);
      for (int i = 0; i < m.packets; i++) psn_message[total+i] = messages.size();
      total += m.packets;
      messages.push_back(m);
    endfunction

    // Index of a PSN from the first, or -1 when it lies before the first
    function automatic int index_of(bit [PSN_W-1:0] psn);
      bit [PSN_W-1:0] diff;
      diff = psn - first_psn;
      if (diff[PSN_W-1]) return -1;
      return int'(diff);
    endfunction

    function automatic int msn_of(bit [PSN_W-1:0] psn);
      int index;
      index = index_of(psn);
      if ((index < 0) || (index > total + 4096)) return -1;
      while (!psn_message.exists(index)) grow();
      return psn_message[index];
    endfunction

    // Header of any PSN, a PSN before the first reads as one of message 0
    function automatic ina_rdma_rx_pkt_t packet(bit [PSN_W-1:0] psn);
      ina_rdma_rx_pkt_t pkt;
      int index;
      int k;
      message_t m;
      bit [PSN_W-1:0] message_psn;
      index = index_of(psn);
      if ((index < 0) || (index > total + 4096)) index = 0;
      while (!psn_message.exists(index)) grow();
      m = messages[psn_message[index]];
      message_psn = m.first_psn - first_psn;
      k = index - int'(message_psn);
      pkt = '0;
      pkt.qp = QP_W'(qp);
      pkt.psn = psn;
      pkt.msn = MSN_W'(psn_message[index]);
      pkt.offset = OFFSET_W'(k * MTU_BYTES);
      pkt.remote_addr = m.addr + ADDR_W'(k * MTU_BYTES);
      pkt.msg_length = m.length;
      if (k == m.packets - 1) pkt.pay_length = PAY_LEN_W'(m.length - MSG_LEN_W'(k * MTU_BYTES));
      else pkt.pay_length = PAY_LEN_W'(MTU_BYTES);
      pkt.immediate = m.imm ? m.immediate : '0;
      pkt.ack_req = (k == m.packets - 1);
      if (m.packets == 1) pkt.opcode = m.imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
      else if (k == 0) pkt.opcode = OP_WRITE_FIRST;
      else if (k < m.packets - 1) pkt.opcode = OP_WRITE_MIDDLE;
      else pkt.opcode = m.imm ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
      return pkt;
    endfunction
  endclass

endpackage
