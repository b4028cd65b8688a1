// Host memory model behind the AXI4 masters

// One burst as the memory saw it, with the edges of its handshakes
class ina_rdma_axi_burst;
  bit write;
  bit [63:0] addr;
  int unsigned beats;
  bit [255:0] data[$];
  bit [1:0] resp;
  longint unsigned address_cycle;
  longint unsigned last_data_cycle;
  longint unsigned response_cycle;
  // Edge from which the response may be offered
  longint unsigned due_edge;
  int unsigned data_taken;
  bit address_seen;
endclass

// Error response on reads or writes of an address range, [low, high)
class ina_rdma_axi_error;
  bit [63:0] low;
  bit [63:0] high;
  bit on_write;
  bit [1:0] resp;
  // Read beats or write bursts still to fail, or -1 for every one
  int remaining;

  function bit hits(bit [63:0] addr, int unsigned beats);
    return remaining != 0 && addr < high && addr + 64'(32 * beats) > low;
  endfunction
endclass

class ina_rdma_axi_mem;
  virtual ina_rdma_axi_if vif;
  string name;

  bit [7:0] bytes[bit [63:0]];

  // Edges from the address handshake of a read, or from the later of the
  // address and last data handshakes of a write, to its first response edge
  int unsigned read_latency = 1;
  int unsigned write_latency = 1;
  ina_rdma_ready_pattern arready = new();
  ina_rdma_ready_pattern awready = new();
  ina_rdma_ready_pattern wready = new();
  // Share of cycles in which a due read beat or write response is held back
  int unsigned response_gap_percent;
  // Every slow_every-th write burst, when not zero, is answered after
  // slow_write_latency edges instead, and holds back the responses behind it
  int unsigned slow_every;
  int unsigned slow_write_latency;
  longint unsigned write_bursts;

  ina_rdma_axi_error errors[$];
  ina_rdma_axi_burst reads[$];
  ina_rdma_axi_burst writes[$];
  // Long runs can keep write data out of the byte store and bursts out of
  // the records, to bound the memory that the testbench takes
  bit store_writes = 1;
  bit keep_records = 1;

  // Bursts accepted and not yet answered
  ina_rdma_axi_burst read_queue[$];
  ina_rdma_axi_burst write_queue[$];
  // Write beats that arrived ahead of their address
  bit [255:0] early_data[$];
  bit early_last[$];
  int unsigned read_beat_index;

  longint unsigned edge_count;
  int unsigned outstanding_reads;
  int unsigned outstanding_writes;
  int unsigned max_outstanding_reads;
  int unsigned max_outstanding_writes;
  longint unsigned bursts_abandoned;

  function new(virtual ina_rdma_axi_if vif, string name);
    this.vif  = vif;
    this.name = name;
  endfunction

  // Accept every cycle and answer exactly latency edges later
  function void set_exact(int unsigned latency);
    read_latency = latency;
    write_latency = latency;
    arready.always_ready();
    awready.always_ready();
    wready.always_ready();
    response_gap_percent = 0;
  endfunction

  function void add_error(bit [63:0] low, bit [63:0] high, bit on_write,
                          bit [1:0] resp = AXI_SLVERR, int count = -1);
    ina_rdma_axi_error error = new();
    error.low = low;
    error.high = high;
    error.on_write = on_write;
    error.resp = resp;
    error.remaining = count;
    errors.push_back(error);
  endfunction

  function void clear_errors();
    errors.delete();
  endfunction

  function void forget_records();
    reads.delete();
    writes.delete();
  endfunction

  // Bytes never written read as a fixed function of their address
  static function bit [7:0] pattern_byte(bit [63:0] addr);
    bit [63:0] mixed = addr * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ addr[7:0];
  endfunction

  function bit [7:0] read_byte(bit [63:0] addr);
    return bytes.exists(addr) ? bytes[addr] : pattern_byte(addr);
  endfunction

  function void write_byte(bit [63:0] addr, bit [7:0] value);
    bytes[addr] = value;
  endfunction

  function bit [255:0] read_beat(bit [63:0] addr);
    bit [255:0] beat;
    for (int i = 0; i < 32; i++) beat[8*i+:8] = read_byte(addr + 64'(i));
    return beat;
  endfunction

  function void write_beat(bit [63:0] addr, bit [255:0] data);
    for (int i = 0; i < 32; i++) bytes[addr+64'(i)] = data[8*i+:8];
  endfunction

  function bit has_beat(bit [63:0] addr);
    for (int i = 0; i < 32; i++) if (!bytes.exists(addr + 64'(i))) return 0;
    return 1;
  endfunction

  static function bit [255:0] pattern_beat(bit [63:0] addr);
    bit [255:0] beat;
    for (int i = 0; i < 32; i++) beat[8*i+:8] = pattern_byte(addr + 64'(i));
    return beat;
  endfunction

  // Write bursts with any beat in [low, high)
  function int unsigned writes_touching(bit [63:0] low, bit [63:0] high);
    int unsigned count = 0;
    foreach (writes[i])
      if (writes[i].addr < high && writes[i].addr + 64'(32 * writes[i].beats) > low) count++;
    return count;
  endfunction

  function bit [1:0] error_resp(bit write, bit [63:0] addr, int unsigned beats);
    foreach (errors[i]) begin
      if (errors[i].on_write == write && errors[i].hits(addr, beats)) begin
        if (errors[i].remaining > 0) errors[i].remaining--;
        return errors[i].resp;
      end
    end
    return AXI_OKAY;
  endfunction

  // Size, burst type, length, alignment and the 4 KiB rule
  function void check_address(string channel, bit [63:0] addr, bit [7:0] len, bit [2:0] size,
                              bit [1:0] burst);
    if (size != 3'd5 || burst != AXI_INCR)
      ina_rdma_report::fail($sformatf("%s %s: size %0d burst %0d, expected 5 and INCR", name,
                                      channel, size, burst));
    if (len > 8'd31)
      ina_rdma_report::fail($sformatf("%s %s: %0d beats, more than 32", name, channel, len + 1));
    if (addr[4:0] != 0)
      ina_rdma_report::fail($sformatf("%s %s: address %h not on a beat", name, channel, addr));
    if (addr[11:0] + 13'(32 * (int'(len) + 1)) > 13'h1000)
      ina_rdma_report::fail($sformatf("%s %s: burst at %h of %0d beats crosses 4 KiB", name,
                                      channel, addr, len + 1));
  endfunction

  function void abandon();
    bursts_abandoned += read_queue.size() + write_queue.size();
    read_queue.delete();
    write_queue.delete();
    early_data.delete();
    early_last.delete();
    read_beat_index = 0;
    outstanding_reads = 0;
    outstanding_writes = 0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      edge_count++;
      if (vif.rst_n !== 1'b1) begin
        if (read_queue.size() != 0 || write_queue.size() != 0) abandon();
        hold_checks_clear();
      end else begin
        sample_edge();
      end
      @(negedge vif.clk);
      drive_edge();
    end
  endtask

  task drive_idle();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.rvalid  = 1'b0;
    vif.rdata   = 'x;
    vif.rresp   = 'x;
    vif.rlast   = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bresp   = 'x;
  endtask

  // Master-side values of the last edge with a valid not yet taken
  bit ar_held;
  bit [76:0] ar_held_value;
  bit aw_held;
  bit [76:0] aw_held_value;
  bit w_held;
  bit [288:0] w_held_value;

  function void hold_checks_clear();
    ar_held = 0;
    aw_held = 0;
    w_held  = 0;
  endfunction

  function void check_held(string channel, bit held, bit valid, bit [288:0] previous,
                           bit [288:0] now);
    if (!held) return;
    if (!valid) ina_rdma_report::fail($sformatf("%s: %svalid dropped previous ready", name, channel));
    else if (previous !== now)
      ina_rdma_report::fail($sformatf("%s: %s payload changed while waiting for ready", name,
                                      channel));
  endfunction

  task sample_edge();
    bit [76:0] ar_value = {vif.araddr, vif.arlen, vif.arsize, vif.arburst};
    bit [76:0] aw_value = {vif.awaddr, vif.awlen, vif.awsize, vif.awburst};
    bit [288:0] w_value = {vif.wdata, vif.wstrb, vif.wlast};

    // Handshake rules of the master
    check_held("ar", ar_held, vif.arvalid === 1'b1, 289'(ar_held_value), 289'(ar_value));
    check_held("aw", aw_held, vif.awvalid === 1'b1, 289'(aw_held_value), 289'(aw_value));
    check_held("w", w_held, vif.wvalid === 1'b1, w_held_value, w_value);
    ar_held = vif.arvalid === 1'b1 && vif.arready !== 1'b1;
    aw_held = vif.awvalid === 1'b1 && vif.awready !== 1'b1;
    w_held = vif.wvalid === 1'b1 && vif.wready !== 1'b1;
    ar_held_value = ar_value;
    aw_held_value = aw_value;
    w_held_value = w_value;
    if ($isunknown({vif.arvalid, vif.awvalid, vif.wvalid, vif.rready, vif.bready}))
      ina_rdma_report::fail($sformatf("%s: unknown valid or ready from the master", name));

    // Read address
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      ina_rdma_axi_burst burst = new();
      check_address("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      burst.write = 0;
      burst.addr = vif.araddr;
      burst.beats = int'(vif.arlen) + 1;
      burst.address_cycle = rdma_cycle;
      burst.due_edge = edge_count + read_latency;
      burst.resp = AXI_OKAY;
      if (keep_records) reads.push_back(burst);
      read_queue.push_back(burst);
      outstanding_reads++;
      if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
      rdma_progress++;
    end

    // Read data
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      ina_rdma_axi_burst burst = read_queue[0];
      read_beat_index++;
      burst.data.push_back(vif.rdata);
      if (read_beat_index == burst.beats) begin
        burst.last_data_cycle = rdma_cycle;
        burst.response_cycle = rdma_cycle;
        void'(read_queue.pop_front());
        read_beat_index = 0;
        outstanding_reads--;
      end
      rdma_progress++;
    end

    // Write address, then any data that came ahead of it
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      ina_rdma_axi_burst burst = new();
      check_address("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      burst.write = 1;
      burst.addr = vif.awaddr;
      burst.beats = int'(vif.awlen) + 1;
      burst.address_cycle = rdma_cycle;
      burst.address_seen = 1;
      if (keep_records) writes.push_back(burst);
      write_queue.push_back(burst);
      outstanding_writes++;
      if (outstanding_writes > max_outstanding_writes) max_outstanding_writes = outstanding_writes;
      while (early_data.size() != 0 && burst.data_taken < burst.beats) begin
        take_write_beat(burst, early_data.pop_front(), early_last.pop_front());
      end
      rdma_progress++;
    end

    // Write data
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      ina_rdma_axi_burst target = null;
      if (vif.wstrb !== '1)
        ina_rdma_report::fail($sformatf("%s: write strobe %h, expected all set", name, vif.wstrb));
      foreach (write_queue[i]) begin
        if (write_queue[i].data_taken < write_queue[i].beats) begin
          target = write_queue[i];
          break;
        end
      end
      if (target == null) begin
        early_data.push_back(vif.wdata);
        early_last.push_back(vif.wlast === 1'b1);
      end else begin
        take_write_beat(target, vif.wdata, vif.wlast === 1'b1);
      end
      rdma_progress++;
    end

    // Write response
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      ina_rdma_axi_burst burst = write_queue.pop_front();
      burst.response_cycle = rdma_cycle;
      outstanding_writes--;
      rdma_progress++;
    end
  endtask

  // A burst that fails writes nothing, as its error response says
  function void take_write_beat(ina_rdma_axi_burst burst, bit [255:0] data, bit last);
    burst.data.push_back(data);
    burst.data_taken++;
    if (last != (burst.data_taken == burst.beats))
      ina_rdma_report::fail($sformatf("%s: wlast %0d on beat %0d of a %0d-beat burst at %h", name,
                                      last, burst.data_taken, burst.beats, burst.addr));
    if (burst.data_taken == burst.beats) begin
      burst.last_data_cycle = rdma_cycle;
      write_bursts++;
      if (slow_every != 0 && write_bursts % slow_every == 0)
        burst.due_edge = edge_count + slow_write_latency;
      else burst.due_edge = edge_count + write_latency;
      burst.resp = error_resp(1'b1, burst.addr, burst.beats);
      if (burst.resp == AXI_OKAY && store_writes)
        foreach (burst.data[b])
          for (int i = 0; i < 32; i++)
            bytes[burst.addr + 64'(32 * b + i)] = burst.data[b][8*i+:8];
    end
  endfunction

  // Drive for the next edge, whose count is edge_count + 1
  task drive_edge();
    longint unsigned next_edge = edge_count + 1;
    if (vif.rst_n !== 1'b1) begin
      vif.rvalid = 1'b0;
      vif.rlast = 1'b0;
      vif.bvalid = 1'b0;
    end else begin
      // Read beat, held while the master waits
      if (!(vif.rvalid === 1'b1 && vif.rready !== 1'b1)) begin
        vif.rvalid = 1'b0;
        vif.rlast = 1'b0;
        if (read_queue.size() != 0 && read_queue[0].due_edge <= next_edge &&
            !(response_gap_percent != 0 && $urandom_range(99) < response_gap_percent)) begin
          ina_rdma_axi_burst burst = read_queue[0];
          bit [63:0] addr = burst.addr + 64'(32 * read_beat_index);
          bit [1:0] resp = error_resp(1'b0, addr, 1);
          if (resp != AXI_OKAY) burst.resp = resp;
          vif.rvalid = 1'b1;
          vif.rdata = read_beat(addr);
          vif.rresp = resp;
          vif.rlast = read_beat_index == burst.beats - 1;
        end
      end

      // Write response, in order
      if (!(vif.bvalid === 1'b1 && vif.bready !== 1'b1)) begin
        vif.bvalid = 1'b0;
        if (write_queue.size() != 0 && write_queue[0].data_taken == write_queue[0].beats &&
            write_queue[0].due_edge <= next_edge &&
            !(response_gap_percent != 0 && $urandom_range(99) < response_gap_percent)) begin
          vif.bvalid = 1'b1;
          vif.bresp  = write_queue[0].resp;
        end
      end
    end
    vif.arready = arready.next();
    vif.awready = awready.next();
    vif.wready  = wready.next();
  endtask
endclass
