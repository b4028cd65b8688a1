// Transaction-level reference model of the flow and slot tables and the summation

typedef enum int {
  FLOW_IDLE,
  FLOW_ACTIVE,
  FLOW_DRAINING
} flow_state_e;

typedef enum int {
  SLOT_FRESH,
  SLOT_ACTIVE,
  SLOT_DONE
} slot_state_e;

typedef enum int {
  OUTCOME_NEW,
  OUTCOME_COMPLETE,
  OUTCOME_RETRANSMIT,
  OUTCOME_DUPLICATE,
  OUTCOME_STALE,
  OUTCOME_TOO_NEW,
  OUTCOME_INACTIVE,
  OUTCOME_OUTSIDE,
  OUTCOME_BAD,
  OUTCOME_MALFORMED
} outcome_e;

typedef enum int {
  DROP_BAD,
  DROP_MALFORMED,
  DROP_INACTIVE,
  DROP_OUTSIDE,
  DROP_DUPLICATE,
  DROP_STALE,
  DROP_TOO_NEW,
  DROP_RESEND_FULL,
  DROP_REASONS
} drop_reason_e;

function automatic string drop_reason_name(int reason);
  case (reason)
    DROP_BAD: return "bad";
    DROP_MALFORMED: return "malformed";
    DROP_INACTIVE: return "inactive";
    DROP_OUTSIDE: return "outside the group";
    DROP_DUPLICATE: return "duplicate";
    DROP_STALE: return "stale";
    DROP_TOO_NEW: return "too new";
    default: return "re-send queue full";
  endcase
endfunction

// Command status codes, as CMD_STATUS reports them
typedef enum int {
  SETUP_OK      = 0,
  SETUP_BUSY    = 1,
  SETUP_WINDOW  = 2,
  SETUP_RANGE   = 3,
  SETUP_OVERLAP = 4,
  SETUP_MASK    = 5,
  SETUP_STATE   = 6
} setup_status_e;

class ina_flow_config;
  rand int unsigned log2_window;
  rand int unsigned group_size;
  rand bit [7:0] group_tag;
  rand seq_t start;
  rand bit contiguous;
  int unsigned base;
  rank_mask_t mask;

  constraint window_c {log2_window inside {[MIN_LOG2_WINDOW : MAX_LOG2_WINDOW]};}
  constraint group_c {group_size inside {[1 : RANKS]};}
  constraint contiguous_c {
    contiguous dist {
      1 := 3,
      0 := 1
    };
  }

  function void post_randomize();
    build_mask();
  endfunction

  // Ranks 0 to G-1, or G ranks drawn from all 64
  function void build_mask();
    int unsigned placed;
    mask = '0;
    if (contiguous || group_size >= RANKS) begin
      for (int r = 0; r < int'(group_size) && r < int'(RANKS); r++) mask[r] = 1'b1;
      return;
    end
    placed = 0;
    while (placed < group_size) begin
      int unsigned rank = $urandom % RANKS;
      if (!mask[rank]) begin
        mask[rank] = 1'b1;
        placed++;
      end
    end
  endfunction

  function int unsigned window();
    return 1 << log2_window;
  endfunction

  function string describe();
    return $sformatf(
        "base %0d W %0d G %0d mask %016h tag %0d start %0d",
        base,
        window(),
        $countones(
            mask
        ),
        mask,
        group_tag,
        start
    );
  endfunction
endclass

class ina_slot;
  slot_state_e state;
  int owner = -1;
  seq_t tag;
  rank_mask_t bitmap;
  int unsigned count;
  bit previous_held;
  fp32_t phase_sum[PHASES][ELEMENTS];
  fp32_t phase_compensation[PHASES][ELEMENTS];
  ina_frame history[$];

  // Latest completed generation, as the result memory holds it
  bit stored_valid;
  seq_t stored_seq;
  fp32_t stored_data[ELEMENTS];
  bit stored_invalid;
  ina_frame stored_history[$];

  function void start_generation(seq_t seq);
    state = SLOT_ACTIVE;
    tag = seq;
    bitmap = '0;
    count = 0;
    history.delete();
    foreach (phase_sum[p, i]) begin
      phase_sum[p][i] = FP32_NEG_ZERO;
      phase_compensation[p][i] = FP32_NEG_ZERO;
    end
  endfunction
endclass

class ina_model;
  flow_state_e flow_state[FLOWS];
  ina_flow_config flow_config[FLOWS];
  ina_slot slots[SLOTS];
  longint unsigned drops[DROP_REASONS];
  longint unsigned applied;
  longint unsigned completed;
  longint unsigned commits;
  // Re-sends may be lost to a full re-send queue in tests that storm it
  bit resend_optional;

  ina_scoreboard scoreboard;
  int dump_file;

  function new();
    foreach (slots[s]) slots[s] = new();
    reset();
  endfunction

  function void reset();
    foreach (flow_state[f]) begin
      flow_state[f]  = FLOW_IDLE;
      flow_config[f] = null;
    end
    foreach (slots[s]) begin
      slots[s].state = SLOT_FRESH;
      slots[s].owner = -1;
      slots[s].stored_valid = 0;
      slots[s].previous_held = 0;
      slots[s].history.delete();
    end
  endfunction

  function void clear_drops();
    foreach (drops[r]) drops[r] = 0;
  endfunction

  // Setup and teardown
  function setup_status_e setup(int flow, ina_flow_config settings);
    int unsigned window;
    if (flow_state[flow] != FLOW_IDLE) return SETUP_BUSY;
    if (settings.log2_window < MIN_LOG2_WINDOW || settings.log2_window > MAX_LOG2_WINDOW)
      return SETUP_WINDOW;
    window = settings.window();
    if (settings.base + window > SLOTS) return SETUP_RANGE;
    if (settings.mask == 0) return SETUP_MASK;
    for (int unsigned s = settings.base; s < settings.base + window; s++)
    if (slots[s].owner >= 0 && slots[s].owner != flow) return SETUP_OVERLAP;

    flow_state[flow]  = FLOW_ACTIVE;
    flow_config[flow] = settings;
    for (int unsigned s = settings.base; s < settings.base + window; s++) begin
      slots[s].owner = flow;
      slots[s].state = SLOT_FRESH;
      slots[s].previous_held = 0;
      slots[s].stored_valid = 0;
      slots[s].history.delete();
    end
    return SETUP_OK;
  endfunction

  // Teardown at this point of the commit order; returns 0 when refused
  function bit teardown(int flow, longint unsigned cycle);
    ina_flow_config settings = flow_config[flow];
    if (flow_state[flow] != FLOW_ACTIVE) return 0;
    flow_state[flow] = FLOW_DRAINING;
    for (int unsigned s = settings.base; s < settings.base + settings.window(); s++) begin
      ina_slot slot = slots[s];
      if (slot.state == SLOT_ACTIVE) begin
        ina_packet packet = fold(slot);
        packet.kind = KIND_ABORTED;
        packet.flow = 8'(flow);
        packet.seq = slot.tag;
        packet.dest = settings.group_tag;
        packet.bitmap = slot.bitmap;
        packet.reference_cycle = cycle;
        packet.cause = $sformatf("teardown of flow %0d, slot %0d", flow, s);
        expect_packet(packet);
        slot.state = SLOT_FRESH;
      end
    end
    return 1;
  endfunction

  function void teardown_done(int flow);
    ina_flow_config settings = flow_config[flow];
    if (flow_state[flow] != FLOW_DRAINING) return;
    flow_state[flow] = FLOW_IDLE;
    for (int unsigned s = settings.base; s < settings.base + settings.window(); s++)
    slots[s].owner = -1;
  endfunction

  function int unsigned slots_in_use();
    int unsigned used = 0;
    foreach (slots[s]) if (slots[s].owner >= 0) used++;
    return used;
  endfunction

  // One frame that ended at a tlast handshake
  function outcome_e commit(ina_frame frame, int unsigned beats, bit bad);
    ina_flow_config settings;
    ina_slot slot;
    int unsigned window;
    seq_t distance;
    seq_t from_start;
    int unsigned slot_index;

    commits++;
    if (bad) return drop(DROP_BAD, OUTCOME_BAD);
    if (beats != FRAME_BEATS || frame.flow >= FLOWS || frame.rank >= RANKS)
      return drop(DROP_MALFORMED, OUTCOME_MALFORMED);
    if (flow_state[frame.flow] != FLOW_ACTIVE) return drop(DROP_INACTIVE, OUTCOME_INACTIVE);
    settings = flow_config[frame.flow];
    if (!settings.mask[frame.rank]) return drop(DROP_OUTSIDE, OUTCOME_OUTSIDE);

    window = settings.window();
    slot_index = settings.base + (frame.seq % window);
    slot = slots[slot_index];
    distance = frame.seq - slot.tag;

    case (slot.state)
      SLOT_FRESH: begin
        from_start = frame.seq - settings.start;
        if (from_start[SEQ_BITS-1]) return drop(DROP_STALE, OUTCOME_STALE);
        if (from_start >= window) return drop(DROP_TOO_NEW, OUTCOME_TOO_NEW);
        slot.start_generation(frame.seq);
        slot.previous_held = 0;
        return apply(frame, slot, slot_index);
      end
      SLOT_ACTIVE: begin
        if (distance == 0) begin
          if (slot.bitmap[frame.rank]) return drop(DROP_DUPLICATE, OUTCOME_DUPLICATE);
          return apply(frame, slot, slot_index);
        end
        if (distance == seq_t'(-window) && slot.previous_held) return resend(frame, slot);
      end
      SLOT_DONE: begin
        if (distance == 0) return resend(frame, slot);
        if (distance == seq_t'(window)) begin
          slot.start_generation(frame.seq);
          slot.previous_held = 1;
          return apply(frame, slot, slot_index);
        end
      end
      default: ;
    endcase
    if (distance[SEQ_BITS-1]) return drop(DROP_STALE, OUTCOME_STALE);
    return drop(DROP_TOO_NEW, OUTCOME_TOO_NEW);
  endfunction

  function outcome_e drop(drop_reason_e reason, outcome_e outcome);
    drops[reason]++;
    return outcome;
  endfunction

  // New contribution: the k-th of the generation updates phase k mod 4
  function outcome_e apply(ina_frame frame, ina_slot slot, int unsigned slot_index);
    ina_flow_config settings = flow_config[frame.flow];
    int unsigned phase = slot.count % PHASES;
    ina_packet packet;

    foreach (frame.values[i]) begin
      fp32_t sum;
      fp32_t error;
      fp32_twosum(slot.phase_sum[phase][i], frame.values[i], sum, error);
      slot.phase_sum[phase][i] = sum;
      slot.phase_compensation[phase][i] = fp32_add(slot.phase_compensation[phase][i], error);
    end
    slot.bitmap[frame.rank] = 1'b1;
    slot.count++;
    slot.history.push_back(frame);
    applied++;
    if (dump_file != 0) dump_contribution(frame);
    if (slot.bitmap != settings.mask) return OUTCOME_NEW;

    // Completion
    packet = fold(slot);
    packet.kind = KIND_RESULT;
    packet.flow = frame.flow;
    packet.seq = slot.tag;
    packet.dest = settings.group_tag;
    packet.bitmap = settings.mask;
    packet.reference_cycle = frame.end_cycle;
    packet.cause = $sformatf("completion of slot %0d by %s", slot_index, frame.describe());
    slot.state = SLOT_DONE;
    slot.stored_valid = 1;
    slot.stored_seq = slot.tag;
    slot.stored_data = packet.data;
    slot.stored_invalid = packet.invalid;
    slot.stored_history = slot.history;
    completed++;
    expect_packet(packet);
    return OUTCOME_COMPLETE;
  endfunction

  function outcome_e resend(ina_frame frame, ina_slot slot);
    ina_packet packet = new();
    packet.kind = KIND_RESEND;
    packet.flow = frame.flow;
    packet.seq = slot.stored_seq;
    packet.dest = frame.rank;
    packet.bitmap = flow_config[frame.flow].mask;
    packet.invalid = slot.stored_invalid;
    packet.data = slot.stored_data;
    packet.contributions = slot.stored_history;
    packet.reference_cycle = frame.end_cycle;
    packet.optional = resend_optional;
    packet.cause = $sformatf("retransmit %s", frame.describe());
    expect_packet(packet);
    return OUTCOME_RETRANSMIT;
  endfunction

  // Fold of the four phases, untouched ones taken as the identity
  function ina_packet fold(ina_slot slot);
    ina_packet packet = new();
    packet.contributions = slot.history;
    packet.invalid = 0;
    for (int i = 0; i < int'(ELEMENTS); i++) begin
      fp32_t s[PHASES];
      fp32_t c[PHASES];
      fp32_t u, f, v, g, w, h, c01, c23, cc, t, r;
      for (int p = 0; p < int'(PHASES); p++) begin
        s[p] = p < int'(slot.count) ? slot.phase_sum[p][i] : FP32_NEG_ZERO;
        c[p] = p < int'(slot.count) ? slot.phase_compensation[p][i] : FP32_NEG_ZERO;
      end
      fp32_twosum(s[0], s[1], u, f);
      fp32_twosum(s[2], s[3], v, g);
      fp32_twosum(u, v, w, h);
      c01 = fp32_add(c[0], c[1]);
      c23 = fp32_add(c[2], c[3]);
      cc  = fp32_add(c01, c23);
      t   = fp32_add(fp32_add(fp32_add(f, g), h), cc);
      r   = fp32_add(w, t);
      if (fp32_is_nan(r)) begin
        r = FP32_QNAN;
        packet.invalid = 1;
      end
      packet.data[i] = r;
    end
    return packet;
  endfunction

  function void expect_packet(ina_packet packet);
    if (scoreboard != null) scoreboard.expect_packet(packet);
  endfunction

  function void dump_contribution(ina_frame frame);
    string line = $sformatf("X %0d %0d %0d", frame.flow, frame.seq, frame.rank);
    foreach (frame.values[i]) line = {line, $sformatf(" %08h", frame.values[i])};
    $fdisplay(dump_file, "%s", line);
  endfunction
endclass
