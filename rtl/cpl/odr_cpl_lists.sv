// Per-ID segment lists

module odr_cpl_lists
  import odr_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    // Segment added at the tail
    input  logic                append_valid,
    input  logic [AXI_ID_W-1:0] append_id,
    input  logic [   TAG_W-1:0] append_idx,
    // Segment taken from the head
    input  logic                pop_valid,
    input  logic [AXI_ID_W-1:0] pop_id,
    // List heads
    output logic [ AXI_IDS-1:0] head_valid,
    output logic [   TAG_W-1:0] head_idx    [AXI_IDS]
);

  logic [AXI_IDS-1:0] list_valid_q;
  logic [  TAG_W-1:0] list_head_q  [AXI_IDS];
  logic [  TAG_W-1:0] list_next_q  [AXI_IDS];
  logic [  TAG_W-1:0] list_tail_q  [AXI_IDS];
  logic [  TAG_W-1:0] link_q       [   TAGS];
  logic [  TAG_W-1:0] next_link    [AXI_IDS];
  logic [AXI_IDS-1:0] list_append;
  logic [AXI_IDS-1:0] list_pop;
  logic [AXI_IDS-1:0] list_last;
  logic [AXI_IDS-1:0] list_pair;

  assign head_valid = list_valid_q;
  assign head_idx   = list_head_q;

  // Decode the list of each event
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      list_append[i] = append_valid && (append_id == AXI_ID_W'(i));
      list_pop[i]    = pop_valid && (pop_id == AXI_ID_W'(i));
      list_last[i]   = list_head_q[i] == list_tail_q[i];
      list_pair[i]   = list_next_q[i] == list_tail_q[i];
      next_link[i]   = link_q[list_next_q[i]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      list_valid_q <= '0;
    end else begin
      for (int i = 0; i < AXI_IDS; i++) begin
        if (list_pop[i] && list_last[i] && !list_append[i]) begin
          list_valid_q[i] <= 1'b0;
        end else if (list_append[i]) begin
          list_valid_q[i] <= 1'b1;
        end
      end
    end
  end

  // Move the head and its link on a pop
  // list_next_q holds the link of the head while the list has two entries or more, so that a
  // pop takes both from registers. The lookup of the third entry uses registers only, and
  // with two entries the new second entry is the one being appended, if any.
  always_ff @(posedge clk) begin
    for (int i = 0; i < AXI_IDS; i++) begin
      if (list_pop[i]) begin
        list_head_q[i] <= list_last[i] ? append_idx : list_next_q[i];
        list_next_q[i] <= list_pair[i] ? append_idx : next_link[i];
      end else if (list_append[i]) begin
        if (!list_valid_q[i]) begin
          list_head_q[i] <= append_idx;
        end
        if (list_last[i]) begin
          list_next_q[i] <= append_idx;
        end
      end
    end
  end

  // Link each new segment behind the tail
  always_ff @(posedge clk) begin
    for (int i = 0; i < AXI_IDS; i++) begin
      if (list_append[i]) begin
        list_tail_q[i] <= append_idx;
      end
    end
    if (append_valid && list_valid_q[append_id]) begin
      link_q[list_tail_q[append_id]] <= append_idx;
    end
  end

endmodule
