// Completion tag allocation and request intake

module odr_cpl_intake
  import odr_pkg::*;
#(
    parameter  int SEQ_W = 5,
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     release_pulse,
    input  logic                     contained,
    output logic                     release_q,
    // Requests from the MMIO target
    input  logic                     np_valid,
    output logic                     np_ready,
    input  np_kind_e                 np_kind,
    input  logic     [   ADDR_W-1:2] np_addr,
    input  logic     [         15:0] np_bdf,
    input  logic     [ NP_LEN_W-1:0] np_len,
    input  logic     [          3:0] np_first_be,
    input  logic     [          3:0] np_last_be,
    input  logic     [         31:0] np_wdata,
    input  logic     [    SEQ_W-1:0] seq_tail,
    input  logic     [    SEQ_W-1:0] seq_sent,
    // Generation of every tag
    input  logic     [TAG_GEN_W-1:0] gen             [TAGS],
    // New tag
    output logic                     alloc,
    output logic     [    TAG_W-1:0] alloc_idx,
    output logic                     alloc_listed,
    output logic     [          7:0] alloc_start,
    output logic     [          8:0] alloc_end,
    output logic     [          6:0] alloc_end_dw,
    // Tagged requests to the transmit unit
    output logic                     npreq_valid,
    input  logic                     npreq_ready,
    output np_kind_e                 npreq_kind,
    output logic     [   ADDR_W-1:2] npreq_addr,
    output logic     [         15:0] npreq_bdf,
    output logic     [ NP_LEN_W-1:0] npreq_len,
    output logic     [          3:0] npreq_first_be,
    output logic     [          3:0] npreq_last_be,
    output logic     [         31:0] npreq_wdata,
    output logic     [          7:0] npreq_tag,
    output logic     [    SEQ_W-1:0] npreq_stamp,
    output logic                     npreq_reached,
    // Tags returned by the read-out and by a write response
    input  logic                     read_free_valid,
    input  logic     [    TAG_W-1:0] read_free_slot,
    input  logic                     write_free_valid,
    input  logic     [    TAG_W-1:0] write_free_slot,
    // Completions that the receive screen took for each tag and the checks have not judged, and
    // the tag whose last such completion was judged in the last cycle
    input  logic     [     TAGS-1:0] unjudged,
    input  logic                     settled,
    input  logic     [    TAG_W-1:0] settled_slot,
    // Resting tags
    input  logic     [     TAGS-1:0] resting,
    output logic     [  TAG_IDX_W:0] tags_used
);

  // The free list is sized to the tag count, so its room and occupancy are left open
  // verilator lint_off PINCONNECTEMPTY

  localparam int FWD_DEPTH = 2;
  localparam int FWD_W = 2 + (ADDR_W - 2) + 16 + NP_LEN_W + 4 + 4 + 32 + 8;

  // Allocation
  logic [      TAG_W:0] fresh_q;
  logic                 fresh_left;
  logic                 free_valid;
  logic [    TAG_W-1:0] free_head;
  logic                 free_end;
  logic [    TAG_W-1:0] free_end_idx;
  logic                 free_end_judged;
  logic                 free_hold;
  logic                 free_settle;
  logic                 settle_join;
  logic [     TAGS-1:0] due;
  logic                 due_any;
  logic [    TAG_W-1:0] due_pick;
  logic                 sweep_q;
  logic [    TAG_W-1:0] sweep_idx_q;
  logic                 sweep_join;
  logic [          2:0] free_push;
  logic [     TAGS-1:0] held_q;
  logic                 tag_avail;
  logic [TAG_IDX_W-1:0] alloc_tag;

  // Forwarding
  logic                 fwd_in_ready;
  logic [    FWD_W-1:0] fwd_in_data;
  logic [    FWD_W-1:0] fwd_out_data;

  // Register the release for fanout
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_pulse;
    end
  end

  // Pick a tag, never-used indices first, then the one freed longest ago
  assign fresh_left = !fresh_q[TAG_W];
  assign tag_avail = fresh_left || free_valid;
  assign alloc_idx = fresh_left ? fresh_q[TAG_W-1:0] : free_head;

  assign np_ready = tag_avail && (contained || fwd_in_ready) && !release_q;
  assign alloc = np_valid && np_ready;
  assign alloc_listed = (np_kind != NP_CFGWR);

  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      fresh_q <= '0;
    end else if (alloc && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Return freed tags. A write response waits a cycle when the read-out frees one.
  // A tag whose completions taken by the receive screen are not all judged, or whose index rests,
  // is held off the list, so that no late completion meets a later request on the index. Such a
  // completion is judged at most once per cycle, so at most one held tag settles in a cycle, and
  // it joins the list ahead of a tag that ends in that cycle.
  assign free_end = read_free_valid || write_free_valid;
  assign free_end_idx = read_free_valid ? read_free_slot : write_free_slot;
  assign free_end_judged = !unjudged[free_end_idx];
  assign free_hold = free_end && (!free_end_judged || resting[free_end_idx]);
  assign free_settle = settled && held_q[settled_slot];
  assign settle_join = free_settle && !resting[settled_slot];

  // Sweep the held tags whose rest is over and whose completions are all judged
  // Containment ends many rests at once, so the lowest such tag is picked into a register and
  // joins in the next cycle, behind the tags of the other two ports. A tag that settled in the
  // meantime has left the held set, and the pick then goes unused.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      due[t] = held_q[t] && !resting[t] && !unjudged[t] &&
          !(sweep_join && (sweep_idx_q == TAG_W'(t))) &&
          !(settle_join && (settled_slot == TAG_W'(t)));
    end
    due_any  = |due;
    due_pick = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (due[t]) begin
        due_pick = TAG_W'(t);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      sweep_q <= 1'b0;
    end else begin
      sweep_q <= due_any;
    end
  end

  always_ff @(posedge clk) begin
    sweep_idx_q <= due_pick;
  end

  assign sweep_join = sweep_q && held_q[sweep_idx_q];
  assign free_push  = {sweep_join, free_end && !free_hold, settle_join};

  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      held_q <= '0;
    end else begin
      if (settle_join) begin
        held_q[settled_slot] <= 1'b0;
      end
      if (sweep_join) begin
        held_q[sweep_idx_q] <= 1'b0;
      end
      if (free_hold) begin
        held_q[free_end_idx] <= 1'b1;
      end
    end
  end

  odr_cpl_free #(
      .TAGS(TAGS)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (release_q),
      .in_valid (free_push),
      .in_data  ({sweep_idx_q, free_end_idx, settled_slot}),
      .out_valid(free_valid),
      .out_ready(alloc && !fresh_left),
      .out_data (free_head),
      .count    ()
  );

  // Find the bytes of a segment within its slot
  function automatic logic [1:0] first_byte(input logic [3:0] be);
    casez (be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] last_byte(input logic [3:0] be);
    casez (be)
      4'b1???: return 2'd3;
      4'b01??: return 2'd2;
      4'b001?: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  always_comb begin
    logic [3:0] end_be;
    end_be = (np_len == NP_LEN_W'(1)) ? np_first_be : np_last_be;
    alloc_start = {np_addr[7:2], (np_kind == NP_MRD) ? first_byte(np_first_be) : 2'd0};
    alloc_end = {1'b0, np_addr[7:2], 2'b00} + {np_len - 1'b1, 2'b00} + 9'(last_byte(end_be)) + 9'd1;
    alloc_end_dw = 7'(np_addr[7:2]) + np_len;
  end

  // Widen the allocated index to the tag field
  always_comb begin
    alloc_tag = '0;
    alloc_tag[TAG_W-1:0] = alloc_idx;
  end

  // Queue tagged requests for the transmit unit
  assign fwd_in_data = {
    np_kind, np_addr, np_bdf, np_len, np_first_be, np_last_be, np_wdata, gen[alloc_idx], alloc_tag
  };

  odr_stamp_fifo #(
      .WIDTH(FWD_W),
      .DEPTH(FWD_DEPTH),
      .SEQ_W(SEQ_W)
  ) u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (contained || release_q),
      .sent       (seq_sent),
      .in_valid   (alloc && !contained),
      .in_ready   (fwd_in_ready),
      .in_data    (fwd_in_data),
      .in_stamp   (seq_tail),
      .out_valid  (npreq_valid),
      .out_ready  (npreq_ready),
      .out_data   (fwd_out_data),
      .out_stamp  (npreq_stamp),
      .out_reached(npreq_reached),
      .count      ()
  );

  assign {npreq_kind, npreq_addr, npreq_bdf, npreq_len, npreq_first_be, npreq_last_be,
          npreq_wdata, npreq_tag} = fwd_out_data;

  // Count requests and the tags held for their completions, but no rest
  // A tag held for its completions leaves the count when they are judged, even while it still
  // rests, because nothing of the design then waits on it.
  always_ff @(posedge clk) begin
    if (!rst_n || release_q) begin
      tags_used <= '0;
    end else begin
      tags_used <= tags_used + (TAG_IDX_W + 1)'(alloc) -
          (TAG_IDX_W + 1)'(free_end && free_end_judged) - (TAG_IDX_W + 1)'(free_settle);
    end
  end

  // verilator lint_on PINCONNECTEMPTY

endmodule
