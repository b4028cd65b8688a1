// Functional coverage of the test plan, sampled at the block's ports

localparam int unsigned COVER_GROUP_ELEMENTS = 16;

// Classification outcome together with the slot state that decided it
typedef enum int {
  ROW_FRESH_NEW,
  ROW_FRESH_COMPLETE,
  ROW_FRESH_STALE,
  ROW_FRESH_TOO_NEW,
  ROW_ACTIVE_NEW,
  ROW_ACTIVE_COMPLETE,
  ROW_ACTIVE_DUPLICATE,
  ROW_ACTIVE_RETRANSMIT,
  ROW_ACTIVE_STALE_MINUS_W,
  ROW_ACTIVE_STALE,
  ROW_ACTIVE_TOO_NEW,
  ROW_DONE_RETRANSMIT,
  ROW_DONE_REUSE_NEW,
  ROW_DONE_REUSE_COMPLETE,
  ROW_DONE_STALE,
  ROW_DONE_TOO_NEW,
  ROW_INACTIVE,
  ROW_OUTSIDE,
  ROW_BAD,
  ROW_MALFORMED
} cover_row_e;

// Commits and results whose serial order differs from their numeric order
typedef enum int {
  WRAP_FRESH_NEW,
  WRAP_REUSE,
  WRAP_RETRANSMIT,
  WRAP_STALE,
  WRAP_TOO_NEW,
  WRAP_RESULT_TOP,
  WRAP_RESULT_ZERO
} cover_wrap_e;

// Result element cases
typedef enum int {
  VALUE_NEG_ZERO,
  VALUE_MIXED_ZERO,
  VALUE_INF_MINUS_INF,
  VALUE_NAN_INPUT,
  VALUE_OVERFLOW,
  VALUE_SUBNORMAL
} cover_value_e;

typedef enum int {
  MALFORMED_SHORT,
  MALFORMED_LONG,
  MALFORMED_FLOW,
  MALFORMED_RANK,
  MALFORMED_AND_BAD
} cover_malformed_e;

typedef enum int {
  STALL_FIRST,
  STALL_INNER,
  STALL_LAST
} cover_stall_e;

// Input classes of one slot generation, one bit per element
class ina_cover_inputs;
  bit [ELEMENTS-1:0] pos_inf;
  bit [ELEMENTS-1:0] neg_inf;
  bit [ELEMENTS-1:0] nan;
  bit [ELEMENTS-1:0] pos_zero;
  bit [ELEMENTS-1:0] neg_zero;
  bit [ELEMENTS-1:0] nonzero;
endclass

class ina_coverage extends ina_commit_listener;
  virtual ina_axis_in_if lane_ports[2];
  virtual ina_axis_out_if result_port;
  virtual ina_apb_if control_port;
  virtual ina_reset_if reset_port;
  ina_model model;

  // Inputs of every open slot generation, keyed by {flow, seq}
  ina_cover_inputs inputs[bit [31:0]];

  // Latest applied commit of every slot
  int last_lane[SLOTS];
  longint unsigned last_end[SLOTS];
  int unsigned last_count[SLOTS];
  seq_t last_tag[SLOTS];

  // Lane 0 commit of the current cycle, waiting for lane 1
  ina_frame pending_frame;
  outcome_e pending_outcome;
  int pending_slot;

  // Port state
  bit previous_reset_n;
  bit lane_open[2];
  bit lane_held[2];
  bit packet_open;
  result_kind_e packet_kind;
  bit [7:0] packet_flow;
  seq_t packet_seq;
  rank_mask_t packet_bitmap;
  int unsigned packet_beat;
  fp32_t packet_data[ELEMENTS];
  bit packet_stalled[3];
  bit packet_back_to_back;
  longint unsigned last_tlast_cycle;
  int unsigned stall_length;

  // Teardowns that fell between two commits of their flow read in consecutive cycles
  int unsigned teardown_c4_waits;

  covergroup classification_cg with function sample (cover_row_e row, int lane);
    row_cp: coverpoint row {
      bins fresh_new = {ROW_FRESH_NEW};
      bins fresh_complete = {ROW_FRESH_COMPLETE};
      bins fresh_stale = {ROW_FRESH_STALE};
      bins fresh_too_new = {ROW_FRESH_TOO_NEW};
      bins active_new = {ROW_ACTIVE_NEW};
      bins active_complete = {ROW_ACTIVE_COMPLETE};
      bins active_duplicate = {ROW_ACTIVE_DUPLICATE};
      bins active_retransmit = {ROW_ACTIVE_RETRANSMIT};
      bins active_stale_minus_w = {ROW_ACTIVE_STALE_MINUS_W};
      bins active_stale = {ROW_ACTIVE_STALE};
      bins active_too_new = {ROW_ACTIVE_TOO_NEW};
      bins done_retransmit = {ROW_DONE_RETRANSMIT};
      bins done_reuse_new = {ROW_DONE_REUSE_NEW};
      bins done_reuse_complete = {ROW_DONE_REUSE_COMPLETE};
      bins done_stale = {ROW_DONE_STALE};
      bins done_too_new = {ROW_DONE_TOO_NEW};
      bins inactive = {ROW_INACTIVE};
      bins outside = {ROW_OUTSIDE};
      bins bad = {ROW_BAD};
      bins malformed = {ROW_MALFORMED};
    }
    lane_cp: coverpoint lane {bins lane0 = {0}; bins lane1 = {1};}
  endgroup

  covergroup lane_pair_cg with function sample (int relation, int applied, bit complete_retransmit);
    relation_cp: coverpoint relation {
      bins same_slot = {0}; bins same_flow = {1}; bins other_flow = {2};
    }
    applied_cp: coverpoint applied {
      bins none = {0}; bins lane0_only = {1}; bins lane1_only = {2}; bins both = {3};
    }
    complete_retransmit_cp: coverpoint complete_retransmit {bins seen = {1};}
    relation_applied: cross relation_cp, applied_cp;
  endgroup

  covergroup merge_cg with function sample (int gap, bit completes);
    gap_cp: coverpoint gap {
      bins same_cycle = {0}; bins back_to_back = {[1 : 4]}; bins within_frame = {[5 : 8]};
    }
    completes_cp: coverpoint completes {bins partial = {0}; bins completing = {1};}
    gap_completes: cross gap_cp, completes_cp;
  endgroup

  covergroup resend_cg with function sample (bit after_reuse, int port_state);
    generation_cp: coverpoint after_reuse {bins before_reuse = {0}; bins after_reuse = {1};}
    port_cp: coverpoint port_state {bins idle = {0}; bins streaming = {1}; bins stalled = {2};}
    generation_port: cross generation_cp, port_cp;
  endgroup

  covergroup teardown_cg with function sample (int contributors, bit others_active, bit stalled);
    contributors_cp: coverpoint contributors {
      bins one = {0}; bins several = {1}; bins all_but_one = {2};
    }
    others_cp: coverpoint others_active {bins alone = {0}; bins others_running = {1};}
    stalled_cp: coverpoint stalled {bins streamed = {0}; bins stalled = {1};}
    contributors_others: cross contributors_cp, others_cp;
  endgroup

  // Where a teardown fell against two commits of its flow that end in the same
  // cycle on both lanes, so that the flow table reads them in consecutive cycles
  covergroup teardown_meet_cg with function sample (int applied);
    applied_cp: coverpoint applied {
      bins both_dropped = {0}; bins walker_waits_on_c4_verdict = {1}; bins both_applied = {2};
    }
  endgroup

  covergroup drop_cg with function sample (drop_reason_e reason);
    reason_cp: coverpoint reason {
      bins bad = {DROP_BAD};
      bins malformed = {DROP_MALFORMED};
      bins inactive = {DROP_INACTIVE};
      bins outside = {DROP_OUTSIDE};
      bins duplicate = {DROP_DUPLICATE};
      bins stale = {DROP_STALE};
      bins too_new = {DROP_TOO_NEW};
      bins resend_full = {DROP_RESEND_FULL};
    }
  endgroup

  covergroup frame_error_cg with function sample (cover_malformed_e kind);
    kind_cp: coverpoint kind {
      bins short_frame = {MALFORMED_SHORT};
      bins long_frame = {MALFORMED_LONG};
      bins flow_range = {MALFORMED_FLOW};
      bins rank_range = {MALFORMED_RANK};
      bins bad_and_malformed = {MALFORMED_AND_BAD};
    }
  endgroup

  covergroup bad_frame_cg with function sample (bit would_complete);
    would_cp: coverpoint would_complete {bins would_add = {0}; bins would_complete = {1};}
  endgroup

  covergroup wrap_cg with function sample (cover_wrap_e kind);
    kind_cp: coverpoint kind {
      bins fresh_new = {WRAP_FRESH_NEW};
      bins reuse = {WRAP_REUSE};
      bins retransmit = {WRAP_RETRANSMIT};
      bins stale = {WRAP_STALE};
      bins too_new = {WRAP_TOO_NEW};
      bins result_top = {WRAP_RESULT_TOP};
      bins result_zero = {WRAP_RESULT_ZERO};
    }
  endgroup

  covergroup value_cg with function sample (cover_value_e value, int group);
    value_cp: coverpoint value {
      bins neg_zero = {VALUE_NEG_ZERO};
      bins mixed_zero = {VALUE_MIXED_ZERO};
      bins inf_minus_inf = {VALUE_INF_MINUS_INF};
      bins nan_input = {VALUE_NAN_INPUT};
      bins overflow = {VALUE_OVERFLOW};
      bins subnormal = {VALUE_SUBNORMAL};
    }
    group_cp: coverpoint group {
      bins group0 = {0}; bins group1 = {1}; bins group2 = {2}; bins group3 = {3};
    }
    value_group: cross value_cp, group_cp;
  endgroup

  covergroup packet_cg with function sample (result_kind_e kind, bit invalid, bit back_to_back);
    kind_cp: coverpoint kind {
      bins result = {KIND_RESULT}; bins resend = {KIND_RESEND}; bins aborted = {KIND_ABORTED};
    }
    invalid_cp: coverpoint invalid {bins clear = {0}; bins set = {1};}
    back_to_back_cp: coverpoint back_to_back {bins gap = {0}; bins no_gap = {1};}
    kind_invalid: cross kind_cp, invalid_cp;
  endgroup

  covergroup flow_shape_cg with function sample (int unsigned window, int unsigned group);
    window_cp: coverpoint window {
      bins w2 = {2};
      bins w4 = {4};
      bins w8 = {8};
      bins w16 = {16};
      bins w32 = {32};
      bins w64 = {64};
    }
    group_cp: coverpoint group {
      bins one = {1}; bins two = {2}; bins several = {[3 : 63]}; bins all = {64};
    }
  endgroup

  covergroup egress_stall_cg with function sample (result_kind_e kind, cover_stall_e where);
    kind_cp: coverpoint kind {
      bins result = {KIND_RESULT}; bins resend = {KIND_RESEND}; bins aborted = {KIND_ABORTED};
    }
    where_cp: coverpoint where {
      bins first_beat = {STALL_FIRST};
      bins inner_beat = {STALL_INNER};
      bins last_beat = {STALL_LAST};
    }
    kind_where: cross kind_cp, where_cp;
  endgroup

  covergroup stall_length_cg with function sample (int unsigned length);
    length_cp: coverpoint length {
      bins one = {1}; bins few = {[2 : 7]}; bins packet = {[8 : 63]}; bins long_stall = {[64 : $]};
    }
  endgroup

  covergroup lane_hold_cg with function sample (int lane);
    lane_cp: coverpoint lane {bins lane0 = {0}; bins lane1 = {1};}
  endgroup

  covergroup command_cg with function sample (int op, int status);
    op_cp: coverpoint op {bins setup = {OP_SETUP}; bins teardown = {OP_TEARDOWN};}
    status_cp: coverpoint status {
      bins ok = {SETUP_OK};
      bins busy = {SETUP_BUSY};
      bins window = {SETUP_WINDOW};
      bins range = {SETUP_RANGE};
      bins overlap = {SETUP_OVERLAP};
      bins mask = {SETUP_MASK};
      bins state = {SETUP_STATE};
    }
  endgroup

  covergroup apb_cg with function sample (bit write, bit error);
    write_cp: coverpoint write {bins read = {0}; bins write = {1};}
    error_cp: coverpoint error {bins okay = {0}; bins slverr = {1};}
    write_error: cross write_cp, error_cp;
  endgroup

  covergroup interrupt_cg with function sample (int source);
    source_cp: coverpoint source {
      bins op_done = {0}; bins op_error = {1}; bins teardown_done = {2};
    }
  endgroup

  covergroup counter_cg with function sample (int counter);
    counter_cp: coverpoint counter {
      bins drop_bad = {0};
      bins drop_malformed = {1};
      bins drop_inactive = {2};
      bins drop_rank = {3};
      bins drop_duplicate = {4};
      bins drop_stale = {5};
      bins drop_too_new = {6};
      bins drop_resend_full = {7};
      bins result = {8};
      bins aborted = {9};
      bins resend = {10};
      bins invalid = {11};
    }
  endgroup

  covergroup reset_cg with function sample (bit lane_busy, bit packet_busy, bit apb_busy);
    lane_cp: coverpoint lane_busy {bins quiet = {0}; bins mid_frame = {1};}
    packet_cp: coverpoint packet_busy {bins quiet = {0}; bins mid_packet = {1};}
    apb_cp: coverpoint apb_busy {bins quiet = {0}; bins mid_transfer = {1};}
  endgroup

  function new(virtual ina_axis_in_if lane0, virtual ina_axis_in_if lane1,
               virtual ina_axis_out_if result_port, virtual ina_apb_if control_port,
               virtual ina_reset_if reset_port, ina_model model);
    lane_ports[0] = lane0;
    lane_ports[1] = lane1;
    this.result_port = result_port;
    this.control_port = control_port;
    this.reset_port = reset_port;
    this.model = model;
    classification_cg = new();
    lane_pair_cg = new();
    merge_cg = new();
    resend_cg = new();
    teardown_cg = new();
    teardown_meet_cg = new();
    drop_cg = new();
    frame_error_cg = new();
    bad_frame_cg = new();
    wrap_cg = new();
    value_cg = new();
    packet_cg = new();
    flow_shape_cg = new();
    egress_stall_cg = new();
    stall_length_cg = new();
    lane_hold_cg = new();
    command_cg = new();
    apb_cg = new();
    interrupt_cg = new();
    counter_cg = new();
    reset_cg = new();
    forget();
  endfunction

  function void forget();
    inputs.delete();
    foreach (last_lane[s]) begin
      last_lane[s]  = -1;
      last_count[s] = 0;
    end
    pending_frame = null;
    packet_open   = 0;
    stall_length  = 0;
    foreach (packet_stalled[k]) packet_stalled[k] = 0;
    foreach (lane_open[l]) begin
      lane_open[l] = 0;
      lane_held[l] = 0;
    end
  endfunction

  task run();
    forever begin
      @(posedge result_port.clk);
      if (reset_port.rst_n !== 1'b1) begin
        if (previous_reset_n)
          reset_cg.sample(lane_open[0] || lane_open[1], packet_open, control_port.psel === 1'b1);
        previous_reset_n = 0;
        forget();
        continue;
      end
      previous_reset_n = 1;
      sample_lanes();
      sample_egress();
      sample_apb();
    end
  endtask

  // Lane handshakes and holds
  function void sample_lanes();
    foreach (lane_ports[l]) begin
      bit valid = lane_ports[l].tvalid === 1'b1;
      bit ready = lane_ports[l].tready === 1'b1;
      if (valid && !ready && !lane_held[l]) lane_hold_cg.sample(l);
      lane_held[l] = valid && !ready;
      if (valid && ready) lane_open[l] = lane_ports[l].tlast !== 1'b1;
    end
  endfunction

  // Result packets, assembled from the port
  function void sample_egress();
    bit valid = result_port.tvalid === 1'b1;
    bit ready = result_port.tready === 1'b1;
    bit [99:0] user = result_port.tuser;
    bit last = result_port.tlast === 1'b1;

    if (valid && !ready) begin
      cover_stall_e where = !packet_open || user[USER_FIRST] ? STALL_FIRST :
          last ? STALL_LAST : STALL_INNER;
      stall_length++;
      if (!packet_stalled[where]) begin
        packet_stalled[where] = 1;
        egress_stall_cg.sample(result_kind_e'(int'(user[USER_KIND_LSB+:2])), where);
      end
    end
    if (!(valid && ready)) return;
    if (stall_length != 0) stall_length_cg.sample(stall_length);
    stall_length = 0;

    if (user[USER_FIRST]) begin
      packet_open = 1;
      packet_kind = result_kind_e'(int'(user[USER_KIND_LSB+:2]));
      packet_flow = user[USER_FLOW_LSB+:8];
      packet_seq = user[USER_SEQ_LSB+:SEQ_BITS];
      packet_bitmap = user[USER_BITMAP_LSB+:RANKS];
      packet_beat = 0;
      packet_back_to_back = last_tlast_cycle + 1 == tb_cycle;
    end
    if (!packet_open) return;
    if (packet_beat < PAYLOAD_BEATS)
      for (int j = 0; j < int'(ELEMENTS_PER_BEAT); j++)
      packet_data[packet_beat*ELEMENTS_PER_BEAT+j] = result_port.tdata[j*32+:32];
    packet_beat++;
    if (!last) return;

    last_tlast_cycle = tb_cycle;
    packet_open = 0;
    packet_ended(user[USER_INVALID]);
    foreach (packet_stalled[k]) packet_stalled[k] = 0;
  endfunction

  function void packet_ended(bit invalid);
    bit [31:0] key = {packet_flow, packet_seq};
    ina_flow_config settings = packet_flow < FLOWS ? model.flow_config[packet_flow] : null;
    bit stalled = packet_stalled[STALL_FIRST] || packet_stalled[STALL_INNER] ||
        packet_stalled[STALL_LAST];

    packet_cg.sample(packet_kind, invalid, packet_back_to_back);
    if (packet_kind == KIND_RESULT) begin
      if (packet_seq == '1) wrap_cg.sample(WRAP_RESULT_TOP);
      if (packet_seq == '0) wrap_cg.sample(WRAP_RESULT_ZERO);
      if (settings != null) flow_shape_cg.sample(settings.window(), $countones(settings.mask));
    end
    if (packet_kind == KIND_ABORTED && settings != null) begin
      int unsigned contributors = $countones(packet_bitmap);
      int unsigned group = $countones(settings.mask);
      int others = 0;
      foreach (model.flow_state[f])
      if (f != int'(packet_flow) && model.flow_state[f] == FLOW_ACTIVE) others++;
      teardown_cg.sample(contributors == 1 ? 0 : contributors + 1 == group ? 2 : 1, others != 0,
                         stalled);
    end
    if (packet_kind == KIND_RESEND || !inputs.exists(key)) return;
    sample_values(inputs[key]);
    inputs.delete(key);
  endfunction

  function void sample_values(ina_cover_inputs seen);
    foreach (packet_data[i]) begin
      fp32_t value = packet_data[i];
      int group = i / COVER_GROUP_ELEMENTS;
      bit is_nan = fp32_is_nan(value);
      bit is_inf = value[30:0] == FP32_POS_INF[30:0];
      if (value == FP32_NEG_ZERO) value_cg.sample(VALUE_NEG_ZERO, group);
      if (value == FP32_POS_ZERO && !seen.nonzero[i] && seen.pos_zero[i] && seen.neg_zero[i])
        value_cg.sample(VALUE_MIXED_ZERO, group);
      if (is_nan && seen.nan[i]) value_cg.sample(VALUE_NAN_INPUT, group);
      if (is_nan && !seen.nan[i] && seen.pos_inf[i] && seen.neg_inf[i])
        value_cg.sample(VALUE_INF_MINUS_INF, group);
      if (is_inf && !seen.nan[i] && !seen.pos_inf[i] && !seen.neg_inf[i])
        value_cg.sample(VALUE_OVERFLOW, group);
      if (value[30:23] == 0 && value[22:0] != 0) value_cg.sample(VALUE_SUBNORMAL, group);
    end
  endfunction

  // Control port transfers
  function void sample_apb();
    bit [11:0] address;
    bit [31:0] data;
    bit error;
    if (control_port.psel !== 1'b1 || control_port.penable !== 1'b1 || control_port.pready !== 1'b1)
      return;
    address = control_port.paddr & 12'hFFC;
    data = control_port.prdata;
    error = control_port.pslverr === 1'b1;
    apb_cg.sample(control_port.pwrite === 1'b1, error);
    if (control_port.pwrite === 1'b1 || error) return;
    if (address == REG_CMD_STATUS && !data[0] && data[5:4] != 0)
      command_cg.sample(int'(data[5:4]), int'(data[18:16]));
    if (address == REG_INT_STATUS) for (int b = 0; b < 3; b++) if (data[b]) interrupt_cg.sample(b);
    if (address >= REG_CNT_BASE && address < REG_CNT_BASE + 12'(4 * COUNTERS) && data != 0) begin
      int counter = int'(address - REG_CNT_BASE) / 4;
      counter_cg.sample(counter);
      if (counter == int'(DROP_RESEND_FULL)) drop_cg.sample(DROP_RESEND_FULL);
    end
  endfunction

  // A teardown that takes effect between the two commits leaves the earlier one
  // in C4, waiting for its verdict, in the first cycle of the walker's lanes
  // step, as long as no other flow is draining. The test tells us which of the
  // two the block applied, because the model cannot know where in the commit
  // order a teardown written in those cycles lands.
  function void teardown_meet(ina_frame earlier, ina_frame later, int applied);
    if (earlier.flow != later.flow || earlier.end_cycle != later.end_cycle || earlier.lane != 0
        || later.lane != 1) begin
      ina_report::fail($sformatf(
                       "teardown meet sampled with %s and %s, not one tlast cycle on both lanes",
                       earlier.describe(),
                       later.describe()
                       ));
      return;
    end
    teardown_meet_cg.sample(applied);
    if (applied == 1) teardown_c4_waits++;
  endfunction

  // Commits in tlast order, classified by the model
  virtual function void frame_committed(ina_frame frame, outcome_e outcome);
    int slot_index = -1;
    cover_row_e row = classify(frame, outcome, slot_index);

    classification_cg.sample(row, frame.lane);
    sample_drop(frame, outcome);
    if (slot_index >= 0) sample_slot(frame, outcome, row, slot_index);

    // Both lanes end a frame in one cycle
    if (frame.lane == 0) begin
      pending_frame = frame;
      pending_outcome = outcome;
      pending_slot = slot_index;
    end else if (pending_frame != null && pending_frame.end_cycle == frame.end_cycle) begin
      int relation = 2;
      int applied = int'(applied_outcome(pending_outcome)) + 2 * int'(applied_outcome(outcome));
      if (pending_frame.flow == frame.flow) relation = 1;
      if (relation == 1 && pending_slot >= 0 && pending_slot == slot_index) relation = 0;
      lane_pair_cg.sample(
          relation, applied,
          relation == 0 && pending_outcome == OUTCOME_COMPLETE && outcome == OUTCOME_RETRANSMIT);
      pending_frame = null;
    end
  endfunction

  function bit applied_outcome(outcome_e outcome);
    return outcome == OUTCOME_NEW || outcome == OUTCOME_COMPLETE;
  endfunction

  // The slot state before the commit, from the model's state after it
  function cover_row_e classify(ina_frame frame, outcome_e outcome, output int slot_index);
    ina_flow_config settings;
    ina_slot slot;
    seq_t distance;
    slot_index = -1;
    case (outcome)
      OUTCOME_INACTIVE: return ROW_INACTIVE;
      OUTCOME_OUTSIDE: return ROW_OUTSIDE;
      OUTCOME_BAD: return ROW_BAD;
      OUTCOME_MALFORMED: return ROW_MALFORMED;
      default: ;
    endcase
    settings = model.flow_config[frame.flow];
    slot_index = settings.base + (frame.seq % settings.window());
    slot = model.slots[slot_index];
    distance = frame.seq - slot.tag;
    case (outcome)
      OUTCOME_NEW, OUTCOME_COMPLETE: begin
        bit complete = outcome == OUTCOME_COMPLETE;
        if (slot.count > 1) return complete ? ROW_ACTIVE_COMPLETE : ROW_ACTIVE_NEW;
        if (slot.previous_held) return complete ? ROW_DONE_REUSE_COMPLETE : ROW_DONE_REUSE_NEW;
        return complete ? ROW_FRESH_COMPLETE : ROW_FRESH_NEW;
      end
      OUTCOME_RETRANSMIT:
      return slot.state == SLOT_DONE && distance == 0 ? ROW_DONE_RETRANSMIT : ROW_ACTIVE_RETRANSMIT;
      OUTCOME_DUPLICATE: return ROW_ACTIVE_DUPLICATE;
      OUTCOME_STALE: begin
        if (slot.state == SLOT_FRESH) return ROW_FRESH_STALE;
        if (slot.state == SLOT_DONE) return ROW_DONE_STALE;
        return distance == seq_t'(-settings.window()) ? ROW_ACTIVE_STALE_MINUS_W : ROW_ACTIVE_STALE;
      end
      default: begin
        if (slot.state == SLOT_FRESH) return ROW_FRESH_TOO_NEW;
        if (slot.state == SLOT_DONE) return ROW_DONE_TOO_NEW;
        return ROW_ACTIVE_TOO_NEW;
      end
    endcase
  endfunction

  function void sample_drop(ina_frame frame, outcome_e outcome);
    case (outcome)
      OUTCOME_BAD: begin
        drop_cg.sample(DROP_BAD);
        if (frame.beats != FRAME_BEATS || frame.flow >= FLOWS || frame.rank >= RANKS)
          frame_error_cg.sample(MALFORMED_AND_BAD);
        sample_bad(frame);
      end
      OUTCOME_MALFORMED: begin
        drop_cg.sample(DROP_MALFORMED);
        if (frame.beats < FRAME_BEATS) frame_error_cg.sample(MALFORMED_SHORT);
        else if (frame.beats > FRAME_BEATS) frame_error_cg.sample(MALFORMED_LONG);
        else if (frame.flow >= FLOWS) frame_error_cg.sample(MALFORMED_FLOW);
        else frame_error_cg.sample(MALFORMED_RANK);
      end
      OUTCOME_INACTIVE: drop_cg.sample(DROP_INACTIVE);
      OUTCOME_OUTSIDE: drop_cg.sample(DROP_OUTSIDE);
      OUTCOME_DUPLICATE: drop_cg.sample(DROP_DUPLICATE);
      OUTCOME_STALE: drop_cg.sample(DROP_STALE);
      OUTCOME_TOO_NEW: drop_cg.sample(DROP_TOO_NEW);
      default: ;
    endcase
  endfunction

  // A bad frame that the slot would have taken as new
  function void sample_bad(ina_frame frame);
    ina_flow_config settings;
    ina_slot slot;
    rank_mask_t with_rank;
    if (frame.beats != FRAME_BEATS || frame.flow >= FLOWS || frame.rank >= RANKS) return;
    if (model.flow_state[frame.flow] != FLOW_ACTIVE) return;
    settings = model.flow_config[frame.flow];
    if (!settings.mask[frame.rank]) return;
    slot = model.slots[settings.base+(frame.seq%settings.window())];
    if (slot.state != SLOT_ACTIVE || slot.tag != frame.seq || slot.bitmap[frame.rank]) return;
    with_rank = slot.bitmap;
    with_rank[frame.rank] = 1'b1;
    bad_frame_cg.sample(with_rank == settings.mask);
  endfunction

  function void sample_slot(ina_frame frame, outcome_e outcome, cover_row_e row, int slot_index);
    ina_flow_config settings = model.flow_config[frame.flow];
    ina_slot slot = model.slots[slot_index];
    seq_t anchor = slot.state == SLOT_FRESH ? settings.start : slot.tag;
    seq_t serial = frame.seq - anchor;
    bit across = frame.seq != anchor && (frame.seq < anchor) != serial[SEQ_BITS-1];

    // Sequence wrap
    if (row == ROW_FRESH_NEW || row == ROW_FRESH_COMPLETE) begin
      serial = frame.seq - settings.start;
      if (frame.seq != settings.start && (frame.seq < settings.start) != serial[SEQ_BITS-1])
        wrap_cg.sample(WRAP_FRESH_NEW);
    end
    if ((row == ROW_DONE_REUSE_NEW || row == ROW_DONE_REUSE_COMPLETE) &&
        frame.seq < frame.seq - seq_t'(settings.window()))
      wrap_cg.sample(WRAP_REUSE);
    if (row == ROW_ACTIVE_RETRANSMIT && frame.seq > slot.tag) wrap_cg.sample(WRAP_RETRANSMIT);
    if (outcome == OUTCOME_STALE && across) wrap_cg.sample(WRAP_STALE);
    if (outcome == OUTCOME_TOO_NEW && across) wrap_cg.sample(WRAP_TOO_NEW);

    // Re-sends before and after reuse, against the result port's state
    if (outcome == OUTCOME_RETRANSMIT) begin
      int port_state = 0;
      if (packet_open || result_port.tvalid === 1'b1) port_state = 1;
      if (result_port.tvalid === 1'b1 && result_port.tready !== 1'b1) port_state = 2;
      resend_cg.sample(row == ROW_ACTIVE_RETRANSMIT, port_state);
    end

    if (!applied_outcome(outcome)) return;
    note_inputs(frame, slot.count == 1);

    // Consecutive contributions of one generation on the two lanes
    if (slot.count > 1 && last_lane[slot_index] >= 0 && last_lane[slot_index] != frame.lane &&
        last_tag[slot_index] == slot.tag && last_count[slot_index] + 1 == slot.count &&
        frame.end_cycle - last_end[slot_index] <= FRAME_BEATS - 1)
      merge_cg.sample(int'(frame.end_cycle - last_end[slot_index]), outcome == OUTCOME_COMPLETE);
    last_lane[slot_index]  = frame.lane;
    last_end[slot_index]   = frame.end_cycle;
    last_count[slot_index] = slot.count;
    last_tag[slot_index]   = slot.tag;
  endfunction

  function void note_inputs(ina_frame frame, bit first);
    bit [31:0] key = {frame.flow, frame.seq};
    ina_cover_inputs seen;
    if (first || !inputs.exists(key)) inputs[key] = new();
    seen = inputs[key];
    foreach (frame.values[i]) begin
      fp32_t value = frame.values[i];
      if (value == FP32_POS_INF) seen.pos_inf[i] = 1'b1;
      if (value == FP32_NEG_INF) seen.neg_inf[i] = 1'b1;
      if (fp32_is_nan(value)) seen.nan[i] = 1'b1;
      if (value == FP32_POS_ZERO) seen.pos_zero[i] = 1'b1;
      if (value == FP32_NEG_ZERO) seen.neg_zero[i] = 1'b1;
      if (value[30:0] != 0) seen.nonzero[i] = 1'b1;
    end
  endfunction
endclass
