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

  // The beat queue has room by the credit on issue, so its own ready is left open
  // verilator lint_off PINCONNECTEMPTY

  localparam int SEL_DEPTH = 2;
  localparam int BEAT_DEPTH = 4;
  localparam int BEAT_W = DATA_W + 2 + 1 + 1 + TAG_IDX_W;
  localparam int BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);

  // Selection queue and lookup
  logic                       pick_valid;
  logic                       load_valid_q;
  logic      [ TAG_IDX_W-1:0] load_tag_q;
  rd_shape_t                  load_shape_q;
  logic                       load_failed_q;
  logic                       load_take;

  // Beat generator
  logic                       gen_valid_q;
  logic      [ TAG_IDX_W-1:0] gen_tag_q;
  logic                       gen_failed_q;
  logic      [           7:0] gen_addr_q;
  logic      [           2:0] gen_size_q;
  logic      [           7:0] gen_left_q;
  logic                       gen_rlast_q;
  logic                       have_word_q;
  logic      [           1:0] word_idx_q;
  logic      [           7:0] size_bytes;
  logic                       room;
  logic                       need_read;
  logic                       read_req;
  logic                       issue;
  logic                       issue_last;

  // RAM
  logic                       prefer_read_q;
  logic                       write_go;
  logic                       read_go;
  logic                       ram_ce;
  logic      [           7:0] ram_addr;
  logic      [    LINE_W-1:0] ram_rdata;

  // Data stage
  logic                       data_valid_q;
  logic      [ TAG_IDX_W-1:0] data_tag_q;
  logic                       data_half_q;
  logic                       data_new_q;
  logic                       data_failed_q;
  logic                       data_last_q;
  logic                       data_rlast_q;
  logic      [    LINE_W-1:0] word_q;
  logic      [    LINE_W-1:0] word;
  logic      [    DATA_W-1:0] push_data;
  logic      [    BEAT_W-1:0] beat_entry;
  logic      [BEAT_CNT_W-1:0] beat_count;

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

  always_ff @(posedge clk) begin
    if (!load_valid_q || load_take) begin
      load_tag_q    <= look_tag;
      load_shape_q  <= look_shape;
      load_failed_q <= look_failed;
    end
  end

  // Issue one beat per cycle while the beat queue has room
  assign size_bytes = 8'd1 << gen_size_q;
  assign room = (32'(beat_count) + 32'(data_valid_q)) < BEAT_DEPTH;
  assign need_read = !gen_failed_q && (!have_word_q || (word_idx_q != gen_addr_q[7:6]));
  assign read_req = gen_valid_q && room && need_read;
  assign issue = gen_valid_q && room && (!need_read || read_go);
  assign issue_last = issue && (gen_left_q == '0);
  assign load_take = load_valid_q && (!gen_valid_q || issue_last);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gen_valid_q <= 1'b0;
    end else if (load_take) begin
      gen_valid_q <= 1'b1;
    end else if (issue_last) begin
      gen_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      gen_tag_q    <= load_tag_q;
      gen_failed_q <= load_failed_q;
      gen_addr_q   <= load_shape_q.addr;
      gen_size_q   <= load_shape_q.size;
      gen_left_q   <= load_shape_q.beats_m1;
      gen_rlast_q  <= load_shape_q.rlast;
      have_word_q  <= 1'b0;
    end else if (issue) begin
      gen_addr_q <= (gen_addr_q & ~(size_bytes - 1'b1)) + size_bytes;
      gen_left_q <= gen_left_q - 1'b1;
      if (need_read) begin
        have_word_q <= 1'b1;
        word_idx_q  <= gen_addr_q[7:6];
      end
    end
  end

  // Share the RAM, alternating priority and favouring writes when their queue fills
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_read_q <= 1'b0;
    end else begin
      prefer_read_q <= !prefer_read_q;
    end
  end

  assign write_go = wq_valid && (wq_urgent || !read_req || !prefer_read_q);
  assign read_go  = read_req && !write_go;
  assign wq_ready = write_go;
  assign ram_ce   = (write_go && wq_word) || read_go;
  assign ram_addr = write_go ? wq_addr : {gen_tag_q, gen_addr_q[7:6]};

  odr_spram #(
      .DEPTH(NP_TAGS * 4),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (write_go && wq_word),
      .addr (ram_addr),
      .wdata(wq_data),
      .rdata(ram_rdata)
  );

  // Take the word from the RAM or from the last one read
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      data_tag_q    <= gen_tag_q;
      data_half_q   <= gen_addr_q[5];
      data_new_q    <= need_read;
      data_failed_q <= gen_failed_q;
      data_last_q   <= gen_left_q == '0;
      data_rlast_q  <= gen_rlast_q && (gen_left_q == '0);
    end
    if (data_valid_q && data_new_q) begin
      word_q <= ram_rdata;
    end
  end

  assign word = data_new_q ? ram_rdata : word_q;

  // Form the beat, or the error response of a failed tag
  assign fail_data = err_all_ones ? '1 : '0;
  assign fail_resp = err_all_ones ? AXI_OKAY : AXI_SLVERR;
  assign push_data = data_failed_q ? fail_data :
      (data_half_q ? word[LINE_W-1:DATA_W] : word[DATA_W-1:0]);

  assign beat_entry = {
    push_data, data_failed_q ? fail_resp : AXI_OKAY, data_last_q, data_rlast_q, data_tag_q
  };

  // Queue beats for the read return
  odr_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (data_valid_q),
      .in_ready (),
      .in_data  (beat_entry),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data ({queue_data, queue_resp, beat_last, beat_rlast, free_idx}),
      .count    (beat_count)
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
