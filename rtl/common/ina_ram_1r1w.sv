// One-read one-write RAM with registered read data.
// A depth of 128 with a width that is a multiple of 64 is built from 128x64
// register file macros placed side by side. Any other shape is a flop array,
// which must stay small enough for synthesis to keep as flops.
module ina_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH == MACRO_DEPTH) && (WIDTH % MACRO_WIDTH == 0);
  localparam int unsigned NUM_MACROS = WIDTH / MACRO_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $fatal(1, "ina_ram_1r1w: DEPTH %0d is below 2", DEPTH);
  end

  if (USE_MACRO) begin : g_macro

    for (genvar column = 0; column < NUM_MACROS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end

  end else begin : g_flops

    if (WIDTH * DEPTH > FLOP_ARRAY_MAX_BITS) begin : g_size_check
      $fatal(
          1,
          "ina_ram_1r1w: %0d x %0d flop array exceeds %0d bits",
          DEPTH,
          WIDTH,
          FLOP_ARRAY_MAX_BITS
      );
    end

    // Contents are not reset
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;

  end

endmodule
