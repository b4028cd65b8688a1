// Reset synchronizer, asserted at once and released after two clocks
module ina_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic stage_first_q;
  logic stage_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_first_q  <= 1'b0;
      stage_second_q <= 1'b0;
    end else begin
      stage_first_q  <= 1'b1;
      stage_second_q <= stage_first_q;
    end
  end

  assign rst_sync_n = stage_second_q;

endmodule
