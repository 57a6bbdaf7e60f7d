// Reassembly buffer and segment read-out

module odr_cpl_rdout
  import odr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      contained,
    input  logic                      err_all_ones,
    // Selected segments
    input  logic                      sel_valid,
    input  logic      [TAG_IDX_W-1:0] sel_tag,
    output logic                      sel_ready,
    output logic      [TAG_IDX_W-1:0] look_tag,
    input  rd_shape_t                 look_shape,
    input  logic                      look_failed,
    // Completion words
    input  logic                      wq_valid,
    input  logic                      wq_urgent,
    input  logic                      wq_word,
    input  logic      [          7:0] wq_addr,
    input  logic      [   LINE_W-1:0] wq_data,
    output logic                      wq_ready,
    // R beats
    output logic                      beat_valid,
    input  logic                      beat_ready,
    output logic      [   DATA_W-1:0] beat_data,
    output logic      [          1:0] beat_resp,
    output logic                      beat_last,
    output logic                      beat_rlast,
    // Tag returned with its last beat
    output logic                      free_valid,
    output logic      [TAG_IDX_W-1:0] free_idx
);

  // The word queue has room by the read credit, so its own ready is left open
  // verilator lint_off PINCONNECTEMPTY

  localparam int SEL_DEPTH = 2;
  localparam int WORD_DEPTH = 5;
  localparam int PARK_DEPTH = WORD_DEPTH - 1;
  localparam int BEAT_DEPTH = 4;
  localparam int BEAT_W = DATA_W + 2 + 1 + 1 + TAG_IDX_W;
  localparam int WORD_CNT_W = $clog2(WORD_DEPTH + 1);

  // Selection queue and lookup
  logic                       pick_valid;
  logic                       load_valid_q;
  logic      [ TAG_IDX_W-1:0] load_tag_q;
  rd_shape_t                  load_shape_q;
  logic                       load_failed_q;
  logic                       load_take;

  // Word fetch
  logic      [           7:0] look_bytes;
  // Only the word index of the last beat's address is kept
  // verilator lint_off UNUSEDSIGNAL
  logic      [           7:0] look_last_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic      [           1:0] load_word_q;
  logic      [           1:0] load_last_word_q;
  logic                       load_fetched_q;
  logic                       load_done;
  logic                       read_wait_q;
  logic      [WORD_CNT_W-1:0] word_count;
  logic                       word_room;
  logic                       read_req;

  // Fetched segments waiting for the generator
  logic                       load_ready;
  logic                       load_direct;
  logic                       park_push;
  logic                       park_room;
  logic                       park_valid;
  logic      [ TAG_IDX_W-1:0] park_tag;
  rd_shape_t                  park_shape;
  logic                       park_failed;

  // Beat generator
  logic                       gen_free;
  logic                       gen_take;
  logic                       gen_valid_q;
  logic      [ TAG_IDX_W-1:0] gen_tag_q;
  logic                       gen_failed_q;
  logic      [           7:0] gen_addr_q;
  logic      [           2:0] gen_size_q;
  logic      [           7:0] gen_left_q;
  logic                       gen_rlast_q;
  logic      [           7:0] size_bytes;
  logic      [           7:0] next_addr;
  logic                       beat_room;
  logic                       issue;
  logic                       issue_last;
  logic                       word_pop;

  // RAM
  logic                       prefer_read_q;
  logic                       write_go;
  logic                       stage_word_q;
  logic      [           7:0] stage_addr_q;
  logic      [    LINE_W-1:0] stage_data_q;
  logic                       read_go;
  logic                       ram_ce;
  logic      [           7:0] ram_addr;
  logic      [    LINE_W-1:0] ram_rdata;

  // Beat data
  logic                       word_stored;
  logic      [    LINE_W-1:0] queue_word;
  logic      [    LINE_W-1:0] word;
  logic      [    DATA_W-1:0] push_data;
  logic      [    BEAT_W-1:0] beat_entry;

  // Beat queue output
  logic      [    DATA_W-1:0] fail_data;
  logic      [           1:0] fail_resp;
  logic      [    DATA_W-1:0] queue_data;
  logic      [           1:0] queue_resp;

  // Queue selected tags
  odr_fifo #(
      .WIDTH(TAG_IDX_W),
      .DEPTH(SEL_DEPTH)
  ) u_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (sel_valid),
      .in_ready (sel_ready),
      .in_data  (sel_tag),
      .out_valid(pick_valid),
      .out_ready(pick_valid && (!load_valid_q || load_take)),
      .out_data (look_tag),
      .count    ()
  );

  // Read the segment's shape one segment ahead
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      load_valid_q <= 1'b0;
    end else if (!load_valid_q || load_take) begin
      load_valid_q <= pick_valid;
    end
  end

  // Find the 64-byte word that holds the segment's last beat
  assign look_bytes = 8'd1 << look_shape.size;
  assign look_last_addr = (look_shape.addr & ~(look_bytes - 1'b1)) +
      (look_shape.beats_m1 << look_shape.size);

  // Fetch every word of the loaded segment before it moves on
  // A segment enters the generator only once its last word has been read, so its beats never
  // wait for a RAM slot and completion writes can take any slot in between. A failed segment
  // reads nothing.
  always_ff @(posedge clk) begin
    if (!load_valid_q || load_take) begin
      load_tag_q       <= look_tag;
      load_shape_q     <= look_shape;
      load_failed_q    <= look_failed;
      load_word_q      <= look_shape.addr[7:6];
      load_last_word_q <= look_last_addr[7:6];
      load_fetched_q   <= look_failed;
    end else if (read_go) begin
      load_word_q <= load_word_q + 1'b1;
      if (load_word_q == load_last_word_q) begin
        load_fetched_q <= 1'b1;
      end
    end
  end

  assign word_room = (32'(word_count) + 32'(read_wait_q)) < WORD_DEPTH;
  assign read_req = load_valid_q && !load_fetched_q && word_room;
  assign load_done = load_fetched_q || (read_go && (load_word_q == load_last_word_q));
  assign load_ready = load_valid_q && load_done;
  assign load_take = load_direct || park_push;

  // Park fetched segments while the generator is busy
  // The load stage then fetches ahead during the current segment's beats, so that a segment of
  // three or four words behind short ones has all its words when the generator reaches it. Every
  // parked segment but a failed one holds a word in the word queue, so with one entry fewer the
  // park queue leaves the word queue to bound the lead.
  assign gen_free    = !gen_valid_q || issue_last;
  assign load_direct = load_ready && !park_valid && gen_free;
  assign park_push   = load_ready && !load_direct && park_room;
  assign gen_take    = gen_free && (park_valid || load_ready);

  odr_fifo #(
      .WIDTH(TAG_IDX_W + 1 + $bits(rd_shape_t)),
      .DEPTH(PARK_DEPTH)
  ) u_park (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (park_push),
      .in_ready (park_room),
      .in_data  ({load_tag_q, load_failed_q, load_shape_q}),
      .out_valid(park_valid),
      .out_ready(park_valid && gen_free),
      .out_data ({park_tag, park_failed, park_shape}),
      .count    ()
  );

  // Issue one beat per cycle while the beat queue has room
  assign size_bytes = 8'd1 << gen_size_q;
  assign next_addr = (gen_addr_q & ~(size_bytes - 1'b1)) + size_bytes;
  assign issue = gen_valid_q && beat_room;
  assign issue_last = issue && (gen_left_q == '0);
  assign word_pop = issue && !gen_failed_q &&
      ((gen_left_q == '0) || (next_addr[7:6] != gen_addr_q[7:6]));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gen_valid_q <= 1'b0;
    end else if (gen_take) begin
      gen_valid_q <= 1'b1;
    end else if (issue_last) begin
      gen_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_take && park_valid) begin
      gen_tag_q    <= park_tag;
      gen_failed_q <= park_failed;
      gen_addr_q   <= park_shape.addr;
      gen_size_q   <= park_shape.size;
      gen_left_q   <= park_shape.beats_m1;
      gen_rlast_q  <= park_shape.rlast;
    end else if (gen_take) begin
      gen_tag_q    <= load_tag_q;
      gen_failed_q <= load_failed_q;
      gen_addr_q   <= load_shape_q.addr;
      gen_size_q   <= load_shape_q.size;
      gen_left_q   <= load_shape_q.beats_m1;
      gen_rlast_q  <= load_shape_q.rlast;
    end else if (issue) begin
      gen_addr_q <= next_addr;
      gen_left_q <= gen_left_q - 1'b1;
    end
  end

  // Share the RAM, alternating priority and favouring writes when their queue fills
  // A word taken from the queue is written in the next cycle, which no read can then use. An entry
  // that only ends a request stages no word.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_read_q <= 1'b0;
    end else begin
      prefer_read_q <= !prefer_read_q;
    end
  end

  assign write_go = wq_valid && (wq_urgent || !read_req || !prefer_read_q);
  assign wq_ready = write_go;

  // Stage each taken word and write it in the next cycle
  // The macro's data, address and write enable are driven from these flops, so that no input port
  // reaches its pins. A segment's first read comes at least four cycles after its last word leaves
  // the queue (fence push, fence pop, TAG_READY and selection, load), so every word it reads has
  // been written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_word_q <= 1'b0;
    end else begin
      stage_word_q <= write_go && wq_word;
    end
  end

  // Hold the word and its address, not reset
  always_ff @(posedge clk) begin
    stage_addr_q <= wq_addr;
    stage_data_q <= wq_data;
  end

  // Read only in a cycle that the staged write leaves free
  assign read_go  = read_req && !stage_word_q;
  assign ram_ce   = stage_word_q || read_go;
  assign ram_addr = stage_word_q ? stage_addr_q : {load_tag_q, load_word_q};

  odr_spram #(
      .DEPTH(NP_TAGS * 4),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (stage_word_q),
      .addr (ram_addr),
      .wdata(stage_data_q),
      .rdata(ram_rdata)
  );

  // Queue the words read ahead of the generator
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_wait_q <= 1'b0;
    end else begin
      read_wait_q <= read_go;
    end
  end

  // Take a word straight from the RAM when none is queued, and keep it only if a beat is left in it
  odr_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(WORD_DEPTH)
  ) u_word (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (read_wait_q && (word_stored || !word_pop)),
      .in_ready (),
      .in_data  (ram_rdata),
      .out_valid(word_stored),
      .out_ready(word_pop),
      .out_data (queue_word),
      .count    (word_count)
  );

  assign word = word_stored ? queue_word : ram_rdata;

  // Form the beat, or the error response of a failed tag
  assign fail_data = err_all_ones ? '1 : '0;
  assign fail_resp = err_all_ones ? AXI_OKAY : AXI_SLVERR;
  assign push_data = gen_failed_q ? fail_data :
      (gen_addr_q[5] ? word[LINE_W-1:DATA_W] : word[DATA_W-1:0]);

  assign beat_entry = {
    push_data,
    gen_failed_q ? fail_resp : AXI_OKAY,
    gen_left_q == '0,
    gen_rlast_q && (gen_left_q == '0),
    gen_tag_q
  };

  // Queue beats for the read return
  odr_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (issue),
      .in_ready (beat_room),
      .in_data  (beat_entry),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data ({queue_data, queue_resp, beat_last, beat_rlast, free_idx}),
      .count    ()
  );

  // Replace queued beats in containment
  // A tag that was ready before the trigger is not failed, so its beats are formed with data.
  // The override is placed after the beat queue to reach the R register from the first
  // contained cycle, including the rest of a segment already started.
  assign beat_data  = contained ? fail_data : queue_data;
  assign beat_resp  = contained ? fail_resp : queue_resp;

  assign free_valid = beat_valid && beat_ready && beat_last;

  // verilator lint_on PINCONNECTEMPTY

endmodule
