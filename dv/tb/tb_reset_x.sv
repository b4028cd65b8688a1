// Start-from-X reset check of the block's control outputs
`timescale 1ns / 1ps

// verilator lint_off UNUSEDSIGNAL
// The data outputs of the block are left unread.
module tb_reset_x;

  localparam realtime CLOCK_HALF_PERIOD = 1.25ns;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned DEFAULT_CHECK_CYCLES = 200;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned DEST_W = 8;
  localparam int unsigned EGRESS_USER_W = 100;
  localparam int unsigned CONTROL_OUTPUTS = 7;

  logic                     clk;
  logic                     rst_n;

  logic                     s0_axis_tvalid;
  logic                     s0_axis_tready;
  logic [       BEAT_W-1:0] s0_axis_tdata;
  logic                     s0_axis_tlast;
  logic                     s0_axis_tuser;

  logic                     s1_axis_tvalid;
  logic                     s1_axis_tready;
  logic [       BEAT_W-1:0] s1_axis_tdata;
  logic                     s1_axis_tlast;
  logic                     s1_axis_tuser;

  logic                     m_axis_tvalid;
  logic                     m_axis_tready;
  logic [       BEAT_W-1:0] m_axis_tdata;
  logic                     m_axis_tlast;
  logic [       DEST_W-1:0] m_axis_tdest;
  logic [EGRESS_USER_W-1:0] m_axis_tuser;

  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             11:0] paddr;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  logic                     pready;
  logic [             31:0] prdata;
  logic                     pslverr;
  logic                     irq;

  ina_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_axis_tvalid(s0_axis_tvalid),
      .s0_axis_tready(s0_axis_tready),
      .s0_axis_tdata (s0_axis_tdata),
      .s0_axis_tlast (s0_axis_tlast),
      .s0_axis_tuser (s0_axis_tuser),
      .s1_axis_tvalid(s1_axis_tvalid),
      .s1_axis_tready(s1_axis_tready),
      .s1_axis_tdata (s1_axis_tdata),
      .s1_axis_tlast (s1_axis_tlast),
      .s1_axis_tuser (s1_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tdest  (m_axis_tdest),
      .m_axis_tuser  (m_axis_tuser),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // Control outputs under check
  string control_names[CONTROL_OUTPUTS] = '{
      "s0_axis_tready",
      "s1_axis_tready",
      "m_axis_tvalid",
      "m_axis_tlast",
      "pready",
      "pslverr",
      "irq"
  };
  logic control_values[CONTROL_OUTPUTS];

  always_comb begin
    control_values[0] = s0_axis_tready;
    control_values[1] = s1_axis_tready;
    control_values[2] = m_axis_tvalid;
    control_values[3] = m_axis_tlast;
    control_values[4] = pready;
    control_values[5] = pslverr;
    control_values[6] = irq;
  end

  // Idle inputs, reset, then the check
  // Nothing in the block is initialised here, so every register and every
  // macro word holds X until reset or a write reaches it. The data inputs are
  // X as well, because the protocols leave them free while tvalid and psel
  // are low, and no control output may depend on them.
  initial begin
    int unsigned check_cycles;
    int unsigned unknown_count;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = DEFAULT_CHECK_CYCLES;

    rst_n          = 1'b0;
    s0_axis_tvalid = 1'b0;
    s0_axis_tdata  = 'x;
    s0_axis_tlast  = 1'bx;
    s0_axis_tuser  = 1'bx;
    s1_axis_tvalid = 1'b0;
    s1_axis_tdata  = 'x;
    s1_axis_tlast  = 1'bx;
    s1_axis_tuser  = 1'bx;
    m_axis_tready  = 1'b1;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'bx;
    paddr          = 'x;
    pwdata         = 'x;
    pstrb          = 'x;
    pprot          = 'x;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Cycle 0 is the one in which reset is released. Each cycle is sampled a
    // quarter period after the falling edge, clear of the release itself.
    unknown_count = 0;
    for (int unsigned cycle = 0; cycle < check_cycles; cycle++) begin
      #(CLOCK_HALF_PERIOD / 2);
      for (int index = 0; index < CONTROL_OUTPUTS; index++) begin
        if ($isunknown(control_values[index])) begin
          $display("reset_x: %s is %b in cycle %0d after reset", control_names[index],
                   control_values[index], cycle);
          unknown_count++;
        end
      end
      if (unknown_count != 0) begin
        $display("0 passed, 1 failed");
        $error("reset_x: control output unknown in cycle %0d after reset", cycle);
        $finish;
      end
      @(negedge clk);
    end

    $display("reset_x: every control output known for %0d cycles after reset", check_cycles);
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule

// verilator lint_on UNUSEDSIGNAL
