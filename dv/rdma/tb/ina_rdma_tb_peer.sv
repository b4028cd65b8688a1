// Scripted remote end: packet building, capture and decoding against one instance

// Fields of a data header beat
class ina_rdma_peer_data;
  bit [3:0] opcode;
  bit ack_req;
  bit [23:0] dest_qpn;
  bit [23:0] psn;
  bit [23:0] msn;
  bit [63:0] remote_addr;
  bit [30:0] offset;
  bit [10:0] pay_length;
  bit [30:0] msg_length;
  bit [31:0] immediate;

  function bit [255:0] to_beat();
    bit [255:0] beat = '0;
    beat[3:0] = opcode;
    beat[4] = ack_req;
    beat[31:8] = dest_qpn;
    beat[55:32] = psn;
    beat[79:56] = msn;
    beat[143:80] = remote_addr;
    beat[174:144] = offset;
    beat[186:176] = pay_length;
    beat[222:192] = msg_length;
    beat[255:224] = immediate;
    return beat;
  endfunction

  function void from_beat(bit [255:0] beat);
    opcode = beat[3:0];
    ack_req = beat[4];
    dest_qpn = beat[31:8];
    psn = beat[55:32];
    msn = beat[79:56];
    remote_addr = beat[143:80];
    offset = beat[174:144];
    pay_length = beat[186:176];
    msg_length = beat[222:192];
    immediate = beat[255:224];
  endfunction

  function ina_rdma_peer_data copy();
    ina_rdma_peer_data other = new();
    other.from_beat(to_beat());
    return other;
  endfunction

  function bit has_immediate();
    return opcode == 4'h3 || opcode == 4'h5;
  endfunction

  function string describe();
    return $sformatf(
        "data op %0h ack_req %0d qpn %0h psn %06h msn %06h addr %h offset %0d len %0d msg %0d imm %h",
        opcode, ack_req, dest_qpn, psn, msn, remote_addr, offset, pay_length, msg_length,
        immediate);
  endfunction
endclass

// Fields of an ACK or NAK header beat
class ina_rdma_peer_ack;
  bit [3:0] syndrome;
  bit [23:0] dest_qpn;
  bit [23:0] cum_psn;
  bit [23:0] msn;
  bit [23:0] nak_psn;
  bit [63:0] sack;

  function bit [255:0] to_beat();
    bit [255:0] beat = '0;
    beat[3:0] = 4'h8;
    beat[7:4] = syndrome;
    beat[31:8] = dest_qpn;
    beat[55:32] = cum_psn;
    beat[79:56] = msn;
    beat[103:80] = nak_psn;
    beat[191:128] = sack;
    return beat;
  endfunction

  function void from_beat(bit [255:0] beat);
    syndrome = beat[7:4];
    dest_qpn = beat[31:8];
    cum_psn = beat[55:32];
    msn = beat[79:56];
    nak_psn = beat[103:80];
    sack = beat[191:128];
  endfunction

  function string describe();
    return $sformatf("ack syndrome %0d qpn %0h cum %06h msn %06h nak_psn %06h sack %h", syndrome,
                     dest_qpn, cum_psn, msn, nak_psn, sack);
  endfunction
endclass

// Completion fields, taken from the bits of the port
class ina_rdma_peer_cqe;
  bit kind;
  bit [5:0] qp;
  bit [3:0] status;
  bit [31:0] wr_id;
  bit [23:0] msn;
  bit [31:0] immediate;
  bit [30:0] length;
  longint unsigned cycle;

  function void from_bits(bit [129:0] bits, longint unsigned cycle);
    kind = bits[0];
    qp = bits[6:1];
    status = bits[10:7];
    wr_id = bits[42:11];
    msn = bits[66:43];
    immediate = bits[98:67];
    length = bits[129:99];
    this.cycle = cycle;
  endfunction

  function string describe();
    return $sformatf("%s completion qp %0d status %0d wr_id %h msn %06h imm %h len %0d",
                     kind ? "receive" : "send", qp, status, wr_id, msn, immediate, length);
  endfunction
endclass

localparam bit [3:0] PEER_FIRST = 4'h0;
localparam bit [3:0] PEER_MIDDLE = 4'h1;
localparam bit [3:0] PEER_LAST = 4'h2;
localparam bit [3:0] PEER_LAST_IMM = 4'h3;
localparam bit [3:0] PEER_ONLY = 4'h4;
localparam bit [3:0] PEER_ONLY_IMM = 4'h5;
localparam bit [3:0] PEER_ACK = 4'h8;

localparam bit [3:0] SYNDROME_ACK = 4'd0;
localparam bit [3:0] SYNDROME_HELD = 4'd1;
localparam bit [3:0] SYNDROME_NAK_ACCESS = 4'd2;
localparam bit [3:0] SYNDROME_NAK_INVALID = 4'd3;

localparam bit [3:0] STATUS_OK = 4'd0;
localparam bit [3:0] STATUS_FLUSHED = 4'd1;
localparam bit [3:0] STATUS_REMOTE_ACCESS = 4'd2;
localparam bit [3:0] STATUS_REMOTE_INVALID = 4'd3;
localparam bit [3:0] STATUS_RETRY_EXCEEDED = 4'd4;
localparam bit [3:0] STATUS_READ_ERROR = 4'd5;
localparam bit [3:0] STATUS_REFUSED_STATE = 4'd6;
localparam bit [3:0] STATUS_REFUSED_FULL = 4'd7;
localparam bit [3:0] STATUS_REFUSED_INVALID = 4'd8;

localparam bit [23:0] MSN_NONE = 24'hFF_FFFF;

// The peer's payload differs from the memory model's own pattern, so a
// placed packet can be told from bytes that were never written.
function automatic bit [255:0] peer_payload_beat(bit [63:0] addr);
  return ~ina_rdma_axi_mem::pattern_beat(addr ^ 64'h5A5A_0000);
endfunction

function automatic bit [23:0] psn_add(bit [23:0] psn, int delta);
  return 24'(psn + 24'(delta));
endfunction

// Work request from its fields, laid out as the specification's table
function automatic ina_rdma_pkg::ina_rdma_wr_t make_wr(int unsigned qp, bit with_immediate,
                                                       bit [31:0] wr_id, bit [63:0] local_addr,
                                                       bit [63:0] remote_addr,
                                                       bit [30:0] length, bit [31:0] immediate);
  bit [229:0] bits = '0;
  bits[5:0] = 6'(qp);
  bits[6] = with_immediate;
  bits[38:7] = wr_id;
  bits[102:39] = local_addr;
  bits[166:103] = remote_addr;
  bits[197:167] = length;
  bits[229:198] = immediate;
  return ina_rdma_pkg::ina_rdma_wr_t'(bits);
endfunction

// Data packets that a work request becomes, from its first PSN
function automatic void segment_wr(input ina_rdma_pkg::ina_rdma_wr_t wr, input bit [23:0] dest_qpn,
                                   input bit [23:0] first_psn, input bit [23:0] msn,
                                   ref ina_rdma_peer_data packets[$]);
  bit [229:0] bits = wr;
  bit with_immediate = bits[6];
  bit [63:0] remote_addr = bits[166:103];
  bit [30:0] length = bits[197:167];
  bit [31:0] immediate = bits[229:198];
  int unsigned count = (int'(length) + 1023) / 1024;
  for (int unsigned k = 0; k < count; k++) begin
    ina_rdma_peer_data packet = new();
    bit last = k == count - 1;
    if (count == 1) packet.opcode = with_immediate ? PEER_ONLY_IMM : PEER_ONLY;
    else if (k == 0) packet.opcode = PEER_FIRST;
    else if (!last) packet.opcode = PEER_MIDDLE;
    else packet.opcode = with_immediate ? PEER_LAST_IMM : PEER_LAST;
    packet.ack_req = last;
    packet.dest_qpn = dest_qpn;
    packet.psn = psn_add(first_psn, k);
    packet.msn = msn;
    packet.remote_addr = remote_addr + 64'(1024 * k);
    packet.offset = 31'(1024 * k);
    packet.pay_length = 11'(last ? int'(length) - 1024 * k : 1024);
    packet.msg_length = length;
    packet.immediate = with_immediate ? immediate : 0;
    packets.push_back(packet);
  end
endfunction

class ina_rdma_peer;
  ina_rdma_axis_source rx;
  ina_rdma_axis_sink tx;
  // Frames of the transmit port already handed to a test
  int unsigned tx_taken;

  // Answer every data packet with an ACK of its PSN + 1 when set, to the
  // local QP whose remote number is qpn_base + QP
  bit auto_ack;
  bit [23:0] qpn_base;
  int unsigned auto_taken;

  function new(ina_rdma_axis_source rx, ina_rdma_axis_sink tx);
    this.rx = rx;
    this.tx = tx;
  endfunction

  // Building frames
  function ina_rdma_frame data_frame(ina_rdma_peer_data header, int beats = -1, bit bad = 0);
    ina_rdma_frame frame = new();
    int payload_beats = beats >= 0 ? beats : int'(header.pay_length) / 32;
    frame.beats.push_back(header.to_beat());
    for (int b = 0; b < payload_beats; b++)
      frame.beats.push_back(peer_payload_beat(header.remote_addr + 64'(32 * b)));
    frame.bad = bad;
    return frame;
  endfunction

  function ina_rdma_frame ack_frame(ina_rdma_peer_ack ack, int beats = 1, bit bad = 0);
    ina_rdma_frame frame = new();
    frame.beats.push_back(ack.to_beat());
    for (int b = 1; b < beats; b++) frame.beats.push_back(256'(b));
    frame.bad = bad;
    return frame;
  endfunction

  static function ina_rdma_peer_data data(bit [3:0] opcode, bit [23:0] dest_qpn, bit [23:0] psn,
                                          bit [23:0] msn, bit [63:0] remote_addr,
                                          bit [30:0] offset, bit [10:0] pay_length,
                                          bit [30:0] msg_length, bit ack_req = 0,
                                          bit [31:0] immediate = 0);
    ina_rdma_peer_data header = new();
    header.opcode = opcode;
    header.ack_req = ack_req;
    header.dest_qpn = dest_qpn;
    header.psn = psn;
    header.msn = msn;
    header.remote_addr = remote_addr;
    header.offset = offset;
    header.pay_length = pay_length;
    header.msg_length = msg_length;
    header.immediate = immediate;
    return header;
  endfunction

  // One-packet message with ack_req, as a sender builds it
  static function ina_rdma_peer_data only(bit [23:0] dest_qpn, bit [23:0] psn, bit [23:0] msn,
                                          bit [63:0] remote_addr, bit [10:0] pay_length,
                                          bit with_immediate = 0, bit [31:0] immediate = 0);
    return data(with_immediate ? PEER_ONLY_IMM : PEER_ONLY, dest_qpn, psn, msn, remote_addr, 0,
                pay_length, 31'(pay_length), 1, immediate);
  endfunction

  static function ina_rdma_peer_ack ack(bit [3:0] syndrome, bit [23:0] dest_qpn,
                                        bit [23:0] cum_psn, bit [23:0] msn = 0,
                                        bit [63:0] sack = 0, bit [23:0] nak_psn = 0);
    ina_rdma_peer_ack header = new();
    header.syndrome = syndrome;
    header.dest_qpn = dest_qpn;
    header.cum_psn = cum_psn;
    header.msn = msn;
    header.sack = sack;
    header.nak_psn = nak_psn;
    return header;
  endfunction

  // Sending into the receive port
  task send_data(ina_rdma_peer_data header, int beats = -1, bit bad = 0);
    rx.send_wait(data_frame(header, beats, bad));
  endtask

  task send_ack(ina_rdma_peer_ack header, int beats = 1, bit bad = 0);
    rx.send_wait(ack_frame(header, beats, bad));
  endtask

  function void queue_data(ina_rdma_peer_data header);
    rx.send(data_frame(header));
  endfunction

  function void queue_ack(ina_rdma_peer_ack header);
    rx.send(ack_frame(header));
  endfunction

  // Capture of the transmit port
  function int unsigned tx_waiting();
    return tx.frames.size() - tx_taken;
  endfunction

  task next_frame(input int unsigned limit, output ina_rdma_frame frame, input string what);
    longint unsigned start = rdma_cycle;
    frame = null;
    while (tx.frames.size() <= tx_taken) begin
      if (rdma_cycle - start > limit) begin
        ina_rdma_report::fail($sformatf("%s: no packet on the transmit port within %0d cycles",
                                        what, limit));
        return;
      end
      @(negedge tx.vif.clk);
    end
    frame = tx.frames[tx_taken];
    tx_taken++;
  endtask

  static function bit is_ack(ina_rdma_frame frame);
    return frame.beats[0][3:0] == PEER_ACK;
  endfunction

  // Next frame, which must be an ACK or NAK of one beat
  task next_ack(input int unsigned limit, output ina_rdma_peer_ack ack, input string what);
    ina_rdma_frame frame;
    ack = null;
    next_frame(limit, frame, what);
    if (frame == null) return;
    if (!is_ack(frame) || frame.size() != 1) begin
      ina_rdma_peer_data header = new();
      header.from_beat(frame.beats[0]);
      ina_rdma_report::fail($sformatf("%s: expected an ACK, got %0d beats: %s", what, frame.size(),
                                      header.describe()));
      return;
    end
    ack = new();
    ack.from_beat(frame.beats[0]);
    if (frame.beats[0][127:104] != 0 || frame.beats[0][255:192] != 0)
      ina_rdma_report::fail($sformatf("%s: reserved ACK bits set: %h", what, frame.beats[0]));
  endtask

  task expect_ack(input bit [3:0] syndrome, input bit [23:0] dest_qpn, input bit [23:0] cum_psn,
                  input bit [23:0] msn, input bit [63:0] sack, input bit [23:0] nak_psn,
                  input int unsigned limit, input string what);
    ina_rdma_peer_ack seen;
    ina_rdma_peer_ack expected = ack(syndrome, dest_qpn, cum_psn, msn, sack, nak_psn);
    next_ack(limit, seen, what);
    if (seen == null) return;
    ina_rdma_report::check(seen.to_beat() == expected.to_beat(), $sformatf(
                           "%s: got %s, expected %s", what, seen.describe(), expected.describe()));
  endtask

  // Next frame, which must be a data packet
  task next_data(input int unsigned limit, output ina_rdma_peer_data header,
                 output ina_rdma_frame frame, input string what);
    header = null;
    next_frame(limit, frame, what);
    if (frame == null) return;
    if (is_ack(frame)) begin
      ina_rdma_peer_ack seen = new();
      seen.from_beat(frame.beats[0]);
      ina_rdma_report::fail($sformatf("%s: expected a data packet, got %s", what, seen.describe()));
      frame = null;
      return;
    end
    header = new();
    header.from_beat(frame.beats[0]);
  endtask

  // A data packet as the specification builds it, with its payload read
  // from the local address given
  task expect_data(input ina_rdma_peer_data expected, input bit [63:0] local_addr,
                   input ina_rdma_axi_mem memory, input int unsigned limit, input string what,
                   output ina_rdma_frame frame);
    ina_rdma_peer_data seen;
    bit [255:0] seen_beat;
    bit [255:0] expected_beat;
    next_data(limit, seen, frame, what);
    if (seen == null) return;
    seen_beat = seen.to_beat();
    expected_beat = expected.to_beat();
    ina_rdma_report::check(seen_beat == expected_beat, $sformatf(
                           "%s: got %s, expected %s", what, seen.describe(), expected.describe()));
    if (frame.beats[0][7:5] != 0 || frame.beats[0][175] != 0 || frame.beats[0][191:187] != 0 ||
        frame.beats[0][223] != 0)
      ina_rdma_report::fail($sformatf("%s: reserved data header bits set: %h", what,
                                      frame.beats[0]));
    if (frame.size() != 1 + int'(expected.pay_length) / 32) begin
      ina_rdma_report::fail($sformatf("%s: %0d beats, expected %0d", what, frame.size(),
                                      1 + int'(expected.pay_length) / 32));
      return;
    end
    for (int b = 1; b < frame.size(); b++) begin
      bit [255:0] source = memory.read_beat(local_addr + 64'(32 * (b - 1)));
      if (frame.beats[b] != source) begin
        ina_rdma_report::fail($sformatf("%s: payload beat %0d differs from host memory at %h",
                                        what, b - 1, local_addr + 64'(32 * (b - 1))));
        break;
      end
    end
  endtask

  // No frame on the transmit port for a number of cycles
  task expect_quiet(input int unsigned cycles, input string what);
    longint unsigned start = rdma_cycle;
    do begin
      if (tx.frames.size() > tx_taken) begin
        ina_rdma_frame frame = tx.frames[tx_taken];
        ina_rdma_peer_ack seen = new();
        seen.from_beat(frame.beats[0]);
        ina_rdma_report::fail($sformatf("%s: unexpected packet, header %h (%s)", what,
                                        frame.beats[0], is_ack(frame) ? seen.describe() : "data"));
        tx_taken = tx.frames.size();
        return;
      end
      if (rdma_cycle - start >= cycles) break;
      @(negedge tx.vif.clk);
    end while (1);
    ina_rdma_report::pass();
  endtask

  task run_auto_ack();
    forever begin
      @(negedge tx.vif.clk);
      while (auto_ack && tx.frames.size() > auto_taken) begin
        ina_rdma_frame frame = tx.frames[auto_taken];
        auto_taken++;
        if (!is_ack(frame)) begin
          ina_rdma_peer_data header = new();
          header.from_beat(frame.beats[0]);
          queue_ack(ack(SYNDROME_ACK, header.dest_qpn - qpn_base, psn_add(header.psn, 1), header.msn));
        end
      end
      if (!auto_ack) auto_taken = tx.frames.size();
    end
  endtask
endclass

// Ports of one instance with the scripted peer on its network side
class ina_rdma_peer_env;
  virtual ina_rdma_reset_if reset_vif;
  ina_rdma_axis_source rx;
  ina_rdma_axis_sink tx;
  ina_rdma_apb_master apb;
  ina_rdma_wr_driver wr;
  ina_rdma_cqe_sink cqe;
  ina_rdma_axi_mem mem;
  ina_rdma_peer peer;

  // Completions already handed to a test
  int unsigned cqe_taken;
  bit [31:0] counter_base[ina_rdma_pkg::NUM_COUNTERS];

  // rdma_cycle at the first edge that samples rst_n high, from the top
  longint unsigned release_cycle;

  function new(virtual ina_rdma_reset_if reset_vif, virtual ina_rdma_axis_if rx_vif,
               virtual ina_rdma_axis_if tx_vif, virtual ina_rdma_apb_if apb_vif,
               virtual ina_rdma_wr_if wr_vif, virtual ina_rdma_cqe_if cqe_vif,
               virtual ina_rdma_axi_if axi_vif);
    this.reset_vif = reset_vif;
    rx = new(rx_vif, "s_axis_rx");
    tx = new(tx_vif, "m_axis_tx");
    apb = new(apb_vif);
    wr = new(wr_vif);
    cqe = new(cqe_vif);
    mem = new(axi_vif, "host memory");
    peer = new(rx, tx);
  endfunction

  task start();
    apb.drive_idle();
    fork
      rx.run();
      tx.run();
      wr.run();
      cqe.run();
      mem.run();
      peer.run_auto_ack();
    join_none
  endtask

  task cycles(int unsigned count);
    repeat (count) @(negedge reset_vif.clk);
  endtask

  // Reset from one falling edge to another
  task assert_reset();
    @(negedge reset_vif.clk);
    reset_vif.rst_n = 1'b0;
  endtask

  task release_reset();
    @(negedge reset_vif.clk);
    reset_vif.rst_n = 1'b1;
  endtask

  // Reset, then wait until the block takes transfers (edge 4)
  task reset_block(int unsigned low_cycles = 4);
    assert_reset();
    cycles(low_cycles);
    release_reset();
    cycles(3);
    peer.tx_taken = tx.frames.size();
    cqe_taken = cqe.records.size();
    foreach (counter_base[n]) counter_base[n] = 0;
  endtask

  // Completions
  task next_cqe(input int unsigned limit, output ina_rdma_peer_cqe seen, input string what);
    longint unsigned start = rdma_cycle;
    seen = null;
    while (cqe.records.size() <= cqe_taken) begin
      if (rdma_cycle - start > limit) begin
        ina_rdma_report::fail($sformatf("%s: no completion within %0d cycles", what, limit));
        return;
      end
      @(negedge reset_vif.clk);
    end
    seen = new();
    seen.from_bits(cqe.records[cqe_taken].cqe, cqe.records[cqe_taken].cycle);
    cqe_taken++;
  endtask

  task expect_cqe(input bit kind, input int unsigned qp, input bit [3:0] status,
                  input bit [31:0] wr_id, input int unsigned limit, input string what,
                  input bit [23:0] msn = 0, input bit [31:0] immediate = 0,
                  input bit [30:0] length = 0);
    ina_rdma_peer_cqe seen;
    ina_rdma_peer_cqe expected = new();
    next_cqe(limit, seen, what);
    if (seen == null) return;
    expected.kind = kind;
    expected.qp = 6'(qp);
    expected.status = status;
    expected.wr_id = wr_id;
    expected.msn = msn;
    expected.immediate = immediate;
    expected.length = length;
    ina_rdma_report::check(
        seen.describe() == expected.describe(),
        $sformatf("%s: got %s, expected %s", what, seen.describe(), expected.describe()));
  endtask

  task expect_send_cqe(input int unsigned qp, input bit [3:0] status, input bit [31:0] wr_id,
                       input int unsigned limit, input string what);
    expect_cqe(1'b0, qp, status, wr_id, limit, what);
  endtask

  task expect_no_cqe(input int unsigned count, input string what);
    longint unsigned start = rdma_cycle;
    do begin
      if (cqe.records.size() > cqe_taken) begin
        ina_rdma_peer_cqe seen = new();
        seen.from_bits(cqe.records[cqe_taken].cqe, cqe.records[cqe_taken].cycle);
        ina_rdma_report::fail($sformatf("%s: unexpected %s", what, seen.describe()));
        cqe_taken = cqe.records.size();
        return;
      end
      if (rdma_cycle - start >= count) break;
      @(negedge reset_vif.clk);
    end while (1);
    ina_rdma_report::pass();
  endtask

  // Counters, checked as changes from a snapshot. Every counter not named
  // must not have moved.
  task snapshot_counters();
    foreach (counter_base[n]) apb.read_counter(n, counter_base[n]);
  endtask

  task expect_counter_changes(input int unsigned names[$], input int unsigned changes[$],
                              input string what);
    // Counters show an event at most four cycles after it
    cycles(8);
    foreach (counter_base[n]) begin
      bit [31:0] value;
      int unsigned expected = 0;
      foreach (names[i]) if (names[i] == n) expected = changes[i];
      apb.read_counter(n, value);
      ina_rdma_report::check(value - counter_base[n] == expected, $sformatf(
                             "%s: counter %0d moved by %0d, expected %0d", what, n,
                             value - counter_base[n], expected));
    end
  endtask

  task expect_counter(input int unsigned index, input bit [31:0] expected, input string what);
    bit [31:0] value;
    apb.read_counter(index, value);
    ina_rdma_report::check(value == expected, $sformatf("%s: counter %0d reads %0d, expected %0d",
                                                        what, index, value, expected));
  endtask

  // Host memory writes since a mark
  function int unsigned write_mark();
    return mem.writes.size();
  endfunction

  task expect_no_writes(input int unsigned mark, input string what);
    ina_rdma_report::check(mem.writes.size() == mark, $sformatf(
                           "%s: %0d unexpected host memory writes, first at %h", what,
                           mem.writes.size() - mark,
                           mem.writes.size() > mark ? mem.writes[mark].addr : 64'd0));
  endtask

  // Beats of [addr, addr + length) written since the mark, and whether all
  // carry the peer's payload
  function bit count_written(input int unsigned mark, input bit [63:0] addr,
                             input int unsigned length, ref int unsigned written[]);
    bit data_ok = 1;
    written = new[length / 32];
    for (int i = mark; i < mem.writes.size(); i++) begin
      ina_rdma_axi_burst burst = mem.writes[i];
      for (int b = 0; b < burst.data.size(); b++) begin
        bit [63:0] beat_addr = burst.addr + 64'(32 * b);
        if (beat_addr >= addr && beat_addr < addr + 64'(length)) begin
          written[(beat_addr-addr)/32]++;
          if (burst.data[b] != peer_payload_beat(beat_addr)) data_ok = 0;
        end
      end
    end
    return data_ok;
  endfunction

  // Waits until every beat of the range is written and no write is open
  task wait_placed(input int unsigned mark, input bit [63:0] addr, input int unsigned length,
                   input int unsigned limit);
    longint unsigned start = rdma_cycle;
    int unsigned written[];
    forever begin
      bit complete = 1;
      void'(count_written(mark, addr, length, written));
      foreach (written[b]) if (written[b] == 0) complete = 0;
      if ((complete && mem.outstanding_writes == 0 && mem.early_data.size() == 0) ||
          rdma_cycle - start > limit)
        break;
      @(negedge reset_vif.clk);
    end
  endtask

  // Every beat of [addr, addr + length) written exactly once since the mark,
  // with the peer's payload
  task expect_placed(input int unsigned mark, input bit [63:0] addr, input int unsigned length,
                     input string what);
    int unsigned written[];
    bit data_ok = count_written(mark, addr, length, written);
    foreach (written[b]) begin
      if (written[b] != 1) begin
        ina_rdma_report::fail($sformatf("%s: beat at %h written %0d times", what,
                                        addr + 64'(32 * b), written[b]));
        return;
      end
    end
    ina_rdma_report::check(data_ok, $sformatf("%s: wrong data written at %h", what, addr));
  endtask

  task wait_writes_done(input int unsigned limit, input string what);
    longint unsigned start = rdma_cycle;
    while (mem.outstanding_writes != 0 || mem.early_data.size() != 0) begin
      if (rdma_cycle - start > limit) begin
        ina_rdma_report::fail($sformatf("%s: writes still open after %0d cycles", what, limit));
        return;
      end
      @(negedge reset_vif.clk);
    end
  endtask

  task wait_posts(input int unsigned limit, input string what);
    longint unsigned start = rdma_cycle;
    while (!wr.idle()) begin
      if (rdma_cycle - start > limit) begin
        ina_rdma_report::fail($sformatf("%s: work requests not taken after %0d cycles", what,
                                        limit));
        return;
      end
      @(negedge reset_vif.clk);
    end
  endtask

  task wait_rx_idle(input int unsigned limit, input string what);
    longint unsigned start = rdma_cycle;
    while (!rx.idle()) begin
      if (rdma_cycle - start > limit) begin
        ina_rdma_report::fail($sformatf("%s: receive frames not taken after %0d cycles", what,
                                        limit));
        return;
      end
      @(negedge reset_vif.clk);
    end
  endtask
endclass
