// DMA read engine

module odr_rx_rd
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      link_up,
    input  logic                      contained,
    input  logic                      release_pulse,
    // Receive queue
    input  logic     [           1:0] np_push,
    input  rx_np_t   [           1:0] np_entry,
    output logic     [           1:0] np_room,
    input  logic     [           1:0] np_drop,
    output logic                      np_release,
    // Upstream fence
    input  logic     [UP_FENCE_W-1:0] bresp_count,
    input  logic     [UP_FENCE_W-1:0] msi_count,
    // AXI read channels
    output logic                      ar_valid,
    input  logic                      ar_ready,
    output logic     [    ADDR_W-1:0] ar_addr,
    output logic     [ AXI_LEN_W-1:0] ar_len,
    input  logic                      r_valid,
    output logic                      r_ready,
    input  logic     [    DATA_W-1:0] r_data,
    input  logic     [           1:0] r_resp,
    input  logic                      r_last,
    // Requests and read data for CplD formation
    output logic                      job_push,
    output rx_job_t                   job,
    input  logic                      job_ready,
    output logic                      done_valid,
    output rx_done_t                  done,
    input  logic                      done_ready,
    input  logic                      buf_read,
    input  logic     [CBUF_PTR_W-1:0] buf_read_word,
    output logic                      buf_read_slot,
    output logic     [    LINE_W-1:0] buf_rdata,
    input  logic     [           6:0] buf_free,
    output logic                      idle,
    output logic                      err_axi_resp
);

  localparam int INFO_W = CBUF_PTR_W + 2 + (PAGE_W - 5);
  localparam int WQ_DEPTH = 4;
  localparam int WQ_W = CBUF_PTR_W + LINE_W + 2 + PAGE_W;
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  // One AXI read, up to the next 256-byte boundary
  typedef struct packed {
    logic [BYTES_W-1:0]   stop;
    logic [2:0]           words;
    logic                 final_read;
    logic [AXI_LEN_W-1:0] len;
  } seg_plan_t;

  // Receive queue
  logic                       head_valid;
  logic                       head_pop;
  rx_np_t                     head;
  logic      [  NP_CNT_W-1:0] np_count;
  logic      [  NP_CNT_W-1:0] stale;
  logic                       stale_pop;
  logic      [           2:0] release_inc;
  logic      [           5:0] release_pending;
  logic      [           5:0] release_total;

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
  rx_job_t                    head_job;
  rx_job_t                    head_job_q;
  logic      [   BYTES_W-1:0] head_end;
  logic                       load;
  logic      [UP_FENCE_W-1:0] wr_gap;
  logic      [UP_FENCE_W-1:0] msi_gap;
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

  // Read data return
  logic                       info_in_ready;
  // Read data arrives only for reads in the queue, and RREADY keeps room for its word.
  // verilator lint_off UNUSEDSIGNAL
  logic                       info_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic      [    INFO_W-1:0] info;
  logic      [CBUF_PTR_W-1:0] info_word;
  logic                       info_half;
  logic                       info_final;
  logic      [    PAGE_W-1:5] info_addr;
  logic                       r_fire;
  logic                       r_first;
  logic      [CBUF_PTR_W-1:0] r_word_next;
  logic                       r_half_next;
  logic      [    PAGE_W-1:5] r_addr_next;
  logic      [CBUF_PTR_W-1:0] r_word;
  logic                       r_half;
  logic      [    PAGE_W-1:5] r_addr;
  logic                       r_bad;
  logic                       req_err;
  logic      [    PAGE_W-1:0] req_err_addr;
  logic      [    DATA_W-1:0] low_half;
  logic                       wq_push;
  // verilator lint_off UNUSEDSIGNAL
  logic                       wq_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                       wq_valid;
  logic                       wq_pop;
  logic      [      WQ_W-1:0] wq_in;
  logic      [      WQ_W-1:0] wq_out;
  logic      [  WQ_CNT_W-1:0] wq_count;
  logic      [CBUF_PTR_W-1:0] wq_word;
  logic      [    LINE_W-1:0] wq_data;
  logic                       wq_done;
  logic                       wq_err;
  logic      [    PAGE_W-1:0] wq_err_addr;
  logic                       done_in_ready;

  // Completion buffer port
  logic                       write_slot;
  logic                       ram_ce;
  logic                       ram_we;
  logic      [CBUF_PTR_W-1:0] ram_addr;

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

  // Receive queue
  odr_rx_fifo2 #(
      .WIDTH($bits(rx_np_t)),
      .DEPTH(RX_NP_DEPTH)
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
      .count    (np_count)
  );

  // Discard queued requests one per cycle in containment
  assign head_pop = head_valid && (contained || load);

  // Give no credit back for requests received before the link went down
  assign stale_pop = head_pop && (stale != '0);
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
      end else if (stale_pop) begin
        stale <= stale - 1'b1;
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
  assign wr_gap = bresp_count - req_wr_fence;
  assign msi_gap = msi_count - req_msi_fence;
  assign fence_ok = !wr_gap[UP_FENCE_W-1] && !msi_gap[UP_FENCE_W-1];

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
      ar_valid <= 1'b0;
      ar_addr  <= '0;
      ar_len   <= '0;
    end else if (issue) begin
      ar_valid <= 1'b1;
      ar_addr  <= {req_page, req_cur[PAGE_W-1:5], 5'b00000};
      ar_len   <= seg.len;
    end else if (ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

  // Reads issued and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + RD_OUT_W'(issue) - RD_OUT_W'(r_fire && r_last);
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
      .out_ready(r_fire && r_last),
      .out_data (info),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {info_word, info_half, info_final, info_addr} = info;

  // Place each R beat in its half of a 64-byte word
  assign r_fire = r_valid && r_ready;
  assign r_word = r_first ? info_word : r_word_next;
  assign r_half = r_first ? info_half : r_half_next;
  assign r_addr = r_first ? info_addr : r_addr_next;
  assign r_bad = (r_resp != AXI_OKAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_first      <= 1'b1;
      r_word_next  <= '0;
      r_half_next  <= 1'b0;
      r_addr_next  <= '0;
      req_err      <= 1'b0;
      req_err_addr <= '0;
      err_axi_resp <= 1'b0;
    end else begin
      err_axi_resp <= r_fire && r_bad;
      if (r_fire) begin
        r_first     <= r_last;
        r_word_next <= r_word + CBUF_PTR_W'(r_half);
        r_half_next <= !r_half;
        r_addr_next <= r_addr + 1'b1;
        if (r_last && info_final) begin
          req_err <= 1'b0;
        end else if (r_bad && !req_err) begin
          req_err      <= 1'b1;
          req_err_addr <= {r_addr, 5'b00000};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire && !r_half) begin
      low_half <= r_data;
    end
  end

  // Words waiting for the write slot
  assign wq_push = r_fire && (r_half || r_last) && !contained;
  assign wq_in = {
    r_word,
    r_half ? {r_data, low_half} : {r_data, r_data},
    r_last && info_final,
    req_err || r_bad,
    req_err ? req_err_addr : {r_addr, 5'b00000}
  };

  odr_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (contained || release_pulse),
      .in_valid (wq_push),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_out),
      .count    (wq_count)
  );

  assign {wq_word, wq_data, wq_done, wq_err, wq_err_addr} = wq_out;

  // Registered RREADY, high when the queue has room for the next beat's word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
    end else begin
      r_ready <= (wq_count + WQ_CNT_W'(wq_push) - WQ_CNT_W'(wq_pop)) < WQ_CNT_W'(WQ_DEPTH);
    end
  end

  // Alternate write and read slots on the single-port buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= 1'b0;
    end else begin
      write_slot <= !write_slot;
    end
  end

  assign wq_pop = write_slot && wq_valid && done_in_ready;
  assign buf_read_slot = !write_slot;
  assign ram_ce = wq_pop || (buf_read && !write_slot);
  assign ram_we = write_slot;
  assign ram_addr = write_slot ? wq_word : buf_read_word;

  odr_spram #(
      .DEPTH(CBUF_WORDS),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wq_data),
      .rdata(buf_rdata)
  );

  // Requests whose read data is all in the buffer
  odr_fifo #(
      .WIDTH($bits(rx_done_t)),
      .DEPTH(JOB_DEPTH)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (contained || release_pulse),
      .in_valid (wq_pop && wq_done),
      .in_ready (done_in_ready),
      .in_data  ({wq_err, wq_err_addr}),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign idle = !ar_valid && (reads_out == '0);

endmodule
