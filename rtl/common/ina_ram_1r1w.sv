// One-read one-write RAM with registered read data.
// A depth that is a multiple of 128 with a width that is a multiple of 64 is
// built from 128x64 register file macros, side by side for the width and in
// banks for the depth. Any other shape is a flop array, which must stay small
// enough for synthesis to keep as flops.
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
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH % MACRO_DEPTH == 0) && (WIDTH % MACRO_WIDTH == 0);
  localparam int unsigned NUM_MACROS = WIDTH / MACRO_WIDTH;
  localparam int unsigned NUM_BANKS = DEPTH / MACRO_DEPTH;

  if (DEPTH < 2) begin : g_depth_check
    $fatal(1, "ina_ram_1r1w: DEPTH %0d is below 2", DEPTH);
  end

  if (USE_MACRO && (NUM_BANKS == 1)) begin : g_macro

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

  end else if (USE_MACRO) begin : g_banks

    if ((NUM_BANKS & (NUM_BANKS - 1)) != 0) begin : g_bank_check
      $fatal(1, "ina_ram_1r1w: DEPTH %0d is not a power of two", DEPTH);
    end

    localparam int unsigned BANK_W = $clog2(NUM_BANKS);

    logic [   BANK_W-1:0]            wr_bank;
    logic [   BANK_W-1:0]            rd_bank;
    logic [   BANK_W-1:0]            rd_bank_q;
    logic [NUM_BANKS-1:0][WIDTH-1:0] bank_rd_data;

    assign wr_bank = wr_addr[MACRO_ADDR_W+:BANK_W];
    assign rd_bank = rd_addr[MACRO_ADDR_W+:BANK_W];

    // Only the addressed bank reads. The others keep their last word, which
    // the output select never picks until that bank reads again.
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < NUM_MACROS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_bank == BANK_W'(bank))),
            .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
            .rdata_out(bank_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_bank == BANK_W'(bank))),
            .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
            .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // Bank select, held with the read data
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end

    assign rd_data = bank_rd_data[rd_bank_q];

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
