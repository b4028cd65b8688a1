// Shared types and constants of the host transport
package ina_rdma_pkg;

  // Sizes
  localparam int unsigned NUM_QPS = 64;
  localparam int unsigned QP_W = 6;
  localparam int unsigned QPN_W = 24;
  localparam int unsigned PSN_W = 24;
  localparam int unsigned MSN_W = 24;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned IMM_W = 32;
  localparam int unsigned WR_ID_W = 32;
  localparam int unsigned MSG_LEN_W = 31;
  localparam int unsigned OFFSET_W = 31;
  localparam int unsigned PAY_LEN_W = 11;

  // Windows, as log2 of the packet count
  localparam int unsigned WINDOW_MAX = 64;
  localparam int unsigned LOG2W_W = 3;
  localparam int unsigned LOG2W_MIN = 1;
  localparam int unsigned LOG2W_MAX = 6;

  // Beats and packets
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BEAT_SHIFT = 5;
  localparam int unsigned MTU_BYTES = 1024;
  localparam int unsigned MTU_BEATS = MTU_BYTES / BEAT_BYTES;
  localparam int unsigned MTU_SHIFT = 10;
  localparam int unsigned PKT_BEATS_W = 6;
  localparam int unsigned BEAT_IDX_W = 5;
  localparam int unsigned MSG_LEN_MAX = 32'h7FFF_FFE0;

  // Host memory bursts
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_BEAT = 5;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PLACE_BURSTS_MAX = 64;

  // Queues and memories
  localparam int unsigned SQ_DEPTH = 8;
  localparam int unsigned SQ_IDX_W = 3;
  localparam int unsigned RX_ENTRIES = 4;
  localparam int unsigned RX_ENTRY_W = 2;
  localparam int unsigned ACK_QUEUE_DEPTH = 4;
  localparam int unsigned TXBUF_BEATS = 512;
  localparam int unsigned TXBUF_ADDR_W = 9;
  localparam int unsigned CQ_DEPTH = 16;
  localparam int unsigned CQ_COUNT_W = 5;

  // Timers and settings
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned RETRY_W = 3;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned THRESHOLD_W = 6;
  localparam int unsigned COALESCE_W = 6;

  // Control port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned COUNTER_W = 32;

  // Opcodes of the header beat
  typedef enum logic [3:0] {
    OP_WRITE_FIRST    = 4'h0,
    OP_WRITE_MIDDLE   = 4'h1,
    OP_WRITE_LAST     = 4'h2,
    OP_WRITE_LAST_IMM = 4'h3,
    OP_WRITE_ONLY     = 4'h4,
    OP_WRITE_ONLY_IMM = 4'h5,
    OP_ACK            = 4'h8
  } ina_rdma_opcode_e;

  // ACK syndromes
  typedef enum logic [3:0] {
    SYN_ACK         = 4'h0,
    SYN_HELD        = 4'h1,
    SYN_NAK_ACCESS  = 4'h2,
    SYN_NAK_INVALID = 4'h3
  } ina_rdma_syndrome_e;

  // Data header beat, bit 0 first
  typedef struct packed {
    logic [IMM_W-1:0]     immediate;
    logic                 reserved_223;
    logic [MSG_LEN_W-1:0] msg_length;
    logic [4:0]           reserved_187;
    logic [PAY_LEN_W-1:0] pay_length;
    logic                 reserved_175;
    logic [OFFSET_W-1:0]  offset;
    logic [ADDR_W-1:0]    remote_addr;
    logic [MSN_W-1:0]     msn;
    logic [PSN_W-1:0]     psn;
    logic [QPN_W-1:0]     dest_qpn;
    logic [2:0]           reserved_5;
    logic                 ack_req;
    ina_rdma_opcode_e     opcode;
  } ina_rdma_data_hdr_t;

  // ACK and NAK header beat, bit 0 first
  typedef struct packed {
    logic [63:0]        reserved_192;
    logic [63:0]        sack;
    logic [23:0]        reserved_104;
    logic [PSN_W-1:0]   nak_psn;
    logic [MSN_W-1:0]   msn;
    logic [PSN_W-1:0]   cum_psn;
    logic [QPN_W-1:0]   dest_qpn;
    ina_rdma_syndrome_e syndrome;
    ina_rdma_opcode_e   opcode;
  } ina_rdma_ack_hdr_t;

  // Host work request
  typedef enum logic {
    WR_WRITE     = 1'b0,
    WR_WRITE_IMM = 1'b1
  } ina_rdma_wr_kind_e;

  typedef struct packed {
    logic [IMM_W-1:0]     immediate;
    logic [MSG_LEN_W-1:0] length;
    logic [ADDR_W-1:0]    remote_addr;
    logic [ADDR_W-1:0]    local_addr;
    logic [WR_ID_W-1:0]   wr_id;
    ina_rdma_wr_kind_e    kind;
    logic [QP_W-1:0]      qp;
  } ina_rdma_wr_t;

  // Completions
  typedef enum logic {
    CQE_SEND = 1'b0,
    CQE_RECV = 1'b1
  } ina_rdma_cqe_kind_e;

  typedef enum logic [3:0] {
    CQE_OK              = 4'd0,
    CQE_FLUSHED         = 4'd1,
    CQE_REMOTE_ACCESS   = 4'd2,
    CQE_REMOTE_INVALID  = 4'd3,
    CQE_RETRY_EXCEEDED  = 4'd4,
    CQE_READ_ERROR      = 4'd5,
    CQE_REFUSED_STATE   = 4'd6,
    CQE_REFUSED_FULL    = 4'd7,
    CQE_REFUSED_INVALID = 4'd8
  } ina_rdma_cqe_status_e;

  typedef struct packed {
    logic [MSG_LEN_W-1:0] length;
    logic [IMM_W-1:0]     immediate;
    logic [MSN_W-1:0]     msn;
    logic [WR_ID_W-1:0]   wr_id;
    ina_rdma_cqe_status_e status;
    logic [QP_W-1:0]      qp;
    ina_rdma_cqe_kind_e   kind;
  } ina_rdma_cqe_t;

  // QP configuration, staged in the registers
  typedef struct packed {
    logic [ADDR_W-1:0]    region_limit;
    logic [ADDR_W-1:0]    region_base;
    logic [TIMEOUT_W-1:0] timeout;
    logic [RETRY_W-1:0]   retry_limit;
    logic [LOG2W_W-1:0]   log2_window;
    logic [PSN_W-1:0]     recv_psn;
    logic [PSN_W-1:0]     send_psn;
    logic [QPN_W-1:0]     remote_qpn;
  } ina_rdma_qp_config_t;

  // QP commands to both state pipelines
  typedef enum logic {
    QP_CMD_SETUP = 1'b0,
    QP_CMD_RESET = 1'b1
  } ina_rdma_qp_op_e;

  typedef struct packed {
    ina_rdma_qp_config_t qp_config;
    logic [QP_W-1:0]     qp;
    ina_rdma_qp_op_e     op;
  } ina_rdma_qp_cmd_t;

  // Global settings
  typedef struct packed {
    logic [TICK_W-1:0]      tick_cycles;
    logic [TIMEOUT_W-1:0]   ack_timeout;
    logic [COALESCE_W-1:0]  ack_coalesce;
    logic [THRESHOLD_W-1:0] reorder_threshold;
  } ina_rdma_settings_t;

  // Parsed ACK or NAK, rx to requester
  typedef struct packed {
    logic [63:0]        sack;
    logic [PSN_W-1:0]   nak_psn;
    logic [MSN_W-1:0]   msn;
    logic [PSN_W-1:0]   cum_psn;
    ina_rdma_syndrome_e syndrome;
    logic [QP_W-1:0]    qp;
  } ina_rdma_ack_t;

  // Data packet held in an rx buffer entry, rx to responder
  typedef struct packed {
    logic [IMM_W-1:0]      immediate;
    logic [MSG_LEN_W-1:0]  msg_length;
    logic [PAY_LEN_W-1:0]  pay_length;
    logic [OFFSET_W-1:0]   offset;
    logic [ADDR_W-1:0]     remote_addr;
    logic [MSN_W-1:0]      msn;
    logic [PSN_W-1:0]      psn;
    logic                  ack_req;
    ina_rdma_opcode_e      opcode;
    logic [QP_W-1:0]       qp;
    logic [RX_ENTRY_W-1:0] entry;
  } ina_rdma_rx_pkt_t;

  // Rx buffer payload read, placement to rx
  typedef struct packed {
    logic [BEAT_IDX_W-1:0] beat;
    logic [RX_ENTRY_W-1:0] entry;
  } ina_rdma_rx_rd_t;

  // Placement request, responder to placement
  typedef struct packed {
    logic [ADDR_W-1:0]      remote_addr;
    logic [PKT_BEATS_W-1:0] beats;
    logic [PSN_W-1:0]       psn;
    logic [QP_W-1:0]        qp;
    logic [RX_ENTRY_W-1:0]  entry;
  } ina_rdma_place_req_t;

  // Placed report, in request order
  typedef struct packed {
    logic             write_error;
    logic [PSN_W-1:0] psn;
    logic [QP_W-1:0]  qp;
  } ina_rdma_placed_t;

  // State of one QP that an ACK is built from, responder to tx
  typedef struct packed {
    logic [63:0]        sack;
    logic [PSN_W-1:0]   nak_psn;
    logic [MSN_W-1:0]   msn;
    logic [PSN_W-1:0]   cum_psn;
    ina_rdma_syndrome_e syndrome;
    logic [QPN_W-1:0]   remote_qpn;
  } ina_rdma_ack_state_t;

  // Packet to send, requester to tx
  typedef struct packed {
    logic [ADDR_W-1:0]      local_addr;
    logic [PKT_BEATS_W-1:0] beats;
    logic [IMM_W-1:0]       immediate;
    logic [MSG_LEN_W-1:0]   msg_length;
    logic [PAY_LEN_W-1:0]   pay_length;
    logic [OFFSET_W-1:0]    offset;
    logic [ADDR_W-1:0]      remote_addr;
    logic [MSN_W-1:0]       msn;
    logic [PSN_W-1:0]       psn;
    logic                   ack_req;
    ina_rdma_opcode_e       opcode;
    logic [QPN_W-1:0]       remote_qpn;
    logic [QP_W-1:0]        qp;
  } ina_rdma_tx_pkt_t;

  // Outcome of a send operation, requester to tx
  typedef struct packed {
    logic [PKT_BEATS_W-1:0] beats;
    logic                   sent;
  } ina_rdma_send_done_t;

  // Payload read that failed, tx to requester
  typedef struct packed {
    logic [PSN_W-1:0] psn;
    logic [QP_W-1:0]  qp;
  } ina_rdma_fetch_error_t;

  // Retransmission timer commands and expiries
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic               run;
    logic [QP_W-1:0]    qp;
  } ina_rdma_timer_cmd_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [QP_W-1:0]    qp;
  } ina_rdma_expiry_t;

  // Counters, by index
  typedef enum logic [4:0] {
    CNT_DROP_BAD         = 5'd0,
    CNT_DROP_MALFORMED   = 5'd1,
    CNT_DROP_UNKNOWN_QP  = 5'd2,
    CNT_DROP_QP_STATE    = 5'd3,
    CNT_DROP_DUPLICATE   = 5'd4,
    CNT_DROP_TOO_NEW     = 5'd5,
    CNT_DROP_STALE       = 5'd6,
    CNT_DROP_ERROR_STATE = 5'd7,
    CNT_DROP_ACK_INVALID = 5'd8,
    CNT_DROP_ACK_STATE   = 5'd9,
    CNT_DROP_FETCH_LATE  = 5'd10,
    CNT_DATA_SENT        = 5'd11,
    CNT_RETRANSMIT       = 5'd12,
    CNT_ACK_SENT         = 5'd13,
    CNT_NAK_SENT         = 5'd14,
    CNT_TIMEOUT          = 5'd15,
    CNT_PLACED           = 5'd16,
    CNT_RECV_ERROR       = 5'd17,
    CNT_SEND_ERROR       = 5'd18,
    CNT_REFUSED_POST     = 5'd19
  } ina_rdma_counter_e;

  localparam int unsigned NUM_COUNTERS = 20;

  typedef logic [NUM_COUNTERS-1:0] ina_rdma_events_t;

endpackage
