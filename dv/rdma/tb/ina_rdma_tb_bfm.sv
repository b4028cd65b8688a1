// Port drivers and monitors of the host transport testbench

// Cycle count, written by the testbench top on every falling edge
longint unsigned rdma_cycle;
// Handshakes seen on any port, read by the watchdog
longint unsigned rdma_progress;

// Check bookkeeping shared by every component
class ina_rdma_report;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned print_limit = 20;

  static function void pass();
    passed++;
  endfunction

  static function void fail(string what);
    failed++;
    if (failed <= print_limit) $display("[%0d] FAIL %s", rdma_cycle, what);
    else if (failed == print_limit + 1)
      $display("[%0d] further failures are counted only", rdma_cycle);
  endfunction

  static function void check(bit condition, string what);
    if (condition) pass();
    else fail(what);
  endfunction

  static function void note(string what);
    $display("[%0d] %s", rdma_cycle, what);
  endfunction
endclass

// Register map
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_VERSION = 12'h004;
localparam bit [11:0] REG_PARAMS = 12'h008;
localparam bit [11:0] REG_CFG_REMOTE_QPN = 12'h010;
localparam bit [11:0] REG_CFG_SEND_PSN = 12'h014;
localparam bit [11:0] REG_CFG_RECV_PSN = 12'h018;
localparam bit [11:0] REG_CFG_LOG2_WINDOW = 12'h01C;
localparam bit [11:0] REG_CFG_REGION_BASE_LO = 12'h020;
localparam bit [11:0] REG_CFG_REGION_BASE_HI = 12'h024;
localparam bit [11:0] REG_CFG_REGION_LIMIT_LO = 12'h028;
localparam bit [11:0] REG_CFG_REGION_LIMIT_HI = 12'h02C;
localparam bit [11:0] REG_CFG_TIMEOUT = 12'h030;
localparam bit [11:0] REG_CFG_RETRY_LIMIT = 12'h034;
localparam bit [11:0] REG_CMD = 12'h040;
localparam bit [11:0] REG_CMD_STATUS = 12'h044;
localparam bit [11:0] REG_QP_READY_LO = 12'h050;
localparam bit [11:0] REG_QP_READY_HI = 12'h054;
localparam bit [11:0] REG_SEND_ERROR_LO = 12'h058;
localparam bit [11:0] REG_SEND_ERROR_HI = 12'h05C;
localparam bit [11:0] REG_RECV_ERROR_LO = 12'h060;
localparam bit [11:0] REG_RECV_ERROR_HI = 12'h064;
localparam bit [11:0] REG_REORDER_THRESHOLD = 12'h070;
localparam bit [11:0] REG_ACK_COALESCE = 12'h074;
localparam bit [11:0] REG_ACK_TIMEOUT = 12'h078;
localparam bit [11:0] REG_TICK_CYCLES = 12'h07C;
localparam bit [11:0] REG_INT_STATUS = 12'h080;
localparam bit [11:0] REG_INT_ENABLE = 12'h084;
localparam bit [11:0] REG_CNT_CLEAR = 12'h088;
localparam bit [11:0] REG_CNT_BASE = 12'h100;

localparam int unsigned INT_CMD_DONE = 0;
localparam int unsigned INT_SEND_ERROR = 1;
localparam int unsigned INT_RECV_ERROR = 2;

localparam int unsigned CMD_STATUS_OK = 0;
localparam int unsigned CMD_STATUS_ERR_STATE = 1;
localparam int unsigned CMD_STATUS_ERR_WINDOW = 2;

localparam bit [1:0] AXI_OKAY = 2'b00;
localparam bit [1:0] AXI_SLVERR = 2'b10;
localparam bit [1:0] AXI_DECERR = 2'b11;
localparam bit [1:0] AXI_INCR = 2'b01;

// Ready of a sink: always, a random share of cycles, or a script of levels
class ina_rdma_ready_pattern;
  int unsigned percent = 100;
  bit script[$];
  bit script_repeat;
  int unsigned position;

  function void always_ready();
    percent = 100;
    script.delete();
  endfunction

  function void random_ready(int unsigned percent);
    this.percent = percent;
    script.delete();
  endfunction

  // Levels from the next cycle on. Once a one-shot script runs out the
  // pattern falls back to its percentage.
  function void scripted(bit levels[$], bit repeat_levels);
    script = levels;
    script_repeat = repeat_levels;
    position = 0;
  endfunction

  function bit next();
    if (script.size() != 0) begin
      bit level = script[position];
      position++;
      if (position == script.size()) begin
        position = 0;
        if (!script_repeat) script.delete();
      end
      return level;
    end
    return percent >= 100 || $urandom_range(99) < percent;
  endfunction
endclass

// One frame of a stream, with the cycle of each beat's handshake
class ina_rdma_frame;
  bit [255:0] beats[$];
  bit bad;
  longint unsigned beat_cycles[$];

  function new();
  endfunction

  function int unsigned size();
    return beats.size();
  endfunction

  function longint unsigned first_cycle();
    return beat_cycles.size() != 0 ? beat_cycles[0] : 0;
  endfunction

  function longint unsigned last_cycle();
    return beat_cycles.size() != 0 ? beat_cycles[beat_cycles.size()-1] : 0;
  endfunction
endclass

// Stream source

// Drivers change their signals on the falling edge and look at the handshake
// on the rising edge, to avoid racing the design's flops.
class ina_rdma_axis_source;
  virtual ina_rdma_axis_if vif;
  string name;
  ina_rdma_frame pending[$];
  ina_rdma_frame sent[$];

  // Idle cycles before a frame, and inside it
  int unsigned frame_gap;
  int unsigned gap_percent;
  int unsigned max_gap = 4;
  int unsigned stall_percent;

  bit busy;
  bit abort_frame;
  longint unsigned frames_sent;
  longint unsigned frames_abandoned;
  // Cycles out of reset with tready low, and with a beat waiting on it
  longint unsigned ready_low_cycles;
  longint unsigned stalled_cycles;

  function new(virtual ina_rdma_axis_if vif, string name);
    this.vif  = vif;
    this.name = name;
  endfunction

  function void send(ina_rdma_frame frame);
    pending.push_back(frame);
  endfunction

  // Queues a frame and returns once its last beat is taken or it is abandoned
  task send_wait(ina_rdma_frame frame);
    longint unsigned done = frames_sent + frames_abandoned + pending.size() + (busy ? 1 : 0) + 1;
    pending.push_back(frame);
    while (frames_sent + frames_abandoned < done) @(negedge vif.clk);
  endtask

  task send_beats(bit [255:0] beats[$], bit bad);
    ina_rdma_frame frame = new();
    frame.beats = beats;
    frame.bad = bad;
    send_wait(frame);
  endtask

  function bit idle();
    return !busy && pending.size() == 0;
  endfunction

  // Drops every queued frame and cuts the current one short
  function void flush();
    frames_abandoned += pending.size();
    pending.delete();
    if (busy) abort_frame = 1;
  endfunction

  task drive_idle();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tuser  = 1'b0;
    vif.tdata  = 'x;
  endtask

  task run();
    fork
      count_ready();
    join_none
    drive_idle();
    @(negedge vif.clk);
    forever begin
      ina_rdma_frame frame;
      if (pending.size() == 0) begin
        drive_idle();
        @(negedge vif.clk);
        continue;
      end
      frame = pending.pop_front();
      busy = 1;
      abort_frame = 0;
      if (frame_gap != 0 || (gap_percent != 0 && $urandom_range(99) < gap_percent)) begin
        drive_idle();
        repeat (frame_gap + (gap_percent != 0 ? $urandom_range(max_gap) : 0)) @(negedge vif.clk);
      end
      frame.beat_cycles.delete();
      for (int unsigned b = 0; b < frame.size() && !abort_frame; b++) begin
        bit last = b == frame.size() - 1;
        if (b != 0 && stall_percent != 0 && $urandom_range(99) < stall_percent) begin
          drive_idle();
          @(negedge vif.clk);
        end
        vif.tvalid = 1'b1;
        vif.tdata  = frame.beats[b];
        vif.tlast  = last;
        // The bad flag counts only with tlast, so other beats carry noise
        vif.tuser  = last ? frame.bad : 1'($urandom);
        forever begin
          @(posedge vif.clk);
          if (vif.tready === 1'b1 && vif.rst_n === 1'b1) break;
          // A reset cuts off a frame that the block has started to take
          if (vif.rst_n !== 1'b1 && b != 0) abort_frame = 1;
          if (abort_frame) break;
        end
        if (!abort_frame) begin
          frame.beat_cycles.push_back(rdma_cycle);
          rdma_progress++;
        end
        @(negedge vif.clk);
      end
      drive_idle();
      if (abort_frame) frames_abandoned++;
      else begin
        sent.push_back(frame);
        frames_sent++;
      end
      busy = 0;
      abort_frame = 0;
    end
  endtask

  task count_ready();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.tready !== 1'b1) begin
        ready_low_cycles++;
        if (vif.tvalid === 1'b1) stalled_cycles++;
      end
    end
  endtask
endclass

// Stream sink that records every frame with its cycles
class ina_rdma_axis_sink;
  virtual ina_rdma_axis_if vif;
  string name;
  ina_rdma_ready_pattern ready = new();
  ina_rdma_frame frames[$];
  ina_rdma_frame current;
  // tvalid must stay high from the first beat of a frame to its tlast
  bit expect_no_gap = 1;
  longint unsigned frames_abandoned;
  longint unsigned beats_seen;

  function new(virtual ina_rdma_axis_if vif, string name);
    this.vif  = vif;
    this.name = name;
  endfunction

  task run();
    bit held_valid;
    bit [256:0] held_beat;
    vif.tready = ready.next();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        if (current != null) frames_abandoned++;
        current = null;
        held_valid = 0;
      end else begin
        // A beat once offered stays until it is taken
        if (held_valid) begin
          if (vif.tvalid !== 1'b1)
            ina_rdma_report::fail($sformatf("%s: tvalid dropped before its beat was taken", name));
          else if ({vif.tlast, vif.tdata} !== held_beat)
            ina_rdma_report::fail($sformatf("%s: beat changed while waiting for tready", name));
        end
        if (current != null && vif.tvalid !== 1'b1 && expect_no_gap)
          ina_rdma_report::fail($sformatf("%s: tvalid low inside a frame", name));
        if (vif.tvalid === 1'b1 && $isunknown({vif.tlast, vif.tdata}))
          ina_rdma_report::fail($sformatf("%s: unknown bits in a valid beat", name));
        held_valid = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
        held_beat  = {vif.tlast, vif.tdata};
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          if (current == null) current = new();
          current.beats.push_back(vif.tdata);
          current.beat_cycles.push_back(rdma_cycle);
          beats_seen++;
          rdma_progress++;
          if (vif.tlast === 1'b1) begin
            frames.push_back(current);
            current = null;
          end
        end
      end
      @(negedge vif.clk);
      vif.tready = ready.next();
    end
  endtask
endclass

// APB master with the register helpers
class ina_rdma_apb_master;
  virtual ina_rdma_apb_if vif;
  longint unsigned accesses;

  // Wait states before a missing pready fails
  int unsigned wait_limit = 16;
  // Every access of this block completes without a wait state
  bit expect_no_wait = 1;
  // Cycles that a command may stay busy
  int unsigned command_limit = 20000;
  // Edge of the latest access phase that completed
  longint unsigned access_cycle;

  function new(virtual ina_rdma_apb_if vif);
    this.vif = vif;
  endfunction

  task drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = 'x;
    vif.pwdata = 'x;
    vif.pstrb = 'x;
    vif.pprot = 'x;
  endtask

  // Setup phase, then access phase until pready, from a falling edge to a falling edge
  task access(input bit write, input bit [11:0] address, input bit [31:0] write_data,
              input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    string kind = write ? "write" : "read";
    int unsigned waits = 0;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = address;
    vif.pwdata = write ? write_data : 32'($urandom);
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1 || waits == wait_limit) break;
      waits++;
    end
    access_cycle = rdma_cycle;
    read_data = vif.prdata;
    error = vif.pslverr === 1'b1;
    if (vif.pready !== 1'b1)
      ina_rdma_report::fail($sformatf("APB %s of %03h: no pready after %0d cycles", kind, address,
                                      waits));
    else if (waits != 0 && expect_no_wait)
      ina_rdma_report::fail($sformatf("APB %s of %03h took %0d wait states", kind, address, waits));
    if (!write && $isunknown(vif.prdata))
      ina_rdma_report::fail($sformatf("APB read of %03h returned unknown bits %08h", address,
                                      vif.prdata));
    accesses++;
    rdma_progress++;
    @(negedge vif.clk);
    drive_idle();
  endtask

  task write(input bit [11:0] address, input bit [31:0] data, output bit error,
             input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    access(1'b1, address, data, strobe, unused, error);
  endtask

  task read(input bit [11:0] address, output bit [31:0] data, output bit error);
    access(1'b0, address, '0, 4'h0, data, error);
  endtask

  // Accesses that must not raise pslverr
  task write_reg(input bit [11:0] address, input bit [31:0] data);
    bit error;
    write(address, data, error);
    if (error) ina_rdma_report::fail($sformatf("APB write of %03h raised pslverr", address));
  endtask

  task read_reg(input bit [11:0] address, output bit [31:0] data);
    bit error;
    read(address, data, error);
    if (error) ina_rdma_report::fail($sformatf("APB read of %03h raised pslverr", address));
  endtask

  task expect_reg(input bit [11:0] address, input bit [31:0] expected, input string what = "");
    bit [31:0] value;
    read_reg(address, value);
    ina_rdma_report::check(value === expected, $sformatf(
                           "%sregister %03h reads %08h, expected %08h", what == "" ? "" : {what, ": "},
                           address, value, expected));
  endtask

  // Counters
  task read_counter(input int unsigned index, output bit [31:0] value);
    read_reg(REG_CNT_BASE + 12'(4 * index), value);
  endtask

  task clear_counters(input bit [31:0] mask = '1);
    write_reg(REG_CNT_CLEAR, mask);
  endtask

  // Global settings
  task set_settings(input int unsigned reorder_threshold, input int unsigned ack_coalesce,
                    input int unsigned ack_timeout, input int unsigned tick_cycles);
    write_reg(REG_REORDER_THRESHOLD, reorder_threshold);
    write_reg(REG_ACK_COALESCE, ack_coalesce);
    write_reg(REG_ACK_TIMEOUT, ack_timeout);
    write_reg(REG_TICK_CYCLES, tick_cycles);
  endtask

  // QP commands
  task stage_config(input ina_rdma_pkg::ina_rdma_qp_config_t qp_config);
    write_reg(REG_CFG_REMOTE_QPN, 32'(qp_config.remote_qpn));
    write_reg(REG_CFG_SEND_PSN, 32'(qp_config.send_psn));
    write_reg(REG_CFG_RECV_PSN, 32'(qp_config.recv_psn));
    write_reg(REG_CFG_LOG2_WINDOW, 32'(qp_config.log2_window));
    write_reg(REG_CFG_REGION_BASE_LO, qp_config.region_base[31:0]);
    write_reg(REG_CFG_REGION_BASE_HI, qp_config.region_base[63:32]);
    write_reg(REG_CFG_REGION_LIMIT_LO, qp_config.region_limit[31:0]);
    write_reg(REG_CFG_REGION_LIMIT_HI, qp_config.region_limit[63:32]);
    write_reg(REG_CFG_TIMEOUT, 32'(qp_config.timeout));
    write_reg(REG_CFG_RETRY_LIMIT, 32'(qp_config.retry_limit));
  endtask

  task issue_command(input int unsigned qp, input bit reset_op, output bit error);
    write(REG_CMD, {23'd0, reset_op, 2'd0, 6'(qp)}, error);
  endtask

  // Polls CMD_STATUS until busy clears and returns its status field
  task wait_command(input int unsigned qp, input bit reset_op, output int unsigned status);
    bit [31:0] value;
    longint unsigned start = rdma_cycle;
    forever begin
      read_reg(REG_CMD_STATUS, value);
      if (!value[0]) break;
      if (rdma_cycle - start > command_limit) begin
        ina_rdma_report::fail($sformatf("QP %0d %s still busy after %0d cycles", qp,
                                        reset_op ? "reset" : "setup", command_limit));
        break;
      end
    end
    status = value[18:16];
    if (!value[0] && (value[4] !== reset_op || value[13:8] !== 6'(qp)))
      ina_rdma_report::fail($sformatf("CMD_STATUS %08h names op %0d QP %0d, expected op %0d QP %0d",
                                      value, value[4], value[13:8], reset_op, qp));
  endtask

  task qp_setup(input int unsigned qp, input ina_rdma_pkg::ina_rdma_qp_config_t qp_config,
                output int unsigned status);
    bit error;
    stage_config(qp_config);
    issue_command(qp, 1'b0, error);
    if (error) ina_rdma_report::fail($sformatf("setup of QP %0d raised pslverr", qp));
    wait_command(qp, 1'b0, status);
  endtask

  task qp_reset(input int unsigned qp, output int unsigned status);
    bit error;
    issue_command(qp, 1'b1, error);
    if (error) ina_rdma_report::fail($sformatf("reset of QP %0d raised pslverr", qp));
    wait_command(qp, 1'b1, status);
  endtask

  // Setup and reset that must succeed
  task setup_ok(input int unsigned qp, input ina_rdma_pkg::ina_rdma_qp_config_t qp_config);
    int unsigned status;
    qp_setup(qp, qp_config, status);
    ina_rdma_report::check(status == CMD_STATUS_OK, $sformatf(
                           "setup of QP %0d ended with status %0d", qp, status));
  endtask

  task reset_ok(input int unsigned qp);
    int unsigned status;
    qp_reset(qp, status);
    ina_rdma_report::check(status == CMD_STATUS_OK, $sformatf(
                           "reset of QP %0d ended with status %0d", qp, status));
  endtask

  task read_pair(input bit [11:0] address, output bit [63:0] value);
    bit [31:0] low;
    bit [31:0] high;
    read_reg(address, low);
    read_reg(address + 12'd4, high);
    value = {high, low};
  endtask
endclass

// Work-request driver with a queue
class ina_rdma_wr_record;
  ina_rdma_pkg::ina_rdma_wr_t wr;
  longint unsigned cycle;
endclass

class ina_rdma_wr_driver;
  virtual ina_rdma_wr_if vif;
  ina_rdma_pkg::ina_rdma_wr_t pending[$];
  ina_rdma_wr_record accepted[$];
  int unsigned gap_percent;
  int unsigned max_gap = 4;
  bit busy;
  bit abort_post;
  longint unsigned posts_abandoned;
  // Cycles with a work request waiting on a low s_wr_ready
  longint unsigned stalled_cycles;

  function new(virtual ina_rdma_wr_if vif);
    this.vif = vif;
  endfunction

  function void post(ina_rdma_pkg::ina_rdma_wr_t wr);
    pending.push_back(wr);
  endfunction

  // Queues a work request and returns once it is taken
  task post_wait(ina_rdma_pkg::ina_rdma_wr_t wr);
    longint unsigned done = accepted.size() + posts_abandoned + pending.size() + (busy ? 1 : 0) + 1;
    pending.push_back(wr);
    while (accepted.size() + posts_abandoned < done) @(negedge vif.clk);
  endtask

  function bit idle();
    return !busy && pending.size() == 0;
  endfunction

  function void flush();
    posts_abandoned += pending.size();
    pending.delete();
    if (busy) abort_post = 1;
  endfunction

  task drive_idle();
    vif.valid = 1'b0;
    vif.data  = 'x;
  endtask

  task run();
    drive_idle();
    @(negedge vif.clk);
    forever begin
      ina_rdma_wr_record record;
      if (pending.size() == 0) begin
        drive_idle();
        @(negedge vif.clk);
        continue;
      end
      busy = 1;
      abort_post = 0;
      record = new();
      record.wr = pending.pop_front();
      if (gap_percent != 0 && $urandom_range(99) < gap_percent) begin
        drive_idle();
        repeat (1 + $urandom_range(max_gap - 1)) @(negedge vif.clk);
      end
      vif.valid = 1'b1;
      vif.data  = record.wr;
      forever begin
        @(posedge vif.clk);
        if (vif.ready === 1'b1 && vif.rst_n === 1'b1) break;
        if (vif.rst_n === 1'b1) stalled_cycles++;
        if (abort_post) break;
      end
      if (!abort_post) begin
        record.cycle = rdma_cycle;
        accepted.push_back(record);
        rdma_progress++;
      end else begin
        posts_abandoned++;
      end
      @(negedge vif.clk);
      drive_idle();
      busy = 0;
      abort_post = 0;
    end
  endtask
endclass

// Completion sink that records every completion with its cycle
class ina_rdma_cqe_record;
  ina_rdma_pkg::ina_rdma_cqe_t cqe;
  longint unsigned cycle;
endclass

class ina_rdma_cqe_sink;
  virtual ina_rdma_cqe_if vif;
  ina_rdma_ready_pattern ready = new();
  // Ready held low regardless of the pattern
  bit hold;
  ina_rdma_cqe_record records[$];

  function new(virtual ina_rdma_cqe_if vif);
    this.vif = vif;
  endfunction

  function bit next_ready();
    bit level = ready.next();
    return level && !hold;
  endfunction

  task run();
    bit held_valid;
    ina_rdma_pkg::ina_rdma_cqe_t held_data;
    vif.ready = next_ready();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) held_valid = 0;
      else begin
        if (held_valid) begin
          if (vif.valid !== 1'b1)
            ina_rdma_report::fail("m_cqe_valid dropped before its completion was taken");
          else if (vif.data !== held_data)
            ina_rdma_report::fail("m_cqe_data changed while waiting for m_cqe_ready");
        end
        if (vif.valid === 1'b1 && $isunknown(vif.data))
          ina_rdma_report::fail("unknown bits in m_cqe_data with m_cqe_valid high");
        held_valid = vif.valid === 1'b1 && vif.ready !== 1'b1;
        held_data  = vif.data;
        if (vif.valid === 1'b1 && vif.ready === 1'b1) begin
          ina_rdma_cqe_record record = new();
          record.cqe   = vif.data;
          record.cycle = rdma_cycle;
          records.push_back(record);
          rdma_progress++;
        end
      end
      @(negedge vif.clk);
      vif.ready = next_ready();
    end
  endtask
endclass
