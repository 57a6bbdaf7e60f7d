// Receive NP queue

module odr_rx_rd_queue
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    link_up,
    input  logic                    release_pulse,
    // Requests from the parser
    input  logic   [           1:0] np_push,
    input  rx_np_t [           1:0] np_entry,
    input  logic                    np_stale,
    output logic   [           1:0] np_room,
    input  logic   [           1:0] np_drop,
    output logic                    np_release,
    // Queue head
    output logic                    head_valid,
    input  logic                    head_pop,
    output rx_np_t                  head,
    // Upstream fence
    input  logic   [UP_FENCE_W-1:0] bresp_count,
    input  logic   [UP_FENCE_W-1:0] msi_count,
    output logic                    head_wr_passed,
    output logic                    head_msi_passed
);

  localparam int PTR_W = $clog2(RX_NP_DEPTH);

  logic   [NP_CNT_W-1:0]                 np_count;
  logic   [NP_CNT_W-1:0]                 stale;
  logic                                  stale_pop;
  logic   [NP_CNT_W-1:0]                 stale_push;
  logic   [         2:0]                 release_inc;
  logic   [         5:0]                 release_pending;
  logic   [         5:0]                 release_total;

  // Fence scans, write fence first
  // Only the fences of the scanned entries are read
  // verilator lint_off UNUSEDSIGNAL
  rx_np_t [         1:0]                 scan;
  // verilator lint_on UNUSEDSIGNAL
  logic   [         1:0][     PTR_W-1:0] scan_ptr;
  logic   [         1:0][UP_FENCE_W-1:0] scan_gap;
  logic   [         1:0]                 scan_pass;
  logic   [         1:0]                 scan_skip;
  logic   [         1:0][  NP_CNT_W-1:0] passed;

  // Request queue
  odr_rx_fifo2 #(
      .WIDTH($bits(rx_np_t)),
      .DEPTH(RX_NP_DEPTH),
      .PEEKS(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (release_pulse),
      .in_valid (np_push),
      .in_data  (np_entry),
      .in_room  (np_room),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (np_count),
      .peek_ptr (scan_ptr),
      .peek_data(scan)
  );

  // Mark requests through each fence, oldest first and one a cycle
  // A request can wait here far longer than the half count range in which the gap to its fence
  // is valid, because posted writes received after it are not held. The mark holds until the
  // pop. The fences rise along the queue, so the next request is still within range when the
  // scan reaches it. The planner and containment can take an unmarked head, and the scan then
  // moves on to the next request.
  assign scan_gap[0] = bresp_count - scan[0].wr_fence;
  assign scan_gap[1] = msi_count - scan[1].msi_fence;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      scan_pass[i] = (passed[i] != np_count) && !scan_gap[i][UP_FENCE_W-1];
      scan_skip[i] = head_pop && head_valid && (passed[i] == '0) && !scan_pass[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || release_pulse) begin
      scan_ptr <= '0;
      passed   <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        scan_ptr[i] <= scan_ptr[i] + PTR_W'(scan_pass[i] || scan_skip[i]);
        passed[i] <= passed[i] + NP_CNT_W'(scan_pass[i]) -
            NP_CNT_W'(head_pop && head_valid && !scan_skip[i]);
      end
    end
  end

  assign head_wr_passed = (passed[0] != '0);
  assign head_msi_passed = (passed[1] != '0);

  // Give no credit back for requests received before the link went down
  // The parser holds a beat's requests for at least a cycle before the push, and marks those
  // that it held while the link was down. They are counted as stale when pushed, and every
  // request ahead of them is stale too, because it was queued at the fall.
  assign stale_pop = head_pop && (stale != '0);
  assign stale_push = np_stale ? NP_CNT_W'(np_push[0]) + NP_CNT_W'(np_push[1]) : '0;
  assign release_inc = (link_up ? {1'b0, np_drop} : 3'd0) + 3'(head_pop && !stale_pop && link_up);
  assign release_total = release_pending + 6'(release_inc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale           <= '0;
      release_pending <= '0;
      np_release      <= 1'b0;
    end else begin
      if (!link_up) begin
        stale <= np_count + NP_CNT_W'(np_push[0]) + NP_CNT_W'(np_push[1]) - NP_CNT_W'(head_pop);
      end else begin
        stale <= stale + stale_push - NP_CNT_W'(stale_pop);
      end
      if (!link_up) begin
        release_pending <= '0;
        np_release      <= 1'b0;
      end else begin
        release_pending <= release_total - 6'(release_total != '0);
        np_release      <= (release_total != '0);
      end
    end
  end

endmodule
