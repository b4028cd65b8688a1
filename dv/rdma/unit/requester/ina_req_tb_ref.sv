// Reference of the requester's send rules, kept at message level per QP

typedef enum int {
  REF_TIMER_NONE,
  REF_TIMER_RUN,
  REF_TIMER_STOP
} ref_timer_e;

// One work request as the reference sees it
class ref_wr;
  ina_rdma_wr_t wr;
  int unsigned msn;
  longint first_x;
  int unsigned packets;
  int unsigned sent;
  int unsigned reads_out;

  function new(ina_rdma_wr_t wr, int unsigned msn);
    this.wr = wr;
    this.msn = msn;
    first_x = -1;
    packets = (int'(wr.length) + MTU_BYTES - 1) / MTU_BYTES;
    sent = 0;
    reads_out = 0;
  endfunction

  // Holds the PSN when it lies among the packets already sent
  function bit holds(longint x);
    return first_x >= 0 && x >= first_x && x < first_x + longint'(sent);
  endfunction

  function longint last_x();
    return first_x + longint'(packets) - 1;
  endfunction
endclass

// Expected outcome of one send operation
class ref_send;
  bit sent;
  ina_rdma_tx_pkt_t pkt;
  ref_wr owner;
endclass

typedef enum int {
  REF_PSN_IN_FLIGHT,
  REF_PSN_LOST,
  REF_PSN_RETRANSMITTED,
  REF_PSN_ACKED
} ref_psn_e;

// Send side of one QP. PSNs are kept unwrapped as offsets from the setup PSN.
class ref_qp;
  bit ready;
  bit error;
  ina_rdma_qp_config_t qp_config;
  longint una_x;
  longint nxt_x;
  ref_psn_e state[longint];
  ref_wr queue[$];
  int unsigned next_msn;
  int unsigned retry;
  int unsigned last_epoch;
  bit timer_running;
  // Error completion of the QP
  ina_rdma_cqe_status_e error_status;
  longint error_x;
  bit probe_due;

  function new();
    ready = 0;
    error = 0;
    timer_running = 0;
    last_epoch = 0;
  endfunction

  function bit [PSN_W-1:0] wire_psn(longint x);
    return PSN_W'(longint'(qp_config.send_psn) + x);
  endfunction

  function longint unwrap(bit [PSN_W-1:0] psn);
    bit [PSN_W-1:0] distance = psn - wire_psn(una_x);
    return una_x + longint'($signed(distance));
  endfunction

  function int unsigned window();
    return 1 << qp_config.log2_window;
  endfunction

  function bit fully_acked(ref_wr w);
    return w.first_x >= 0 && w.sent == w.packets && una_x > w.last_x();
  endfunction
endclass

class ina_req_tb_ref;
  ref_qp qps[NUM_QPS];
  int unsigned threshold;
  int unsigned events[NUM_COUNTERS];
  string errors[$];
  int unsigned checks;

  function new();
    foreach (qps[i]) qps[i] = new();
    threshold = 3;
  endfunction

  function void fail(string message);
    errors.push_back(message);
    if (errors.size() <= 20) $display("ERROR: %s", message);
  endfunction

  function void count(ina_rdma_counter_e counter);
    events[counter]++;
  endfunction

  // QP commands
  function ref_timer_e setup(int qp, ina_rdma_qp_config_t qp_config);
    ref_qp q = qps[qp];
    q.ready = 1;
    q.error = 0;
    q.qp_config = qp_config;
    q.una_x = 0;
    q.nxt_x = 0;
    q.state.delete();
    q.queue.delete();
    q.next_msn = 0;
    q.retry = 0;
    q.timer_running = 0;
    q.probe_due = 0;
    return REF_TIMER_NONE;
  endfunction

  function ref_timer_e reset(int qp);
    ref_qp q = qps[qp];
    q.ready = 0;
    q.error = 0;
    q.queue.delete();
    return REF_TIMER_STOP;
  endfunction

  // Timer commands as the design must give them, with a new epoch per run
  function int unsigned note_timer(int qp, ref_timer_e action);
    ref_qp q = qps[qp];
    if (action == REF_TIMER_RUN) begin
      q.last_epoch = (q.last_epoch + 1) % (1 << EPOCH_W);
      q.timer_running = 1;
    end else if (action == REF_TIMER_STOP) begin
      q.timer_running = 0;
    end
    return q.last_epoch;
  endfunction

  // Post: the refusal status, or CQE_OK when taken
  function ina_rdma_cqe_status_e post(ina_rdma_wr_t wr);
    ref_qp q = qps[wr.qp];
    ref_wr w;
    if (!q.ready || q.error) begin
      count(CNT_REFUSED_POST);
      return CQE_REFUSED_STATE;
    end
    if (q.queue.size() >= SQ_DEPTH) begin
      count(CNT_REFUSED_POST);
      return CQE_REFUSED_FULL;
    end
    if (wr.length == 0 || wr.length % BEAT_BYTES != 0 || wr.local_addr % BEAT_BYTES != 0 ||
        wr.remote_addr % BEAT_BYTES != 0) begin
      count(CNT_REFUSED_POST);
      return CQE_REFUSED_INVALID;
    end
    w = new(wr, q.next_msn);
    q.next_msn++;
    q.queue.push_back(w);
    return CQE_OK;
  endfunction

  function ref_wr owner_of(ref_qp q, longint x);
    foreach (q.queue[i]) if (q.queue[i].holds(x)) return q.queue[i];
    return null;
  endfunction

  function ref_wr first_unsent(ref_qp q);
    foreach (q.queue[i]) if (q.queue[i].sent < q.queue[i].packets) return q.queue[i];
    return null;
  endfunction

  // Send: the lowest lost PSN, a probe of snd_una, or the next new packet
  function ref_send send(int qp, output ref_timer_e timer);
    ref_qp q = qps[qp];
    ref_send s = new();
    longint x = -1;
    ref_wr w;
    int unsigned k;
    bit retransmit = 0;
    longint unsigned remaining;
    timer  = REF_TIMER_NONE;
    s.sent = 0;
    if (!q.ready || q.error) return s;
    for (longint p = q.una_x; p < q.nxt_x; p++) begin
      if (q.state[p] == REF_PSN_LOST) begin
        x = p;
        break;
      end
    end
    if (x >= 0) begin
      retransmit = 1;
      q.state[x] = REF_PSN_RETRANSMITTED;
      count(CNT_RETRANSMIT);
    end else if (q.probe_due) begin
      x = q.una_x;
      q.probe_due = 0;
      retransmit = 1;
      count(CNT_RETRANSMIT);
    end else begin
      w = first_unsent(q);
      if (w == null || q.nxt_x - q.una_x >= longint'(q.window())) return s;
      x = q.nxt_x;
      if (w.sent == 0) w.first_x = x;
      w.sent++;
      q.state[x] = REF_PSN_IN_FLIGHT;
      if (q.nxt_x == q.una_x) timer = REF_TIMER_RUN;
      q.nxt_x++;
    end
    w = owner_of(q, x);
    if (w == null) begin
      fail($sformatf("reference: QP %0d PSN offset %0d has no work request", qp, x));
      return s;
    end
    k = int'(x - w.first_x);
    remaining = longint'(w.wr.length) - longint'(k) * MTU_BYTES;
    s.sent = 1;
    s.owner = w;
    w.reads_out++;
    s.pkt = '0;
    s.pkt.qp = QP_W'(qp);
    s.pkt.remote_qpn = q.qp_config.remote_qpn;
    s.pkt.psn = q.wire_psn(x);
    s.pkt.msn = MSN_W'(w.msn);
    s.pkt.remote_addr = w.wr.remote_addr + ADDR_W'(longint'(k) * MTU_BYTES);
    s.pkt.local_addr = w.wr.local_addr + ADDR_W'(longint'(k) * MTU_BYTES);
    s.pkt.offset = OFFSET_W'(longint'(k) * MTU_BYTES);
    s.pkt.pay_length = PAY_LEN_W'(remaining > MTU_BYTES ? MTU_BYTES : remaining);
    s.pkt.beats = PKT_BEATS_W'((remaining > MTU_BYTES ? MTU_BYTES : remaining) / BEAT_BYTES);
    s.pkt.msg_length = w.wr.length;
    s.pkt.ack_req = (k == w.packets - 1);
    if (w.packets == 1)
      s.pkt.opcode = w.wr.kind == WR_WRITE_IMM ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    else if (k == 0) s.pkt.opcode = OP_WRITE_FIRST;
    else if (k == w.packets - 1)
      s.pkt.opcode = w.wr.kind == WR_WRITE_IMM ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
    else s.pkt.opcode = OP_WRITE_MIDDLE;
    s.pkt.immediate = w.wr.kind == WR_WRITE_IMM ? w.wr.immediate : '0;
    return s;
  endfunction

  // Enter the send error state
  function void fail_qp(ref_qp q, ina_rdma_cqe_status_e status, longint x);
    q.error = 1;
    q.error_status = status;
    q.error_x = x;
    q.probe_due = 0;
    count(CNT_SEND_ERROR);
  endfunction

  // ACK, held ACK or NAK
  function ref_timer_e ack(ina_rdma_ack_t a, output bit error_entry);
    ref_qp q = qps[a.qp];
    longint cum;
    longint highest;
    bit valid;
    bit nak = a.syndrome inside {SYN_NAK_ACCESS, SYN_NAK_INVALID};
    bit held = a.syndrome == SYN_HELD;
    ref_timer_e timer = REF_TIMER_NONE;
    error_entry = 0;
    if (!q.ready || q.error) begin
      count(CNT_DROP_ACK_STATE);
      return REF_TIMER_NONE;
    end
    cum   = q.unwrap(a.cum_psn);
    valid = cum >= q.una_x && cum <= q.nxt_x;
    if (held && cum == q.nxt_x) valid = 0;
    for (int i = 0; i < 64; i++) if (a.sack[i] && cum + 1 + i >= q.nxt_x) valid = 0;
    if (!valid && !nak) begin
      count(CNT_DROP_ACK_INVALID);
      return REF_TIMER_NONE;
    end
    if (valid) begin
      highest = cum - 1;
      if (cum > q.una_x) begin
        q.una_x = cum;
        q.retry = 0;
        q.probe_due = 0;
        timer = REF_TIMER_RUN;
      end
      for (int i = 0; i < 64; i++) begin
        if (a.sack[i]) begin
          q.state[cum+1+i] = REF_PSN_ACKED;
          highest = cum + 1 + i;
        end
      end
      if (held) begin
        q.state[cum] = REF_PSN_ACKED;
        if (cum > highest) highest = cum;
        q.retry = 0;
        timer   = REF_TIMER_RUN;
      end
      for (longint p = q.una_x; p < q.nxt_x; p++) begin
        if (q.state[p] == REF_PSN_IN_FLIGHT && p + longint'(threshold) <= highest)
          q.state[p] = REF_PSN_LOST;
      end
      if (timer == REF_TIMER_RUN && q.una_x == q.nxt_x) timer = REF_TIMER_STOP;
    end
    if (nak) begin
      fail_qp(q, a.syndrome == SYN_NAK_ACCESS ? CQE_REMOTE_ACCESS : CQE_REMOTE_INVALID, q.unwrap(
              a.nak_psn));
      error_entry = 1;
      timer = REF_TIMER_STOP;
    end
    return timer;
  endfunction

  // Timer expiry, checked against the epoch of the QP's last run command
  function ref_timer_e expiry(ina_rdma_expiry_t e, output bit error_entry);
    ref_qp q = qps[e.qp];
    bit any = 0;
    error_entry = 0;
    if (!q.ready || q.error || !q.timer_running || q.una_x == q.nxt_x ||
        int'(e.epoch) != q.last_epoch)
      return REF_TIMER_NONE;
    count(CNT_TIMEOUT);
    if (q.retry >= q.qp_config.retry_limit) begin
      fail_qp(q, CQE_RETRY_EXCEEDED, q.una_x);
      error_entry = 1;
      return REF_TIMER_STOP;
    end
    q.retry++;
    for (longint p = q.una_x; p < q.nxt_x; p++) begin
      if (q.state[p] != REF_PSN_ACKED) begin
        q.state[p] = REF_PSN_LOST;
        any = 1;
      end
    end
    if (!any) q.probe_due = 1;
    return REF_TIMER_RUN;
  endfunction

  // Failed payload read of one packet
  function ref_timer_e fetch_error(ina_rdma_fetch_error_t f, output bit error_entry);
    ref_qp  q = qps[f.qp];
    longint x;
    error_entry = 0;
    if (!q.ready || q.error) return REF_TIMER_NONE;
    x = q.unwrap(f.psn);
    if (x < q.una_x || q.state[x] == REF_PSN_ACKED) begin
      count(CNT_DROP_FETCH_LATE);
      return REF_TIMER_NONE;
    end
    fail_qp(q, CQE_READ_ERROR, x);
    error_entry = 1;
    return REF_TIMER_STOP;
  endfunction

  // A completion that the design pushed for a work request of a QP
  function bit completion_allowed(ref_qp q, ref_wr w, ina_rdma_cqe_status_e status);
    if (w.reads_out != 0) return 0;
    if (!q.error) return status == CQE_OK && q.fully_acked(w);
    if (q.fully_acked(w)) return status == CQE_OK;
    if (w.holds(q.error_x)) return status == q.error_status;
    return status == CQE_FLUSHED;
  endfunction

  function void completion(ina_rdma_cqe_t c);
    ref_qp q = qps[c.qp];
    ref_wr w;
    checks++;
    if (c.kind != CQE_SEND || c.msn != 0 || c.immediate != 0 || c.length != 0) begin
      fail($sformatf("QP %0d completion with receive fields: %p", c.qp, c));
      return;
    end
    if (q.queue.size() == 0 || !q.ready) begin
      fail($sformatf(
           "QP %0d completion wr_id %0h %s with nothing outstanding", c.qp, c.wr_id, c.status.name()
           ));
      return;
    end
    w = q.queue[0];
    if (w.wr.wr_id != c.wr_id) begin
      fail($sformatf(
           "QP %0d completion wr_id %0h, expected %0h in posting order", c.qp, c.wr_id, w.wr.wr_id
           ));
      return;
    end
    if (!completion_allowed(q, w, c.status)) begin
      fail($sformatf(
           "QP %0d completion wr_id %0h %s not allowed (error %0b, acked %0b, reads %0d)",
           c.qp,
           c.wr_id,
           c.status.name(),
           q.error,
           q.fully_acked(
               w
           ),
           w.reads_out
           ));
      return;
    end
    void'(q.queue.pop_front());
  endfunction

  // A completion that the design still owes
  function bit owes_completion(int qp);
    ref_qp q = qps[qp];
    ref_wr w;
    if (!q.ready || q.queue.size() == 0) return 0;
    w = q.queue[0];
    if (w.reads_out != 0) return 0;
    return q.error || q.fully_acked(w);
  endfunction
endclass
