// Line opening covers of the buffer

module odr_wcb_reuse_cover #(
    parameter int WCB_LINES = 4,
    parameter int SEQ_W     = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             contained,
    input logic             release_pulse,
    input logic             place,
    input logic             line_open,
    input logic [SEQ_W-1:0] tail,
    input logic [SEQ_W-1:0] desc_seq
);

  logic init_q = 1'b1;
  logic [SEQ_W-1:0] ahead;

  always_ff @(posedge clk) begin
    init_q <= !rst_n;
  end

  assign ahead = tail - desc_seq;

  // Count the lines not yet described when a line opens
  always_comb begin
    if (rst_n && !init_q && !contained && !release_pulse && place && line_open) begin
      c_open_three_free : cover (ahead == SEQ_W'(WCB_LINES - 3));
      c_open_two_free : cover (ahead == SEQ_W'(WCB_LINES - 2));
      c_open_last_free : cover (ahead == SEQ_W'(WCB_LINES - 1));
    end
  end

endmodule

bind odr_wcb odr_wcb_reuse_cover #(
    .WCB_LINES(WCB_LINES),
    .SEQ_W    (SEQ_W)
) u_reuse_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .contained    (ctl.contained),
    .release_pulse(ctl.release_pulse),
    .place        (place),
    .line_open    (line_open),
    .tail         (tail_q),
    .desc_seq     (desc_seq_q)
);
