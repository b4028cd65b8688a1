// Directed and random tests of the requester's unit testbench

// Three messages on one QP, acknowledged one after the other
task automatic test_basic();
  int qp = 1;
  setup_qp(qp, make_config(3, 24'h000100));
  measure = 1;
  post(qp, 32);
  post(qp, 2080, 1);
  post(qp, 1024);
  wait_idle();
  send_ack(qp, 1, '0);
  send_ack(qp, 4, '0);
  send_ack(qp, 5, '0);
  wait_idle();
  measure = 0;
  $display(
      "tb_requester: post to send outcome %0d cycles (target 15), ACK to completion %0d cycles",
      worst_post_latency, worst_ack_latency);
  if (worst_post_latency > 15) fail("post to send outcome above 15 cycles");
endtask

// ACKs outside the window and SACK bits at or past snd_nxt are dropped
task automatic test_ack_validity();
  int qp = 2;
  int unsigned start_count = design_events[CNT_DROP_ACK_INVALID];
  int unsigned start_state = design_events[CNT_DROP_ACK_STATE];
  setup_qp(qp, make_config(3, 24'h000200));
  post(qp, 4096);
  wait_idle();
  send_ack(qp, -1, '0);
  send_ack(qp, 5, '0);
  send_ack(qp, 1, 64'h4);
  send_ack(qp, 1, 64'h8);
  send_ack(qp, 4, '0, SYN_HELD);
  send_ack(qp, 2, 64'h1);
  expect_event(CNT_DROP_ACK_INVALID, start_count, 5, "invalid ACKs");
  send_ack(qp, 4, '0);
  wait_idle();
  send_ack(5, 0, '0);
  expect_event(CNT_DROP_ACK_STATE, start_state, 1, "ACK for a QP in reset");
endtask

// Eight packets, SACK of 1002, 1003 and 1005 with a threshold of 3
task automatic test_sack_holes();
  int qp = 3;
  int unsigned start_count = retransmits();
  setup_qp(qp, make_config(3, 24'd1000));
  post(qp, 8192);
  wait_idle();
  send_ack(qp, 0, 64'b1_0110);
  wait_idle();
  if (retransmits() - start_count != 2)
    fail($sformatf("SACK holes: %0d retransmissions, expected 2", retransmits() - start_count));
  send_ack(qp, 8, '0);
  post(qp, 32);
  wait_idle();
  send_ack(qp, 9, '0);
  wait_idle();
endtask

// Held ACKs clear the retry count and mark cum_psn without moving snd_una
task automatic test_held_ack();
  int qp = 4;
  setup_qp(qp, make_config(2, 24'h0FFFF0, 1));
  post(qp, 2048);
  post(qp, 32, 1);
  wait_idle();
  send_ack(qp, 0, 64'h3, SYN_HELD);
  expire(qp);
  send_ack(qp, 0, 64'h3, SYN_HELD);
  expire(qp);
  send_ack(qp, 0, 64'h3, SYN_HELD);
  wait_idle();
  if (reference.qps[qp].error) fail("held ACKs let the retry count pass its limit");
  send_ack(qp, 3, '0);
  wait_idle();
endtask

// NAK: the ACK part first, then the request that holds nak_psn fails
task automatic test_nak();
  int qp = 5;
  int unsigned start_count = design_events[CNT_SEND_ERROR];
  setup_qp(qp, make_config(3, 24'h000500));
  post(qp, 32);
  post(qp, 32);
  post(qp, 2048);
  post(qp, 32);
  wait_idle();
  send_ack(qp, 1, '0, SYN_NAK_ACCESS, 1);
  wait_idle();
  expect_event(CNT_SEND_ERROR, start_count, 1, "NAK");
  send_ack(qp, 2, '0);
  post(qp, 32);
  wait_idle();
  reset_qp(qp);

  // A NAK for an invalid request whose cumulative PSN is not valid
  qp = 15;
  setup_qp(qp, make_config(3, 24'h001500));
  post(qp, 2048);
  post(qp, 32);
  wait_idle();
  send_ack(qp, 7, '0, SYN_NAK_INVALID, 1);
  wait_idle();
  reset_qp(qp);
endtask

// An expiry taken after an ACK that restarted the timer does nothing
task automatic test_expiry_race();
  int qp = 6;
  int unsigned start_count = retransmits();
  int unsigned start_timeout = design_events[CNT_TIMEOUT];
  setup_qp(qp, make_config(3, 24'h000600));
  post(qp, 4096);
  wait_idle();
  begin
    ina_rdma_ack_t a = '0;
    ina_rdma_expiry_t e;
    a.qp = QP_W'(qp);
    a.cum_psn = reference.qps[qp].wire_psn(2);
    e.qp = QP_W'(qp);
    e.epoch = EPOCH_W'(reference.qps[qp].last_epoch);
    ack_queue.push_back(a);
    expiry_queue.push_back(e);
    while (ack_queue.size() != 0 || expiry_queue.size() != 0) @(posedge clk);
  end
  wait_idle();
  if (retransmits() != start_count) fail("expiry after an ACK caused a retransmission");
  expect_event(CNT_TIMEOUT, start_timeout, 0, "stale expiry");
  send_ack(qp, 4, '0);
  expire(qp, 1);
  wait_idle();
endtask

// Expiries past the retry limit fail the oldest request and flush the rest
task automatic test_retry_exhausted();
  int qp = 7;
  setup_qp(qp, make_config(1, 24'h000700, 2));
  post(qp, 32);
  post(qp, 32);
  post(qp, 32);
  wait_idle();
  repeat (2) begin
    expire(qp);
    wait_idle();
  end
  if (reference.qps[qp].error) fail("error ahead of the retry limit");
  expire(qp);
  wait_idle();
  if (!reference.qps[qp].error) fail("retry limit did not fail the QP");
  reset_qp(qp);
endtask

// Send operations offered to a QP whose window is full send nothing new
task automatic test_window_full();
  int qp = 16;
  setup_qp(qp, make_config(1, 24'hFFFFFF));
  post(qp, 4096);
  wait_idle();
  forced_offer_qp = qp;
  forced_offers   = 4;
  wait_idle();
  if (reference.qps[qp].nxt_x != 2) fail("window of 2 passed");
  send_ack(qp, 1, '0);
  wait_idle();
  forced_offers = 3;
  wait_idle();
  if (reference.qps[qp].nxt_x != 3) fail("window of 2 passed after an ACK");
  send_ack(qp, 3, '0);
  wait_idle();
  send_ack(qp, 4, '0);
  wait_idle();
endtask

// A flush waits for the reads of its work request, here held past the expiry
// that fails the QP
task automatic test_flush_reads();
  int qp = 14;
  int unsigned seen;
  setup_qp(qp, make_config(2, 24'h001400, 1));
  reads_held = 1;
  post(qp, 64);
  post(qp, 32);
  wait_cycles(20);
  expire(qp);
  wait_cycles(10);
  expire(qp);
  wait_cycles(40);
  if (!reference.qps[qp].error) fail("flush test: QP not in error");
  seen = reference.checks;
  if (reference.qps[qp].queue.size() != 2) fail("flush test: completion ahead of the held reads");
  reads_held = 0;
  wait_idle();
  if (reference.checks - seen != 2) fail("flush test: flushed completions missing");
  reset_qp(qp);
endtask

// A failed read of an acknowledged PSN is counted, of an open one fails the QP
task automatic test_fetch_error();
  int qp = 8;
  int unsigned start_count = design_events[CNT_DROP_FETCH_LATE];
  setup_qp(qp, make_config(3, 24'h000800));
  reads_held = 1;
  fail_qp.push_back(qp);
  fail_psn.push_back(24'h000801);
  post(qp, 4096);
  wait_cycles(30);
  send_ack(qp, 0, 64'h1);
  reads_held = 0;
  wait_idle();
  expect_event(CNT_DROP_FETCH_LATE, start_count, 1, "late read error");
  send_ack(qp, 4, '0);
  wait_idle();
  fail_qp.push_back(qp);
  fail_psn.push_back(24'h000805);
  post(qp, 2048);
  post(qp, 32);
  wait_idle();
  if (!reference.qps[qp].error) fail("read error of an open PSN did not fail the QP");
  reset_qp(qp);
endtask

// Eight requests fill the send queue, the ninth and invalid ones are refused
task automatic test_sq_overflow();
  int qp = 9;
  int unsigned start_count = design_events[CNT_REFUSED_POST];
  ina_rdma_wr_t w;
  setup_qp(qp, make_config(1, 24'h000900));
  repeat (9) post(qp, 32);
  w = make_wr(qp, 0);
  wr_queue.push_back(w);
  w = make_wr(qp, 48);
  wr_queue.push_back(w);
  w = make_wr(qp, 64);
  w.local_addr[3] = 1'b1;
  wr_queue.push_back(w);
  w = make_wr(10, 64);
  wr_queue.push_back(w);
  wait_idle();
  expect_event(CNT_REFUSED_POST, start_count, 5, "refused posts");
  send_ack(qp, 2, '0);
  wait_idle();
  send_ack(qp, 4, '0);
  w = make_wr(qp, 48);
  w.remote_addr[4] = 1'b1;
  wr_queue.push_back(w);
  post(qp, 32);
  post(qp, 32);
  post(qp, 4096);
  wait_idle();
  reset_qp(qp);
endtask

// PSNs across the 2^24 wrap with a SACK that marks only the oldest lost
task automatic test_psn_wrap();
  int qp = 10;
  int unsigned start_count = retransmits();
  setup_qp(qp, make_config(3, 24'hFFFFFE));
  post(qp, 4096);
  wait_idle();
  send_ack(qp, 0, 64'b110);
  wait_idle();
  if (retransmits() - start_count != 1)
    fail($sformatf("wrap: %0d retransmissions, expected 1", retransmits() - start_count));
  send_ack(qp, 4, '0);
  post(qp, 1024);
  wait_idle();
  send_ack(qp, 5, '0);
  wait_idle();
endtask

// Operations of one QP back to back: posts, ACKs and sends in adjacent cycles
task automatic test_back_to_back();
  int qp = 11;
  setup_qp(qp, make_config(6, 24'h7FFFF0));
  repeat (8) post(qp, 32, 1);
  while (wr_queue.size() != 0) @(posedge clk);
  for (int i = 1; i <= 8; i++)
    ack_queue.push_back('{sack: '0, nak_psn: '0, msn: '0,
                        cum_psn: reference.qps[qp].wire_psn(i), syndrome: SYN_ACK, qp: QP_W'(qp)
                        });
  repeat (8) post(qp, 32);
  wait_idle();
  send_ack(qp, 16, '0);
  wait_idle();
endtask

// Completion queue held: completions wait for credit, refusals still leave
task automatic test_credit();
  int qp = 12;
  setup_qp(qp, make_config(3, 24'h001200));
  cq_limit  = 2;
  host_hold = 1;
  repeat (6) post(qp, 32);
  wait_idle();
  send_ack(qp, 6, '0);
  post(13, 32);
  wait_cycles(50);
  host_hold = 0;
  wait_idle();
  cq_limit = CQ_SLOTS;
endtask

// Reset of the whole requester in mid-traffic, with a post waiting through
// the reset that must be taken, and refused, only after it
task automatic test_reset_traffic();
  int qp = 20;
  fresh_qp(qp, make_config(3, 24'h002000));
  auto_ack = 1;
  repeat (6) post(qp, 2048);
  wait_cycles(40);
  post(qp, 32);
  block_reset(6);
  if (s_wr_ready) fail("work request taken in reset");
  wait_cycles(4);
  if (wr_queue.size() != 0) fail("post after reset not taken");
  auto_ack = 0;
  wait_idle();
  setup_qp(qp, make_config(3, 24'h002100));
  post(qp, 4096);
  wait_idle();
  send_ack(qp, 4, '0);
  wait_idle();
endtask

// Random traffic on many QPs with a lossy peer, timers and backpressure
task automatic test_random(int unsigned cycles);
  int qps = 16;
  for (int qp = 0; qp < qps; qp++) begin
    bit [PSN_W-1:0] psn = ($urandom_range(
        3
    ) == 0) ? PSN_W'(24'hFFFFFF - $urandom_range(
        40
    )) : PSN_W'($urandom);
    fresh_qp(32 + qp, make_config(urange(1, 6), psn, 7));
  end
  auto_ack = 1;
  auto_timer = 1;
  drop_percent = 5;
  held_percent = 3;
  junk_ack_percent = 2;
  host_ready_percent = 60;
  credit_drop_percent = 10;
  offer_percent = 80;
  for (int unsigned n = 0; n < cycles; n++) begin
    if (wr_queue.size() < 2 && $urandom_range(99) < 30) begin
      int qp = 32 + $urandom_range(qps - 1);
      int unsigned length = ($urandom_range(3) == 0) ? 32 * urange(1, 160) : 32;
      if (reference.qps[qp].error && $urandom_range(99) < 50) begin
        fresh_qp(qp, make_config(urange(1, 6), PSN_W'($urandom), 7));
      end else begin
        post(qp, length, $urandom_range(1));
      end
    end
    if ((forced_offers == 0) && ($urandom_range(99) == 0)) begin
      forced_offer_qp = 32 + $urandom_range(qps - 1);
      forced_offers   = 1;
    end
    if ($urandom_range(999) == 0) begin
      fail_qp.push_back(32 + $urandom_range(qps - 1));
      fail_psn.push_back(reference.qps[fail_qp[$]].wire_psn(reference.qps[fail_qp[$]].nxt_x));
    end
    @(posedge clk);
  end
  drop_percent = 0;
  held_percent = 0;
  junk_ack_percent = 0;
  credit_drop_percent = 0;
  host_ready_percent = 100;
  fail_qp.delete();
  fail_psn.delete();
  wait_cycles(3000);
  auto_timer = 0;
  wait_idle(20000);
endtask

// 32-byte messages on 64 QPs, every one acknowledged: packets a cycle and the
// post-to-outcome and ACK-to-completion latencies
task automatic test_rate();
  int unsigned first_sent;
  int unsigned window_cycles = 4000;
  longint unsigned start_cycle;
  for (int qp = 0; qp < NUM_QPS; qp++) fresh_qp(qp, make_config(6, PSN_W'($urandom), 7));
  auto_ack = 1;
  ack_percent = 100;
  read_latency_min = 200;
  read_latency_max = 200;
  measure = 1;
  first_sent = design_sent;
  start_cycle = cycle;
  for (int n = 0; n < int'(window_cycles); n++) begin
    if (wr_queue.size() < 4) begin
      for (int k = 0; k < 2; k++) begin
        int qp = $urandom_range(NUM_QPS - 1);
        if (reference.qps[qp].queue.size() + queued_posts(qp) < SQ_DEPTH) post(qp, 32);
      end
    end
    @(posedge clk);
  end
  rate_packets = design_sent - first_sent;
  rate_cycles = int'(cycle - start_cycle);
  measure = 0;
  read_latency_min = 2;
  read_latency_max = 12;
  wait_idle(20000);
  auto_ack = 0;
  ack_percent = 30;
  $display("tb_requester: rate %0d packets in %0d cycles (%.3f a cycle, target 0.25)",
           rate_packets, rate_cycles, real'(rate_packets) / real'(rate_cycles));
  $display("tb_requester: ACK to completion at most %0d cycles under load", worst_ack_latency);
  $display(
      "tb_requester: operations cmd %0d fetch %0d ack %0d expiry %0d completion %0d post %0d send %0d (%0d empty)",
      picks[0], picks[1], picks[2], picks[3], picks[4], picks[5], picks[6], sends_empty);
  if (real'(rate_packets) / real'(rate_cycles) < 0.25)
    fail("small-message rate below one packet every four cycles");
endtask

task automatic run_tests(string test);
  bit known = (test == "all");
  if (test == "all" || test == "basic") begin
    known = 1;
    test_basic();
  end
  if (test == "all" || test == "ack_validity") begin
    known = 1;
    test_ack_validity();
  end
  if (test == "all" || test == "sack_holes") begin
    known = 1;
    test_sack_holes();
  end
  if (test == "all" || test == "held_ack") begin
    known = 1;
    test_held_ack();
  end
  if (test == "all" || test == "nak") begin
    known = 1;
    test_nak();
  end
  if (test == "all" || test == "expiry_race") begin
    known = 1;
    test_expiry_race();
  end
  if (test == "all" || test == "retry_exhausted") begin
    known = 1;
    test_retry_exhausted();
  end
  if (test == "all" || test == "fetch_error") begin
    known = 1;
    test_fetch_error();
  end
  if (test == "all" || test == "window_full") begin
    known = 1;
    test_window_full();
  end
  if (test == "all" || test == "flush_reads") begin
    known = 1;
    test_flush_reads();
  end
  if (test == "all" || test == "sq_overflow") begin
    known = 1;
    test_sq_overflow();
  end
  if (test == "all" || test == "psn_wrap") begin
    known = 1;
    test_psn_wrap();
  end
  if (test == "all" || test == "back_to_back") begin
    known = 1;
    test_back_to_back();
  end
  if (test == "all" || test == "credit") begin
    known = 1;
    test_credit();
  end
  if (test == "all" || test == "reset_traffic") begin
    known = 1;
    test_reset_traffic();
  end
  if (test == "all" || test == "rate") begin
    known = 1;
    test_rate();
  end
  if (test == "all" || test == "random") begin
    known = 1;
    test_random(20000);
  end
  if (!known) fail($sformatf("no test named %s", test));
endtask
