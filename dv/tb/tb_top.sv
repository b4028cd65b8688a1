// Top-level testbench of the reduction engine
`timescale 1ns / 1ps

// verilator lint_off DECLFILENAME
// The testbench module keeps the short name that the simulators are given.
module tb;
  // verilator lint_on DECLFILENAME
  import ina_tb_pkg::*;

  localparam realtime CLOCK_HALF_PERIOD = 1.25ns;
  localparam longint unsigned DEFAULT_WATCHDOG = 20000;
  localparam longint unsigned DEFAULT_CYCLE_LIMIT = 1000000;

  logic clk;

  ina_axis_in_if lane0 (.clk(clk));
  ina_axis_in_if lane1 (.clk(clk));
  ina_axis_out_if result (.clk(clk));
  ina_apb_if control (.clk(clk));
  ina_reset_if reset (.clk(clk));

  ina_top u_dut (
      .clk           (clk),
      .rst_n         (reset.rst_n),
      .s0_axis_tvalid(lane0.tvalid),
      .s0_axis_tready(lane0.tready),
      .s0_axis_tdata (lane0.tdata),
      .s0_axis_tlast (lane0.tlast),
      .s0_axis_tuser (lane0.tuser),
      .s1_axis_tvalid(lane1.tvalid),
      .s1_axis_tready(lane1.tready),
      .s1_axis_tdata (lane1.tdata),
      .s1_axis_tlast (lane1.tlast),
      .s1_axis_tuser (lane1.tuser),
      .m_axis_tvalid (result.tvalid),
      .m_axis_tready (result.tready),
      .m_axis_tdata  (result.tdata),
      .m_axis_tlast  (result.tlast),
      .m_axis_tdest  (result.tdest),
      .m_axis_tuser  (result.tuser),
      .psel          (control.psel),
      .penable       (control.penable),
      .pwrite        (control.pwrite),
      .paddr         (control.paddr),
      .pwdata        (control.pwdata),
      .pstrb         (control.pstrb),
      .pprot         (control.pprot),
      .pready        (control.pready),
      .prdata        (control.prdata),
      .pslverr       (control.pslverr),
      .irq           (control.irq)
  );

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  always @(negedge clk) tb_cycle <= tb_cycle + 1;

  ina_env env;
  ina_test_suite tests;
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_limit;
  longint unsigned cycle_limit;

  task automatic finish_test();
    ina_report::note($sformatf("test %s seed %0d ends", test_name, seed));
    $display("%0d passed, %0d failed", ina_report::passed, ina_report::failed);
    if (ina_report::failed != 0) $error("test %s failed", test_name);
    $finish;
  endtask

  // Watchdog: a test that moves nothing for too long fails
  initial begin
    longint unsigned last_progress;
    longint unsigned quiet_cycles;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = DEFAULT_WATCHDOG;
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = DEFAULT_CYCLE_LIMIT;
    last_progress = 0;
    quiet_cycles  = 0;
    forever begin
      @(posedge clk);
      // A livelock keeps handshaking, so the whole test also has a cycle limit
      if (tb_cycle >= cycle_limit) begin
        ina_report::fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
        finish_test();
      end
      if (tb_progress != last_progress) begin
        last_progress = tb_progress;
        quiet_cycles  = 0;
      end else if (++quiet_cycles >= watchdog_limit) begin
        ina_report::fail($sformatf("watchdog: no handshake for %0d cycles", watchdog_limit));
        if (env != null) begin
          $display("  scoreboard still expects %0d packets", env.scoreboard.outstanding);
          env.scoreboard.final_check();
        end
        finish_test();
      end
    end
  end

  // Control outputs low in reset and known once the block has left it
  localparam int unsigned RELEASE_EDGES = 2;

  int unsigned edges_after_release;
  bit control_fault_seen;

  function automatic void control_fault(string what);
    ina_report::fail(what);
    if (!control_fault_seen) $error("%s", what);
    control_fault_seen = 1'b1;
  endfunction

  // The block leaves reset on the second edge that samples rst_n high, so
  // the outputs sampled on that edge still show reset.
  always @(posedge clk) begin
    if (reset.rst_n !== 1'b1) edges_after_release = 0;
    else if (edges_after_release <= RELEASE_EDGES) edges_after_release++;

    if (edges_after_release <= RELEASE_EDGES) begin
      if ({lane0.tready, lane1.tready, result.tvalid, control.pready, control.irq} !== '0)
        control_fault($sformatf(
                      {
                        "in reset: s0_axis_tready %b s1_axis_tready %b m_axis_tvalid %b pready %b",
                        " irq %b, all must be low"
                      },
                      lane0.tready,
                      lane1.tready,
                      result.tvalid,
                      control.pready,
                      control.irq
                      ));
    end else begin
      if ($isunknown(
              {
                lane0.tready,
                lane1.tready,
                result.tvalid,
                result.tlast,
                control.pready,
                control.pslverr,
                control.irq
              }
          ))
        control_fault($sformatf(
                      {
                        "unknown control output: s0_axis_tready %b s1_axis_tready %b",
                        " m_axis_tvalid %b m_axis_tlast %b pready %b pslverr %b irq %b"
                      },
                      lane0.tready,
                      lane1.tready,
                      result.tvalid,
                      result.tlast,
                      control.pready,
                      control.pslverr,
                      control.irq
                      ));
      if (result.tvalid === 1'b1 && $isunknown({result.tdata, result.tuser, result.tdest}))
        control_fault(
            "unknown bits in m_axis_tdata, m_axis_tuser or m_axis_tdest with tvalid high");
      // Read data counts in the access phase only, as in APB4
      if (control.psel === 1'b1 && control.penable === 1'b1 && control.pready === 1'b1 &&
          control.pwrite === 1'b0) begin
        if ($isunknown(control.prdata))
          control_fault($sformatf("unknown prdata %h in a read access phase", control.prdata));
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    reset.rst_n = 1'b0;
    env = new(lane0, lane1, result, control, reset);
    tests = new(env);
    env.start();
    tests.reset_block();
    tests.run(test_name);
    finish_test();
  end
endmodule
