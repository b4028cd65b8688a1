// Types of the responder's state pipeline
package ina_rdma_resp_pkg;
  import ina_rdma_pkg::*;

  // Per-PSN bits are kept by slot, PSN mod 64
  localparam int unsigned SLOTS = WINDOW_MAX;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned OUTSTANDING_W = $clog2(PLACE_BURSTS_MAX + RX_ENTRIES + 1);
  localparam int unsigned RECORDS = 8;
  localparam int unsigned RECORD_W = $clog2(RECORDS);

  typedef enum logic [1:0] {
    MODE_RESET = 2'd0,
    MODE_READY = 2'd1,
    MODE_ERROR = 2'd2
  } resp_mode_e;

  typedef enum logic [2:0] {
    RESP_SETUP      = 3'd0,
    RESP_RESET      = 3'd1,
    RESP_DATA       = 3'd2,
    RESP_PLACED     = 3'd3,
    RESP_COMPLETION = 3'd4
  } resp_op_e;

  // State in flops, which the ACK is built from
  typedef struct packed {
    resp_mode_e               mode;
    logic                     held;
    logic [OUTSTANDING_W-1:0] outstanding;
    logic [PSN_W-1:0]         rcv_nxt;
    logic [SLOTS-1:0]         placed;
    logic [LOG2W_W-1:0]       log2_window;
    logic                     nak_invalid;
    logic [PSN_W-1:0]         nak_psn;
    logic [QPN_W-1:0]         remote_qpn;
  } resp_view_t;

  // State in RAM
  typedef struct packed {
    logic [SLOTS-1:0]    seen;
    logic [SLOTS-1:0]    last;
    logic [SLOTS-1:0]    imm_end;
    logic [SLOTS-1:0]    ack_on_place;
    logic                first_valid;
    logic [SLOT_W-1:0]   first_slot;
    logic [RECORD_W-1:0] first_record;
    logic [RECORDS-1:0]  record_valid;
  } resp_track_t;

  typedef struct packed {
    resp_view_t  view;
    resp_track_t track;
  } resp_state_t;

  // One operation. A placed report uses the packet's QP and PSN, a command the
  // QP and the configuration fields.
  typedef struct packed {
    resp_op_e           kind;
    ina_rdma_rx_pkt_t   pkt;
    logic               write_error;
    logic [PSN_W-1:0]   recv_psn;
    logic [LOG2W_W-1:0] log2_window;
    logic [QPN_W-1:0]   remote_qpn;
  } resp_op_t;

  // What S2 decided, applied by S3
  typedef struct packed {
    logic             free;
    logic             error;
    logic             due;
    logic             placed_count;
    logic             clear_ack;
    logic             record_write;
    ina_rdma_events_t events;
  } resp_outcome_t;

endpackage
