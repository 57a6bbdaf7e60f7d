// CplD walk of each request

module odr_rx_cpld_walk
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic         [SIZE_CODE_W-1:0] mps,
    input  logic                           rcb128,
    input  logic         [SIZE_CODE_W-1:0] cpl_boundary,
    input  logic                           contained,
    input  logic                           release_pulse,
    // Requests and their read data status
    input  logic                           job_push,
    input  rx_job_t                        job_in,
    output logic                           job_ready,
    input  logic                           done_valid,
    input  rx_done_t                       done,
    output logic                           done_ready,
    // Completions for the former
    output logic                           fmt_valid,
    output rx_cpl_fmt_t                    fmt_head,
    input  logic                           fmt_pop,
    // Buffer words of each completion
    output logic                           read_valid,
    output rx_cpl_read_t                   read_head,
    input  logic                           read_pop,
    output logic         [REQ_WORDS_W-1:0] abort_words
);

  localparam int JOB_W = $bits(rx_job_t);
  localparam int JOB_LOW_W = JOB_W / 2;
  localparam int JOB_HIGH_W = JOB_W - JOB_LOW_W;

  // Completion boundary
  logic         [            3:0] wanted_log2;
  logic         [            3:0] floor_log2;
  logic         [            3:0] ceiling_log2;
  logic         [            3:0] boundary_log2;
  logic         [    BYTES_W-1:0] boundary_mask;
  logic         [    BYTES_W-1:0] boundary_bytes;

  // Job walk
  logic                           flush;
  logic                           job_valid;
  logic                           job_pop;
  rx_job_t                        job;
  logic         [      JOB_W-1:0] job_in_bits;
  logic         [  JOB_LOW_W-1:0] job_low;
  logic         [ JOB_HIGH_W-1:0] job_high;
  logic                           job_low_ready;
  logic                           job_high_ready;
  logic                           job_low_valid;
  logic                           job_high_valid;
  logic                           walk;
  logic         [    BYTES_W-1:0] walk_cur;
  logic         [    BYTES_W-1:0] walk_end;
  logic         [ CBUF_PTR_W-1:0] walk_word;
  logic                           walk_err;
  logic         [     PAGE_W-1:0] walk_err_addr;
  logic                           start;
  logic                           step;
  logic         [    BYTES_W-1:0] next_edge;
  logic                           end_hit;
  // The low bits of the last byte and the top bit of a full 4 KB byte count are not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic         [    BYTES_W-1:0] cpl_last;
  logic         [    BYTES_W-1:0] remaining;
  // verilator lint_on UNUSEDSIGNAL
  logic                           cpl_abort;
  logic                           walk_final;
  logic         [REQ_WORDS_W-1:0] cpl_words;
  logic         [REQ_WORDS_W-1:0] rest_words;
  rx_cpl_fmt_t                    fmt_new;
  rx_cpl_read_t                   read_new;
  logic                           fmt_in_ready;
  logic                           read_in_ready;
  logic                           read_push;

  assign flush = contained || release_pulse;

  // Clamp the completion boundary to the RCB and the Max Payload Size
  assign wanted_log2 = 4'd6 + 4'(cpl_boundary);
  assign floor_log2 = rcb128 ? 4'd7 : 4'd6;
  assign ceiling_log2 = 4'd7 + 4'((mps > MPS_4096) ? MPS_4096 : mps);

  always_comb begin
    boundary_log2 = wanted_log2;
    if (boundary_log2 < floor_log2) begin
      boundary_log2 = floor_log2;
    end
    if (boundary_log2 > ceiling_log2) begin
      boundary_log2 = ceiling_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_mask  <= BYTES_W'(63);
      boundary_bytes <= BYTES_W'(64);
    end else begin
      boundary_mask  <= (BYTES_W'(1) << boundary_log2) - 1'b1;
      boundary_bytes <= BYTES_W'(1) << boundary_log2;
    end
  end

  // Requests in MRd order
  // The queue is held in two column banks, because one array of 64 requests would exceed the
  // 4,096 bits that synthesis keeps in flops.
  assign job_in_bits = job_in;
  assign job_ready   = job_low_ready && job_high_ready;
  assign job_valid   = job_low_valid && job_high_valid;
  assign job         = {job_high, job_low};

  odr_fifo #(
      .WIDTH(JOB_LOW_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_low (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (job_push),
      .in_ready (job_low_ready),
      .in_data  (job_in_bits[JOB_LOW_W-1:0]),
      .out_valid(job_low_valid),
      .out_ready(job_pop),
      .out_data (job_low),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  odr_fifo #(
      .WIDTH(JOB_HIGH_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_high (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (job_push),
      .in_ready (job_high_ready),
      .in_data  (job_in_bits[JOB_W-1:JOB_LOW_W]),
      .out_valid(job_high_valid),
      .out_ready(job_pop),
      .out_data (job_high),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Start a job once its read data is in the buffer
  assign start = !walk && job_valid && !flush && (job.unsup || job.zero || done_valid);
  assign done_ready = start && !job.unsup && !job.zero;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walk <= 1'b0;
    end else if (start) begin
      walk <= 1'b1;
    end else if (job_pop) begin
      walk <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      walk_cur      <= {1'b0, job.start};
      next_edge     <= ({1'b0, job.start} | boundary_mask) + 1'b1;
      walk_end      <= {1'b0, job.start} + job.bytes;
      walk_word     <= job.first_word;
      walk_err      <= done_ready && done.err;
      walk_err_addr <= done.err_addr;
    end else if (step && !walk_final) begin
      walk_cur  <= next_edge;
      next_edge <= next_edge + boundary_bytes;
      walk_word <= walk_word + CBUF_PTR_W'(cpl_words);
    end
  end

  // Split at the next completion boundary or the request end. The next boundary is kept in a
  // register and both ends are decremented in parallel, to keep one subtract after the compare.
  assign end_hit = (next_edge >= walk_end);
  assign cpl_last = end_hit ? walk_end - 1'b1 : next_edge - 1'b1;
  assign remaining = walk_end - walk_cur;
  assign cpl_words = REQ_WORDS_W'(cpl_last[BYTES_W-1:LINE_OFF_W]) -
      REQ_WORDS_W'(walk_cur[BYTES_W-1:LINE_OFF_W]) + REQ_WORDS_W'(1);
  assign rest_words = REQ_WORDS_W'(((walk_end - 1'b1) >> LINE_OFF_W) - (walk_cur >> LINE_OFF_W)) +
      REQ_WORDS_W'(1);
  assign cpl_abort = walk_err && (cpl_last >= {1'b0, walk_err_addr});
  assign walk_final = job.unsup || job.zero || cpl_abort || end_hit;

  always_comb begin
    fmt_new = '{
        has_data: 1'b1,
        status: CPL_SC,
        byte_count: remaining[11:0],
        lower_addr: walk_cur[6:0],
        length: 11'(cpl_last[BYTES_W-1:2] - walk_cur[BYTES_W-1:2]) + 11'd1,
        halves: 8'(cpl_last[BYTES_W-1:5] - walk_cur[BYTES_W-1:5]) + 8'd1,
        start_lane: walk_cur[4:2],
        requester_id: job.requester_id,
        tag: job.tag,
        tc: job.tc,
        attr: job.attr
    };
    if (job.unsup) begin
      fmt_new.has_data   = 1'b0;
      fmt_new.status     = CPL_UR;
      fmt_new.byte_count = 12'd4;
      fmt_new.lower_addr = '0;
      fmt_new.length     = '0;
      fmt_new.halves     = '0;
    end else if (job.zero) begin
      fmt_new.byte_count = 12'd1;
      fmt_new.length     = 11'd1;
      fmt_new.halves     = '0;
    end else if (cpl_abort) begin
      fmt_new.has_data = 1'b0;
      fmt_new.status   = CPL_CA;
      fmt_new.length   = '0;
      fmt_new.halves   = '0;
    end
  end

  assign read_new = '{
          first_word: walk_word,
          first_half: walk_cur[5],
          last_half: cpl_last[5],
          words: cpl_words
      };

  assign read_push = !job.unsup && !job.zero && !cpl_abort;
  assign step = walk && fmt_in_ready && (read_in_ready || !read_push);
  assign job_pop = step && walk_final;

  // Free the words that an aborted request never reads
  assign abort_words = (step && cpl_abort) ? rest_words : '0;

  odr_fifo #(
      .WIDTH($bits(rx_cpl_fmt_t)),
      .DEPTH(4)
  ) u_fmt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (step),
      .in_ready (fmt_in_ready),
      .in_data  (fmt_new),
      .out_valid(fmt_valid),
      .out_ready(fmt_pop),
      .out_data (fmt_head),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  odr_fifo #(
      .WIDTH($bits(rx_cpl_read_t)),
      .DEPTH(4)
  ) u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (step && read_push),
      .in_ready (read_in_ready),
      .in_data  (read_new),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data (read_head),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

endmodule
