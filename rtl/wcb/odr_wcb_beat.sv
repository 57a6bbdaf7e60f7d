// Write-combining beat pipeline

module odr_wcb_beat
  import odr_pkg::*;
#(
    parameter  int WCB_LINES     = 8,
    parameter  int SEQ_W         = $clog2(WCB_LINES) + 2,
    parameter  int TIME_W        = 17,
    parameter  int BARRIER_DEPTH = 4,
    localparam int BARRIER_CNT_W = $clog2(BARRIER_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Write beats
    input  logic                   wr_valid,
    output logic                   wr_ready,
    input  logic [BEAT_ADDR_W-1:0] wr_addr,
    input  logic [     DATA_W-1:0] wr_data,
    input  logic [     STRB_W-1:0] wr_strb,
    input  logic                   wr_first,
    input  logic                   wr_last,
    input  logic                   wr_combine,
    input  logic                   wr_barrier,
    input  logic                   wr_db_touch,
    input  logic                   wr_db_full,
    input  logic [   DB_IDX_W-1:0] wr_db_index,

    // Settings and containment
    input logic [      15:0] hold_limit,
    input logic [TIME_W-1:0] now,
    input logic              drop,

    // Ring state
    input logic [SEQ_W-1:0] occupancy,
    input logic [SEQ_W-1:0] sent_lag,
    input logic             open_live,
    input logic             open_due,
    input logic             seal,

    // Barrier queue
    input logic [BARRIER_CNT_W-1:0] barrier_count,
    input logic [BARRIER_CNT_W-1:0] armed_count,
    input logic                     barrier_push,

    // Handshake
    output logic             accept,
    output logic             accept_merge,
    output logic             slot_room,
    output logic [SEQ_W-1:0] lines_needed,

    // Check stage
    output logic                   check_valid,
    output logic [LINE_ADDR_W-1:0] check_line,
    output logic                   check_opens,
    output logic                   check_full,
    output logic [   DB_IDX_W-1:0] check_index,
    output logic                   check_same_line,

    // Update stage
    output logic                   beat_valid,
    output logic [LINE_ADDR_W-1:0] beat_line,
    output logic [     DATA_W-1:0] beat_data,
    output logic [ LINE_BYTES-1:0] beat_be,
    output logic                   beat_first,
    output logic                   beat_last,
    output logic                   beat_combinable,
    output logic                   beat_opens,
    output logic                   beat_barrier,
    output logic                   beat_db,
    output logic                   beat_full,
    output logic [   DB_IDX_W-1:0] beat_index,
    output logic [     TIME_W-1:0] beat_deadline,

    // Placement
    output logic beat_merge,
    output logic place,
    output logic line_open,
    output logic line_merge
);

  localparam logic [SEQ_W-1:0] RING_SIZE = SEQ_W'(WCB_LINES);
  localparam logic [SEQ_W-1:0] LAG_LIMIT = SEQ_W'(2 * WCB_LINES - 1);

  logic                   wr_combinable;
  logic                   wr_same_line;
  logic                   wr_blocked;
  logic                   youngest_open;
  logic [            1:0] lines_ahead;
  logic [      SEQ_W-1:0] lag_needed;
  logic                   lag_room;
  logic [BARRIER_CNT_W:0] barrier_total;
  logic                   barrier_room;

  logic                   check_upper;
  logic [     DATA_W-1:0] check_data;
  logic [     STRB_W-1:0] check_strb;
  logic                   check_first;
  logic                   check_last;
  logic                   check_combinable;
  logic                   check_barrier;
  logic                   check_db;
  logic                   check_blocked;
  logic [     TIME_W-1:0] check_deadline;

  logic                   beat_upper;
  logic [     STRB_W-1:0] beat_strb;
  logic                   beat_same_line;
  logic                   beat_blocked;

  // Predict whether the beat merges
  // The youngest line, once the beats ahead are placed, is the line of the last beat accepted,
  // so its address is check_line. It stays open unless that beat ends a non-combinable write,
  // because commits that would close it under a predicted merge are held back. A beat
  // predicted to merge always merges and needs no free slot. A beat counted as opening a line
  // may still merge, which only leaves its slot unused.
  assign wr_combinable = wr_combine && !wr_barrier && (hold_limit != '0);

  always_comb begin
    if (check_valid) begin
      youngest_open = !(check_last && !check_combinable);
    end else if (beat_valid) begin
      youngest_open = !(beat_last && !beat_combinable);
    end else begin
      youngest_open = open_live;
    end
  end

  assign wr_same_line = wr_addr[BEAT_ADDR_W-1:1] == check_line;
  assign accept_merge = youngest_open && !seal && !drop && wr_same_line &&
      (!wr_first || (wr_combinable && !wr_blocked));

  // Keep a new write out of an open line past its deadline
  // The flag names the line that is open now, so it does not apply when a beat ahead opens a
  // younger line, which the new write merges into instead.
  assign wr_blocked = open_due && !(check_valid && check_opens) && !line_open;

  // Check for a free slot and barrier room
  // Beats are held at the port while the ring or the barrier queue could fill, so a beat in the
  // update stage never waits and its deadline, counted from the handshake, keeps its bound.
  assign lines_ahead = 2'(line_open) + 2'(check_valid && check_opens);
  assign lines_needed = occupancy + SEQ_W'(lines_ahead) + 1'b1;
  assign slot_room = accept_merge || ((lines_needed <= RING_SIZE) && lag_room);

  // Keep the tail within half the sequence range of sent
  // Dead lines are freed while a committed line waits for credits, so without this the tail
  // could run more than half the range ahead of sent, where the stamps of the other sources
  // compare wrongly.
  assign lag_needed = sent_lag + SEQ_W'(lines_ahead) + 1'b1;
  assign lag_room = lag_needed <= LAG_LIMIT;
  assign barrier_total = (BARRIER_CNT_W + 1)'(barrier_count) + (BARRIER_CNT_W + 1)'(armed_count) +
      (BARRIER_CNT_W + 1)'(barrier_push) +
      (BARRIER_CNT_W + 1)'(check_valid && check_barrier && check_last);
  assign barrier_room = barrier_total < (BARRIER_CNT_W + 1)'(BARRIER_DEPTH);
  assign wr_ready = drop || (slot_room && (barrier_room || !(wr_barrier && wr_last)));
  assign accept = wr_valid && wr_ready;

  // Register the beat in the check stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      beat_valid  <= 1'b0;
    end else begin
      check_valid <= accept;
      beat_valid  <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      check_line       <= wr_addr[BEAT_ADDR_W-1:1];
      check_upper      <= wr_addr[0];
      check_data       <= wr_data;
      check_strb       <= wr_strb;
      check_first      <= wr_first;
      check_last       <= wr_last;
      check_combinable <= wr_combinable;
      check_opens      <= !accept_merge;
      check_barrier    <= wr_barrier;
      check_db         <= wr_db_touch;
      check_full       <= wr_db_full;
      check_index      <= wr_db_index;
      check_same_line  <= wr_same_line;
      check_blocked    <= wr_first && wr_blocked;
      check_deadline   <= now + TIME_W'(hold_limit);
    end
  end

  // Move the beat to the update stage
  always_ff @(posedge clk) begin
    if (check_valid) begin
      beat_line       <= check_line;
      beat_upper      <= check_upper;
      beat_data       <= check_data;
      beat_strb       <= check_strb;
      beat_first      <= check_first;
      beat_last       <= check_last;
      beat_combinable <= check_combinable;
      beat_opens      <= check_opens;
      beat_barrier    <= check_barrier;
      beat_db         <= check_db;
      beat_full       <= check_full;
      beat_index      <= check_index;
      beat_same_line  <= check_same_line;
      beat_blocked    <= check_blocked;
      beat_deadline   <= check_deadline;
    end
  end

  assign beat_be = beat_upper ? {beat_strb, {STRB_W{1'b0}}} : {{STRB_W{1'b0}}, beat_strb};

  // Decide merge or open
  assign beat_merge = open_live && beat_same_line &&
      (!beat_first || (beat_combinable && !beat_blocked));
  assign place = beat_valid && !drop;
  assign line_open = place && !beat_merge;
  assign line_merge = place && beat_merge;

endmodule
