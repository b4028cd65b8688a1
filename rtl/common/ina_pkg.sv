// Shared types and constants of the reduction engine
package ina_pkg;

  // Sizes
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned NUM_FLOWS = 64;
  localparam int unsigned NUM_SLOTS = 128;
  localparam int unsigned MAX_WORKERS = 64;
  localparam int unsigned NUM_PHASES = 4;
  localparam int unsigned NUM_ELEMS = 64;
  localparam int unsigned NUM_ENTRIES = 4;

  localparam int unsigned LANE_W = 1;
  localparam int unsigned FLOW_W = 6;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned RANK_W = 6;
  localparam int unsigned SEQ_W = 24;
  localparam int unsigned MASK_W = MAX_WORKERS;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned LOG2W_W = 3;
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned GTAG_W = 8;
  localparam int unsigned DEST_W = 8;
  localparam int unsigned STAMP_W = 16;

  // Window limits, as log2 of the window
  localparam int unsigned LOG2W_MIN = 1;
  localparam int unsigned LOG2W_MAX = 6;

  // Flow and rank fields of the header beat and of the result tuser
  localparam int unsigned PORT_FLOW_W = 8;
  localparam int unsigned PORT_RANK_W = 8;

  // APB4 control port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // Streams and element groups
  localparam int unsigned FP_W = 32;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_ELEMS = BEAT_W / FP_W;
  localparam int unsigned PAYLOAD_BEATS = NUM_ELEMS / BEAT_ELEMS;
  localparam int unsigned FRAME_BEATS = PAYLOAD_BEATS + 1;
  localparam int unsigned BEAT_CNT_W = 4;
  localparam int unsigned GROUP_ELEMS = 16;
  localparam int unsigned GROUP_W = GROUP_ELEMS * FP_W;
  localparam int unsigned NUM_GROUPS = NUM_ELEMS / GROUP_ELEMS;
  localparam int unsigned GROUP_IDX_W = 2;
  localparam int unsigned BEATS_PER_GROUP = GROUP_W / BEAT_W;

  // Arithmetic latencies
  localparam int unsigned INA_ADD_LAT = 3;
  localparam int unsigned INA_TWOSUM_LAT = 4;

  // Pass timing seen by the scheduler. A pass occupies the datapath for one
  // cycle per element group, and a completing or abort pass must issue at
  // least PASS_FOLD_GAP cycles after the previous pass on its slot so that
  // every accumulator write of that pass lands before the fold reads it.
  localparam int unsigned PASS_CYCLES = NUM_GROUPS;
  localparam int unsigned PASS_FOLD_GAP = 6;

  // Queue depths
  // The result queue holds one descriptor per slot at most, because the busy
  // hold keeps a slot's next pass back until its pending send has left.
  localparam int unsigned RESULT_QUEUE_DEPTH = NUM_SLOTS;
  localparam int unsigned RESEND_QUEUE_DEPTH = 8;

  // Sends that the stream master holds ahead of its output queue: the picked
  // send, the current send and the read stage
  localparam int unsigned STREAM_STAGE_SENDS = 3;

  // fp32 constants
  localparam logic [FP_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam logic [FP_W-1:0] FP32_QNAN = 32'h7FC0_0000;

  // Header beat of a contribution, bit 0 first
  typedef struct packed {
    logic [BEAT_W-PORT_RANK_W-SEQ_W-PORT_FLOW_W-1:0] reserved;
    logic [PORT_RANK_W-1:0]                          rank;
    logic [SEQ_W-1:0]                                seq;
    logic [PORT_FLOW_W-1:0] flow;
  } ina_header_t;

  // Flow configuration and state
  typedef enum logic [1:0] {
    FLOW_IDLE     = 2'd0,
    FLOW_ACTIVE   = 2'd1,
    FLOW_DRAINING = 2'd2
  } ina_flow_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0]  base;
    logic [LOG2W_W-1:0] log2_window;
    logic [MASK_W-1:0]  mask;
    logic [GTAG_W-1:0]  group_tag;
    logic [SEQ_W-1:0]   start;
  } ina_flow_cfg_t;

  // Teardown walker steps
  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_LOAD    = 3'd1,
    WALK_LANES   = 3'd2,
    WALK_SCAN    = 3'd3,
    WALK_ABORT   = 3'd4,
    WALK_SETTLE  = 3'd5,
    WALK_EGRESS  = 3'd6,
    WALK_RELEASE = 3'd7
  } ina_walk_state_e;

  // Slot state
  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_FRESH  = 2'd1,
    SLOT_ACTIVE = 2'd2,
    SLOT_DONE   = 2'd3
  } ina_slot_state_e;

  typedef struct packed {
    ina_slot_state_e    state;
    logic [SEQ_W-1:0]   tag;
    logic [MASK_W-1:0]  bitmap;
    logic [COUNT_W-1:0] count;
    logic               prev_held;
  } ina_slot_entry_t;

  // Classification outcome of a commit
  typedef enum logic [3:0] {
    CLASS_NEW        = 4'd0,
    CLASS_DUPLICATE  = 4'd1,
    CLASS_RETRANSMIT = 4'd2,
    CLASS_STALE      = 4'd3,
    CLASS_TOO_NEW    = 4'd4,
    CLASS_INACTIVE   = 4'd5,
    CLASS_RANK       = 4'd6
  } ina_class_e;

  // Drop reasons, one counter each
  typedef enum logic [3:0] {
    DROP_NONE        = 4'd0,
    DROP_BAD         = 4'd1,
    DROP_MALFORMED   = 4'd2,
    DROP_INACTIVE    = 4'd3,
    DROP_RANK        = 4'd4,
    DROP_DUPLICATE   = 4'd5,
    DROP_STALE       = 4'd6,
    DROP_TOO_NEW     = 4'd7,
    DROP_RESEND_FULL = 4'd8
  } ina_drop_e;

  // Ingress to commit, at tlast of a good frame
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [FLOW_W-1:0] flow;
    logic [SEQ_W-1:0] seq;
    logic [RANK_W-1:0] rank;
  } ina_commit_req_t;

  // Commit to ingress, the verdict on one committed entry
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic               applied;
    logic [STAMP_W-1:0] stamp;
    logic [SLOT_W-1:0]  slot;
    logic [COUNT_W-1:0] count;
    logic               complete;
    logic [GTAG_W-1:0]  group_tag;
    logic [MASK_W-1:0]  mask;
  } ina_verdict_t;

  // Ingress to scheduler, one per buffer entry
  typedef struct packed {
    logic                    waiting;
    logic [STAMP_W-1:0]      stamp;
    logic [SLOT_W-1:0]       slot;
    logic [FLOW_W-1:0] flow;
  } ina_entry_status_t;

  // Ingress to scheduler, the oldest applied entry of a lane
  typedef struct packed {
    logic                    valid;
    logic [ENTRY_W-1:0]      entry;
    logic [STAMP_W-1:0]      stamp;
    logic [SLOT_W-1:0]       slot;
    logic [COUNT_W-1:0]      count;
    logic                    complete;
    logic [FLOW_W-1:0] flow;
    logic [SEQ_W-1:0]        seq;
    logic [GTAG_W-1:0]       group_tag;
    logic [MASK_W-1:0]       mask;
  } ina_head_t;

  // Teardown to scheduler, an abort pass request
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [FLOW_W-1:0] flow;
    logic [SEQ_W-1:0] seq;
    logic [COUNT_W-1:0] count;
    logic [MASK_W-1:0] bitmap;
    logic [GTAG_W-1:0] group_tag;
  } ina_abort_req_t;

  // Scheduler to datapath
  typedef enum logic [1:0] {
    PASS_REGULAR  = 2'd0,
    PASS_COMPLETE = 2'd1,
    PASS_ABORT    = 2'd2
  } ina_pass_kind_e;

  typedef struct packed {
    ina_pass_kind_e                    kind;
    logic [SLOT_W-1:0]                 slot;
    logic [SEQ_W-1:0]                  seq;
    logic [NUM_LANES-1:0]              use_lane;
    logic [NUM_LANES-1:0][ENTRY_W-1:0] entry;
    logic [NUM_LANES-1:0][COUNT_W-1:0] count;
    logic [COUNT_W-1:0]                total;
  } ina_pass_t;

  // Ingress payload read by the datapath, one element group per request
  typedef struct packed {
    logic [ENTRY_W-1:0]     entry;
    logic [GROUP_IDX_W-1:0] group;
    logic                   last;
  } ina_ingress_rd_t;

  // Datapath to egress, one element group of a folded result
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [SEQ_W-1:0]       seq;
    logic [GROUP_IDX_W-1:0] group;
    logic                   invalid;
    logic [GROUP_W-1:0]     data;
  } ina_result_wr_t;

  // Sends on the egress
  typedef enum logic [1:0] {
    SEND_RESULT  = 2'd0,
    SEND_RESEND  = 2'd1,
    SEND_ABORTED = 2'd2
  } ina_send_kind_e;

  typedef struct packed {
    ina_send_kind_e    kind;
    logic [FLOW_W-1:0] flow;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
    logic [DEST_W-1:0] dest;
    logic [MASK_W-1:0] bitmap;
  } ina_send_desc_t;

  // Scheduler query of sends that read a slot's stored result
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } ina_slot_query_t;

  // Egress answer to a slot query, registered with the query it answered
  typedef struct packed {
    ina_slot_query_t query;
    logic            busy;
  } ina_slot_answer_t;

  // Egress tuser, constant over a packet except first and invalid
  typedef struct packed {
    logic [MASK_W-1:0]            bitmap;
    logic [SEQ_W-1:0]             seq;
    logic [PORT_FLOW_W-1:0] flow;
    ina_send_kind_e               kind;
    logic                         first;
    logic                         invalid;
  } ina_egress_user_t;

  localparam int unsigned EGRESS_USER_W = $bits(ina_egress_user_t);

  // Egress events, one pulse per packet at its tlast
  typedef struct packed {
    logic result;
    logic aborted;
    logic resend;
    logic invalid;
  } ina_send_event_t;

  // Control to commit, flow setup and teardown
  typedef enum logic [1:0] {
    OP_SETUP    = 2'd1,
    OP_TEARDOWN = 2'd2
  } ina_op_e;

  typedef enum logic [2:0] {
    OP_OK          = 3'd0,
    OP_ERR_BUSY    = 3'd1,
    OP_ERR_WINDOW  = 3'd2,
    OP_ERR_RANGE   = 3'd3,
    OP_ERR_OVERLAP = 3'd4,
    OP_ERR_MASK    = 3'd5,
    OP_ERR_STATE   = 3'd6
  } ina_op_status_e;

  typedef struct packed {
    ina_op_e                 op;
    logic [FLOW_W-1:0] flow;
    ina_flow_cfg_t           cfg;
  } ina_op_req_t;

  typedef struct packed {
    ina_op_e                 op;
    logic [FLOW_W-1:0] flow;
    ina_op_status_e          status;
  } ina_op_resp_t;

  // Serial-number order of sequence numbers and stamps
  function automatic logic [SEQ_W-1:0] seq_diff(input logic [SEQ_W-1:0] a,
                                                input logic [SEQ_W-1:0] b);
    return a - b;
  endfunction

  function automatic logic stamp_older(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = a - b;
    return diff[STAMP_W-1];
  endfunction

endpackage
