// DMA read request splitter

module odr_rx_rd_plan
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     contained,
    input  logic                     release_pulse,
    // Queue head
    input  logic                     head_valid,
    output logic                     head_pop,
    input  rx_np_t                   head,
    input  logic                     head_wr_passed,
    input  logic                     head_msi_passed,
    // Upstream fence
    input  logic    [UP_FENCE_W-1:0] bresp_count,
    input  logic    [UP_FENCE_W-1:0] msi_count,
    // AXI read address
    output logic                     ar_valid,
    input  logic                     ar_ready,
    output logic    [    ADDR_W-1:0] ar_addr,
    output logic    [ AXI_LEN_W-1:0] ar_len,
    // Requests for CplD formation and buffer words they free
    output logic                     job_push,
    output rx_job_t                  job,
    input  logic                     job_ready,
    input  logic    [           6:0] buf_free,
    // Placement of the read at the head of the return order
    output logic    [CBUF_PTR_W-1:0] info_word,
    output logic                     info_half,
    output logic                     info_final,
    output logic    [    PAGE_W-1:5] info_addr,
    input  logic                     read_return,
    output logic                     idle
);

  localparam int INFO_W = CBUF_PTR_W + 2 + (PAGE_W - 5);

  // One AXI read, up to the next 256-byte boundary
  typedef struct packed {
    logic [BYTES_W-1:0]   stop;
    logic [2:0]           words;
    logic                 final_read;
    logic [AXI_LEN_W-1:0] len;
  } seg_plan_t;

  // Request being split
  logic                       req_valid;
  logic                       req_unsup;
  logic                       req_zero;
  logic                       req_job_done;
  logic      [   ADDR_W-1:12] req_page;
  // Reads start on a 32-byte boundary, so the low bits of the position are not sent.
  // verilator lint_off UNUSEDSIGNAL
  logic      [   BYTES_W-1:0] req_cur;
  // verilator lint_on UNUSEDSIGNAL
  logic      [   BYTES_W-1:0] req_end;
  logic      [UP_FENCE_W-1:0] req_wr_fence;
  logic      [UP_FENCE_W-1:0] req_msi_fence;
  logic                       req_wr_passed;
  logic                       req_msi_passed;
  rx_job_t                    head_job;
  rx_job_t                    head_job_q;
  logic      [   BYTES_W-1:0] head_end;
  logic                       load;
  logic      [UP_FENCE_W-1:0] wr_gap;
  logic      [UP_FENCE_W-1:0] msi_gap;
  logic                       wr_ok;
  logic                       msi_ok;
  logic                       fence_ok;
  seg_plan_t                  seg;
  seg_plan_t                  seg_from_cur;
  seg_plan_t                  seg_from_end;
  logic                       seg_ok;
  logic      [           2:0] seg_words;
  logic                       issue;
  logic                       req_finish;
  logic      [CBUF_PTR_W-1:0] alloc_ptr;
  logic      [CBUF_CNT_W-1:0] free_words;
  logic      [  RD_OUT_W-1:0] reads_out;

  // AR register
  logic                       ar_loaded;
  logic                       ar_fresh;
  logic                       ar_cancel;

  // Reads in return order
  logic                       info_in_ready;
  // Read data arrives only for reads in the queue, and RREADY keeps room for its word.
  // verilator lint_off UNUSEDSIGNAL
  logic                       info_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic      [    INFO_W-1:0] info;

  // The low bits of a 32-byte aligned read do not change its plan.
  // verilator lint_off UNUSEDSIGNAL
  function automatic seg_plan_t plan_read(input logic [BYTES_W-1:0] position,
                                          input logic [BYTES_W-1:0] request_end);
    logic      [BYTES_W-1:0] block_end;
    logic      [BYTES_W-1:0] last;
    seg_plan_t               plan;
    block_end = {position[BYTES_W-1:READ_BLOCK_W], {READ_BLOCK_W{1'b0}}} +
        BYTES_W'(1 << READ_BLOCK_W);
    plan.stop = (block_end < request_end) ? block_end : request_end;
    last = plan.stop - 1'b1;
    plan.words = 3'(last[READ_BLOCK_W-1:6]) - 3'(position[READ_BLOCK_W-1:6]) + 3'd1;
    plan.final_read = (plan.stop == request_end);
    plan.len = AXI_LEN_W'(last[PAGE_W-1:5] - position[PAGE_W-1:5]);
    return plan;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [1:0] low_byte(input logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    if (be[3]) return 2'd3;
    return 2'd0;
  endfunction

  function automatic logic [2:0] high_end(input logic [3:0] be);
    if (be[3]) return 3'd4;
    if (be[2]) return 3'd3;
    if (be[1]) return 3'd2;
    if (be[0]) return 3'd1;
    return 3'd0;
  endfunction

  // Discard queued requests one per cycle in containment
  assign head_pop = head_valid && (contained || load);

  // Bytes of the request from its length and byte enables
  always_comb begin
    logic [10:0] length_dws;
    logic [ 1:0] first_off;
    logic [ 2:0] last_end;
    logic [12:0] bytes;
    length_dws = (head.length == '0) ? 11'd1024 : {1'b0, head.length};
    first_off  = low_byte(head.first_be);
    if (length_dws == 11'd1) begin
      last_end = high_end(head.first_be);
      bytes    = 13'(last_end) - 13'(first_off);
    end else begin
      last_end = high_end(head.last_be);
      bytes    = {length_dws, 2'b00} - 13'(first_off) - 13'(3'd4 - last_end);
    end
    head_job = '{
        unsup: head.unsup,
        zero: (length_dws == 11'd1) && (head.first_be == '0),
        start: {head.addr[PAGE_W-1:2], first_off},
        bytes: (bytes == '0) ? 13'd1 : bytes,
        first_word: '0,
        requester_id: head.requester_id,
        tag: head.tag,
        tc: head.tc,
        attr: head.attr
    };
    head_end = {1'b0, head.addr[PAGE_W-1:2], first_off} + bytes;
  end

  // Fence of the request being split
  // Each fence is marked once passed, because the request can wait on buffer room or AR for
  // longer than the half count range in which the gap is valid. The queue hands over the marks
  // that it made while the request waited there.
  assign wr_gap = bresp_count - req_wr_fence;
  assign msi_gap = msi_count - req_msi_fence;
  assign wr_ok = req_wr_passed || !wr_gap[UP_FENCE_W-1];
  assign msi_ok = req_msi_passed || !msi_gap[UP_FENCE_W-1];
  assign fence_ok = wr_ok && msi_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || contained || release_pulse) begin
      req_wr_passed  <= 1'b0;
      req_msi_passed <= 1'b0;
    end else if (load) begin
      req_wr_passed  <= head_wr_passed;
      req_msi_passed <= head_msi_passed;
    end else if (req_valid) begin
      req_wr_passed  <= wr_ok;
      req_msi_passed <= msi_ok;
    end
  end

  // Plan the next AXI read a cycle ahead, from the request start or the read being issued
  assign seg_from_cur = plan_read(req_cur, req_end);
  assign seg_from_end = plan_read(seg.stop, req_end);
  assign seg_words = seg.words;

  always_ff @(posedge clk) begin
    if (!rst_n || contained || release_pulse || load) begin
      seg_ok <= 1'b0;
    end else if (issue) begin
      seg_ok <= !seg.final_read;
    end else if (req_valid) begin
      seg_ok <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      seg <= seg_from_end;
    end else if (!seg_ok) begin
      seg <= seg_from_cur;
    end
  end

  // Hand the request to CplD formation once its fence has passed
  assign job_push = req_valid && !req_job_done && fence_ok && !contained;
  always_comb begin
    job = head_job_q;
    job.first_word = alloc_ptr;
  end

  assign issue = req_valid && seg_ok && !req_unsup && !req_zero && fence_ok && !contained &&
      (req_job_done || job_ready) && (free_words >= CBUF_CNT_W'(seg_words)) &&
      (reads_out < RD_OUT_W'(DMA_RD_OUTSTANDING)) && (!ar_valid || ar_ready) && info_in_ready;
  assign req_finish = (issue && seg.final_read) || (job_push && job_ready && (req_unsup || req_zero));
  assign load = head_valid && !contained && (!req_valid || req_finish);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid    <= 1'b0;
      req_job_done <= 1'b0;
    end else if (contained || release_pulse) begin
      req_valid    <= 1'b0;
      req_job_done <= 1'b0;
    end else begin
      if (load) begin
        req_valid    <= 1'b1;
        req_job_done <= 1'b0;
      end else if (req_finish) begin
        req_valid <= 1'b0;
      end
      if (job_push && job_ready && !load) begin
        req_job_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      head_job_q    <= head_job;
      req_unsup     <= head.unsup;
      req_zero      <= head_job.zero;
      req_page      <= head.addr[ADDR_W-1:PAGE_W];
      req_cur       <= {1'b0, head_job.start};
      req_end       <= head_end;
      req_wr_fence  <= head.wr_fence;
      req_msi_fence <= head.msi_fence;
    end else if (issue) begin
      req_cur <= seg.stop;
    end
  end

  // Buffer space, reserved per AXI read and freed as completions leave
  always_ff @(posedge clk) begin
    if (!rst_n || contained || release_pulse) begin
      alloc_ptr  <= '0;
      free_words <= CBUF_CNT_W'(CBUF_WORDS);
    end else begin
      if (issue) begin
        alloc_ptr <= alloc_ptr + CBUF_PTR_W'(seg_words);
      end
      free_words <= free_words - (issue ? CBUF_CNT_W'(seg_words) : '0) + CBUF_CNT_W'(buf_free);
    end
  end

  // AR register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_loaded <= 1'b0;
      ar_fresh  <= 1'b0;
      ar_addr   <= '0;
      ar_len    <= '0;
    end else if (issue) begin
      ar_loaded <= 1'b1;
      ar_fresh  <= 1'b1;
      ar_addr   <= {req_page, req_cur[PAGE_W-1:5], 5'b00000};
      ar_len    <= seg.len;
    end else begin
      ar_fresh <= 1'b0;
      if (ar_ready || ar_cancel) begin
        ar_loaded <= 1'b0;
      end
    end
  end

  // Withhold an AR loaded in the trigger cycle
  // The read was issued before the contained flag rose, and it is dropped in its first cycle
  // instead of being offered, because no host read may start in containment. Taking the trigger
  // itself into the issue would lengthen the receive input path. The dropped read's entry stays
  // at the tail of the placement queue, where no read data reaches it, until the release flushes
  // the queue.
  assign ar_cancel = ar_loaded && ar_fresh && contained;
  assign ar_valid  = ar_loaded && !ar_cancel;

  // Reads issued and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + RD_OUT_W'(issue) - RD_OUT_W'(read_return) - RD_OUT_W'(ar_cancel);
    end
  end

  // Placement of every AXI read in the buffer
  odr_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(DMA_RD_OUTSTANDING)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (release_pulse),
      .in_valid (issue),
      .in_ready (info_in_ready),
      .in_data  ({alloc_ptr, req_cur[5], seg.final_read, req_cur[PAGE_W-1:5]}),
      .out_valid(info_valid),
      .out_ready(read_return),
      .out_data (info),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {info_word, info_half, info_final, info_addr} = info;

  assign idle = !ar_loaded && (reads_out == '0);

endmodule
