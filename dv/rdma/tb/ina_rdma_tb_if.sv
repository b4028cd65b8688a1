// Testbench interfaces of the host transport's ports
`timescale 1ns / 1ps

// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// The port interfaces are kept together in one small file, and their signals
// are driven and read by the testbench classes, which lint does not follow.

interface ina_rdma_axis_if (
    input logic clk,
    input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic         tlast;
  logic         tuser;
endinterface

interface ina_rdma_axi_if (
    input logic clk,
    input logic rst_n
);
  import ina_rdma_pkg::*;

  // Read address and data
  logic                  arvalid;
  logic                  arready;
  logic [    ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rvalid;
  logic                  rready;
  logic [    BEAT_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  // Write address, data and response
  logic                  awvalid;
  logic                  awready;
  logic [    ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic                  wready;
  logic [    BEAT_W-1:0] wdata;
  logic [BEAT_BYTES-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [           1:0] bresp;
endinterface

interface ina_rdma_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;
endinterface

interface ina_rdma_wr_if (
    input logic clk,
    input logic rst_n
);
  import ina_rdma_pkg::*;
  logic         valid;
  logic         ready;
  ina_rdma_wr_t data;
endinterface

interface ina_rdma_cqe_if (
    input logic clk,
    input logic rst_n
);
  import ina_rdma_pkg::*;
  logic          valid;
  logic          ready;
  ina_rdma_cqe_t data;
endinterface

interface ina_rdma_reset_if (
    input logic clk
);
  logic rst_n;
endinterface

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
