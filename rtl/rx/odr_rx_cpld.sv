// CplD formation

module odr_rx_cpld
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic          [           15:0] completer_id,
    input  logic          [SIZE_CODE_W-1:0] mps,
    input  logic                            rcb128,
    input  logic          [SIZE_CODE_W-1:0] cpl_boundary,
    input  logic                            contained,
    input  logic                            release_pulse,
    input  logic                            job_push,
    input  rx_job_t                         job_in,
    output logic                            job_ready,
    input  logic                            done_valid,
    input  rx_done_t                        done,
    output logic                            done_ready,
    output logic                            buf_read,
    output logic          [ CBUF_PTR_W-1:0] buf_read_word,
    input  logic                            buf_read_slot,
    input  logic          [     LINE_W-1:0] buf_rdata,
    output logic          [REQ_WORDS_W-1:0] buf_free,
           odr_tlp_if.src                   cpl_tlp
);

  // Completions and their buffer words
  logic                      fmt_valid;
  rx_cpl_fmt_t               fmt_head;
  logic                      fmt_pop;
  logic                      read_valid;
  rx_cpl_read_t              read_head;
  logic                      read_pop;
  logic         [       6:0] abort_words;

  // Words read from the buffer
  logic                      word_valid;
  logic                      word_has_high;
  logic                      word_has_low;
  logic         [LINE_W-1:0] word_data;
  logic                      word_pop;

  // Request walk
  odr_rx_cpld_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .mps          (mps),
      .rcb128       (rcb128),
      .cpl_boundary (cpl_boundary),
      .contained    (contained),
      .release_pulse(release_pulse),
      .job_push     (job_push),
      .job_in       (job_in),
      .job_ready    (job_ready),
      .done_valid   (done_valid),
      .done         (done),
      .done_ready   (done_ready),
      .fmt_valid    (fmt_valid),
      .fmt_head     (fmt_head),
      .fmt_pop      (fmt_pop),
      .read_valid   (read_valid),
      .read_head    (read_head),
      .read_pop     (read_pop),
      .abort_words  (abort_words)
  );

  // Buffer reads
  odr_rx_cpld_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .contained    (contained),
      .release_pulse(release_pulse),
      .read_valid   (read_valid),
      .read_head    (read_head),
      .read_pop     (read_pop),
      .abort_words  (abort_words),
      .buf_read     (buf_read),
      .buf_read_word(buf_read_word),
      .buf_read_slot(buf_read_slot),
      .buf_rdata    (buf_rdata),
      .buf_free     (buf_free),
      .word_valid   (word_valid),
      .word_has_high(word_has_high),
      .word_has_low (word_has_low),
      .word_data    (word_data),
      .word_pop     (word_pop)
  );

  // Former
  odr_rx_cpld_form u_form (
      .clk          (clk),
      .rst_n        (rst_n),
      .completer_id (completer_id),
      .contained    (contained),
      .release_pulse(release_pulse),
      .fmt_valid    (fmt_valid),
      .fmt_head     (fmt_head),
      .fmt_pop      (fmt_pop),
      .word_valid   (word_valid),
      .word_has_high(word_has_high),
      .word_has_low (word_has_low),
      .word_data    (word_data),
      .word_pop     (word_pop),
      .cpl_tlp      (cpl_tlp)
  );

endmodule
