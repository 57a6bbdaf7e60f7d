// Completion buffer reads

module odr_rx_cpld_fetch
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           contained,
    input  logic                           release_pulse,
    // Buffer words of each completion
    input  logic                           read_valid,
    input  rx_cpl_read_t                   read_head,
    output logic                           read_pop,
    input  logic         [REQ_WORDS_W-1:0] abort_words,
    // Completion buffer
    output logic                           buf_read,
    output logic         [ CBUF_PTR_W-1:0] buf_read_word,
    input  logic                           buf_read_slot,
    input  logic         [     LINE_W-1:0] buf_rdata,
    output logic         [REQ_WORDS_W-1:0] buf_free,
    // Words for the former
    output logic                           word_valid,
    output logic                           word_has_high,
    output logic                           word_has_low,
    output logic         [     LINE_W-1:0] word_data,
    input  logic                           word_pop
);

  localparam int WORD_DEPTH = 4;
  localparam int WORD_CNT_W = $clog2(WORD_DEPTH + 1);
  localparam int WORD_ENTRY_W = 2 + LINE_W;

  logic                    flush;
  logic [ REQ_WORDS_W-1:0] read_done_words;
  logic                    read_issue;
  logic                    read_first;
  logic                    read_last;
  logic                    read_pending;
  logic [             1:0] read_pending_halves;
  logic [WORD_ENTRY_W-1:0] word_head;
  logic [  WORD_CNT_W-1:0] word_count;

  assign flush = contained || release_pulse;

  // Free each word as it is read, and the words that an aborted request never reads
  assign buf_free = REQ_WORDS_W'(read_issue) + abort_words;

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

endmodule
