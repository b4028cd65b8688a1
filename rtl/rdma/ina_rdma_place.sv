// AXI4 write master that places received payload in host memory.
// A request is cut into one or two bursts at a 4 KiB boundary, and each burst
// goes to the AW channel and to a burst queue that streams its beats from the
// rx buffer through a small skid queue, so W runs at one beat a cycle. The rx
// entry is freed by the W handshake of the packet's last beat. Every packet has
// a record from its first burst until it is reported, and B responses, taken in
// order, mark records done, so a report waiting for the responder never holds
// B.
module ina_rdma_place
  import ina_rdma_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 resp_place_req_valid,
    input  ina_rdma_place_req_t                  resp_place_req,
    output logic                                 place_resp_req_ready,
    output logic                                 place_rx_rd_valid,
    output ina_rdma_rx_rd_t                      place_rx_rd,
    input  logic                [    BEAT_W-1:0] rx_place_rd_data,
    output logic                                 place_rx_free_valid,
    output logic                [RX_ENTRY_W-1:0] place_rx_free_entry,
    output logic                                 place_resp_placed_valid,
    output ina_rdma_placed_t                     place_resp_placed,
    input  logic                                 resp_place_placed_ready,
    output logic                                 m_axi_awvalid,
    input  logic                                 m_axi_awready,
    output logic                [    ADDR_W-1:0] m_axi_awaddr,
    output logic                [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic                [           2:0] m_axi_awsize,
    output logic                [           1:0] m_axi_awburst,
    output logic                                 m_axi_wvalid,
    input  logic                                 m_axi_wready,
    output logic                [    BEAT_W-1:0] m_axi_wdata,
    output logic                [BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                                 m_axi_wlast,
    input  logic                                 m_axi_bvalid,
    output logic                                 m_axi_bready,
    input  logic                [           1:0] m_axi_bresp
);

  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned BURST_DEPTH = 4;
  localparam int unsigned SKID_DEPTH = 3;
  localparam int unsigned REPORT_DEPTH = 3;
  localparam int unsigned RECORDS = PLACE_BURSTS_MAX;
  localparam int unsigned RECORD_IDX_W = $clog2(RECORDS);
  localparam int unsigned RECORD_PTR_W = RECORD_IDX_W + 1;
  localparam int unsigned OUTSTANDING_W = $clog2(PLACE_BURSTS_MAX + 1);
  localparam int unsigned PAGE_BEAT_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int unsigned ROOM_W = PAGE_BEAT_W + 1;
  localparam logic [ROOM_W-1:0] PAGE_BEATS = ROOM_W'(1 << PAGE_BEAT_W);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [BEAT_IDX_W-1:0] len;
  } aw_burst_t;

  typedef struct packed {
    logic [RX_ENTRY_W-1:0] entry;
    logic [BEAT_IDX_W-1:0] first_beat;
    logic [BEAT_IDX_W-1:0] len;
    logic                  packet_last;
  } w_burst_t;

  typedef struct packed {
    logic                  last;
    logic                  packet_last;
    logic [RX_ENTRY_W-1:0] entry;
  } w_tag_t;

  typedef struct packed {
    logic [PSN_W-1:0] psn;
    logic [QP_W-1:0]  qp;
  } record_t;

  localparam int unsigned REQ_W = $bits(ina_rdma_place_req_t);
  localparam int unsigned AW_BURST_W = $bits(aw_burst_t);
  localparam int unsigned W_BURST_W = $bits(w_burst_t);
  localparam int unsigned W_TAG_W = $bits(w_tag_t);
  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned PLACED_W = $bits(ina_rdma_placed_t);

  // Queue entries, only the heads are read
  // The data queue of the skid runs in step with its tag queue, so its valid
  // bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [    REQ_DEPTH-1:0][     REQ_W-1:0] req_data_q;
  logic                [     AW_DEPTH-1:0][AW_BURST_W-1:0] aw_data_q;
  logic                [  BURST_DEPTH-1:0][ W_BURST_W-1:0] wburst_data_q;
  logic                [   SKID_DEPTH-1:0][   W_TAG_W-1:0] skid_tag_q;
  logic                [   SKID_DEPTH-1:0]                 skid_data_valid_q;
  logic                [   SKID_DEPTH-1:0][    BEAT_W-1:0] skid_data_q;
  logic                [ REPORT_DEPTH-1:0][  PLACED_W-1:0] report_data_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests
  logic                                                    req_push;
  logic                                                    req_pop;
  logic                                                    req_full_d;
  logic                                                    req_ready_q;
  logic                [    REQ_DEPTH-1:0]                 req_valid_q;
  ina_rdma_place_req_t                                     req_head;

  // Burst split
  logic                [       ROOM_W-1:0]                 split_room;
  logic                                                    split_two;
  logic                [       ADDR_W-1:0]                 split_page_addr;
  logic                                                    split_second_q;
  logic                                                    burst_go;
  logic                                                    burst_packet_done;
  aw_burst_t                                               burst_aw;
  w_burst_t                                                burst_w;
  logic                [OUTSTANDING_W-1:0]                 outstanding_q;

  // Address channel
  logic                [     AW_DEPTH-1:0]                 aw_valid_q;
  aw_burst_t                                               aw_head;

  // Beat reads and write data
  logic                [  BURST_DEPTH-1:0]                 wburst_valid_q;
  w_burst_t                                                wburst_head;
  logic                                                    read_go;
  logic                                                    read_burst_end;
  logic                [   BEAT_IDX_W-1:0]                 read_offset_q;
  logic                                                    read_inflight_q;
  w_tag_t                                                  read_tag_q;
  logic                [   SKID_DEPTH-1:0]                 skid_tag_valid_q;
  w_tag_t                                                  skid_head_tag;
  logic                                                    w_handshake;

  // Packet records
  logic                [ RECORD_PTR_W-1:0]                 record_wr_ptr_q;
  logic                [ RECORD_PTR_W-1:0]                 record_done_ptr_q;
  logic                [ RECORD_PTR_W-1:0]                 record_rd_ptr_q;
  logic                [ RECORD_PTR_W-1:0]                 record_used;
  logic                                                    record_alloc;
  logic                [      RECORDS-1:0]                 record_two_q;
  logic                [      RECORDS-1:0]                 record_error_q;
  record_t                                                 record_wr_data;
  logic                [     RECORD_W-1:0]                 record_rd_data;
  record_t                                                 record_rd;

  // Write responses
  logic                                                    b_handshake;
  logic                                                    b_error;
  logic                                                    b_packet_done;
  logic                                                    b_second_q;
  logic                                                    b_error_q;
  logic                                                    b_ready_q;

  // Reports
  logic                                                    report_fetch;
  logic                                                    report_inflight_q;
  logic                                                    report_error_q;
  logic                                                    report_pop;
  ina_rdma_placed_t                                        report_push_data;
  logic                [ REPORT_DEPTH-1:0]                 report_valid_q;

  // Request queue
  assign req_push = resp_place_req_valid && req_ready_q;
  assign req_head = ina_rdma_place_req_t'(req_data_q[0]);

  ina_shift_queue #(
      .DEPTH(REQ_DEPTH),
      .WIDTH(REQ_W)
  ) u_req_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (req_push),
      .push_data  (resp_place_req),
      .pop        (req_pop),
      .entry_valid(req_valid_q),
      .entry_data (req_data_q)
  );

  always_comb begin
    if (req_pop) begin
      req_full_d = req_push && req_valid_q[REQ_DEPTH-1];
    end else begin
      req_full_d = req_valid_q[REQ_DEPTH-1] || (req_push && req_valid_q[REQ_DEPTH-2]);
    end
  end

  // Ready resets low, so no request is taken in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= 1'b0;
    end else begin
      req_ready_q <= !req_full_d;
    end
  end

  assign place_resp_req_ready = req_ready_q;

  // Burst split at the page boundary
  assign split_room = PAGE_BEATS - ROOM_W'(req_head.remote_addr[PAGE_SHIFT-1:BEAT_SHIFT]);
  assign split_two = (ROOM_W'(req_head.beats) > split_room);
  assign split_page_addr = {
    req_head.remote_addr[ADDR_W-1:PAGE_SHIFT] + (ADDR_W - PAGE_SHIFT)'(1), PAGE_SHIFT'(0)
  };

  always_comb begin
    if (split_second_q) begin
      burst_aw.addr = split_page_addr;
      burst_aw.len = BEAT_IDX_W'(ROOM_W'(req_head.beats) - split_room - ROOM_W'(1));
      burst_w.first_beat = BEAT_IDX_W'(split_room);
      burst_w.packet_last = 1'b1;
    end else begin
      burst_aw.addr = req_head.remote_addr;
      if (split_two) begin
        burst_aw.len = BEAT_IDX_W'(split_room - ROOM_W'(1));
      end else begin
        burst_aw.len = BEAT_IDX_W'(req_head.beats - PKT_BEATS_W'(1));
      end
      burst_w.first_beat  = '0;
      burst_w.packet_last = !split_two;
    end
    burst_w.entry = req_head.entry;
    burst_w.len   = burst_aw.len;
  end

  // Issue a burst
  // A packet's first burst also takes its record, so the records and the
  // outstanding count are both checked before it.
  assign burst_go = req_valid_q[0] && !aw_valid_q[AW_DEPTH-1] && !wburst_valid_q[BURST_DEPTH-1]
      && (outstanding_q < OUTSTANDING_W'(PLACE_BURSTS_MAX))
      && (split_second_q || (record_used < RECORD_PTR_W'(RECORDS)));
  assign burst_packet_done = burst_go && (split_second_q || !split_two);
  assign req_pop = burst_packet_done;
  assign record_alloc = burst_go && !split_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_second_q <= 1'b0;
    end else if (burst_go) begin
      split_second_q <= !burst_packet_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (burst_go != b_handshake) begin
      outstanding_q <= burst_go ? outstanding_q + OUTSTANDING_W'(1)
          : outstanding_q - OUTSTANDING_W'(1);
    end
  end

  // Address channel
  // The address queue drives the port, so its entries are reset
  ina_shift_queue #(
      .DEPTH     (AW_DEPTH),
      .WIDTH     (AW_BURST_W),
      .DATA_RESET(1'b1)
  ) u_aw_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (burst_go),
      .push_data  (burst_aw),
      .pop        (m_axi_awvalid && m_axi_awready),
      .entry_valid(aw_valid_q),
      .entry_data (aw_data_q)
  );

  assign aw_head       = aw_burst_t'(aw_data_q[0]);
  assign m_axi_awvalid = aw_valid_q[0];
  assign m_axi_awaddr  = aw_head.addr;
  assign m_axi_awlen   = AXI_LEN_W'(aw_head.len);
  assign m_axi_awsize  = 3'(AXI_SIZE_BEAT);
  assign m_axi_awburst = AXI_BURST_INCR;

  // Bursts waiting for their beats
  ina_shift_queue #(
      .DEPTH(BURST_DEPTH),
      .WIDTH(W_BURST_W)
  ) u_burst_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (burst_go),
      .push_data  (burst_w),
      .pop        (read_go && read_burst_end),
      .entry_valid(wburst_valid_q),
      .entry_data (wburst_data_q)
  );

  assign wburst_head = w_burst_t'(wburst_data_q[0]);

  // Beat reads
  // A read issues only when the skid queue has room for it counting the read
  // still in flight, so the data never waits and wready has no path to the RAM.
  assign read_go = wburst_valid_q[0] && !skid_tag_valid_q[SKID_DEPTH-1]
      && !(read_inflight_q && skid_tag_valid_q[SKID_DEPTH-2]);
  assign read_burst_end = (read_offset_q == wburst_head.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_offset_q <= '0;
    end else if (read_go) begin
      read_offset_q <= read_burst_end ? '0 : read_offset_q + BEAT_IDX_W'(1);
    end
  end

  assign place_rx_rd_valid = read_go;
  assign place_rx_rd.entry = wburst_head.entry;
  assign place_rx_rd.beat  = wburst_head.first_beat + read_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_inflight_q <= 1'b0;
    end else begin
      read_inflight_q <= read_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag_q <= '0;
    end else if (read_go) begin
      read_tag_q.last        <= read_burst_end;
      read_tag_q.packet_last <= read_burst_end && wburst_head.packet_last;
      read_tag_q.entry       <= wburst_head.entry;
    end
  end

  // Skid queue, tags and data side by side
  // Only the tags are reset, because they drive wvalid and wlast.
  assign w_handshake = m_axi_wvalid && m_axi_wready;

  ina_shift_queue #(
      .DEPTH     (SKID_DEPTH),
      .WIDTH     (W_TAG_W),
      .DATA_RESET(1'b1)
  ) u_skid_tag (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (read_inflight_q),
      .push_data  (read_tag_q),
      .pop        (w_handshake),
      .entry_valid(skid_tag_valid_q),
      .entry_data (skid_tag_q)
  );

  ina_shift_queue #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(BEAT_W)
  ) u_skid_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (read_inflight_q),
      .push_data  (rx_place_rd_data),
      .pop        (w_handshake),
      .entry_valid(skid_data_valid_q),
      .entry_data (skid_data_q)
  );

  assign skid_head_tag = w_tag_t'(skid_tag_q[0]);
  assign m_axi_wvalid = skid_tag_valid_q[0];
  assign m_axi_wdata = skid_data_q[0];
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = skid_head_tag.last;

  // Entry free on the last beat's handshake
  assign place_rx_free_valid = w_handshake && skid_head_tag.packet_last;
  assign place_rx_free_entry = skid_head_tag.entry;

  // Packet records, written at the first burst and read for the report
  assign record_used = record_wr_ptr_q - record_rd_ptr_q;
  assign record_wr_data.psn = req_head.psn;
  assign record_wr_data.qp = req_head.qp;

  ina_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORDS)
  ) u_records (
      .clk    (clk),
      .wr_en  (record_alloc),
      .wr_addr(record_wr_ptr_q[RECORD_IDX_W-1:0]),
      .wr_data(record_wr_data),
      .rd_en  (report_fetch),
      .rd_addr(record_rd_ptr_q[RECORD_IDX_W-1:0]),
      .rd_data(record_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_wr_ptr_q <= '0;
    end else if (record_alloc) begin
      record_wr_ptr_q <= record_wr_ptr_q + RECORD_PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_two_q <= '0;
    end else if (record_alloc) begin
      record_two_q[record_wr_ptr_q[RECORD_IDX_W-1:0]] <= split_two;
    end
  end

  // Write responses, in issue order
  // We keep bready high from the end of reset on, because every record that a
  // response can complete is already allocated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign m_axi_bready = b_ready_q;
  assign b_handshake = m_axi_bvalid && b_ready_q;
  assign b_error = (m_axi_bresp != AXI_RESP_OKAY);
  assign b_packet_done = b_handshake
      && (!record_two_q[record_done_ptr_q[RECORD_IDX_W-1:0]] || b_second_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_second_q <= 1'b0;
      b_error_q  <= 1'b0;
    end else if (b_handshake) begin
      b_second_q <= !b_packet_done;
      b_error_q  <= !b_packet_done && b_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done_ptr_q <= '0;
    end else if (b_packet_done) begin
      record_done_ptr_q <= record_done_ptr_q + RECORD_PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_error_q <= '0;
    end else if (b_packet_done) begin
      record_error_q[record_done_ptr_q[RECORD_IDX_W-1:0]] <= b_error_q || b_error;
    end
  end

  // Report fetch
  // A fetch issues only when the report queue has room for it counting the
  // fetch in flight, which mirrors the skid queue of the beats.
  assign report_fetch = (record_rd_ptr_q != record_done_ptr_q)
      && !report_valid_q[REPORT_DEPTH-1]
      && !(report_inflight_q && report_valid_q[REPORT_DEPTH-2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_rd_ptr_q <= '0;
    end else if (report_fetch) begin
      record_rd_ptr_q <= record_rd_ptr_q + RECORD_PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_inflight_q <= 1'b0;
    end else begin
      report_inflight_q <= report_fetch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_error_q <= 1'b0;
    end else if (report_fetch) begin
      report_error_q <= record_error_q[record_rd_ptr_q[RECORD_IDX_W-1:0]];
    end
  end

  // Report queue
  assign report_push_data.write_error = report_error_q;
  assign record_rd = record_t'(record_rd_data);
  assign report_push_data.psn = record_rd.psn;
  assign report_push_data.qp = record_rd.qp;
  assign report_pop = resp_place_placed_ready && report_valid_q[0];

  ina_shift_queue #(
      .DEPTH(REPORT_DEPTH),
      .WIDTH(PLACED_W)
  ) u_report_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (report_inflight_q),
      .push_data  (report_push_data),
      .pop        (report_pop),
      .entry_valid(report_valid_q),
      .entry_data (report_data_q)
  );

  assign place_resp_placed_valid = report_valid_q[0];
  assign place_resp_placed       = ina_rdma_placed_t'(report_data_q[0]);

endmodule
