// One transport instance against a scripted peer
`timescale 1ns / 1ps

// verilator lint_off DECLFILENAME
// The testbench module keeps the short name that the simulators are given.
module tb_peer;
  // verilator lint_on DECLFILENAME
  import ina_rdma_pkg::*;
  import ina_rdma_tb_pkg::*;

  localparam realtime CLOCK_HALF_PERIOD = 1.25ns;
  localparam longint unsigned DEFAULT_WATCHDOG = 20000;
  localparam longint unsigned DEFAULT_CYCLE_LIMIT = 400000;
  localparam int unsigned RELEASE_EDGES = 2;

  logic clk;

  ina_rdma_reset_if reset (.clk(clk));
  ina_rdma_axis_if rx (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_axis_if tx (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_wr_if work (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_cqe_if completion (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_axi_if host (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_apb_if control (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );

  ina_rdma_top u_dut (
      .clk             (clk),
      .rst_n           (reset.rst_n),
      .s_axis_rx_tvalid(rx.tvalid),
      .s_axis_rx_tready(rx.tready),
      .s_axis_rx_tdata (rx.tdata),
      .s_axis_rx_tlast (rx.tlast),
      .s_axis_rx_tuser (rx.tuser),
      .m_axis_tx_tvalid(tx.tvalid),
      .m_axis_tx_tready(tx.tready),
      .m_axis_tx_tdata (tx.tdata),
      .m_axis_tx_tlast (tx.tlast),
      .s_wr_valid      (work.valid),
      .s_wr_ready      (work.ready),
      .s_wr_data       (work.data),
      .m_cqe_valid     (completion.valid),
      .m_cqe_ready     (completion.ready),
      .m_cqe_data      (completion.data),
      .m_axi_arvalid   (host.arvalid),
      .m_axi_arready   (host.arready),
      .m_axi_araddr    (host.araddr),
      .m_axi_arlen     (host.arlen),
      .m_axi_arsize    (host.arsize),
      .m_axi_arburst   (host.arburst),
      .m_axi_rvalid    (host.rvalid),
      .m_axi_rready    (host.rready),
      .m_axi_rdata     (host.rdata),
      .m_axi_rresp     (host.rresp),
      .m_axi_rlast     (host.rlast),
      .m_axi_awvalid   (host.awvalid),
      .m_axi_awready   (host.awready),
      .m_axi_awaddr    (host.awaddr),
      .m_axi_awlen     (host.awlen),
      .m_axi_awsize    (host.awsize),
      .m_axi_awburst   (host.awburst),
      .m_axi_wvalid    (host.wvalid),
      .m_axi_wready    (host.wready),
      .m_axi_wdata     (host.wdata),
      .m_axi_wstrb     (host.wstrb),
      .m_axi_wlast     (host.wlast),
      .m_axi_bvalid    (host.bvalid),
      .m_axi_bready    (host.bready),
      .m_axi_bresp     (host.bresp),
      .psel            (control.psel),
      .penable         (control.penable),
      .pwrite          (control.pwrite),
      .paddr           (control.paddr),
      .pwdata          (control.pwdata),
      .pstrb           (control.pstrb),
      .pprot           (control.pprot),
      .pready          (control.pready),
      .prdata          (control.prdata),
      .pslverr         (control.pslverr),
      .irq             (control.irq)
  );

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  always @(negedge clk) rdma_cycle <= rdma_cycle + 1;

  ina_rdma_peer_env env;
  ina_rdma_directed_models tests;
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_limit;
  longint unsigned cycle_limit;

  task automatic finish_test();
    ina_rdma_report::note($sformatf("test %s seed %0d ends", test_name, seed));
    $display("%0d passed, %0d failed", ina_rdma_report::passed, ina_rdma_report::failed);
    if (ina_rdma_report::failed != 0) $error("test %s failed", test_name);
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
      if (rdma_cycle >= cycle_limit) begin
        ina_rdma_report::fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit
                              ));
        finish_test();
      end
      if (rdma_progress != last_progress) begin
        last_progress = rdma_progress;
        quiet_cycles  = 0;
      end else if (++quiet_cycles >= watchdog_limit) begin
        ina_rdma_report::fail($sformatf("watchdog: no handshake for %0d cycles", watchdog_limit));
        finish_test();
      end
    end
  end

  // Outputs low in reset and known once the block has left it
  int unsigned edges_after_release;
  bit control_fault_seen;

  function automatic void control_fault(string what);
    ina_rdma_report::fail(what);
    if (!control_fault_seen) $error("%s", what);
    control_fault_seen = 1'b1;
  endfunction

  // The block leaves reset on the second edge that samples rst_n high, so
  // the outputs sampled on that edge still show reset.
  // The first edge of the run is not checked. From a random start state the
  // synchronized reset can be low from time zero with no falling edge, and the
  // simulator then clears the registers only at the first clock edge, where
  // the asynchronous reset of the silicon clears them at once.
  bit first_edge_seen;

  always @(posedge clk) first_edge_seen <= 1'b1;

  always @(posedge clk) begin
    if (reset.rst_n !== 1'b1) edges_after_release = 0;
    else if (edges_after_release <= RELEASE_EDGES) edges_after_release++;
    if (reset.rst_n === 1'b1 && edges_after_release == 1 && env != null)
      env.release_cycle = rdma_cycle;

    if (first_edge_seen && edges_after_release <= RELEASE_EDGES) begin
      if ({
            rx.tready,
            work.ready,
            tx.tvalid,
            completion.valid,
            host.arvalid,
            host.rready,
            host.awvalid,
            host.wvalid,
            host.bready,
            control.pready,
            control.irq
          } !== '0)
        control_fault($sformatf(
                      {
                        "in reset: s_axis_rx_tready %b s_wr_ready %b m_axis_tx_tvalid %b",
                        " m_cqe_valid %b arvalid %b rready %b awvalid %b wvalid %b bready %b",
                        " pready %b irq %b, all must be low"
                      },
                      rx.tready,
                      work.ready,
                      tx.tvalid,
                      completion.valid,
                      host.arvalid,
                      host.rready,
                      host.awvalid,
                      host.wvalid,
                      host.bready,
                      control.pready,
                      control.irq
                      ));
    end else begin
      if ($isunknown(
              {
                rx.tready,
                work.ready,
                tx.tvalid,
                tx.tlast,
                completion.valid,
                host.arvalid,
                host.rready,
                host.awvalid,
                host.wvalid,
                host.bready,
                control.pready,
                control.pslverr,
                control.irq
              }
          ))
        control_fault("unknown control output after reset");
      if (control.psel === 1'b1 && control.penable === 1'b1 && control.pready === 1'b1 &&
          control.pwrite === 1'b0 && $isunknown(
              control.prdata
          ))
        control_fault($sformatf("unknown prdata %h in a read access phase", control.prdata));
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rdma_recv_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    // Reset falls after time zero, so that registers that start from a random
    // state see its edge before the first clock edge samples them
    reset.rst_n = 1'b1;
    #(CLOCK_HALF_PERIOD / 2);
    reset.rst_n = 1'b0;
    env = new(reset, rx, tx, control, work, completion, host);
    tests = new(env);
    env.start();
    env.reset_block();
    tests.run(test_name);
    finish_test();
  end
endmodule
