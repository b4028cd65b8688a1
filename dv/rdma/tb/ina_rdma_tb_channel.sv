// Lossy link between the transmit port of one end and the receive port of the other

class ina_rdma_channel_entry;
  ina_rdma_packet packet;
  longint unsigned ready_cycle;
  longint unsigned held_cycle;
  int unsigned passes_left;
endclass

class ina_rdma_channel;
  string name;

  // Faults, in percent of the packets pushed
  real drop_percent;
  real duplicate_percent;
  real reorder_percent;
  real bad_percent;
  bit faults_on_acks = 1'b1;
  bit faults_on_data = 1'b1;

  // Delay in cycles from tlast at the sender, in order
  int unsigned delay_min = 4;
  int unsigned delay_max = 4;

  // A reordered packet is overtaken by 1 to reorder_depth later packets, or
  // released after reorder_hold_cycles when no more come
  int unsigned reorder_depth = 2;
  int unsigned reorder_hold_cycles = 400;

  // One-shot drops set by the tests
  int unsigned drop_psn[bit [QPN_W+PSN_W-1:0]];
  int unsigned drop_next_acks;

  ina_rdma_channel_entry in_order[$];
  ina_rdma_channel_entry held[$];
  longint unsigned last_ready;

  longint unsigned pushed;
  longint unsigned delivered;
  longint unsigned dropped_data;
  longint unsigned dropped_acks;
  longint unsigned duplicated;
  longint unsigned reordered;
  longint unsigned bad_data;
  longint unsigned bad_acks;
  longint unsigned data_pushed;

  function new(string name);
    this.name = name;
  endfunction

  function void set_faults(real drop, real duplicate, real reorder, real bad);
    drop_percent = drop;
    duplicate_percent = duplicate;
    reorder_percent = reorder;
    bad_percent = bad;
  endfunction

  function bit chance(real percent);
    if (percent <= 0.0) return 0;
    return real'($urandom % 1000000) < percent * 10000.0;
  endfunction

  function void drop_data_once(bit [QPN_W-1:0] qpn, bit [PSN_W-1:0] psn);
    drop_psn[{qpn, psn}]++;
  endfunction

  // Lost packets that the sender must repair
  function longint unsigned lost_data();
    return dropped_data + bad_data;
  endfunction

  function bit forced_drop(ina_rdma_packet p);
    bit [QPN_W+PSN_W-1:0] key;
    if (p.is_ack()) begin
      if (drop_next_acks == 0) return 0;
      drop_next_acks--;
      return 1;
    end
    key = {p.dest_qpn(), p.data_header().psn};
    if (!drop_psn.exists(key)) return 0;
    if (--drop_psn[key] == 0) drop_psn.delete(key);
    return 1;
  endfunction

  function void push(ina_rdma_packet p, longint unsigned cycle);
    bit faults = p.is_ack() ? faults_on_acks : faults_on_data;
    int unsigned copies = 1;
    pushed++;
    if (!p.is_ack()) data_pushed++;
    if (forced_drop(p) || (faults && chance(drop_percent))) begin
      if (p.is_ack()) dropped_acks++;
      else dropped_data++;
      return;
    end
    if (faults && chance(duplicate_percent)) begin
      copies = 2;
      duplicated++;
    end
    for (int c = 0; c < int'(copies); c++) begin
      ina_rdma_channel_entry entry = new();
      int unsigned delay = delay_min;
      if (delay_max > delay_min) delay += $urandom % (delay_max - delay_min + 1);
      entry.packet = p.copy();
      if (faults && chance(bad_percent)) begin
        entry.packet.bad = 1'b1;
        if (p.is_ack()) bad_acks++;
        else bad_data++;
      end
      entry.ready_cycle = cycle + delay;
      if (entry.ready_cycle < last_ready) entry.ready_cycle = last_ready;
      last_ready = entry.ready_cycle;
      if (faults && chance(reorder_percent) && reorder_depth > 0) begin
        entry.passes_left = 1 + $urandom % reorder_depth;
        entry.held_cycle  = cycle;
        reordered++;
        pass_held();
        held.push_back(entry);
      end else begin
        in_order.push_back(entry);
        pass_held();
      end
    end
  endfunction

  // A new packet overtakes every held one
  function void pass_held();
    for (int i = 0; i < held.size(); i++) begin
      if (--held[i].passes_left != 0) continue;
      release_held(i, last_ready);
      i--;
    end
  endfunction

  function void release_held(int i, longint unsigned cycle);
    ina_rdma_channel_entry entry = held[i];
    held.delete(i);
    if (entry.ready_cycle < cycle) entry.ready_cycle = cycle;
    if (entry.ready_cycle < last_ready) entry.ready_cycle = last_ready;
    last_ready = entry.ready_cycle;
    in_order.push_back(entry);
  endfunction

  function bit pop(longint unsigned cycle, output ina_rdma_packet p);
    for (int i = 0; i < held.size(); i++) begin
      if (cycle < held[i].held_cycle + reorder_hold_cycles) continue;
      release_held(i, cycle);
      i--;
    end
    if (in_order.size() == 0 || in_order[0].ready_cycle > cycle) return 0;
    p = in_order.pop_front().packet;
    delivered++;
    return 1;
  endfunction

  function bit empty();
    return in_order.size() == 0 && held.size() == 0;
  endfunction

  function void clear();
    in_order.delete();
    held.delete();
    drop_psn.delete();
    drop_next_acks = 0;
  endfunction

  function void report();
    $display(
        "%s: %0d packets (%0d data), %0d delivered, dropped %0d data and %0d ACKs, %0d bad data and %0d bad ACKs, %0d duplicated, %0d reordered",
        name, pushed, data_pushed, delivered, dropped_data, dropped_acks, bad_data, bad_acks,
        duplicated, reordered);
  endfunction
endclass
