// Transaction-level model of the host transport at both ends of every QP pair

localparam int unsigned RDMA_ENDS = 2;
localparam longint unsigned PSN_LIMIT = longint'(1) << PSN_W;
localparam bit [MSN_W-1:0] MSN_BEFORE_FIRST = '1;

// PSNs are kept unwrapped, starting far above zero so a distance never goes negative
typedef longint unsigned xpsn_t;
localparam xpsn_t XPSN_BASE = 64'h0000_0001_0000_0000;

function automatic longint psn_distance(bit [PSN_W-1:0] from, bit [PSN_W-1:0] to);
  bit [PSN_W-1:0] difference = to - from;
  if (difference[PSN_W-1]) return longint'(difference) - longint'(PSN_LIMIT);
  return longint'(difference);
endfunction

function automatic xpsn_t psn_unwrap(xpsn_t reference, bit [PSN_W-1:0] psn);
  return xpsn_t'(longint'(reference) + psn_distance(reference[PSN_W-1:0], psn));
endfunction

function automatic xpsn_t psn_extend(bit [PSN_W-1:0] psn);
  return XPSN_BASE + xpsn_t'(psn);
endfunction

function automatic bit ina_rdma_data_opcode(bit [3:0] opcode);
  return opcode inside {[OP_WRITE_FIRST : OP_WRITE_ONLY_IMM]};
endfunction

// One frame as seen at a port
class ina_rdma_packet;
  static int unsigned next_id;
  int unsigned id;
  bit [BEAT_W-1:0] beats[$];
  bit bad;
  longint unsigned first_cycle;
  longint unsigned cycle;

  function new();
    id = next_id++;
  endfunction

  function ina_rdma_packet copy();
    ina_rdma_packet twin = new();
    twin.beats = beats;
    twin.bad = bad;
    twin.first_cycle = first_cycle;
    twin.cycle = cycle;
    return twin;
  endfunction

  function bit [3:0] opcode();
    return beats[0][3:0];
  endfunction

  function bit is_ack();
    return opcode() == OP_ACK;
  endfunction

  function ina_rdma_data_hdr_t data_header();
    return ina_rdma_data_hdr_t'(beats[0]);
  endfunction

  function ina_rdma_ack_hdr_t ack_header();
    return ina_rdma_ack_hdr_t'(beats[0]);
  endfunction

  function bit [QPN_W-1:0] dest_qpn();
    return beats[0][31:8];
  endfunction

  function string describe();
    ina_rdma_data_hdr_t data;
    ina_rdma_ack_hdr_t ack;
    string bad_text = "";
    if (bad) bad_text = " bad";
    if (beats.size() == 0) return "empty frame";
    if (is_ack()) begin
      ack = ack_header();
      return $sformatf(
          "ACK qpn %0d syndrome %0d cum %06h msn %06h nak %06h sack %016h%s",
          ack.dest_qpn,
          ack.syndrome,
          ack.cum_psn,
          ack.msn,
          ack.nak_psn,
          ack.sack,
          bad_text
      );
    end
    data = data_header();
    return $sformatf(
        "data op %0d qpn %0d psn %06h msn %06h addr %0h offset %0d len %0d/%0d beats %0d%s",
        data.opcode,
        data.dest_qpn,
        data.psn,
        data.msn,
        data.remote_addr,
        data.offset,
        data.pay_length,
        data.msg_length,
        beats.size(),
        bad_text
    );
  endfunction
endclass

// One work request and what each end has done with it
class ina_rdma_message;
  static int unsigned next_id;
  int unsigned id;
  int sender;
  int qp;
  bit closed;
  int receiver;
  int peer_qp;
  ina_rdma_wr_t wr;
  bit [QPN_W-1:0] dest_qpn;
  xpsn_t first_psn;
  int unsigned packets;
  bit [MSN_W-1:0] msn;
  longint unsigned post_cycle;
  bit abandoned;

  // Send side
  bit acked;
  longint unsigned acked_cycle;
  bit send_done;
  ina_rdma_cqe_status_e send_status;
  longint unsigned send_cqe_cycle;
  longint unsigned last_read_cycle;
  bit first_read_seen;
  longint unsigned first_read_start;
  longint unsigned first_read_end;
  bit first_header_seen;

  // Receive side
  bit beat_written[];
  int unsigned packet_beats_written[];
  bit packet_placed[];
  int unsigned placed_packets;
  bit recv_complete;
  longint unsigned recv_ready_cycle;
  bit recv_cqe_seen;

  function new(int sender, int qp, ina_rdma_wr_t wr);
    id = next_id++;
    this.sender = sender;
    this.qp = qp;
    this.wr = wr;
    packets = (int'(wr.length) + MTU_BYTES - 1) / MTU_BYTES;
    beat_written = new[beats()];
    packet_beats_written = new[packets];
    packet_placed = new[packets];
  endfunction

  function int unsigned beats();
    return wr.length / BEAT_BYTES;
  endfunction

  function xpsn_t last_psn();
    return first_psn + packets - 1;
  endfunction

  function bit holds(xpsn_t psn);
    return psn >= first_psn && psn <= last_psn();
  endfunction

  function bit with_immediate();
    return wr.kind == WR_WRITE_IMM;
  endfunction

  function int unsigned payload_bytes(int k);
    int unsigned rest = wr.length - MTU_BYTES * k;
    return rest < MTU_BYTES ? rest : MTU_BYTES;
  endfunction

  // Sources are never written, so they hold the memory model's fill pattern
  function bit [BEAT_W-1:0] source_beat(int unsigned beat);
    return ina_rdma_axi_mem::pattern_beat(wr.local_addr + BEAT_BYTES * beat);
  endfunction

  // Header of packet k, as segmentation makes it
  function ina_rdma_data_hdr_t header(int k);
    ina_rdma_data_hdr_t h = '0;
    bit last = k == int'(packets) - 1;
    if (packets == 1) h.opcode = with_immediate() ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    else if (k == 0) h.opcode = OP_WRITE_FIRST;
    else if (last) h.opcode = with_immediate() ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
    else h.opcode = OP_WRITE_MIDDLE;
    h.ack_req = last;
    h.dest_qpn = dest_qpn;
    h.psn = PSN_W'(first_psn + k);
    h.msn = msn;
    h.remote_addr = wr.remote_addr + MTU_BYTES * k;
    h.offset = MTU_BYTES * k;
    h.pay_length = payload_bytes(k);
    h.msg_length = wr.length;
    h.immediate = with_immediate() ? wr.immediate : '0;
    return h;
  endfunction

  function bit fully_placed();
    return placed_packets == packets;
  endfunction

  function string describe();
    string kind = "";
    if (with_immediate()) kind = " imm";
    return $sformatf(
        "message %0d (end %0d QP %0d wr_id %0h msn %0d psn %06h+%0d len %0d%s)",
        id,
        sender,
        qp,
        wr.wr_id,
        msn,
        PSN_W'(first_psn),
        packets,
        wr.length,
        kind
    );
  endfunction
endclass

// Messages by the 4 KiB pages that their ranges touch
class ina_rdma_address_index;
  ina_rdma_message pages[longint unsigned][$];
  bit source;

  function new(bit source);
    this.source = source;
  endfunction

  function longint unsigned base(ina_rdma_message m);
    return source ? m.wr.local_addr : m.wr.remote_addr;
  endfunction

  function void add(ina_rdma_message m);
    for (
        longint unsigned page = base(m) >> PAGE_SHIFT;
        page <= (base(m) + m.wr.length - 1) >> PAGE_SHIFT;
        page++
    )
    pages[page].push_back(m);
  endfunction

  function void remove(ina_rdma_message m);
    for (
        longint unsigned page = base(m) >> PAGE_SHIFT;
        page <= (base(m) + m.wr.length - 1) >> PAGE_SHIFT;
        page++
    ) begin
      if (!pages.exists(page)) continue;
      for (int i = 0; i < pages[page].size(); i++) begin
        if (pages[page][i] != m) continue;
        pages[page].delete(i);
        break;
      end
      if (pages[page].size() == 0) pages.delete(page);
    end
  endfunction

  function ina_rdma_message find(longint unsigned addr);
    longint unsigned page = addr >> PAGE_SHIFT;
    if (!pages.exists(page)) return null;
    for (int i = 0; i < pages[page].size(); i++) begin
      ina_rdma_message m = pages[page][i];
      if (addr >= base(m) && addr < base(m) + m.wr.length) return m;
    end
    return null;
  endfunction
endclass

// Refused post, outside its QP's completion order
class ina_rdma_refusal;
  int qp;
  bit [WR_ID_W-1:0] wr_id;
  ina_rdma_cqe_status_e status;
endclass

// Send state of one QP as the observed events define it
class ina_rdma_send_side;
  bit ready;
  bit resetting;
  bit error;
  ina_rdma_qp_config_t qp_config;
  int unsigned window;
  longint unsigned timeout_cycles;
  longint unsigned tick_cycles;
  xpsn_t seg_psn;
  xpsn_t snd_una;
  xpsn_t snd_nxt;
  bit [MSN_W-1:0] next_msn;
  ina_rdma_message history[$];
  ina_rdma_message outstanding[$];
  ina_rdma_message leftover[$];
  longint unsigned acked_cycle[xpsn_t];
  bit lost_mark[xpsn_t];
  longint unsigned restart_cycle;
  longint unsigned expiry_window_end;
  longint unsigned last_sent[xpsn_t];
  longint unsigned una_passed[xpsn_t];
  bit nak_seen;
  bit [3:0] nak_syndrome;
  xpsn_t nak_psn;
  int unsigned retry_errors;

  // Probes charged to the running timer span and to the last one that may have expired
  longint unsigned span_start;
  int unsigned span_probes;
  longint unsigned expired_start;
  longint unsigned expired_end;
  int unsigned expired_probes;
  bit probe_waiting;

  // Most expiries that one span between clears of the retry count allowed
  longint unsigned most_expiries;

  // Message holding a PSN, by binary search over posting order
  function ina_rdma_message find(xpsn_t psn);
    int low = 0;
    int high = history.size() - 1;
    while (low <= high) begin
      int middle = (low + high) / 2;
      if (psn < history[middle].first_psn) high = middle - 1;
      else if (psn > history[middle].last_psn()) low = middle + 1;
      else return history[middle];
    end
    return null;
  endfunction

  function bit is_acked(xpsn_t psn);
    return psn < snd_una || acked_cycle.exists(psn);
  endfunction

  function void mark_acked(xpsn_t psn, longint unsigned cycle);
    if (!acked_cycle.exists(psn)) acked_cycle[psn] = cycle;
  endfunction

  function void prune();
    xpsn_t floor;
    if (snd_una < 1024 + XPSN_BASE) return;
    floor = snd_una - 1024;
    while (acked_cycle.size() > 0) begin
      xpsn_t oldest;
      void'(acked_cycle.first(oldest));
      if (oldest >= floor) break;
      acked_cycle.delete(oldest);
    end
    while (lost_mark.size() > 0) begin
      xpsn_t oldest;
      void'(lost_mark.first(oldest));
      if (oldest >= floor) break;
      lost_mark.delete(oldest);
    end
    while (last_sent.size() > 0) begin
      xpsn_t oldest;
      void'(last_sent.first(oldest));
      if (oldest >= floor) break;
      last_sent.delete(oldest);
    end
    while (una_passed.size() > 0) begin
      xpsn_t oldest;
      void'(una_passed.first(oldest));
      if (oldest >= floor) break;
      una_passed.delete(oldest);
    end
  endfunction
endclass

// Receive state of one QP as the observed events define it. The design's
// rcv_nxt lies between acked_psn, the last cumulative PSN that it sent, and
// placed_front, the first PSN whose write responses have not all been seen.
class ina_rdma_recv_side;
  bit ready;
  bit resetting;
  bit error;
  ina_rdma_qp_config_t qp_config;
  int unsigned window;
  xpsn_t acked_psn;
  xpsn_t placed_front;
  bit seen[xpsn_t];
  bit maybe[xpsn_t];
  bit refused[xpsn_t];
  bit placed[xpsn_t];
  bit nak_sent;
  bit [3:0] nak_syndrome;
  xpsn_t nak_psn;
  ina_rdma_message completions[$];
  int unsigned completed_messages;

  function void prune();
    xpsn_t floor;
    if (acked_psn < 1024 + XPSN_BASE) return;
    floor = acked_psn - 1024;
    while (placed.size() > 0) begin
      xpsn_t oldest;
      void'(placed.first(oldest));
      if (oldest >= floor) break;
      placed.delete(oldest);
    end
    while (seen.size() > 0) begin
      xpsn_t oldest;
      void'(seen.first(oldest));
      if (oldest >= floor) break;
      seen.delete(oldest);
    end
  endfunction
endclass

// Memory of one end as the checks read it
virtual class ina_rdma_memory_view;
  pure virtual function bit [BEAT_W-1:0] read_beat(longint unsigned addr);
endclass

// Checker of the observed events of both ends
class ina_rdma_model;
  ina_rdma_send_side send[RDMA_ENDS][NUM_QPS];
  ina_rdma_recv_side recv[RDMA_ENDS][NUM_QPS];
  int peer_qp[RDMA_ENDS][NUM_QPS];
  int local_by_remote[RDMA_ENDS][int];
  ina_rdma_address_index by_source[RDMA_ENDS];
  ina_rdma_address_index by_destination[RDMA_ENDS];
  ina_rdma_message messages[$];
  int unsigned open_messages;
  ina_rdma_refusal refusals[RDMA_ENDS][$];

  // An end driven by a packet generator instead of the design sends no completions
  bit scripted[RDMA_ENDS];

  // Settings of each end
  int unsigned reorder_threshold[RDMA_ENDS];
  longint unsigned tick_cycles[RDMA_ENDS];

  // Counters that the model can count, as a range where timing decides
  longint unsigned count_min[RDMA_ENDS][NUM_COUNTERS];
  longint unsigned count_max[RDMA_ENDS][NUM_COUNTERS];
  longint unsigned retransmits_by_ack[RDMA_ENDS];
  longint unsigned retransmits_by_timer[RDMA_ENDS];
  longint unsigned retransmits_acked[RDMA_ENDS];
  longint unsigned probes[RDMA_ENDS];
  longint unsigned probes_held[RDMA_ENDS];
  longint unsigned lost_data[RDMA_ENDS];

  ina_rdma_latency post_to_header;
  ina_rdma_latency placed_to_completion;
  ina_rdma_latency ack_to_completion;

  // A retransmission of a PSN acknowledged this long before it left is an error
  longint unsigned late_retransmit_cycles = 1100;
  // Cycles between an event at a port and its effect inside the block
  longint unsigned timer_slack = 64;
  // Cycles by which a send decision can precede the packet at the transmit port
  longint unsigned fetch_margin = 1000;
  int unsigned detail_limit = 8;
  int unsigned details;

  // +trace_qp=N prints every packet of end 0's QP N and of its peer
  int trace_qp = -1;

  function new();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      reorder_threshold[e] = 3;
      by_source[e] = new(1);
      by_destination[e] = new(0);
      tick_cycles[e] = 256;
      for (int q = 0; q < int'(NUM_QPS); q++) begin
        send[e][q] = new();
        recv[e][q] = new();
        peer_qp[e][q] = q;
      end
    end
    void'($value$plusargs("trace_qp=%d", trace_qp));
    post_to_header = new("post to first header beat", 24);
    placed_to_completion = new("last write response to receive completion", 24);
    ack_to_completion = new("ACK tlast to send completion", 24);
  endfunction

  // Faults that a model check expects to find are counted here instead of failing
  bit expect_faults;
  int unsigned faults_found;

  function void fail(string what);
    if (expect_faults) faults_found++;
    else ina_rdma_report::fail(what);
  endfunction

  function void count(int side, ina_rdma_counter_e n, int unsigned low = 1, int unsigned high = 1);
    count_min[side][n] += low;
    count_max[side][n] += high;
  endfunction

  function ina_rdma_counter_bounds counter_bounds(int side);
    ina_rdma_counter_bounds bounds = new();
    for (int n = 0; n < int'(NUM_COUNTERS); n++) begin
      if (n == CNT_TIMEOUT || n == CNT_DROP_FETCH_LATE) continue;
      bounds.range(n, count_min[side][n], count_max[side][n]);
    end
    return bounds;
  endfunction

  // QP setup, reset and settings

  function void set_settings(int side, int unsigned threshold, longint unsigned tick);
    reorder_threshold[side] = threshold;
    tick_cycles[side] = tick == 0 ? 1 : tick;
  endfunction

  function void setup_qp(int side, int qp, int peer, ina_rdma_qp_config_t qp_config,
                         longint unsigned cycle);
    ina_rdma_send_side s = new();
    ina_rdma_recv_side r = new();
    ina_rdma_send_side old = send[side][qp];
    s.ready = 1'b1;
    s.qp_config = qp_config;
    s.window = 1 << qp_config.log2_window;
    s.tick_cycles = tick_cycles[side];
    s.timeout_cycles = longint'(qp_config.timeout) * tick_cycles[side];
    s.seg_psn = psn_extend(qp_config.send_psn);
    s.snd_una = s.seg_psn;
    s.snd_nxt = s.seg_psn;
    s.restart_cycle = cycle;
    r.ready = 1'b1;
    r.qp_config = qp_config;
    r.window = 1 << qp_config.log2_window;
    r.acked_psn = psn_extend(qp_config.recv_psn);
    r.placed_front = r.acked_psn;

    // Messages of the old incarnation may still be written until its reset is done
    foreach (old.history[i]) abandon(old.history[i]);
    send[side][qp] = s;
    recv[side][qp] = r;
    peer_qp[side][qp] = peer;
    local_by_remote[side][int'(qp_config.remote_qpn)] = qp;
  endfunction

  function void reset_qp(int side, int qp);
    ina_rdma_send_side s = send[side][qp];
    s.ready = 1'b0;
    s.resetting = 1'b1;
    foreach (s.outstanding[i]) s.leftover.push_back(s.outstanding[i]);
    s.outstanding.delete();
    foreach (s.history[i]) abandon(s.history[i]);
    recv[side][qp].ready = 1'b0;
    recv[side][qp].resetting = 1'b1;
  endfunction

  function void reset_done(int side, int qp);
    send[side][qp].resetting = 1'b0;
    recv[side][qp].resetting = 1'b0;
  endfunction

  // Whole-block reset: every QP back to reset and nothing in flight
  function void reset_all();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      for (int q = 0; q < int'(NUM_QPS); q++) begin
        ina_rdma_send_side old = send[e][q];
        foreach (old.history[i]) abandon(old.history[i]);
        send[e][q] = new();
        recv[e][q] = new();
      end
      local_by_remote[e].delete();
      refusals[e].delete();
      for (int n = 0; n < int'(NUM_COUNTERS); n++) begin
        count_min[e][n] = 0;
        count_max[e][n] = 0;
      end
    end
  endfunction

  // Messages of a QP that was reset are left out of the end checks
  function void abandon(ina_rdma_message m);
    if (m.abandoned) return;
    m.abandoned = 1'b1;
    if (m.closed) return;
    m.closed = 1'b1;
    open_messages--;
  endfunction

  function ina_rdma_send_side peer_send(int side, int qp);
    return send[1-side][peer_qp[side][qp]];
  endfunction

  // Host work requests

  // A scripted sender keeps no send queue of its own
  function ina_rdma_cqe_status_e refusal_status(ina_rdma_send_side s, ina_rdma_wr_t wr,
                                                bit scripted_send);
    if (!s.ready || s.error) return CQE_REFUSED_STATE;
    if (s.outstanding.size() >= SQ_DEPTH && !scripted_send) return CQE_REFUSED_FULL;
    if (wr.length == 0 || wr.length % BEAT_BYTES != 0 || wr.local_addr % BEAT_BYTES != 0 ||
        wr.remote_addr % BEAT_BYTES != 0)
      return CQE_REFUSED_INVALID;
    return CQE_OK;
  endfunction

  function ina_rdma_message post(int side, ina_rdma_wr_t wr, longint unsigned cycle);
    ina_rdma_send_side s = send[side][wr.qp];
    ina_rdma_cqe_status_e status = refusal_status(s, wr, scripted[side]);
    ina_rdma_message m;
    if (status != CQE_OK) begin
      ina_rdma_refusal refusal = new();
      refusal.qp = wr.qp;
      refusal.wr_id = wr.wr_id;
      refusal.status = status;
      refusals[side].push_back(refusal);
      count(side, CNT_REFUSED_POST);
      return null;
    end
    m = new(side, wr.qp, wr);
    m.receiver = 1 - side;
    m.peer_qp = peer_qp[side][wr.qp];
    m.dest_qpn = s.qp_config.remote_qpn;
    m.first_psn = s.seg_psn;
    m.msn = s.next_msn;
    m.post_cycle = cycle;
    if (s.snd_una == s.seg_psn && cycle > s.restart_cycle) s.restart_cycle = cycle;
    s.seg_psn += m.packets;
    s.next_msn++;
    s.history.push_back(m);
    s.outstanding.push_back(m);
    by_source[side].add(m);
    by_destination[1-side].add(m);
    messages.push_back(m);
    open_messages++;
    return m;
  endfunction

  function int outstanding(int side, int qp);
    return send[side][qp].outstanding.size();
  endfunction

  // Transmit port

  function void trace(string port, int side, ina_rdma_packet p);
    int qp;
    if (trace_qp < 0 || p.beats.size() == 0) return;
    if (!p.is_ack() && !ina_rdma_data_opcode(p.opcode())) return;
    qp = int'(p.dest_qpn());
    if (port == "tx" && !find_local(side, p.dest_qpn(), qp)) return;
    if ((side == 0 && qp != trace_qp) || (side == 1 && qp != peer_qp[0][trace_qp])) return;
    $display("[%0d] trace end %0d %s: %s", p.cycle, side, port, p.describe());
  endfunction

  function void tx_packet(int side, ina_rdma_packet p);
    trace("tx", side, p);
    if (p.beats.size() == 0) begin
      fail($sformatf("end %0d sent an empty frame", side));
      return;
    end
    if (p.is_ack()) tx_ack(side, p);
    else if (ina_rdma_data_opcode(p.opcode())) tx_data(side, p);
    else fail($sformatf("end %0d sent opcode %0h: %s", side, p.opcode(), p.describe()));
  endfunction

  function bit find_local(int side, bit [QPN_W-1:0] qpn, output int qp);
    if (!local_by_remote[side].exists(int'(qpn))) return 0;
    qp = local_by_remote[side][int'(qpn)];
    return 1;
  endfunction

  function void tx_data(int side, ina_rdma_packet p);
    ina_rdma_data_hdr_t h = p.data_header();
    ina_rdma_data_hdr_t want;
    ina_rdma_send_side s;
    ina_rdma_message m;
    int qp;
    int k;
    xpsn_t psn;
    int unsigned bad_beats = 0;

    count(side, CNT_DATA_SENT);
    if (!find_local(side, h.dest_qpn, qp)) begin
      fail($sformatf("end %0d sent to a QP number that no QP has: %s", side, p.describe()));
      return;
    end
    s = send[side][qp];
    if (!s.ready) begin
      if (!s.resetting)
        fail($sformatf("end %0d sent for QP %0d, not ready: %s", side, qp, p.describe()));
      count(side, CNT_RETRANSMIT, 0, 1);
      return;
    end
    psn = psn_unwrap(s.snd_una, h.psn);
    m   = s.find(psn);
    if (m == null) begin
      fail($sformatf(
           "end %0d QP %0d sent PSN %06h of no posted work request: %s",
           side,
           qp,
           h.psn,
           p.describe()
           ));
      return;
    end
    k = int'(psn - m.first_psn);
    want = m.header(k);
    if (h != want) begin
      fail($sformatf(
           "end %0d QP %0d header differs for PSN %06h of %s", side, qp, h.psn, m.describe()));
      if (!expect_faults && details++ < detail_limit) begin
        ina_rdma_packet expected = new();
        expected.beats.push_back(BEAT_W'(want));
        $display("  expected: %s", expected.describe());
        $display("  seen:     %s", p.describe());
      end
    end

    // Payload against the source memory
    if (p.beats.size() != 1 + m.payload_bytes(k) / BEAT_BYTES)
      fail($sformatf(
           "end %0d QP %0d PSN %06h has %0d beats, expected %0d",
           side,
           qp,
           h.psn,
           p.beats.size(),
           1 + m.payload_bytes(
               k
           ) / BEAT_BYTES
           ));
    for (int b = 1; b < p.beats.size(); b++) begin
      int unsigned beat = k * MTU_BEATS + b - 1;
      if (beat < m.beats() && p.beats[b] != m.source_beat(beat)) bad_beats++;
    end
    if (bad_beats != 0)
      fail($sformatf(
           "end %0d QP %0d PSN %06h: %0d payload beats differ from host memory",
           side,
           qp,
           h.psn,
           bad_beats
           ));

    if (psn == s.snd_nxt) begin
      s.last_sent[psn] = p.first_cycle;
      if (psn - s.snd_una >= s.window)
        fail($sformatf(
             "end %0d QP %0d sent PSN %06h at or beyond snd_una %06h + W %0d",
             side,
             qp,
             h.psn,
             PSN_W'(s.snd_una),
             s.window
             ));
      s.snd_nxt++;
      if (k == 0 && !m.first_header_seen) begin
        longint unsigned memory_time = 0;
        m.first_header_seen = 1'b1;
        if (m.first_read_seen) memory_time = m.first_read_end - m.first_read_start;
        post_to_header.add(int'(p.first_cycle - m.post_cycle - memory_time), m.describe());
      end
      return;
    end
    if (psn > s.snd_nxt) begin
      fail($sformatf(
           "end %0d QP %0d sent new PSN %06h before PSN %06h", side, qp, h.psn, PSN_W'(s.snd_nxt)));
      s.snd_nxt = psn + 1;
      return;
    end

    // Retransmission: it needs a loss mark by an ACK or a possible timer expiry
    count(side, CNT_RETRANSMIT);
    if (s.is_acked(psn)) retransmits_acked[side]++;

    // Probe of a window that held ACKs have covered whole
    if (!s.lost_mark.exists(psn) && probe_shape(s, psn, p.first_cycle)) begin
      probes[side]++;
      s.probe_waiting = 1'b1;
      if (!charge_probe(s, p.first_cycle))
        fail($sformatf(
             "end %0d QP %0d probed with PSN %06h more often than its timer can expire (timeout %0d cycles)",
             side,
             qp,
             h.psn,
             s.timeout_cycles
             ));
      s.last_sent[psn] = p.first_cycle;
      return;
    end
    if (s.is_acked(
            psn
        ) && s.acked_cycle.exists(
            psn
        ) && p.first_cycle > s.acked_cycle[psn] + late_retransmit_cycles)
      fail($sformatf(
           "end %0d QP %0d sent PSN %06h again %0d cycles after its ACK",
           side,
           qp,
           h.psn,
           p.first_cycle - s.acked_cycle[psn]
           ));
    if (s.lost_mark.exists(psn)) begin
      retransmits_by_ack[side]++;
      s.lost_mark.delete(psn);
    end else if (p.first_cycle + timer_slack >= s.restart_cycle + timer_floor(
            s
        ) || (s.last_sent.exists(
            psn
        ) && s.expiry_window_end + fetch_margin >= s.last_sent[psn])) begin
      retransmits_by_timer[side]++;
    end else begin
      fail($sformatf(
           "end %0d QP %0d sent PSN %06h again with no loss mark, %0d cycles after the timer's restart (timeout %0d cycles)",
           side,
           qp,
           h.psn,
           p.first_cycle - s.restart_cycle,
           s.timeout_cycles
           ));
    end
    s.last_sent[psn] = p.first_cycle;
  endfunction

  // A restart ends a span in which the timer may have expired
  function void restart_timer(ina_rdma_send_side s, longint unsigned cycle);
    longint unsigned span_expiries = expiries(s, s.restart_cycle, cycle);
    if (span_expiries > s.most_expiries) s.most_expiries = span_expiries;
    if (cycle + timer_slack >= s.restart_cycle + timer_floor(s)) begin
      s.expiry_window_end = cycle;
      s.expired_start = s.restart_cycle;
      s.expired_end = cycle;
      s.expired_probes = s.span_start == s.restart_cycle ? s.span_probes : 0;
    end
    s.restart_cycle = cycle;
    s.span_start = cycle;
    s.span_probes = 0;
  endfunction

  // Expiries that a timer restarted at start can reach by a cycle. The first
  // may fall up to a tick early and each restarts the timer.
  function longint unsigned expiries(ina_rdma_send_side s, longint unsigned start,
                                     longint unsigned cycle);
    longint unsigned floor = timer_floor(s);
    if (cycle + timer_slack < start + floor) return 0;
    if (floor == 0) return 64'hFFFF_FFFF;
    return 1 + (cycle + timer_slack - start - floor) / floor;
  endfunction

  // snd_una, or a PSN that it passed just before, with every later PSN
  // acknowledged. A PSN acknowledged within a fetch of the resend may still
  // have been chosen as lost, so only older acknowledgements make a probe.
  function bit probe_shape(ina_rdma_send_side s, xpsn_t psn, longint unsigned cycle);
    bit just_passed = s.una_passed.exists(psn) && cycle <= s.una_passed[psn] + fetch_margin;
    if (!s.acked_cycle.exists(psn) || s.acked_cycle[psn] + fetch_margin + timer_slack >= cycle)
      return 0;
    if (psn != s.snd_una && !just_passed) return 0;
    for (xpsn_t later = psn; later < s.snd_nxt; later++) if (!s.is_acked(later)) return 0;
    return 1;
  endfunction

  // One probe per expiry. A probe that leaves soon after a restart may
  // belong to the span before it, whose expiries are used up first.
  function bit charge_probe(ina_rdma_send_side s, longint unsigned cycle);
    bit expired_open = s.expired_end != 0 && cycle <= s.expired_end + fetch_margin;
    if (s.span_start != s.restart_cycle) begin
      s.span_start  = s.restart_cycle;
      s.span_probes = 0;
    end
    if (expired_open && s.expired_probes < expiries(s, s.expired_start, s.expired_end)) begin
      s.expired_probes++;
      return 1;
    end
    if (s.span_probes < expiries(s, s.restart_cycle, cycle)) begin
      s.span_probes++;
      return 1;
    end
    return 0;
  endfunction

  // Earliest expiry after a restart, since the restart may fall late in a tick
  function longint unsigned timer_floor(ina_rdma_send_side s);
    if (s.timeout_cycles <= s.tick_cycles) return 0;
    return s.timeout_cycles - s.tick_cycles;
  endfunction

  // Last completed MSN for a cumulative PSN
  function bit [MSN_W-1:0] completed_msn(ina_rdma_send_side peer, xpsn_t cum);
    ina_rdma_message m = peer.find(cum - 1);
    if (m == null) return MSN_BEFORE_FIRST;
    if (m.last_psn() == cum - 1) return m.msn;
    return m.msn - 1;
  endfunction

  function void tx_ack(int side, ina_rdma_packet p);
    ina_rdma_ack_hdr_t a = p.ack_header();
    ina_rdma_recv_side r;
    ina_rdma_send_side peer;
    int qp;
    xpsn_t cum;
    bit nak = a.syndrome inside {SYN_NAK_ACCESS, SYN_NAK_INVALID};

    if (nak) count(side, CNT_NAK_SENT);
    else count(side, CNT_ACK_SENT);
    if (p.beats.size() != 1)
      fail($sformatf("end %0d sent an ACK of %0d beats", side, p.beats.size()));
    if (a.reserved_104 != 0 || a.reserved_192 != 0)
      fail($sformatf("end %0d sent an ACK with reserved bits set: %s", side, p.describe()));
    if (!find_local(side, a.dest_qpn, qp)) begin
      fail($sformatf("end %0d sent an ACK to a QP number that no QP has: %s", side, p.describe()));
      return;
    end
    r = recv[side][qp];
    if (!r.ready) begin
      if (!r.resetting)
        fail($sformatf("end %0d sent an ACK for QP %0d, not ready: %s", side, qp, p.describe()));
      return;
    end
    peer = peer_send(side, qp);

    // Syndrome and NAK fields
    if (a.syndrome > SYN_NAK_INVALID)
      fail($sformatf("end %0d QP %0d ACK syndrome %0d: %s", side, qp, a.syndrome, p.describe()));
    if (nak) begin
      if (!r.error)
        fail($sformatf("end %0d QP %0d sent a NAK with no error: %s", side, qp, p.describe()));
      else if (a.syndrome != r.nak_syndrome || a.nak_psn != PSN_W'(r.nak_psn))
        fail($sformatf(
             "end %0d QP %0d NAK has syndrome %0d PSN %06h, expected %0d PSN %06h",
             side,
             qp,
             a.syndrome,
             a.nak_psn,
             r.nak_syndrome,
             PSN_W'(r.nak_psn)
             ));
      r.nak_sent = 1'b1;
    end else begin
      if (r.nak_sent)
        fail($sformatf("end %0d QP %0d sent an ACK after its NAK: %s", side, qp, p.describe()));
      if (a.nak_psn != 0)
        fail($sformatf("end %0d QP %0d ACK with nak_psn set: %s", side, qp, p.describe()));
    end

    // Cumulative PSN between the last one sent and the placed front
    cum = psn_unwrap(r.acked_psn, a.cum_psn);
    if (cum < r.acked_psn)
      fail($sformatf(
           "end %0d QP %0d cumulative PSN went back from %06h to %06h",
           side,
           qp,
           PSN_W'(r.acked_psn),
           a.cum_psn
           ));
    if (cum > r.placed_front)
      fail($sformatf(
           "end %0d QP %0d acknowledges up to %06h, but PSN %06h is not placed",
           side,
           qp,
           a.cum_psn,
           PSN_W'(r.placed_front)
           ));
    if (cum > r.acked_psn) r.acked_psn = cum;

    // SACK bits only for placed PSNs inside the window
    for (int i = 0; i < 64; i++) begin
      xpsn_t psn = cum + 1 + i;
      if (!a.sack[i]) continue;
      if (i >= int'(r.window) - 1) begin
        fail($sformatf(
             "end %0d QP %0d SACK bit %0d set with W %0d: %s", side, qp, i, r.window, p.describe()
             ));
        break;
      end
      if (!r.placed.exists(psn)) begin
        fail($sformatf(
             "end %0d QP %0d SACK bit %0d for PSN %06h, not placed: %s",
             side,
             qp,
             i,
             PSN_W'(psn),
             p.describe()
             ));
        break;
      end
    end

    if (a.msn != completed_msn(peer, cum))
      fail($sformatf(
           "end %0d QP %0d ACK msn %06h, expected %06h for cumulative PSN %06h",
           side,
           qp,
           a.msn,
           completed_msn(
               peer, cum
           ),
           a.cum_psn
           ));

    // A held ACK waits on the placed last PSN of a message with an immediate
    if (a.syndrome == SYN_HELD) begin
      ina_rdma_message m = peer.find(cum);
      if (m == null || m.last_psn() != cum || !m.with_immediate() || !r.placed.exists(cum))
        fail($sformatf(
             "end %0d QP %0d held ACK at PSN %06h, which is not a placed message end",
             side,
             qp,
             a.cum_psn
             ));
    end
    r.prune();
  endfunction

  // Receive port

  function void rx_packet(int side, ina_rdma_packet p);
    ina_rdma_data_hdr_t h;
    trace("rx", side, p);
    if (p.bad) begin
      count(side, CNT_DROP_BAD);
      return;
    end
    if (!(p.is_ack() || ina_rdma_data_opcode(
            p.opcode()
        )) || (p.is_ack() &&
               (p.beats.size() != 1 || p.ack_header().syndrome > SYN_NAK_INVALID))) begin
      count(side, CNT_DROP_MALFORMED);
      return;
    end
    if (!p.is_ack()) begin
      h = p.data_header();
      if (h.pay_length == 0 || h.pay_length > MTU_BYTES || h.pay_length % BEAT_BYTES != 0 ||
          p.beats.size() != 1 + h.pay_length / BEAT_BYTES) begin
        count(side, CNT_DROP_MALFORMED);
        return;
      end
    end
    if (p.dest_qpn() >= NUM_QPS) begin
      count(side, CNT_DROP_UNKNOWN_QP);
      return;
    end
    if (p.is_ack()) rx_ack(side, int'(p.dest_qpn()), p.ack_header(), p.cycle);
    else rx_data(side, int'(p.dest_qpn()), p);
  endfunction

  function void rx_ack(int side, int qp, ina_rdma_ack_hdr_t a, longint unsigned cycle);
    ina_rdma_send_side s = send[side][qp];
    xpsn_t cum;
    bit valid;
    bit nak = a.syndrome inside {SYN_NAK_ACCESS, SYN_NAK_INVALID};
    // A QP being reset may still take an ACK, which can complete its requests
    if (s.resetting && !s.error) begin
      count(side, CNT_DROP_ACK_STATE, 0, 1);
      cum = psn_unwrap(s.snd_una, a.cum_psn);
      if (a.syndrome != SYN_HELD && cum >= s.snd_una && cum <= s.snd_nxt)
        apply_ack(side, s, cum, '0, 1'b0, cycle);
      return;
    end
    if (!s.ready || s.error) begin
      if (s.resetting) count(side, CNT_DROP_ACK_STATE, 0, 1);
      else count(side, CNT_DROP_ACK_STATE);
      return;
    end
    cum   = psn_unwrap(s.snd_una, a.cum_psn);
    valid = cum >= s.snd_una && cum <= s.snd_nxt;
    if (a.syndrome == SYN_HELD && cum == s.snd_nxt) valid = 1'b0;
    for (int i = 0; i < 64; i++) if (a.sack[i] && cum + 1 + i >= s.snd_nxt) valid = 1'b0;
    if (!valid && !nak) begin
      count(side, CNT_DROP_ACK_INVALID);
      return;
    end
    if (valid) apply_ack(side, s, cum, a.sack, a.syndrome == SYN_HELD, cycle);
    if (nak) begin
      s.error = 1'b1;
      s.nak_seen = 1'b1;
      s.nak_syndrome = a.syndrome;
      s.nak_psn = psn_unwrap(s.snd_una, a.nak_psn);
      count(side, CNT_SEND_ERROR);
    end
  endfunction

  function void apply_ack(int side, ina_rdma_send_side s, xpsn_t cum, bit [63:0] sack, bit held,
                          longint unsigned cycle);
    xpsn_t highest = cum - 1;
    for (xpsn_t psn = s.snd_una; psn < cum; psn++) s.mark_acked(psn, cycle);
    if (s.probe_waiting) begin
      s.probe_waiting = 1'b0;
      if (held) probes_held[side]++;
    end
    if (cum > s.snd_una) begin
      s.una_passed[s.snd_una] = cycle;
      s.snd_una = cum;
      restart_timer(s, cycle);
    end
    for (int i = 0; i < 64; i++) begin
      if (!sack[i]) continue;
      s.mark_acked(cum + 1 + i, cycle);
      highest = cum + 1 + i;
    end
    if (held) begin
      s.mark_acked(cum, cycle);
      if (cum > highest) highest = cum;
      restart_timer(s, cycle);
    end

    // Loss marks allowed by this ACK
    for (xpsn_t psn = s.snd_una; psn < s.snd_nxt && psn + reorder_threshold[side] <= highest; psn++)
    if (!s.is_acked(psn) && !s.lost_mark.exists(psn)) begin
      s.lost_mark[psn] = 1'b1;
      lost_data[side]++;
    end

    foreach (s.outstanding[i]) begin
      ina_rdma_message m = s.outstanding[i];
      if (m.acked) continue;
      if (m.last_psn() >= s.snd_una) break;
      m.acked = 1'b1;
      m.acked_cycle = cycle;
    end
    foreach (s.leftover[i]) begin
      ina_rdma_message m = s.leftover[i];
      if (m.acked) continue;
      if (m.last_psn() >= s.snd_una) break;
      m.acked = 1'b1;
      m.acked_cycle = cycle;
    end
    s.prune();
  endfunction

  function bit header_valid(ina_rdma_data_hdr_t h);
    bit first_kind = h.opcode inside {OP_WRITE_FIRST, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM};
    bit end_kind = h.opcode inside {OP_WRITE_LAST, OP_WRITE_LAST_IMM, OP_WRITE_ONLY,
        OP_WRITE_ONLY_IMM};
    longint unsigned packet_end = longint'(h.offset) + h.pay_length;
    if (h.offset % MTU_BYTES != 0) return 0;
    if ((h.offset == 0) != first_kind) return 0;
    if (!end_kind && (h.pay_length != MTU_BYTES || packet_end >= h.msg_length)) return 0;
    if (end_kind && packet_end != h.msg_length) return 0;
    if (h.msg_length == 0 || h.msg_length % BEAT_BYTES != 0) return 0;
    if (h.remote_addr % BEAT_BYTES != 0) return 0;
    return 1;
  endfunction

  function bit region_valid(ina_rdma_recv_side r, ina_rdma_data_hdr_t h);
    bit [ADDR_W:0] packet_end = {1'b0, h.remote_addr} + h.pay_length;
    return h.remote_addr >= r.qp_config.region_base && packet_end <= {1'b0, r.qp_config.region_limit};
  endfunction

  function void rx_data(int side, int qp, ina_rdma_packet p);
    ina_rdma_recv_side r = recv[side][qp];
    ina_rdma_data_hdr_t h = p.data_header();
    xpsn_t psn;
    longint unsigned window;
    if (!r.ready) begin
      if (r.resetting) count(side, CNT_DROP_QP_STATE, 0, 1);
      else count(side, CNT_DROP_QP_STATE);
      return;
    end
    if (r.error) begin
      count(side, CNT_DROP_ERROR_STATE);
      return;
    end
    psn = psn_unwrap(r.acked_psn, h.psn);
    window = r.window;

    // A copy of an accepted packet is a duplicate or stale, by where rcv_nxt is
    if (r.seen.exists(psn) || psn < r.acked_psn) begin
      bit duplicate = psn + window >= r.placed_front;
      bit stale = psn + window < r.acked_psn;
      count(side, CNT_DROP_DUPLICATE, !stale && duplicate, !stale);
      count(side, CNT_DROP_STALE, stale, !duplicate);
      return;
    end
    if (r.maybe.exists(psn) || r.refused.exists(psn)) begin
      count(side, CNT_DROP_DUPLICATE, 0, 1);
      count(side, CNT_DROP_TOO_NEW, 0, 1);
      return;
    end

    // Beyond the window from the last cumulative PSN sent: accepted only if rcv_nxt moved on
    if (psn >= r.acked_psn + window) begin
      if (psn >= r.placed_front + window) count(side, CNT_DROP_TOO_NEW);
      else begin
        r.maybe[psn] = 1'b1;
        count(side, CNT_DROP_TOO_NEW, 0, 1);
      end
      return;
    end

    if (!header_valid(h)) begin
      enter_error(side, r, SYN_NAK_INVALID, psn);
      return;
    end
    if (!region_valid(r, h)) begin
      enter_error(side, r, SYN_NAK_ACCESS, psn);
      return;
    end
    r.seen[psn] = 1'b1;
  endfunction

  function void enter_error(int side, ina_rdma_recv_side r, bit [3:0] syndrome, xpsn_t psn);
    r.error = 1'b1;
    r.nak_syndrome = syndrome;
    r.nak_psn = psn;
    r.refused[psn] = 1'b1;
    count(side, CNT_RECV_ERROR);
  endfunction

  // Host memory

  function void read_burst(int side, longint unsigned addr, int unsigned beats,
                           longint unsigned start_cycle, longint unsigned end_cycle);
    ina_rdma_message m = by_source[side].find(addr);
    longint unsigned offset;
    if (m == null) begin
      fail($sformatf("end %0d read %0h outside every work request", side, addr));
      return;
    end
    check_burst(side, "read", addr, beats);
    if (m.send_done)
      fail($sformatf("end %0d read %0h of %s after its completion", side, addr, m.describe()));
    if (end_cycle > m.last_read_cycle) m.last_read_cycle = end_cycle;
    offset = addr - m.wr.local_addr;
    if (offset < MTU_BYTES && !m.first_header_seen) begin
      if (!m.first_read_seen || start_cycle < m.first_read_start) m.first_read_start = start_cycle;
      if (!m.first_read_seen || end_cycle > m.first_read_end) m.first_read_end = end_cycle;
      m.first_read_seen = 1'b1;
    end
  endfunction

  function void check_burst(int side, string kind, longint unsigned addr, int unsigned beats);
    if (addr % BEAT_BYTES != 0 || beats == 0 || beats > MTU_BEATS ||
        (addr >> PAGE_SHIFT) != ((addr + beats * BEAT_BYTES - 1) >> PAGE_SHIFT))
      fail($sformatf(
           "end %0d %s burst of %0d beats at %0h breaks the burst rules", side, kind, beats, addr));
  endfunction

  // Every beat written once and equal to its source
  function bit write_beats(int side, ina_rdma_message m, longint unsigned offset,
                           ref bit [BEAT_W-1:0] data[$]);
    int unsigned wrong = 0;
    for (int b = 0; b < data.size(); b++) begin
      int unsigned beat = offset / BEAT_BYTES + b;
      if (m.beat_written[beat]) begin
        fail($sformatf("end %0d wrote beat %0d of %s twice", side, beat, m.describe()));
        return 0;
      end
      m.beat_written[beat] = 1'b1;
      if (data[b] != m.source_beat(beat)) wrong++;
    end
    if (wrong != 0)
      fail($sformatf(
           "end %0d wrote %0d wrong beats at offset %0d of %s", side, wrong, offset, m.describe()));
    return 1;
  endfunction

  // One write burst, reported at its write response
  function void write_burst(int side, longint unsigned addr, ref bit [BEAT_W-1:0] data[$],
                            input bit error, input longint unsigned cycle);
    ina_rdma_message m = by_destination[side].find(addr);
    ina_rdma_recv_side r;
    longint unsigned offset;
    int k;
    xpsn_t psn;

    if (m == null) begin
      fail($sformatf("end %0d wrote %0d beats at %0h outside every message", side, data.size(), addr
           ));
      return;
    end
    check_burst(side, "write", addr, data.size());
    offset = addr - m.wr.remote_addr;
    k = int'(offset / MTU_BYTES);
    if (offset + data.size() * BEAT_BYTES > MTU_BYTES * k + m.payload_bytes(k)) begin
      fail($sformatf(
           "end %0d write burst at %0h leaves packet %0d of %s", side, addr, k, m.describe()));
      return;
    end
    psn = m.first_psn + k;
    r   = recv[side][m.peer_qp];
    // A reset QP may still finish the writes that it had started
    if (m.abandoned) begin
      if (!send[m.sender][m.qp].resetting && !r.resetting) begin
        fail($sformatf("end %0d wrote %s after its QP was set up again", side, m.describe()));
        return;
      end
      if (!write_beats(side, m, offset, data)) return;
      m.packet_beats_written[k] += data.size();
      if (m.packet_beats_written[k] * BEAT_BYTES == m.payload_bytes(k)) begin
        m.packet_placed[k] = 1'b1;
        m.placed_packets++;
        count(side, CNT_PLACED, 0, 1);
      end
      return;
    end
    if (!r.seen.exists(psn)) begin
      if (r.maybe.exists(psn) && psn < r.placed_front + r.window) begin
        r.maybe.delete(psn);
        r.seen[psn] = 1'b1;
      end else begin
        fail(
            $sformatf(
            "end %0d wrote PSN %06h of %s, which it never accepted", side, PSN_W'(psn), m.describe()
            ));
        return;
      end
    end

    if (!write_beats(side, m, offset, data)) return;
    if (error) begin
      if (!r.error) enter_error(side, r, SYN_NAK_ACCESS, psn);
      return;
    end
    m.packet_beats_written[k] += data.size();
    if (m.packet_beats_written[k] * BEAT_BYTES == m.payload_bytes(k)) begin
      m.packet_placed[k] = 1'b1;
      m.placed_packets++;
      r.placed[psn] = 1'b1;
      count(side, CNT_PLACED);
      advance_front(side, m.peer_qp, cycle);
    end
  endfunction

  function void advance_front(int side, int qp, longint unsigned cycle);
    ina_rdma_recv_side r = recv[side][qp];
    ina_rdma_send_side peer = peer_send(side, qp);
    while (r.placed.exists(
        r.placed_front
    )) begin
      ina_rdma_message m = peer.find(r.placed_front);
      if (m != null && m.last_psn() == r.placed_front) begin
        m.recv_complete = 1'b1;
        m.recv_ready_cycle = cycle;
        if (m.with_immediate()) r.completions.push_back(m);
        r.completed_messages++;
        if (scripted[m.sender]) begin
          m.send_done   = 1'b1;
          m.send_status = CQE_OK;
          foreach (peer.outstanding[i])
          if (peer.outstanding[i] == m) begin
            peer.outstanding.delete(i);
            break;
          end
        end
        close_if_done(m);
      end
      r.placed_front++;
    end
  endfunction

  // Completion port

  function void cqe(int side, ina_rdma_cqe_t c, longint unsigned cycle);
    if (c.kind == CQE_SEND) send_cqe(side, c, cycle);
    else recv_cqe(side, c, cycle);
  endfunction

  function void send_cqe(int side, ina_rdma_cqe_t c, longint unsigned cycle);
    ina_rdma_send_side s = send[side][c.qp];
    ina_rdma_message m;
    ina_rdma_cqe_status_e want;
    bit from_leftover = 0;

    if (c.msn != 0 || c.immediate != 0 || c.length != 0)
      fail($sformatf("end %0d send completion with receive fields set: %p", side, c));
    if (c.status inside {CQE_REFUSED_STATE, CQE_REFUSED_FULL, CQE_REFUSED_INVALID}) begin
      for (int i = 0; i < refusals[side].size(); i++) begin
        ina_rdma_refusal refusal = refusals[side][i];
        if (refusal.qp == int'(c.qp) && refusal.wr_id == c.wr_id && refusal.status == c.status)
        begin
          refusals[side].delete(i);
          ina_rdma_report::pass();
          return;
        end
      end
      fail($sformatf(
           "end %0d QP %0d refusal %s of wr_id %0h not expected",
           side,
           c.qp,
           c.status.name(),
           c.wr_id
           ));
      return;
    end

    if (s.outstanding.size() == 0 && s.leftover.size() != 0) from_leftover = 1;
    if (s.outstanding.size() == 0 && !from_leftover) begin
      fail($sformatf(
           "end %0d QP %0d send completion wr_id %0h %s with nothing outstanding",
           side,
           c.qp,
           c.wr_id,
           c.status.name()
           ));
      return;
    end
    m = from_leftover ? s.leftover[0] : s.outstanding[0];
    if (c.wr_id != m.wr.wr_id) begin
      fail($sformatf(
           "end %0d QP %0d send completion wr_id %0h %s, expected %s in posting order",
           side,
           c.qp,
           c.wr_id,
           c.status.name(),
           m.describe()
           ));
      return;
    end

    // Expected status
    want = CQE_OK;
    if (s.nak_seen) begin
      if (m.holds(s.nak_psn))
        want = s.nak_syndrome == SYN_NAK_ACCESS ? CQE_REMOTE_ACCESS : CQE_REMOTE_INVALID;
      else want = CQE_FLUSHED;
      if (m.acked) want = CQE_OK;
    end else if (s.error) begin
      want = CQE_FLUSHED;
    end else if (c.status == CQE_RETRY_EXCEEDED && !m.acked) begin
      // ACKs that the design dropped after its error still restart the timer
      // here, so any earlier span that was long enough also counts.
      longint unsigned needed = longint'(s.qp_config.retry_limit) + 1;
      longint unsigned longest = expiries(s, s.restart_cycle, cycle);
      if (s.most_expiries > longest) longest = s.most_expiries;
      if (longest < needed)
        fail($sformatf(
             "end %0d QP %0d gave up after at most %0d expiries without a clear of its retry count (retry limit %0d)",
             side,
             c.qp,
             longest,
             s.qp_config.retry_limit
             ));
      s.error = 1'b1;
      s.retry_errors++;
      count(side, CNT_SEND_ERROR);
      want = CQE_RETRY_EXCEEDED;
    end
    if (c.status != want)
      fail($sformatf(
           "end %0d QP %0d completion of %s has %s, expected %s",
           side,
           c.qp,
           m.describe(),
           c.status.name(),
           want.name()
           ));
    else ina_rdma_report::pass();
    if (c.status == CQE_OK && !m.acked)
      fail($sformatf(
           "end %0d QP %0d completed %s before its last PSN was acknowledged",
           side,
           c.qp,
           m.describe()
           ));
    if (c.status == CQE_OK && m.acked && m.acked_cycle >= m.last_read_cycle)
      ack_to_completion.add(int'(cycle - m.acked_cycle), m.describe());

    m.send_done = 1'b1;
    m.send_status = c.status;
    m.send_cqe_cycle = cycle;
    if (from_leftover) void'(s.leftover.pop_front());
    else void'(s.outstanding.pop_front());
    close_if_done(m);
  endfunction

  // A completion of a QP being reset, for a message of the old incarnation
  // that was placed whole, may still leave
  function bit late_completion(int side, ina_rdma_cqe_t c);
    ina_rdma_send_side peer = peer_send(side, c.qp);
    foreach (peer.history[i]) begin
      ina_rdma_message m = peer.history[i];
      if (m.msn != c.msn || !m.with_immediate() || m.recv_cqe_seen) continue;
      if (!m.fully_placed() || c.immediate != m.wr.immediate || c.length != m.wr.length) continue;
      m.recv_cqe_seen = 1'b1;
      foreach (recv[side][c.qp].completions[j])
      if (recv[side][c.qp].completions[j] == m) begin
        recv[side][c.qp].completions.delete(j);
        break;
      end
      ina_rdma_report::pass();
      return 1;
    end
    return 0;
  endfunction

  function void recv_cqe(int side, ina_rdma_cqe_t c, longint unsigned cycle);
    ina_rdma_recv_side r = recv[side][c.qp];
    ina_rdma_message   m;
    if (r.resetting && late_completion(side, c)) return;
    if (r.completions.size() == 0) begin
      fail($sformatf(
           "end %0d QP %0d receive completion msn %06h with no message complete", side, c.qp, c.msn
           ));
      return;
    end
    m = r.completions.pop_front();
    if (c.status != CQE_OK || c.msn != m.msn || c.immediate != m.wr.immediate ||
        c.length != m.wr.length || c.wr_id != 0)
      fail($sformatf(
           "end %0d QP %0d receive completion status %s msn %06h imm %08h len %0d, expected %s",
           side,
           c.qp,
           c.status.name(),
           c.msn,
           c.immediate,
           c.length,
           m.describe()
           ));
    else ina_rdma_report::pass();
    m.recv_cqe_seen = 1'b1;
    close_if_done(m);
    placed_to_completion.add(int'(cycle - m.recv_ready_cycle), m.describe());
  endfunction

  // End of test

  // A message stays open until both of its completions are seen
  // A closed message leaves the address indexes, so tests can reuse its memory
  function void close_if_done(ina_rdma_message m);
    if (m.closed || !m.send_done) return;
    if (m.send_status == CQE_OK && !m.fully_placed()) return;
    if (m.send_status == CQE_OK && m.with_immediate() && !m.recv_cqe_seen) return;
    m.closed = 1'b1;
    open_messages--;
    by_source[m.sender].remove(m);
    by_destination[m.receiver].remove(m);
  endfunction

  function bit idle();
    for (int e = 0; e < int'(RDMA_ENDS); e++) if (refusals[e].size() != 0) return 0;
    return open_messages == 0;
  endfunction

  function int unsigned messages_done();
    int unsigned done = 0;
    foreach (messages[i]) if (messages[i].send_done) done++;
    return done;
  endfunction

  function void final_check();
    int unsigned shown = 0;
    int unsigned complete = 0;
    foreach (messages[i]) begin
      ina_rdma_message m = messages[i];
      string problem = "";
      if (m.abandoned) continue;
      if (!m.send_done) problem = "no send completion";
      else if (m.send_status != CQE_OK) continue;
      else if (!m.fully_placed()) problem = "not placed";
      else if (m.with_immediate() && !m.recv_cqe_seen) problem = "no receive completion";
      if (problem == "") begin
        complete++;
        continue;
      end
      if (shown++ < detail_limit) fail($sformatf("%s: %s", m.describe(), problem));
      else if (shown == detail_limit + 1) fail("further messages incomplete");
    end
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      for (int i = 0; i < refusals[e].size(); i++)
      fail($sformatf(
           "end %0d QP %0d refusal of wr_id %0h never completed",
           e,
           refusals[e][i].qp,
           refusals[e][i].wr_id
           ));
      for (int q = 0; q < int'(NUM_QPS); q++) begin
        ina_rdma_recv_side r = recv[e][q];
        if (r.error) continue;
        foreach (r.completions[i])
        fail($sformatf(
             "end %0d QP %0d receive completion of %s never seen", e, q, r.completions[i].describe()
             ));
      end
    end
    $display("model: %0d messages, %0d delivered and completed", messages.size(), complete);
  endfunction

  // Destination memory against the source data of every completed message
  function void check_memory(int side, ina_rdma_memory_view memory);
    int unsigned wrong_messages = 0;
    foreach (messages[i]) begin
      ina_rdma_message m = messages[i];
      int unsigned wrong = 0;
      if (m.receiver != side || m.abandoned || !m.send_done || m.send_status != CQE_OK) continue;
      for (int unsigned b = 0; b < m.beats(); b++)
      if (memory.read_beat(m.wr.remote_addr + BEAT_BYTES * b) != m.source_beat(b)) wrong++;
      if (wrong == 0) continue;
      wrong_messages++;
      fail($sformatf("end %0d memory holds %0d wrong beats of %s", side, wrong, m.describe()));
    end
    if (wrong_messages == 0) ina_rdma_report::pass();
  endfunction

  function void report();
    post_to_header.report();
    placed_to_completion.report();
    ack_to_completion.report();
    for (int e = 0; e < int'(RDMA_ENDS); e++)
    $display(
        "end %0d: %0d data packets sent, %0d again (%0d after a loss mark, %0d after a possible expiry, %0d probes, %0d acknowledged before they left), %0d loss marks",
        e,
        count_min[e][CNT_DATA_SENT],
        count_min[e][CNT_RETRANSMIT],
        retransmits_by_ack[e],
        retransmits_by_timer[e],
        probes[e],
        retransmits_acked[e],
        lost_data[e]
    );
  endfunction
endclass

// Behavioural end of the transport, for the model's own check without the design

typedef enum int {
  PSN_IN_FLIGHT,
  PSN_LOST,
  PSN_RETRANSMITTED,
  PSN_ACKED
} psn_state_e;

class ina_rdma_end_qp;
  bit ready;
  bit send_error;
  bit recv_error;
  ina_rdma_qp_config_t qp_config;
  int unsigned window;
  longint unsigned timeout_cycles;

  // Send side
  ina_rdma_message queue[$];
  xpsn_t seg_psn;
  xpsn_t snd_una;
  xpsn_t snd_nxt;
  bit [MSN_W-1:0] next_msn;
  psn_state_e state[xpsn_t];
  int unsigned retries;
  bit timer_on;
  longint unsigned deadline;

  // Receive side
  xpsn_t rcv_nxt;
  bit seen[xpsn_t];
  bit placed[xpsn_t];
  ina_rdma_data_hdr_t message_end[xpsn_t];
  bit [MSN_W-1:0] last_msn;
  bit owed;
  int unsigned placed_since_ack;
  bit [3:0] nak_syndrome;
  xpsn_t nak_psn;

  function ina_rdma_message find(xpsn_t psn);
    foreach (queue[i]) if (queue[i].holds(psn)) return queue[i];
    return null;
  endfunction

  function void restart_timer(longint unsigned cycle);
    timer_on = snd_una != snd_nxt;
    deadline = cycle + timeout_cycles;
  endfunction
endclass

class ina_rdma_placement;
  int qp;
  xpsn_t psn;
  ina_rdma_packet packet;
  bit out_of_order;
  longint unsigned due;
endclass

class ina_rdma_model_end;
  int side;
  ina_rdma_model model;
  ina_rdma_channel link;
  ina_rdma_end_qp qps[NUM_QPS];
  bit [BEAT_W-1:0] memory[longint unsigned];
  longint unsigned counters[NUM_COUNTERS];

  // Settings
  int unsigned reorder_threshold = 3;
  int unsigned ack_coalesce = 8;
  int unsigned ack_timeout = 4;
  longint unsigned tick_cycles = 256;
  int unsigned place_delay_min = 20;
  int unsigned place_delay_max = 220;

  // Faults that the model must catch
  bit fault_window;
  bit fault_double_write;
  bit fault_early_completion;
  bit fault_stale_sack;

  ina_rdma_placement placements[$];
  longint unsigned tx_busy_until;
  longint unsigned next_ack_tick;
  int data_turn;
  int ack_turn;
  bit ack_first;

  function new(int side, ina_rdma_model model, ina_rdma_channel link);
    this.side  = side;
    this.model = model;
    this.link  = link;
    foreach (qps[q]) qps[q] = new();
  endfunction

  function void setup_qp(int qp, ina_rdma_qp_config_t qp_config);
    ina_rdma_end_qp q = new();
    q.ready = 1'b1;
    q.qp_config = qp_config;
    q.window = 1 << qp_config.log2_window;
    q.timeout_cycles = longint'(qp_config.timeout) * tick_cycles;
    q.seg_psn = psn_extend(qp_config.send_psn);
    q.snd_una = q.seg_psn;
    q.snd_nxt = q.seg_psn;
    q.rcv_nxt = psn_extend(qp_config.recv_psn);
    q.last_msn = MSN_BEFORE_FIRST;
    qps[qp] = q;
  endfunction

  // QP reset: its requests go without completion and its pending writes are dropped
  function void reset_qp(int qp);
    ina_rdma_placement kept[$];
    qps[qp] = new();
    foreach (placements[i]) if (placements[i].qp != qp) kept.push_back(placements[i]);
    placements = kept;
  endfunction

  function void emit(ina_rdma_cqe_t c, longint unsigned cycle);
    model.cqe(side, c, cycle);
  endfunction

  function void send_completion(int qp, ina_rdma_message m, ina_rdma_cqe_status_e status,
                                longint unsigned cycle);
    ina_rdma_cqe_t c = '0;
    c.kind = CQE_SEND;
    c.qp = qp;
    c.status = status;
    c.wr_id = m.wr.wr_id;
    emit(c, cycle);
  endfunction

  // Host work requests, refused by the same rules as the design
  function void post(ina_rdma_wr_t wr, longint unsigned cycle);
    ina_rdma_end_qp  q = qps[wr.qp];
    ina_rdma_message m;
    ina_rdma_cqe_t   c = '0;
    c.kind = CQE_SEND;
    c.qp = wr.qp;
    c.wr_id = wr.wr_id;
    if (!q.ready || q.send_error) c.status = CQE_REFUSED_STATE;
    else if (q.queue.size() >= SQ_DEPTH) c.status = CQE_REFUSED_FULL;
    else if (wr.length == 0 || wr.length % BEAT_BYTES != 0 || wr.local_addr % BEAT_BYTES != 0 ||
             wr.remote_addr % BEAT_BYTES != 0)
      c.status = CQE_REFUSED_INVALID;
    if (c.status != CQE_OK) begin
      counters[CNT_REFUSED_POST]++;
      emit(c, cycle);
      return;
    end
    m = new(side, wr.qp, wr);
    m.dest_qpn = q.qp_config.remote_qpn;
    m.first_psn = q.seg_psn;
    m.msn = q.next_msn;
    q.seg_psn += m.packets;
    q.next_msn++;
    q.queue.push_back(m);
  endfunction

  function void step(longint unsigned cycle);
    while (placements.size() != 0 && placements[0].due <= cycle)
    place(placements.pop_front(), cycle);

    // Coalescing timer
    if (ack_timeout != 0 && cycle >= next_ack_tick) begin
      next_ack_tick = cycle + ack_timeout * tick_cycles;
      foreach (qps[i]) if (qps[i].ready && qps[i].placed_since_ack != 0) qps[i].owed = 1'b1;
    end

    // Retransmission timers
    foreach (qps[i]) begin
      ina_rdma_end_qp q = qps[i];
      if (q.ready && !q.send_error && q.timer_on && cycle >= q.deadline) expire(i, cycle);
    end

    if (cycle < tx_busy_until) return;
    transmit(cycle);
  endfunction

  function void expire(int qp, longint unsigned cycle);
    ina_rdma_end_qp q = qps[qp];
    if (q.snd_una == q.snd_nxt) begin
      q.timer_on = 1'b0;
      return;
    end
    if (q.retries + 1 > q.qp_config.retry_limit) begin
      q.send_error = 1'b1;
      q.timer_on   = 1'b0;
      counters[CNT_SEND_ERROR]++;
      foreach (q.queue[i])
      send_completion(qp, q.queue[i], i == 0 ? CQE_RETRY_EXCEEDED : CQE_FLUSHED, cycle);
      q.queue.delete();
      return;
    end
    q.retries++;
    counters[CNT_TIMEOUT]++;
    for (xpsn_t psn = q.snd_una; psn < q.snd_nxt; psn++)
    if (q.state[psn] != PSN_ACKED) q.state[psn] = PSN_LOST;
    q.deadline = cycle + q.timeout_cycles;
  endfunction

  // Next packet: an owed ACK and a data packet take turns
  function void transmit(longint unsigned cycle);
    int ack_qp = -1;
    int data_qp = -1;
    for (int i = 1; i <= int'(NUM_QPS); i++) begin
      int q = (ack_turn + i) % NUM_QPS;
      if (qps[q].ready && qps[q].owed) begin
        ack_qp = q;
        break;
      end
    end
    for (int i = 1; i <= int'(NUM_QPS); i++) begin
      int q = (data_turn + i) % NUM_QPS;
      if (has_data(q)) begin
        data_qp = q;
        break;
      end
    end
    if (ack_qp >= 0 && (data_qp < 0 || ack_first)) begin
      send_ack(ack_qp, cycle);
      ack_turn  = ack_qp;
      ack_first = 1'b0;
    end else if (data_qp >= 0) begin
      send_data(data_qp, cycle);
      data_turn = data_qp;
      ack_first = 1'b1;
    end
  endfunction

  function bit lowest_lost(ina_rdma_end_qp q, output xpsn_t psn);
    for (psn = q.snd_una; psn < q.snd_nxt; psn++) if (q.state[psn] == PSN_LOST) return 1;
    return 0;
  endfunction

  function bit has_data(int qp);
    ina_rdma_end_qp q = qps[qp];
    xpsn_t psn;
    int unsigned limit = q.window + (fault_window ? 1 : 0);
    if (!q.ready || q.send_error) return 0;
    if (lowest_lost(q, psn)) return 1;
    return q.snd_nxt < q.seg_psn && q.snd_nxt - q.snd_una < limit;
  endfunction

  function void send_data(int qp, longint unsigned cycle);
    ina_rdma_end_qp q = qps[qp];
    ina_rdma_packet p = new();
    ina_rdma_message m;
    ina_rdma_data_hdr_t h;
    xpsn_t psn;
    bit again = lowest_lost(q, psn);
    int k;
    int unsigned beats;
    if (!again) psn = q.snd_nxt;
    m = q.find(psn);
    k = int'(psn - m.first_psn);
    h = m.header(k);
    beats = h.pay_length / BEAT_BYTES;
    p.beats.push_back(BEAT_W'(h));
    for (int b = 0; b < int'(beats); b++) p.beats.push_back(m.source_beat(k * MTU_BEATS + b));
    read_events(m.wr.local_addr + MTU_BYTES * k, beats, cycle);

    if (again) begin
      q.state[psn] = PSN_RETRANSMITTED;
      counters[CNT_RETRANSMIT]++;
    end else begin
      if (q.snd_una == q.snd_nxt) begin
        q.timer_on = 1'b1;
        q.deadline = cycle + q.timeout_cycles;
      end
      q.state[psn] = PSN_IN_FLIGHT;
      q.snd_nxt++;
    end
    counters[CNT_DATA_SENT]++;
    p.first_cycle = cycle;
    p.cycle = cycle + beats;
    tx_busy_until = cycle + beats + 1;
    model.tx_packet(side, p);
    link.push(p, p.cycle);
  endfunction

  // Payload reads, split at 4 KiB
  function void read_events(longint unsigned addr, int unsigned beats, longint unsigned cycle);
    while (beats != 0) begin
      int unsigned room = (4096 - addr % 4096) / BEAT_BYTES;
      int unsigned burst = beats < room ? beats : room;
      model.read_burst(side, addr, burst, cycle, cycle);
      addr += burst * BEAT_BYTES;
      beats -= burst;
    end
  endfunction

  function void send_ack(int qp, longint unsigned cycle);
    ina_rdma_end_qp q = qps[qp];
    ina_rdma_packet p = new();
    ina_rdma_ack_hdr_t a = '0;
    a.opcode = OP_ACK;
    a.syndrome = q.recv_error ? ina_rdma_syndrome_e'(q.nak_syndrome) : SYN_ACK;
    a.dest_qpn = q.qp_config.remote_qpn;
    a.cum_psn = PSN_W'(q.rcv_nxt);
    a.msn = q.last_msn;
    if (q.recv_error) a.nak_psn = PSN_W'(q.nak_psn);
    for (int i = 0; i < int'(q.window) - 1; i++) a.sack[i] = q.placed.exists(q.rcv_nxt + 1 + i);
    if (fault_stale_sack && q.window > 2) a.sack[q.window-2] = 1'b1;
    q.owed = 1'b0;
    q.placed_since_ack = 0;
    if (q.recv_error) counters[CNT_NAK_SENT]++;
    else counters[CNT_ACK_SENT]++;
    p.beats.push_back(BEAT_W'(a));
    p.first_cycle = cycle;
    p.cycle = cycle;
    tx_busy_until = cycle + 1;
    model.tx_packet(side, p);
    link.push(p, p.cycle);
  endfunction

  // Receive port

  function void receive(ina_rdma_packet p, longint unsigned cycle);
    ina_rdma_data_hdr_t h;
    if (p.bad) begin
      counters[CNT_DROP_BAD]++;
      return;
    end
    if (p.is_ack() && p.ack_header().syndrome > SYN_NAK_INVALID) begin
      counters[CNT_DROP_MALFORMED]++;
      return;
    end
    if (p.dest_qpn() >= NUM_QPS) begin
      counters[CNT_DROP_UNKNOWN_QP]++;
      return;
    end
    if (p.is_ack()) receive_ack(int'(p.dest_qpn()), p.ack_header(), cycle);
    else receive_data(int'(p.dest_qpn()), p, cycle);
  endfunction

  function void receive_ack(int qp, ina_rdma_ack_hdr_t a, longint unsigned cycle);
    ina_rdma_end_qp q = qps[qp];
    xpsn_t cum;
    xpsn_t highest;
    bit valid;
    bit nak = a.syndrome inside {SYN_NAK_ACCESS, SYN_NAK_INVALID};
    if (!q.ready || q.send_error) begin
      counters[CNT_DROP_ACK_STATE]++;
      return;
    end
    cum   = psn_unwrap(q.snd_una, a.cum_psn);
    valid = cum >= q.snd_una && cum <= q.snd_nxt;
    if (a.syndrome == SYN_HELD && cum == q.snd_nxt) valid = 1'b0;
    for (int i = 0; i < 64; i++) if (a.sack[i] && cum + 1 + i >= q.snd_nxt) valid = 1'b0;
    if (!valid && !nak) begin
      counters[CNT_DROP_ACK_INVALID]++;
      return;
    end

    if (valid) begin
      highest = cum - 1;
      for (xpsn_t psn = q.snd_una; psn < cum; psn++) q.state.delete(psn);
      if (cum > q.snd_una) begin
        q.snd_una = cum;
        q.retries = 0;
        q.restart_timer(cycle);
      end
      for (int i = 0; i < 64; i++) begin
        if (!a.sack[i]) continue;
        q.state[cum+1+i] = PSN_ACKED;
        highest = cum + 1 + i;
      end
      if (a.syndrome == SYN_HELD) begin
        q.state[cum] = PSN_ACKED;
        if (cum > highest) highest = cum;
        q.retries = 0;
        q.restart_timer(cycle);
      end
      for (xpsn_t psn = q.snd_una; psn < q.snd_nxt; psn++)
      if (q.state[psn] == PSN_IN_FLIGHT && psn + reorder_threshold <= highest)
        q.state[psn] = PSN_LOST;

      // Reads return at once here, so the ACK completes what it passes
      while (q.queue.size() != 0 && q.queue[0].last_psn() < q.snd_una) begin
        ina_rdma_message m = q.queue.pop_front();
        if (!m.send_done) send_completion(qp, m, CQE_OK, cycle);
      end
      if (fault_early_completion && q.queue.size() != 0 && q.snd_una > q.queue[0].first_psn &&
          !q.queue[0].send_done) begin
        q.queue[0].send_done = 1'b1;
        send_completion(qp, q.queue[0], CQE_OK, cycle);
      end
    end

    if (nak) begin
      xpsn_t bad_psn = psn_unwrap(q.snd_una, a.nak_psn);
      q.send_error = 1'b1;
      q.timer_on   = 1'b0;
      counters[CNT_SEND_ERROR]++;
      foreach (q.queue[i]) begin
        ina_rdma_cqe_status_e status = CQE_FLUSHED;
        if (q.queue[i].holds(bad_psn))
          status = a.syndrome == SYN_NAK_ACCESS ? CQE_REMOTE_ACCESS : CQE_REMOTE_INVALID;
        send_completion(qp, q.queue[i], status, cycle);
      end
      q.queue.delete();
    end
  endfunction

  function void receive_data(int qp, ina_rdma_packet p, longint unsigned cycle);
    ina_rdma_end_qp q = qps[qp];
    ina_rdma_data_hdr_t h = p.data_header();
    xpsn_t psn;
    longint distance;
    if (!q.ready) begin
      counters[CNT_DROP_QP_STATE]++;
      return;
    end
    if (q.recv_error) begin
      counters[CNT_DROP_ERROR_STATE]++;
      q.owed = 1'b1;
      return;
    end
    psn = psn_unwrap(q.rcv_nxt, h.psn);
    distance = longint'(psn) - longint'(q.rcv_nxt);

    if (distance >= 0 && distance < q.window && !q.seen.exists(psn)) begin
      ina_rdma_placement entry;
      if (!model.header_valid(h) || !region_ok(q, h)) begin
        q.recv_error = 1'b1;
        q.nak_syndrome = model.header_valid(h) ? SYN_NAK_ACCESS : SYN_NAK_INVALID;
        q.nak_psn = psn;
        q.owed = 1'b1;
        counters[CNT_RECV_ERROR]++;
        return;
      end
      q.seen[psn] = 1'b1;
      if (h.opcode inside {OP_WRITE_LAST, OP_WRITE_LAST_IMM, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM})
        q.message_end[psn] = h;
      entry = new();
      entry.qp = qp;
      entry.psn = psn;
      entry.packet = p;
      entry.out_of_order = distance > 0;
      entry.due = cycle + place_delay_min + $urandom % (place_delay_max - place_delay_min + 1);
      if (placements.size() != 0 && entry.due < placements[$].due) entry.due = placements[$].due;
      placements.push_back(entry);
      return;
    end

    if (distance >= 0 && distance < q.window) begin
      counters[CNT_DROP_DUPLICATE]++;
      if (q.placed.exists(psn)) q.owed = 1'b1;
    end else if (distance < 0 && distance >= -longint'(q.window)) begin
      counters[CNT_DROP_DUPLICATE]++;
      q.owed = 1'b1;
    end else if (distance >= 0) begin
      counters[CNT_DROP_TOO_NEW]++;
      q.owed = 1'b1;
    end else begin
      counters[CNT_DROP_STALE]++;
      q.owed = 1'b1;
    end
  endfunction

  function bit region_ok(ina_rdma_end_qp q, ina_rdma_data_hdr_t h);
    bit [ADDR_W:0] packet_end = {1'b0, h.remote_addr} + h.pay_length;
    return h.remote_addr >= q.qp_config.region_base && packet_end <= {1'b0, q.qp_config.region_limit};
  endfunction

  // Writes of one packet in bursts that never cross 4 KiB, then rcv_nxt
  function void place(ina_rdma_placement entry, longint unsigned cycle);
    ina_rdma_end_qp q = qps[entry.qp];
    ina_rdma_data_hdr_t h = entry.packet.data_header();
    longint unsigned addr = h.remote_addr;
    int unsigned beat = 1;
    int unsigned left = h.pay_length / BEAT_BYTES;
    if (!q.ready || !q.seen.exists(entry.psn)) return;
    while (left != 0) begin
      int unsigned room = (4096 - addr % 4096) / BEAT_BYTES;
      int unsigned burst = left < room ? left : room;
      bit [BEAT_W-1:0] data[$];
      for (int b = 0; b < int'(burst); b++) begin
        data.push_back(entry.packet.beats[beat+b]);
        memory[addr+BEAT_BYTES*b] = entry.packet.beats[beat+b];
      end
      model.write_burst(side, addr, data, 1'b0, cycle);
      if (fault_double_write) model.write_burst(side, addr, data, 1'b0, cycle);
      addr += burst * BEAT_BYTES;
      beat += burst;
      left -= burst;
    end
    q.placed[entry.psn] = 1'b1;
    counters[CNT_PLACED]++;
    q.placed_since_ack++;
    if (h.ack_req || entry.out_of_order) q.owed = 1'b1;
    if (ack_coalesce != 0 && q.placed_since_ack >= ack_coalesce) q.owed = 1'b1;
    if (q.recv_error) return;

    // rcv_nxt passes placed PSNs, completing messages as it goes
    while (q.placed.exists(
        q.rcv_nxt
    )) begin
      if (q.message_end.exists(q.rcv_nxt)) begin
        ina_rdma_data_hdr_t last = q.message_end[q.rcv_nxt];
        q.last_msn = last.msn;
        if (last.opcode inside {OP_WRITE_LAST_IMM, OP_WRITE_ONLY_IMM}) begin
          ina_rdma_cqe_t c = '0;
          c.kind = CQE_RECV;
          c.qp = entry.qp;
          c.status = CQE_OK;
          c.msn = last.msn;
          c.immediate = last.immediate;
          c.length = last.msg_length;
          emit(c, cycle);
        end
        q.message_end.delete(q.rcv_nxt);
      end
      q.placed.delete(q.rcv_nxt - q.window);
      q.seen.delete(q.rcv_nxt - q.window);
      q.rcv_nxt++;
    end
  endfunction

  function bit idle();
    if (placements.size() != 0) return 0;
    foreach (qps[i]) if (qps[i].ready && (qps[i].queue.size() != 0 || qps[i].owed)) return 0;
    return 1;
  endfunction
endclass
