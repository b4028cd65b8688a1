// Owed ACK flags, coalescing counts and the coalescing timer of the responder
// S3 sets a QP's flag with its write and the egress clears it when it takes
// the ACK. A set in the cycle of the clear wins, because the ACK taken then was
// built from the state before that write.
module ina_rdma_resp_ack
  import ina_rdma_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the ACK settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ina_rdma_settings_t               settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             tick,
    // S3
    input  logic                             write_valid,
    input  logic               [   QP_W-1:0] write_qp,
    input  logic                             write_due,
    input  logic                             write_placed,
    input  logic                             write_clear,
    // Egress
    input  logic                             sent_valid,
    input  logic               [   QP_W-1:0] sent_qp,
    output logic               [NUM_QPS-1:0] owed
);

  localparam logic [COALESCE_W-1:0] COUNT_MAX = '1;

  logic [  NUM_QPS-1:0]                 owed_q;
  logic [  NUM_QPS-1:0]                 since_q;
  logic [  NUM_QPS-1:0][COALESCE_W-1:0] count_q;
  logic [TIMEOUT_W-1:0]                 tick_count_q;
  logic                                 fire;

  // Timer, every ack_timeout ticks
  assign fire = tick && (settings.ack_timeout != '0)
      && ((tick_count_q + TIMEOUT_W'(1)) >= settings.ack_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else if (tick) begin
      tick_count_q <= fire || (settings.ack_timeout == '0) ? '0 : tick_count_q + TIMEOUT_W'(1);
    end
  end

  // Flags and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q  <= '0;
      since_q <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned qp = 0; qp < NUM_QPS; qp++) begin
        logic                  sent;
        logic                  written;
        logic [COALESCE_W-1:0] count;
        logic                  reached;
        sent    = sent_valid && (sent_qp == QP_W'(qp));
        written = write_valid && (write_qp == QP_W'(qp));
        count   = sent ? '0 : count_q[qp];
        if (written && write_placed && (count != COUNT_MAX)) begin
          count = count + COALESCE_W'(1);
        end
        reached = written && write_placed && (settings.ack_coalesce != '0)
            && (count >= settings.ack_coalesce);
        if (written && write_clear) begin
          owed_q[qp]  <= 1'b0;
          since_q[qp] <= 1'b0;
          count_q[qp] <= '0;
        end else if (sent || written || fire) begin
          owed_q[qp] <= (owed_q[qp] && !sent) || (written && write_due) || reached
              || (fire && since_q[qp]);
          since_q[qp] <= (since_q[qp] && !sent) || (written && write_placed);
          count_q[qp] <= count;
        end
      end
    end
  end

  assign owed = owed_q;

endmodule
