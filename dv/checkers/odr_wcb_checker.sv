// Write-combining buffer checker

module odr_wcb_checker
  import odr_pkg::*;
#(
    parameter int WCB_LINES = 8,
    parameter int SEQ_W = 5,
    parameter int TIME_W = 17,
    parameter int BARRIER_DEPTH = 4,
    localparam int BARRIER_CNT_W = $clog2(BARRIER_DEPTH + 1),
    localparam int WR_W = BEAT_ADDR_W + DATA_W + STRB_W + 5,
    localparam int DESC_W = LINE_ADDR_W + LINE_BYTES + 1,
    localparam int COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Write port
    input logic            wr_valid,
    input logic            wr_ready,
    input logic [WR_W-1:0] wr_payload,

    // Line port
    input logic              desc_valid,
    input logic              desc_ready,
    input logic [DESC_W-1:0] desc_payload,
    input logic              data_valid,
    input logic              data_ready,
    input logic [LINE_W-1:0] data,
    input logic              done,

    // Ring state
    input logic [        SEQ_W-1:0] tail,
    input logic [        SEQ_W-1:0] commit,
    input logic [        SEQ_W-1:0] sent,
    input logic [        SEQ_W-1:0] desc_seq,
    input logic [        SEQ_W-1:0] data_seq,
    input logic                     slot_room,
    input logic                     line_open,
    input logic                     desc_push,
    input logic                     bypass,
    input logic                     store_read,
    input logic                     read_pending,
    input logic                     barrier_push,
    input logic [BARRIER_CNT_W-1:0] barrier_count,
    input logic [BARRIER_CNT_W-1:0] armed_count,
    input logic                     desc_more,
    input logic                     barrier_done,

    // Deadlines
    input logic [TIME_W-1:0] now,
    input logic [TIME_W-1:0] deadline[WCB_LINES]
);

  localparam int IDX_W = $clog2(WCB_LINES);
  localparam int HOLD_SLACK = 8;

  logic [    SEQ_W-1:0] occupancy;
  logic [    SEQ_W-1:0] commit_offset;
  logic [    SEQ_W-1:0] desc_offset;
  logic [    SEQ_W-1:0] data_offset;
  logic [  COUNT_W-1:0] desc_count_q;
  logic [  COUNT_W-1:0] data_count_q;
  logic [  COUNT_W-1:0] desc_ahead;
  logic [  COUNT_W-1:0] done_count_q;
  logic [  COUNT_W-1:0] done_behind;
  logic [WCB_LINES-1:0] overdue;

  logic                 desc_taken_q;
  logic                 wr_stalled_q;
  logic                 desc_stalled_q;
  logic                 data_stalled_q;
  logic [     WR_W-1:0] wr_payload_q;
  logic [   DESC_W-1:0] desc_payload_q;
  logic [   LINE_W-1:0] data_q;

  // Remember stalled handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_stalled_q   <= 1'b0;
      desc_stalled_q <= 1'b0;
      data_stalled_q <= 1'b0;
      desc_taken_q   <= 1'b0;
    end else begin
      desc_taken_q   <= desc_valid && desc_ready;
      wr_stalled_q   <= wr_valid && !wr_ready;
      desc_stalled_q <= desc_valid && !desc_ready;
      data_stalled_q <= data_valid && !data_ready;
    end
    wr_payload_q   <= wr_payload;
    desc_payload_q <= desc_payload;
    data_q         <= data;
  end

  assign occupancy     = tail - sent;
  assign commit_offset = commit - sent;
  assign desc_offset   = desc_seq - sent;
  assign data_offset   = data_seq - sent;

  // Count descriptors copied out and data taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_count_q <= '0;
      data_count_q <= '0;
      done_count_q <= '0;
    end else begin
      desc_count_q <= desc_count_q + COUNT_W'(desc_push);
      data_count_q <= data_count_q + COUNT_W'(data_valid && data_ready);
      done_count_q <= done_count_q + COUNT_W'(done);
    end
  end

  assign desc_ahead  = desc_count_q - data_count_q;
  assign done_behind = data_count_q - done_count_q;

  // Find uncommitted lines past the hold bound
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [ IDX_W-1:0] offset;
      logic [TIME_W-1:0] elapsed;
      offset = IDX_W'(slot) - commit[IDX_W-1:0];
      elapsed = now - deadline[slot];
      overdue[slot] = (SEQ_W'(offset) < (tail - commit)) && !elapsed[TIME_W-1] &&
          (elapsed > TIME_W'(HOLD_SLACK));
    end
  end

  // Hold write beats until taken
  a_wcb_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stalled_q |-> wr_valid && (wr_payload == wr_payload_q))
  else $error("odr_wcb: write beat changed while stalled");
  c_wcb_wr_stable :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready);

  // Hold descriptors until taken
  a_wcb_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_stalled_q |-> desc_valid && (desc_payload == desc_payload_q))
  else $error("odr_wcb: descriptor changed while stalled");
  c_wcb_desc_stable :
  cover property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready);

  // Hold line data until taken
  a_wcb_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_stalled_q |-> data_valid && (data == data_q))
  else $error("odr_wcb: line data changed while stalled");
  c_wcb_data_stable :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && !data_ready);

  // Keep occupancy within the ring
  a_wcb_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= SEQ_W'(WCB_LINES))
  else $error("odr_wcb: %0d lines in a ring of %0d", occupancy, WCB_LINES);
  c_wcb_occupancy :
  cover property (@(posedge clk) disable iff (!rst_n) occupancy == SEQ_W'(WCB_LINES));

  // Keep commit between sent and tail
  a_wcb_commit_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit_offset <= occupancy)
  else $error("odr_wcb: commit %0d outside sent %0d and tail %0d", commit, sent, tail);
  c_wcb_commit_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      (commit_offset != '0) && (commit_offset != occupancy));

  // Keep data behind descriptors and descriptors behind commit
  a_wcb_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (data_offset <= desc_offset) && (desc_offset <= commit_offset))
  else
    $error(
        "odr_wcb: data %0d, descriptor %0d and commit %0d out of order", data_seq, desc_seq, commit
    );
  c_wcb_pointer_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      (data_offset != desc_offset) && (desc_offset != commit_offset));

  // Offer descriptors of committed lines only
  a_wcb_desc_committed :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_offset < commit_offset)
  else $error("odr_wcb: descriptor of uncommitted line %0d", desc_seq);
  c_wcb_desc_committed :
  cover property (@(posedge clk) disable iff (!rst_n) desc_push);

  // Fetch data of committed lines only
  a_wcb_data_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass || store_read |-> data_offset < commit_offset)
  else $error("odr_wcb: data of uncommitted line %0d", data_seq);
  c_wcb_data_committed :
  cover property (@(posedge clk) disable iff (!rst_n) bypass);

  // Take each line from one source
  a_wcb_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(bypass && read_pending))
  else $error("odr_wcb: staging and store data in one cycle");
  c_wcb_one_source :
  cover property (@(posedge clk) disable iff (!rst_n) read_pending);

  // Match descriptor and data counts
  // Every line whose descriptor was copied out and whose data is not yet taken still holds a
  // slot.
  a_wcb_desc_data_count :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ahead <= COUNT_W'(occupancy))
  else $error("odr_wcb: %0d descriptors ahead of data with %0d lines held", desc_ahead, occupancy);
  c_wcb_desc_data_count :
  cover property (@(posedge clk) disable iff (!rst_n) desc_ahead >= COUNT_W'(2));

  // Open a line only with a free slot
  a_wcb_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) line_open |-> occupancy < SEQ_W'(WCB_LINES))
  else $error("odr_wcb: line opened in a full ring");
  c_wcb_open_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_open && (occupancy == SEQ_W'(WCB_LINES - 1)));

  // Accept a beat only with a slot kept for it
  a_wcb_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_ready |-> slot_room)
  else $error("odr_wcb: beat accepted without a free slot");
  c_wcb_accept_room :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && !slot_room);

  // Queue barriers only with room
  a_wcb_barrier_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      barrier_push |-> (barrier_count + armed_count) < BARRIER_CNT_W'(BARRIER_DEPTH))
  else $error("odr_wcb: barrier queue overflow");
  c_wcb_barrier_room :
  cover property (@(posedge clk) disable iff (!rst_n) barrier_done);

  // Accept done only for lines whose data was taken
  a_wcb_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_behind != '0)
  else $error("odr_wcb: done pulse with no line data outstanding");
  c_wcb_done_taken :
  cover property (@(posedge clk) disable iff (!rst_n) done && (done_behind >= COUNT_W'(2)));

  // Flag more lines only with a committed line still to come
  a_wcb_more_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_more |-> desc_valid || (desc_offset < commit_offset) || desc_taken_q)
  else $error("odr_wcb: desc_more high with no committed line left at %0d", desc_seq);
  c_wcb_more_committed :
  cover property (@(posedge clk) disable iff (!rst_n) desc_more && !desc_valid);

  // Commit every line within the hold bound
  a_wcb_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) overdue == '0)
  else $error("odr_wcb: uncommitted lines %b past their deadline", overdue);
  c_wcb_hold_bound :
  cover property (@(posedge clk) disable iff (!rst_n) commit != $past(commit) && !line_open);

endmodule

bind odr_wcb odr_wcb_checker #(
    .WCB_LINES    (WCB_LINES),
    .SEQ_W        (SEQ_W),
    .TIME_W       (TIME_W),
    .BARRIER_DEPTH(BARRIER_DEPTH)
) u_wcb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr.valid),
    .wr_ready(wr.ready),
    .wr_payload({
      wr.addr, wr.data, wr.strb, wr.first, wr.last, wr.combine, wr.barrier, wr.db_touch
    }),
    .desc_valid(line.desc_valid),
    .desc_ready(line.desc_ready),
    .desc_payload({line.desc_addr, line.desc_be, line.desc_db}),
    .data_valid(line.data_valid),
    .data_ready(line.data_ready),
    .data(line.data),
    .done(line.done),
    .tail(tail_q),
    .commit(commit_q),
    .sent(sent_q),
    .desc_seq(desc_seq_q),
    .data_seq(data_seq_q),
    .slot_room(slot_room),
    .line_open(line_open),
    .desc_push(desc_push),
    .bypass(bypass),
    .store_read(store_read),
    .read_pending(read_pending),
    .barrier_push(barrier_push),
    .barrier_count(barrier_count),
    .armed_count(armed_count),
    .desc_more(line.desc_more),
    .barrier_done(barrier_done_q),
    .now(now_q),
    .deadline(line_deadline)
);
