// Testbench interfaces of the block's ports
`timescale 1ns / 1ps

// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// The port interfaces are kept together in one small file, and their signals
// are driven and read by the testbench classes, which lint does not follow.

interface ina_axis_in_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic         tlast;
  logic         tuser;
endinterface

interface ina_axis_out_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic         tlast;
  logic [  7:0] tdest;
  logic [ 99:0] tuser;
endinterface

interface ina_apb_if (
    input logic clk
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

interface ina_reset_if (
    input logic clk
);
  logic rst_n;
endinterface

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
