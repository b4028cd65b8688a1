// Types of the requester's state pipeline
package ina_rdma_req_pkg;
  import ina_rdma_pkg::*;

  // Sizes
  localparam int unsigned SQ_PTR_W = SQ_IDX_W + 1;
  localparam int unsigned PKT_IDX_W = MSG_LEN_W - MTU_SHIFT;
  localparam int unsigned POS_W = LOG2W_MAX;
  localparam int unsigned FLIGHT_W = LOG2W_MAX + 1;
  localparam int unsigned READ_W = 9;
  localparam int unsigned TX_COUNT_W = 8;
  localparam int unsigned SQ_RAM_W = 192;
  localparam int unsigned WR_ID_RAM_W = 64;
  localparam int unsigned WR_ID_RAM_DEPTH = NUM_QPS * SQ_DEPTH / 2;
  localparam int unsigned HIGH_W = PSN_W - FLIGHT_W;

  // Send side of a QP
  typedef enum logic [1:0] {
    MODE_RESET = 2'd0,
    MODE_READY = 2'd1,
    MODE_ERROR = 2'd2
  } req_mode_e;

  // State of a PSN in the window
  typedef enum logic [1:0] {
    PSN_IN_FLIGHT     = 2'd0,
    PSN_LOST          = 2'd1,
    PSN_RETRANSMITTED = 2'd2,
    PSN_ACKED         = 2'd3
  } req_psn_e;

  // Operation kinds, in the order of the one-hot pick
  typedef enum logic [2:0] {
    REQ_CMD        = 3'd0,
    REQ_FETCH      = 3'd1,
    REQ_ACK        = 3'd2,
    REQ_EXPIRY     = 3'd3,
    REQ_COMPLETION = 3'd4,
    REQ_POST       = 3'd5,
    REQ_SEND       = 3'd6
  } req_op_e;

  localparam int unsigned NUM_OPS = 7;

  // Timer command of an operation
  typedef enum logic [1:0] {
    TIMER_KEEP  = 2'd0,
    TIMER_START = 2'd1,
    TIMER_STOP  = 2'd2
  } req_timer_e;

  // Per-QP state, one entry of the state table. PSN arrays are indexed by
  // PSN mod 64 and the work-request arrays by send-queue slot.
  typedef struct packed {
    req_mode_e                           mode;
    logic [PSN_W-1:0]                    snd_una;
    logic [PSN_W-1:0]                    snd_nxt;
    logic [FLIGHT_W-1:0]                 in_flight;
    logic [LOG2W_W-1:0]                  log2_window;
    logic [RETRY_W-1:0]                  retry_limit;
    logic [RETRY_W-1:0]                  retry;
    logic [EPOCH_W-1:0]                  epoch;
    logic                                probe_due;
    logic [QPN_W-1:0]                    remote_qpn;
    logic [SQ_PTR_W-1:0]                 head;
    logic [SQ_PTR_W-1:0]                 tail;
    logic [SQ_PTR_W-1:0]                 seg;
    logic [PKT_IDX_W-1:0]                seg_packet;
    logic [MSN_W-1:0]                    tail_msn;
    logic                                error_wr_valid;
    logic [SQ_IDX_W-1:0]                 error_wr;
    ina_rdma_cqe_status_e                error_status;
    logic [READ_W-1:0]                   reads_issued;
    logic [WINDOW_MAX-1:0][1:0]          psn_state;
    logic [WINDOW_MAX-1:0][SQ_IDX_W-1:0] psn_wr;
    logic [SQ_DEPTH-1:0][PSN_W-1:0]      wr_first_psn;
    logic [SQ_DEPTH-1:0][PKT_IDX_W-1:0]  wr_last_packet;
    logic [SQ_DEPTH-1:0]                 wr_acked;
    logic [SQ_DEPTH-1:0]                 wr_read_open;
    logic [SQ_DEPTH-1:0][READ_W-1:0]     wr_read_mark;
  } req_qp_t;

  // A PSN with the upper part of its value less one, taken ahead so that its
  // distance from a PSN of the window needs only a 7-bit subtract
  typedef struct packed {
    logic [PSN_W-1:0]  psn;
    logic [HIGH_W-1:0] high_less;
  } req_near_psn_t;

  // ACK as stage 2 takes it, with its SACK already in window positions
  typedef struct packed {
    ina_rdma_syndrome_e    syndrome;
    req_near_psn_t         cum;
    req_near_psn_t         nak;
    logic [PSN_W-1:0]      nak_from_cum;
    logic                  sack_any;
    logic [POS_W:0]        sack_top;
    logic [WINDOW_MAX-1:0] sack_mask;
    logic [WINDOW_MAX-1:0] lost_mask;
  } req_ack_t;

  // Operation in stages 1 and 2
  typedef struct packed {
    req_op_e            kind;
    logic [QP_W-1:0]    qp;
    ina_rdma_qp_cmd_t   cmd;
    ina_rdma_wr_t       wr;
    req_ack_t           ack;
    logic [EPOCH_W-1:0] epoch;
    req_near_psn_t      fetch;
  } req_op_t;

  // Send choice of stage 2, as its distance from snd_una, located in its
  // work request by stage 3
  typedef struct packed {
    logic                 sent;
    logic                 again;
    logic [FLIGHT_W-1:0]  offset;
    logic [SQ_IDX_W-1:0]  wr;
    logic [PKT_IDX_W-1:0] packet;
  } req_send_t;

  // Everything stage 2 decides beside the new state
  typedef struct packed {
    logic                  cq_due_set;
    logic                  cq_due_clear;
    logic                  wait_reads_set;
    req_timer_e            timer;
    logic                  error_entry;
    ina_rdma_events_t      events;
    logic                  refuse;
    ina_rdma_cqe_status_e  refuse_status;
    logic                  post_accept;
    logic [SQ_IDX_W-1:0]   post_slot;
    logic [WR_ID_W-1:0]    post_wr_id;
    req_send_t             send;
    logic [WINDOW_MAX-1:0] retransmit_pos;
  } req_decision_t;

  // Distance from base to a later PSN, valid when it is below 128
  function automatic logic [FLIGHT_W:0] near_distance(req_near_psn_t target,
                                                      logic [PSN_W-1:0] base);
    logic [FLIGHT_W-1:0] low;
    logic                borrow;
    logic                reach;
    low = target.psn[FLIGHT_W-1:0] - base[FLIGHT_W-1:0];
    borrow = target.psn[FLIGHT_W-1:0] < base[FLIGHT_W-1:0];
    reach  = borrow ? (target.high_less == base[PSN_W-1:FLIGHT_W])
        : (target.psn[PSN_W-1:FLIGHT_W] == base[PSN_W-1:FLIGHT_W]);
    return {reach, low};
  endfunction

  // A PSN ready for near_distance
  function automatic req_near_psn_t near_psn(logic [PSN_W-1:0] psn);
    req_near_psn_t near;
    near.psn       = psn;
    near.high_less = psn[PSN_W-1:FLIGHT_W] - HIGH_W'(1);
    return near;
  endfunction

endpackage
