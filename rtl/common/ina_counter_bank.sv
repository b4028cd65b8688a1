// Bank of saturating event counters
//
// Each counter takes at most one event a cycle. We register the event vector
// first and add it in the next cycle, so a counter shows an event two cycles
// after its pulse. A clear in the cycle of an add keeps that add.
module ina_counter_bank #(
    parameter int unsigned NUM_COUNTERS = 8,
    parameter int unsigned COUNTER_W = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_COUNTERS-1:0]                event_valid,
    input  logic [NUM_COUNTERS-1:0]                clear,
    output logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count
);

  localparam logic [COUNTER_W-1:0] COUNT_ONE = 1;

  logic [NUM_COUNTERS-1:0] event_valid_s1;

  // Event register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1 <= '0;
    end else begin
      event_valid_s1 <= event_valid;
    end
  end

  // Saturating add
  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    logic [COUNTER_W-1:0] count_q;
    logic [COUNTER_W-1:0] count_d;
    logic                 count_enable;

    always_comb begin
      if (clear[counter]) begin
        count_d = COUNTER_W'(event_valid_s1[counter]);
      end else if (&count_q) begin
        count_d = count_q;
      end else begin
        count_d = count_q + COUNT_ONE;
      end
    end

    assign count_enable = clear[counter] || event_valid_s1[counter];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (count_enable) begin
        count_q <= count_d;
      end
    end

    assign count[counter] = count_q;
  end

endmodule
