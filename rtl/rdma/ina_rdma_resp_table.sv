// QP receive state of the responder, with its read and write ports
// The part that ACKs are built from sits in flops and the per-PSN tracking bits
// in a RAM. S1 reads both, S3 writes both, and S3's state is forwarded to the
// two reads it overtakes: the one S1 makes in the same cycle as the write, and
// the one that S2 holds. Both forward selects are registered, so S2 sees one
// three-way choice per bit, and the ACK port reads the flops before S3's write.
module ina_rdma_resp_table
  import ina_rdma_pkg::*;
  import ina_rdma_resp_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // S1 read
    input  logic                              read_valid,
    input  logic                [   QP_W-1:0] read_qp,
    // S2 view of the state
    input  logic                              decide_valid,
    input  logic                [   QP_W-1:0] decide_qp,
    output resp_state_t                       decide_state,
    output logic                [  MSN_W-1:0] decide_msn,
    output logic                              decide_forward,
    output logic                              decide_capture,
    // S3 write
    input  logic                              write_valid,
    input  logic                [   QP_W-1:0] write_qp,
    input  resp_state_t                       write_state,
    input  logic                              write_setup,
    input  logic                [  SLOTS-1:0] write_passed_last,
    // Summary flags
    output logic                [NUM_QPS-1:0] held_qps,
    output logic                [NUM_QPS-1:0] quiet,
    // ACK read
    input  logic                              ack_read,
    input  logic                [   QP_W-1:0] ack_qp,
    output ina_rdma_ack_state_t               ack_state
);

  localparam int unsigned TRACK_W = $bits(resp_track_t);
  localparam int unsigned RAM_W = ((TRACK_W + 63) / 64) * 64;
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned STATE_W = $bits(resp_state_t);
  localparam int unsigned SELECT_COPIES = 32;
  localparam int unsigned SELECT_SPAN = (STATE_W + SELECT_COPIES - 1) / SELECT_COPIES;

  resp_view_t                              view_q          [NUM_QPS];
  logic                [        MSN_W-1:0] msn_q           [NUM_QPS];
  logic                [      NUM_QPS-1:0] quiet_q;

  // S1 read
  logic                                    collide;
  logic                                    follows;
  logic                                    ram_read;
  resp_view_t                              read_view_q;
  logic                [SELECT_COPIES-1:0] capture_q;
  logic                [SELECT_COPIES-1:0] forward_q;
  resp_state_t                             capture_state_q;
  // The RAM word is padded to whole macros
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [        RAM_W-1:0] ram_read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [        RAM_W-1:0] ram_write_data;
  resp_track_t                             read_track;
  resp_state_t                             read_state;
  logic                [        MSN_W-1:0] read_msn_q;
  logic                [      STATE_W-1:0] read_bits;
  logic                [      STATE_W-1:0] capture_bits;
  logic                [      STATE_W-1:0] write_bits;
  logic                [      STATE_W-1:0] decide_bits;

  // S3 write
  logic                [      COUNT_W-1:0] ends_passed;
  logic                [        MSN_W-1:0] msn_next;
  logic                [        MSN_W-1:0] msn_old;
  logic                [        COUNT_W:0] msn_low_sum;
  logic                [MSN_W-COUNT_W-1:0] msn_upper_next;

  // ACK read
  // An ACK needs neither the outstanding count nor the upper copy of the ring
  /* verilator lint_off UNUSEDSIGNAL */
  resp_view_t                              ack_view;
  logic                [      2*SLOTS-1:0] ack_ring;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [        SLOTS-1:0] ack_window_mask;
  ina_rdma_ack_state_t                     ack_next;
  ina_rdma_ack_state_t                     ack_state_q;

  // S1 read
  // A read of the QP that S3 writes in the same cycle skips the RAM and takes
  // S3's state, which is captured every cycle and chosen in S2. An operation
  // entering S2 behind one of the same QP entering S3 takes S3's state in S2.
  assign collide  = read_valid && write_valid && (write_qp == read_qp);
  assign follows  = read_valid && decide_valid && (decide_qp == read_qp);
  assign ram_read = read_valid && !collide;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_view_q <= view_q[read_qp];
      read_msn_q  <= msn_q[read_qp];
    end
  end

  always_ff @(posedge clk) begin
    capture_state_q <= write_state;
  end

  // Each copy drives one span of the state multiplexer. The block keeps the
  // copies apart, because synthesis would otherwise join equal registers.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
      forward_q <= '0;
    end else begin
      capture_q <= {SELECT_COPIES{collide}};
      forward_q <= {SELECT_COPIES{follows}};
    end
  end

  // The RAM holds no QP until its setup writes it. Reads of a QP in reset
  // are taken, but decisions in reset look at the mode only.
  assign ram_write_data = RAM_W'(write_state.track);

  ina_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_track (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(RAM_ADDR_W'(write_qp)),
      .wr_data(ram_write_data),
      .rd_en  (ram_read),
      .rd_addr(RAM_ADDR_W'(read_qp)),
      .rd_data(ram_read_data)
  );

  assign read_track = resp_track_t'(ram_read_data[TRACK_W-1:0]);
  assign read_state = '{view: read_view_q, track: read_track};

  // S2 state, newest first
  assign read_bits = read_state;
  assign capture_bits = capture_state_q;
  assign write_bits = write_state;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < STATE_W; bit_index++) begin
      if (forward_q[bit_index/SELECT_SPAN]) begin
        decide_bits[bit_index] = write_bits[bit_index];
      end else if (capture_q[bit_index/SELECT_SPAN]) begin
        decide_bits[bit_index] = capture_bits[bit_index];
      end else begin
        decide_bits[bit_index] = read_bits[bit_index];
      end
    end
  end

  assign decide_state   = resp_state_t'(decide_bits);
  assign decide_msn     = read_msn_q;
  assign decide_forward = forward_q[0];
  assign decide_capture = capture_q[0];

  // S3 write of the flop part, the MSN and the quiet flag
  always_comb begin
    ends_passed = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      ends_passed = ends_passed + COUNT_W'(write_passed_last[slot]);
    end
  end

  // At most 64 ends pass at once, so only the low bits add and the upper bits
  // take a carry, formed beside the count
  assign msn_old = msn_q[write_qp];
  assign msn_low_sum = {1'b0, msn_old[COUNT_W-1:0]} + {1'b0, ends_passed};
  assign msn_upper_next = msn_old[MSN_W-1:COUNT_W] + (MSN_W - COUNT_W)'(1);
  assign msn_next = write_setup ? '1
      : {msn_low_sum[COUNT_W] ? msn_upper_next : msn_old[MSN_W-1:COUNT_W], msn_low_sum[COUNT_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned qp = 0; qp < NUM_QPS; qp++) begin
        view_q[qp]      <= '0;
        view_q[qp].mode <= MODE_RESET;
        msn_q[qp]       <= '1;
      end
    end else if (write_valid) begin
      view_q[write_qp] <= write_state.view;
      msn_q[write_qp]  <= msn_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '1;
    end else if (write_valid) begin
      quiet_q[write_qp] <= (write_state.view.mode == MODE_RESET)
          && (write_state.view.outstanding == '0);
    end
  end

  assign quiet = quiet_q;

  always_comb begin
    for (int unsigned qp = 0; qp < NUM_QPS; qp++) begin
      held_qps[qp] = view_q[qp].held && (view_q[qp].mode == MODE_READY);
    end
  end

  // ACK read from the flops, registered
  assign ack_view = view_q[ack_qp];
  assign ack_ring = {ack_view.placed, ack_view.placed} >> (ack_view.rcv_nxt[SLOT_W-1:0] + 1'b1);
  assign ack_window_mask = {SLOTS{1'b1}} >> (SLOTS + 1 - (1 << ack_view.log2_window));

  always_comb begin
    ack_next            = '0;
    ack_next.remote_qpn = ack_view.remote_qpn;
    ack_next.cum_psn    = ack_view.rcv_nxt;
    ack_next.msn        = msn_q[ack_qp];
    ack_next.sack       = ack_ring[SLOTS-1:0] & ack_window_mask;
    if (ack_view.mode == MODE_ERROR) begin
      ack_next.syndrome = ack_view.nak_invalid ? SYN_NAK_INVALID : SYN_NAK_ACCESS;
      ack_next.nak_psn  = ack_view.nak_psn;
    end else if (ack_view.held) begin
      ack_next.syndrome = SYN_HELD;
    end else begin
      ack_next.syndrome = SYN_ACK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_state_q <= '0;
    end else if (ack_read) begin
      ack_state_q <= ack_next;
    end
  end

  assign ack_state = ack_state_q;

endmodule
