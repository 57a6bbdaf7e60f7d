// CplD formation

module odr_rx_cpld
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic          [          15:0] completer_id,
    input  logic          [           2:0] mps,
    input  logic                           rcb128,
    input  logic          [           2:0] cpl_boundary,
    input  logic                           contained,
    input  logic                           release_pulse,
    input  logic                           job_push,
    input  rx_job_t                        job_in,
    output logic                           job_ready,
    input  logic                           done_valid,
    input  rx_done_t                       done,
    output logic                           done_ready,
    output logic                           buf_read,
    output logic          [CBUF_PTR_W-1:0] buf_read_word,
    input  logic                           buf_read_slot,
    input  logic          [    LINE_W-1:0] buf_rdata,
    output logic          [           6:0] buf_free,
           odr_tlp_if.src                  cpl_tlp
);

  // One completion as the former sees it
  typedef struct packed {
    logic        has_data;
    logic [2:0]  status;
    logic [11:0] byte_count;
    logic [6:0]  lower_addr;
    logic [10:0] length;
    logic [7:0]  halves;
    logic [2:0]  start_lane;
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [2:0]  tc;
    logic [2:0]  attr;
  } fmt_desc_t;

  // The buffer words of one completion
  typedef struct packed {
    logic [CBUF_PTR_W-1:0] first_word;
    logic                  first_half;
    logic                  last_half;
    logic [6:0]            words;
  } read_desc_t;

  localparam int WORD_DEPTH = 4;
  localparam int WORD_CNT_W = $clog2(WORD_DEPTH + 1);
  localparam int WORD_ENTRY_W = 2 + LINE_W;
  localparam int OUT_W = DATA_W + 2 + DW_IDX_W;
  localparam int JOB_W = $bits(rx_job_t);
  localparam int JOB_LOW_W = JOB_W / 2;
  localparam int JOB_HIGH_W = JOB_W - JOB_LOW_W;

  // Completion boundary
  logic         [             3:0] wanted_log2;
  logic         [             3:0] floor_log2;
  logic         [             3:0] ceiling_log2;
  logic         [             3:0] boundary_log2;
  logic         [     BYTES_W-1:0] boundary_mask;
  logic         [     BYTES_W-1:0] boundary_bytes;

  // Job walk
  logic                            flush;
  logic                            job_valid;
  logic                            job_pop;
  rx_job_t                         job;
  logic         [       JOB_W-1:0] job_in_bits;
  logic         [   JOB_LOW_W-1:0] job_low;
  logic         [  JOB_HIGH_W-1:0] job_high;
  logic                            job_low_ready;
  logic                            job_high_ready;
  logic                            job_low_valid;
  logic                            job_high_valid;
  logic                            walk;
  logic         [     BYTES_W-1:0] walk_cur;
  logic         [     BYTES_W-1:0] walk_end;
  logic         [  CBUF_PTR_W-1:0] walk_word;
  logic                            walk_err;
  logic         [      PAGE_W-1:0] walk_err_addr;
  logic                            start;
  logic                            step;
  logic         [     BYTES_W-1:0] next_edge;
  logic                            end_hit;
  // The low bits of the last byte and the top bit of a full 4 KB byte count are not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic         [     BYTES_W-1:0] cpl_last;
  logic         [     BYTES_W-1:0] remaining;
  // verilator lint_on UNUSEDSIGNAL
  logic                            cpl_abort;
  logic                            walk_final;
  logic         [             6:0] cpl_words;
  logic         [             6:0] rest_words;
  fmt_desc_t                       fmt_new;
  read_desc_t                      read_new;
  logic                            fmt_in_ready;
  logic                            read_in_ready;
  logic                            read_push;

  // Buffer reads
  logic                            read_valid;
  read_desc_t                      read_head;
  logic                            read_pop;
  logic         [             6:0] read_done_words;
  logic                            read_issue;
  logic                            read_first;
  logic                            read_last;
  logic                            read_pending;
  logic         [             1:0] read_pending_halves;
  logic                            word_valid;
  logic         [WORD_ENTRY_W-1:0] word_head;
  logic                            word_pop;
  logic         [  WORD_CNT_W-1:0] word_count;
  logic                            word_has_low;
  logic                            word_has_high;
  logic         [      LINE_W-1:0] word_data;

  // Former
  logic                            fmt_valid;
  fmt_desc_t                       fmt_head;
  logic                            fmt_pop;
  logic                            active;
  fmt_desc_t                       cur;
  logic         [             7:0] beats_left;
  logic         [             7:0] halves_left;
  logic                            pre;
  logic                            first_beat;
  logic         [             7:0] cur_beats;
  logic         [             7:0] cur_halves;
  logic                            cur_pre;
  logic                            cur_first;
  // The half count of a starting completion is read from the descriptor directly.
  // verilator lint_off UNUSEDSIGNAL
  fmt_desc_t                       desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                            high_next;
  logic         [      DATA_W-1:0] half;
  logic                            need_half;
  logic                            go;
  logic                            emit;
  logic                            use_half;
  logic         [    DW_IDX_W-1:0] shift;
  logic         [      DATA_W-1:0] rotated;
  logic         [      DATA_W-1:0] beat_data;
  logic         [    DW_IDX_W-1:0] eop_dw;
  logic                            last_beat;
  tlp_dw0_t                        hdr_dw0;
  tlp_cpl_dw1_t                    hdr_dw1;
  tlp_cpl_dw2_t                    hdr_dw2;
  logic                            out_in_ready;
  logic                            out_valid;
  logic         [       OUT_W-1:0] out_data;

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
  assign cpl_words = 7'(cpl_last[BYTES_W-1:6]) - 7'(walk_cur[BYTES_W-1:6]) + 7'd1;
  assign rest_words = 7'(((walk_end - 1'b1) >> 6) - (walk_cur >> 6)) + 7'd1;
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
  assign buf_free = (read_issue ? 7'd1 : 7'd0) + ((step && cpl_abort) ? rest_words : 7'd0);

  odr_fifo #(
      .WIDTH($bits(fmt_desc_t)),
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
      .WIDTH($bits(read_desc_t)),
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

  // Read one word in each read slot while the word queue has room
  assign read_first = (read_done_words == '0);
  assign read_last = (read_done_words + 1'b1 == read_head.words);
  assign read_issue = read_valid && buf_read_slot && !flush &&
      ((word_count + WORD_CNT_W'(read_pending)) < WORD_CNT_W'(WORD_DEPTH));
  assign read_pop = read_issue && read_last;
  assign buf_read = read_issue;
  assign buf_read_word = read_head.first_word + CBUF_PTR_W'(read_done_words);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_done_words     <= '0;
      read_pending        <= 1'b0;
      read_pending_halves <= '0;
    end else begin
      if (read_issue) begin
        read_done_words <= read_last ? '0 : read_done_words + 1'b1;
      end
      read_pending <= read_issue;
      read_pending_halves <= {
        !(read_last && !read_head.last_half), !(read_first && read_head.first_half)
      };
    end
  end

  odr_fifo #(
      .WIDTH(WORD_ENTRY_W),
      .DEPTH(WORD_DEPTH)
  ) u_word (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (read_pending),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  ({read_pending_halves, buf_rdata}),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word_head),
      .count    (word_count)
  );

  assign {word_has_high, word_has_low, word_data} = word_head;
  assign half = (high_next || !word_has_low) ? word_data[LINE_W-1-:DATA_W] : word_data[DATA_W-1:0];

  // Current completion, taken from the descriptor as it starts
  assign desc = active ? cur : fmt_head;
  assign cur_first = !active;
  assign cur_halves = active ? halves_left : fmt_head.halves;
  assign cur_beats = active ? beats_left : 8'((11'd3 + fmt_head.length + 11'd7) >> 3);
  assign cur_pre = active ? pre : (fmt_head.halves != '0) && (fmt_head.start_lane > 3'd3);

  // Stop at a TLP boundary in containment, and end a TLP in progress with zero data
  assign need_half = !contained && (cur_halves != '0);
  assign go = out_in_ready && (active || (fmt_valid && !contained)) && (!need_half || word_valid);
  assign use_half = go && need_half;
  assign emit = go && !cur_pre;
  assign last_beat = emit && (cur_beats == 8'd1);
  assign fmt_pop = go && !active;
  assign word_pop = use_half && (high_next || !word_has_low || !word_has_high);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      high_next <= 1'b0;
    end else if (use_half) begin
      high_next <= !word_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || release_pulse) begin
      active      <= 1'b0;
      first_beat  <= 1'b0;
      pre         <= 1'b0;
      beats_left  <= '0;
      halves_left <= '0;
    end else if (go) begin
      active      <= !last_beat;
      first_beat  <= cur_pre;
      pre         <= 1'b0;
      beats_left  <= cur_beats - 8'(emit);
      halves_left <= cur_halves - 8'(use_half);
    end
  end

  always_ff @(posedge clk) begin
    if (fmt_pop) begin
      cur <= fmt_head;
    end
  end

  // Move payload DW0 to lane 3, behind the header
  assign shift = 3'd3 - desc.start_lane;

  odr_dw_rotate u_rotate (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift       (shift),
      .cur         (need_half ? half : '0),
      .step        (use_half),
      .preload     (1'b0),
      .preload_data('0),
      .out         (rotated)
  );

  // Completion header
  assign hdr_dw0 = '{
          fmt: desc.has_data ? FMT_3DW_DATA : FMT_3DW_NODATA,
          typ: TYPE_CPL,
          t9: 1'b0,
          tc: desc.tc,
          t8: 1'b0,
          attr2: desc.attr[2],
          ln: 1'b0,
          th: 1'b0,
          td: 1'b0,
          ep: 1'b0,
          attr: desc.attr[1:0],
          at: 2'b00,
          length: desc.length[9:0]
      };
  assign hdr_dw1 = '{
          completer_id: completer_id,
          status: desc.status,
          bcm: 1'b0,
          byte_count: desc.byte_count
      };
  assign hdr_dw2 = '{
          requester_id: desc.requester_id,
          tag: desc.tag,
          rsvd: 1'b0,
          lower_addr: desc.lower_addr
      };

  assign eop_dw = desc.has_data ? DW_IDX_W'(desc.length + 11'd2) : DW_IDX_W'(2);

  always_comb begin
    beat_data = (desc.has_data && !contained) ? rotated : '0;
    if (cur_first || first_beat) begin
      beat_data[95:0] = {hdr_dw2, hdr_dw1, hdr_dw0};
    end
    if (last_beat) begin
      for (int lane = 0; lane < DW_PER_BEAT; lane++) begin
        if (DW_IDX_W'(lane) > eop_dw) begin
          beat_data[32*lane+:32] = '0;
        end
      end
    end
  end

  // Output register
  odr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (release_pulse),
      .in_valid (emit),
      .in_ready (out_in_ready),
      .in_data  ({beat_data, cur_first || first_beat, last_beat, eop_dw}),
      .out_valid(out_valid),
      .out_ready(cpl_tlp.ready),
      .out_data (out_data),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign cpl_tlp.valid = out_valid;
  assign {cpl_tlp.data, cpl_tlp.sop, cpl_tlp.eop, cpl_tlp.eop_dw} = out_data;
  assign cpl_tlp.sop_pos = 1'b0;
  assign cpl_tlp.nullify = 1'b0;

endmodule
