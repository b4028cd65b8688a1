// Two transport instances back to back through the lossy links
`timescale 1ns / 1ps

// verilator lint_off DECLFILENAME
// The testbench module keeps the short name that the simulators are given.
module tb;
  // verilator lint_on DECLFILENAME
  import ina_rdma_pkg::*;
  import ina_rdma_tb_pkg::*;

  localparam realtime CLOCK_HALF_PERIOD = 1.25ns;
  localparam longint unsigned DEFAULT_WATCHDOG = 20000;
  localparam longint unsigned DEFAULT_CYCLE_LIMIT = 2000000;
  localparam int unsigned RELEASE_EDGES = 2;

  logic clk;

  ina_rdma_reset_if reset (.clk(clk));
  ina_rdma_axis_if rx[RDMA_ENDS] (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_axis_if tx[RDMA_ENDS] (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_wr_if work[RDMA_ENDS] (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_cqe_if completion[RDMA_ENDS] (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_axi_if host[RDMA_ENDS] (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );
  ina_rdma_apb_if control[RDMA_ENDS] (
      .clk  (clk),
      .rst_n(reset.rst_n)
  );

  for (genvar e = 0; e < RDMA_ENDS; e++) begin : g_end
    ina_rdma_top u_dut (
        .clk             (clk),
        .rst_n           (reset.rst_n),
        .s_axis_rx_tvalid(rx[e].tvalid),
        .s_axis_rx_tready(rx[e].tready),
        .s_axis_rx_tdata (rx[e].tdata),
        .s_axis_rx_tlast (rx[e].tlast),
        .s_axis_rx_tuser (rx[e].tuser),
        .m_axis_tx_tvalid(tx[e].tvalid),
        .m_axis_tx_tready(tx[e].tready),
        .m_axis_tx_tdata (tx[e].tdata),
        .m_axis_tx_tlast (tx[e].tlast),
        .s_wr_valid      (work[e].valid),
        .s_wr_ready      (work[e].ready),
        .s_wr_data       (work[e].data),
        .m_cqe_valid     (completion[e].valid),
        .m_cqe_ready     (completion[e].ready),
        .m_cqe_data      (completion[e].data),
        .m_axi_arvalid   (host[e].arvalid),
        .m_axi_arready   (host[e].arready),
        .m_axi_araddr    (host[e].araddr),
        .m_axi_arlen     (host[e].arlen),
        .m_axi_arsize    (host[e].arsize),
        .m_axi_arburst   (host[e].arburst),
        .m_axi_rvalid    (host[e].rvalid),
        .m_axi_rready    (host[e].rready),
        .m_axi_rdata     (host[e].rdata),
        .m_axi_rresp     (host[e].rresp),
        .m_axi_rlast     (host[e].rlast),
        .m_axi_awvalid   (host[e].awvalid),
        .m_axi_awready   (host[e].awready),
        .m_axi_awaddr    (host[e].awaddr),
        .m_axi_awlen     (host[e].awlen),
        .m_axi_awsize    (host[e].awsize),
        .m_axi_awburst   (host[e].awburst),
        .m_axi_wvalid    (host[e].wvalid),
        .m_axi_wready    (host[e].wready),
        .m_axi_wdata     (host[e].wdata),
        .m_axi_wstrb     (host[e].wstrb),
        .m_axi_wlast     (host[e].wlast),
        .m_axi_bvalid    (host[e].bvalid),
        .m_axi_bready    (host[e].bready),
        .m_axi_bresp     (host[e].bresp),
        .psel            (control[e].psel),
        .penable         (control[e].penable),
        .pwrite          (control[e].pwrite),
        .paddr           (control[e].paddr),
        .pwdata          (control[e].pwdata),
        .pstrb           (control[e].pstrb),
        .pprot           (control[e].pprot),
        .pready          (control[e].pready),
        .prdata          (control[e].prdata),
        .pslverr         (control[e].pslverr),
        .irq             (control[e].irq)
    );
  end

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  always @(negedge clk) rdma_cycle <= rdma_cycle + 1;

  ina_rdma_env env;
  ina_rdma_stress_tests tests;
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_limit;
  longint unsigned cycle_limit;

  // Cycle budgets, about four times the cycles of a passing run. A livelock in
  // which ACKs keep flowing never trips the handshake watchdog, so every
  // back-to-back test needs one.
  function automatic longint unsigned cycle_budget(string name);
    case (name)
      "smoke": return 15000;
      "traffic": return 110000;
      "chaos": return 105000;
      "loss": return 365000;
      "reorder": return 37000;
      "tail_loss": return 14000;
      "tx_rate": return 315000;
      "rx_rate_large": return 2000000;
      "rx_rate_small": return 325000;
      "small_messages": return 53000;
      "small_messages_slow": return 115000;
      "place_slow_writes": return 305000;
      "latency": return 46000;
      "reset_traffic": return 54000;
      "qp_reset": return 44000;
      "cqe_hold": return 51000;
      default: return DEFAULT_CYCLE_LIMIT;
    endcase
  endfunction

  task automatic finish_test();
    ina_rdma_targets::summary();
    ina_rdma_report::note($sformatf("test %s seed %0d ends", test_name, seed));
    $display("%0d passed, %0d failed", ina_rdma_report::passed, ina_rdma_report::failed);
    if (ina_rdma_report::failed != 0) $error("test %s failed", test_name);
    $finish;
  endtask

  // Watchdog: a test that moves nothing for too long, or runs past its
  // budget, fails. The budget is set with the test's name, before the first edge.
  initial begin
    longint unsigned last_progress;
    longint unsigned quiet_cycles;
    string message;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = DEFAULT_WATCHDOG;
    last_progress = 0;
    quiet_cycles  = 0;
    forever begin
      @(posedge clk);
      if (rdma_cycle >= cycle_limit) begin
        message = $sformatf("watchdog: test %s not done within its budget of %0d cycles", test_name,
                            cycle_limit);
        ina_rdma_report::fail(message);
        // Printed again, as the report stops printing after its first failures
        $error("%s", message);
        if (env != null) $display("  model still waits for %0d messages", env.model.open_messages);
        finish_test();
      end
      if (rdma_progress != last_progress) begin
        last_progress = rdma_progress;
        quiet_cycles  = 0;
      end else if (++quiet_cycles >= watchdog_limit) begin
        ina_rdma_report::fail($sformatf("watchdog: no handshake for %0d cycles", watchdog_limit));
        if (env != null) $display("  model still waits for %0d messages", env.model.open_messages);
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

  // The first edge of the run is not checked. From a random start state the
  // synchronized reset can be low from time zero with no falling edge, and the
  // simulator then clears the registers only at the first clock edge, where
  // the asynchronous reset of the silicon clears them at once.
  bit first_edge_seen;

  always @(posedge clk) first_edge_seen <= 1'b1;

  always @(posedge clk) begin
    if (reset.rst_n !== 1'b1) edges_after_release = 0;
    else if (edges_after_release <= RELEASE_EDGES) edges_after_release++;
  end

  // The block leaves reset on the second edge that samples rst_n high, so
  // the outputs sampled on that edge still show reset.
  for (genvar e = 0; e < RDMA_ENDS; e++) begin : g_check
    always @(posedge clk) begin
      if (first_edge_seen && (reset.rst_n !== 1'b1 || edges_after_release < RELEASE_EDGES)) begin
        if ({
              rx[e].tready,
              work[e].ready,
              tx[e].tvalid,
              completion[e].valid,
              host[e].arvalid,
              host[e].rready,
              host[e].awvalid,
              host[e].wvalid,
              host[e].bready,
              control[e].pready,
              control[e].irq
            } !== '0)
          control_fault($sformatf(
                        {
                          "end %0d in reset: s_axis_rx_tready %b s_wr_ready %b",
                          " m_axis_tx_tvalid %b m_cqe_valid %b arvalid %b rready %b awvalid %b",
                          " wvalid %b bready %b pready %b irq %b, all must be low"
                        },
                        e,
                        rx[e].tready,
                        work[e].ready,
                        tx[e].tvalid,
                        completion[e].valid,
                        host[e].arvalid,
                        host[e].rready,
                        host[e].awvalid,
                        host[e].wvalid,
                        host[e].bready,
                        control[e].pready,
                        control[e].irq
                        ));
      end else if ($isunknown(
              {
                rx[e].tready,
                work[e].ready,
                tx[e].tvalid,
                tx[e].tlast,
                completion[e].valid,
                host[e].arvalid,
                host[e].rready,
                host[e].awvalid,
                host[e].wvalid,
                host[e].bready,
                control[e].pready,
                control[e].pslverr,
                control[e].irq
              }
          )) begin
        control_fault($sformatf("end %0d: unknown control output after reset", e));
      end
    end
  end

  initial begin
    ina_rdma_end_ports ports[RDMA_ENDS];
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = cycle_budget(test_name);
    ina_rdma_report::note($sformatf("test %s has a budget of %0d cycles", test_name, cycle_limit));
    process::self().srandom(seed);
    rdma_cycle <= 0;

    // Reset falls before the first clock edge, so flops that start from a
    // random state see the edge of their asynchronous reset
    reset.rst_n = 1'b1;
    #(CLOCK_HALF_PERIOD / 2);
    reset.rst_n = 1'b0;
    ports[0] = new(0, rx[0], tx[0], control[0], work[0], completion[0], host[0]);
    ports[1] = new(1, rx[1], tx[1], control[1], work[1], completion[1], host[1]);
    env = new(reset, ports[0], ports[1]);
    tests = new(env);
    env.start();

    // The model's own tests leave both instances in reset
    if (test_name.substr(0, 5) != "model_") env.reset_block();
    tests.run(test_name);
    finish_test();
  end
endmodule
