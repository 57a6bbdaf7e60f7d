// Segment list checker

module odr_cpl_lists_checker
  import odr_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                append_valid,
    input logic [AXI_ID_W-1:0] append_id,
    input logic                pop_valid,
    input logic [AXI_ID_W-1:0] pop_id,
    input logic [   TAG_W-1:0] head_idx    [AXI_IDS],
    input logic [   TAG_W-1:0] next_idx    [AXI_IDS],
    input logic [   TAG_W-1:0] link        [   TAGS]
);

  localparam int COUNT_W = $clog2(TAGS + 1);

  logic [COUNT_W-1:0] count_q[AXI_IDS];
  logic [AXI_IDS-1:0] next_bad;
  logic [AXI_IDS-1:0] pair_turn;

  // Count the entries of every list from its events
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int i = 0; i < AXI_IDS; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < AXI_IDS; i++) begin
        count_q[i] <= count_q[i] + COUNT_W'(append_valid && (append_id == AXI_ID_W'(i))) -
            COUNT_W'(pop_valid && (pop_id == AXI_ID_W'(i)));
      end
    end
  end

  // Compare the copy of each head's link with the link itself
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      next_bad[i] = (count_q[i] > COUNT_W'(1)) && (next_idx[i] != link[head_idx[i]]);
      pair_turn[i] = (count_q[i] == COUNT_W'(2)) && append_valid && (append_id == AXI_ID_W'(i)) &&
          pop_valid && (pop_id == AXI_ID_W'(i));
    end
  end

  // Keep the link of the head in its copy while a list holds two entries or more
  a_cpl_list_next :
  assert property (@(posedge clk) disable iff (!rst_n) next_bad == '0)
  else $error("odr_cpl: head link copies of IDs %b differ from the list", next_bad);
  c_cpl_list_next :
  cover property (@(posedge clk) disable iff (!rst_n) pair_turn != '0);

endmodule

bind odr_cpl_lists odr_cpl_lists_checker #(
    .TAGS(TAGS)
) u_cpl_lists_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .append_valid(append_valid),
    .append_id   (append_id),
    .pop_valid   (pop_valid),
    .pop_id      (pop_id),
    .head_idx    (list_head_q),
    .next_idx    (list_next_q),
    .link        (link_q)
);
