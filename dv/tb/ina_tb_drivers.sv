// Lane, result-ready and APB drivers

// Drivers change their signals on the falling edge and look at the handshake
// on the rising edge, to avoid racing the design's flops.
class ina_lane_driver;
  virtual ina_axis_in_if vif;
  int lane;
  ina_frame pending[$];
  ina_frame_source source;

  // Idle cycles before a frame and inside it
  int unsigned gap_percent;
  int unsigned max_gap = 6;
  int unsigned stall_percent;

  bit busy;
  bit busy_directed;
  bit abort_frame;
  longint unsigned frames_sent;

  function new(virtual ina_axis_in_if vif, int lane);
    this.vif  = vif;
    this.lane = lane;
  endfunction

  function void send(ina_frame frame);
    pending.push_back(frame);
  endfunction

  function bit idle();
    return !busy && pending.size() == 0;
  endfunction

  function bit directed_idle();
    return !busy_directed && pending.size() == 0;
  endfunction

  task drive_idle();
    vif.tvalid = 1'b0;
    vif.tlast  = 1'b0;
    vif.tuser  = 1'b0;
    vif.tdata  = 'x;
  endtask

  task run();
    drive_idle();
    @(negedge vif.clk);
    forever begin
      ina_frame frame = null;
      if (pending.size() != 0) begin
        frame = pending.pop_front();
        busy_directed = 1;
      end else if (source != null) begin
        frame = source.next_frame(lane);
      end
      if (frame == null) begin
        drive_idle();
        @(negedge vif.clk);
        continue;
      end
      busy = 1;
      abort_frame = 0;
      if (gap_percent != 0 && $urandom_range(99) < gap_percent) begin
        drive_idle();
        repeat (1 + $urandom % max_gap) @(negedge vif.clk);
      end
      for (int unsigned b = 0; b < frame.beats && !abort_frame; b++) begin
        bit last = b == frame.beats - 1;
        if (b != 0 && stall_percent != 0 && $urandom_range(99) < stall_percent) begin
          drive_idle();
          @(negedge vif.clk);
        end
        vif.tvalid = 1'b1;
        vif.tdata  = frame.beat(b);
        vif.tlast  = last;
        // The bad flag counts only with tlast, so other beats carry noise
        vif.tuser  = last ? frame.bad : 1'($urandom);
        do @(posedge vif.clk); while (vif.tready !== 1'b1 && !abort_frame);
        @(negedge vif.clk);
      end
      drive_idle();
      frames_sent++;
      busy = 0;
      busy_directed = 0;
    end
  endtask
endclass

class ina_ready_driver;
  virtual ina_axis_out_if vif;
  int unsigned ready_percent = 100;

  function new(virtual ina_axis_out_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      vif.tready = ready_percent >= 100 || $urandom_range(99) < ready_percent;
      @(negedge vif.clk);
    end
  endtask
endclass

class ina_apb_driver;
  virtual ina_apb_if vif;
  longint unsigned   accesses;

  // Wait states before a missing pready fails, or zero to wait without a bound
  int unsigned       wait_limit;
  bit                expect_no_wait;
  // Reads drive random pwdata instead of unknown bits
  bit                read_noise;

  // Rising edge of the latest access phase, in testbench cycles
  longint unsigned   access_cycle;

  function new(virtual ina_apb_if vif);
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
  task access (input bit write, input bit [11:0] address, input bit [31:0] write_data,
               input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    string kind = write ? "write" : "read";
    int unsigned waits = 0;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = address;
    if (write) vif.pwdata = write_data;
    else if (read_noise) vif.pwdata = 32'($urandom);
    else vif.pwdata = 'x;
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1 || (wait_limit != 0 && waits == wait_limit)) break;
      waits++;
    end
    access_cycle = tb_cycle;
    read_data = vif.prdata;
    error = vif.pslverr === 1'b1;
    if (vif.pready !== 1'b1)
      ina_report::fail($sformatf("APB %s of %03h: no pready after %0d cycles", kind, address, waits
                       ));
    else if (waits != 0 && expect_no_wait)
      ina_report::fail($sformatf("APB %s of %03h took %0d wait states", kind, address, waits));
    if (!write && $isunknown(vif.prdata))
      ina_report::fail($sformatf("APB read of %03h returned unknown bits %08h", address, vif.prdata
                       ));
    if ($isunknown(vif.pslverr))
      ina_report::fail($sformatf("APB pslverr unknown at %03h", address));
    accesses++;
    tb_progress++;
    @(negedge vif.clk);
    drive_idle();
  endtask

  task write(input bit [11:0] address, input bit [31:0] data, output bit error,
             input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    access (1'b1, address, data, strobe, unused, error);
  endtask

  task read(input bit [11:0] address, output bit [31:0] data, output bit error);
    access (1'b0, address, '0, 4'h0, data, error);
  endtask
endclass
