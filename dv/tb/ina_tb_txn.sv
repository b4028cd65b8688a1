// Contribution frames and result packets

class ina_frame;
  bit [7:0] flow;
  seq_t seq;
  bit [7:0] rank;
  fp32_t values[ELEMENTS];

  // Driving knobs
  bit bad;
  int unsigned beats = FRAME_BEATS;
  bit [BEAT_BITS-41:0] reserved;

  // Filled in by the ingress monitor
  int lane = -1;
  longint unsigned end_cycle;

  function new(int flow = 0, int seq = 0, int rank = 0);
    this.flow = 8'(flow);
    this.seq  = seq_t'(seq);
    this.rank = 8'(rank);
  endfunction

  function void fill_random(int unsigned low_exponent = 100, int unsigned high_exponent = 150);
    foreach (values[i]) values[i] = fp32_random(low_exponent, high_exponent);
  endfunction

  function void fill_constant(fp32_t value);
    foreach (values[i]) values[i] = value;
  endfunction

  function bit [BEAT_BITS-1:0] header_beat();
    return {reserved, rank, seq, flow};
  endfunction

  // Beat b of the frame; beats past the ninth repeat random data
  function bit [BEAT_BITS-1:0] beat(int unsigned index);
    bit [BEAT_BITS-1:0] data;
    if (index == 0) return header_beat();
    if (index > PAYLOAD_BEATS) begin
      for (int word = 0; word < BEAT_BITS / 32; word++) data[word*32+:32] = $urandom;
      return data;
    end
    for (int j = 0; j < ELEMENTS_PER_BEAT; j++)
    data[j*32+:32] = values[(index-1)*ELEMENTS_PER_BEAT+j];
    return data;
  endfunction

  function string describe();
    return
        $sformatf("flow %0d seq %0d rank %0d lane %0d tlast@%0d", flow, seq, rank, lane, end_cycle);
  endfunction

  function ina_frame copy();
    ina_frame other = new(flow, seq, rank);
    other.values = values;
    other.bad = bad;
    other.beats = beats;
    other.reserved = reserved;
    other.lane = lane;
    other.end_cycle = end_cycle;
    return other;
  endfunction
endclass

class ina_packet;
  result_kind_e kind;
  bit [7:0] flow;
  seq_t seq;
  bit [7:0] dest;
  rank_mask_t bitmap;
  bit invalid;
  fp32_t data[ELEMENTS];

  // Expected packets: the commits that made the result, in order
  ina_frame contributions[$];
  longint unsigned reference_cycle;
  bit optional;
  string cause;

  // Seen packets
  longint unsigned first_cycle;

  function string key();
    return $sformatf("%0d/%0d/%0d/%0d", int'(kind), flow, seq, dest);
  endfunction

  function string describe();
    return $sformatf(
        "%s flow %0d seq %0d tdest %0d bitmap %016h invalid %0d",
        kind.name(),
        flow,
        seq,
        dest,
        bitmap,
        invalid
    );
  endfunction
endclass

// Anything that wants to see result packets as they leave the block
virtual class ina_packet_listener;
  pure virtual function void packet_seen(ina_packet packet);
endclass

// On-demand source of frames for a lane driver
virtual class ina_frame_source;
  pure virtual function ina_frame next_frame(int lane);
endclass
