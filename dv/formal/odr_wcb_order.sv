// Supersede ordering properties

module odr_wcb_order
  import odr_pkg::*;
#(
    parameter  int WCB_LINES  = 4,
    parameter  int SEQ_W      = 4,
    parameter  int DESC_DEPTH = 2,
    parameter  int DOORBELLS  = 2,
    parameter  bit INVARIANTS = 1'b1,
    localparam int CNT_W      = $clog2(DESC_DEPTH + 1),
    localparam int PTR_W      = (DESC_DEPTH > 1) ? $clog2(DESC_DEPTH) : 1,
    localparam int DESC_W     = LINE_ADDR_W + LINE_BYTES + 1
) (
    input logic clk,
    input logic rst_n,
    input logic init,

    // Choice of the two writes and their bytes
    input logic                  pick_older,
    input logic                  pick_younger,
    input logic [LINE_OFF_W-1:0] older_byte,
    input logic [LINE_OFF_W-1:0] younger_byte,

    // Write port
    input logic                   accept,
    input logic [LINE_ADDR_W-1:0] wr_line,
    input logic                   wr_upper,
    input logic [     STRB_W-1:0] wr_strb,
    input logic                   wr_full,
    input logic [   DB_IDX_W-1:0] wr_index,
    input logic                   contained,

    // Line port
    input logic                   desc_valid,
    input logic                   desc_ready,
    input logic [LINE_ADDR_W-1:0] desc_addr,
    input logic [ LINE_BYTES-1:0] desc_be,

    // Buffer internals
    input logic                   place,
    input logic [      SEQ_W-1:0] place_seq,
    input logic                   line_open,
    input logic                   line_merge,
    input logic [      SEQ_W-1:0] tail,
    input logic [      SEQ_W-1:0] tail_next,
    input logic [      SEQ_W-1:0] commit,
    input logic [LINE_ADDR_W-1:0] beat_line,
    input logic [ LINE_BYTES-1:0] beat_be,
    input logic                   beat_db,
    input logic                   beat_full,
    input logic [   DB_IDX_W-1:0] beat_index,
    input logic                   supersede,
    input logic [      SEQ_W-1:0] target,
    input logic [      SEQ_W-1:0] desc_seq,
    input logic                   desc_step,
    input logic                   desc_push,
    input logic [      CNT_W-1:0] desc_count,
    input logic [LINE_ADDR_W-1:0] line_addr [WCB_LINES],
    input logic [ LINE_BYTES-1:0] line_be   [WCB_LINES],

    // State for the invariants
    input  logic                   check_valid,
    input  logic [LINE_ADDR_W-1:0] check_line,
    input  logic                   check_full,
    input  logic [   DB_IDX_W-1:0] check_index,
    input  logic                   beat_valid,
    input  logic [      SEQ_W-1:0] floor_seq,
    input  logic [     DB_MAX-1:0] entry_valid,
    input  logic [      SEQ_W-1:0] entry_seq   [    DB_MAX],
    input  logic [      PTR_W-1:0] desc_rd_ptr,
    input  logic [     DESC_W-1:0] desc_mem    [DESC_DEPTH],
    input  logic [LINE_ADDR_W-1:0] db_addr     [ DOORBELLS],
    input  logic [ LINE_OFF_W-1:0] db_byte     [ DOORBELLS],
    output logic                   open_floored
);

  localparam int TRACKS = 2;
  localparam int OLDER = 0;
  localparam int YOUNGER = 1;

  logic [LINE_OFF_W-1:0] byte_sel       [TRACKS];
  logic [    TRACKS-1:0] pick;
  logic [    TRACKS-1:0] covers;
  logic                  open_floored_q;

  logic [    TRACKS-1:0] chosen;
  logic [    TRACKS-1:0] placed;
  logic [    TRACKS-1:0] pending;
  logic [    TRACKS-1:0] survives;
  logic [    TRACKS-1:0] cancelled;
  logic [    TRACKS-1:0] handoff;
  logic [    TRACKS-1:0] handed;
  logic [    TRACKS-1:0] discarded;
  logic [     SEQ_W-1:0] seq            [TRACKS];
  logic [    TRACKS-1:0] ok_place;
  logic [    TRACKS-1:0] ok_reuse;
  logic [    TRACKS-1:0] ok_overwrite;
  logic [    TRACKS-1:0] ok_cancel;
  logic [    TRACKS-1:0] ok_pass;
  logic [    TRACKS-1:0] ok_handoff;
  logic [    TRACKS-1:0] ok_ring;
  logic [    TRACKS-1:0] ok_queue;
  logic [    TRACKS-1:0] ok_inv;
  logic [    TRACKS-1:0] ring;
  logic [    TRACKS-1:0] queued;
  logic [     CNT_W-1:0] ahead          [TRACKS];
  logic                  both;
  logic                  wrapped_q;

  logic [LINE_OFF_W-1:0] older_byte_q;
  logic [LINE_OFF_W-1:0] younger_byte_q;

  // Hold the tracked bytes for the whole run
  always_ff @(posedge clk) begin
    older_byte_q   <= older_byte;
    younger_byte_q <= younger_byte;
  end

  always_comb begin
    if (!init) begin
      assume ((older_byte == older_byte_q) && (younger_byte == younger_byte_q));
    end
  end

  assign byte_sel[OLDER]   = older_byte;
  assign byte_sel[YOUNGER] = younger_byte;

  // Tag the older write, then a younger one in a later cycle
  always_comb begin
    for (int track = 0; track < TRACKS; track++) begin
      covers[track] = (byte_sel[track][LINE_OFF_W-1] == wr_upper) &&
          wr_strb[byte_sel[track][LINE_OFF_W-2:0]];
    end
  end

  assign pick[OLDER] = accept && covers[OLDER] && pick_older && !chosen[OLDER];
  assign pick[YOUNGER] = accept && covers[YOUNGER] && pick_younger && chosen[OLDER] &&
      !chosen[YOUNGER];

  // Note whether the youngest line holds a write that raised the floor
  always_ff @(posedge clk) begin
    if (!rst_n || contained) begin
      open_floored_q <= 1'b0;
    end else if (place) begin
      if (line_open) begin
        open_floored_q <= beat_db && !beat_full;
      end else if (beat_db && !beat_full) begin
        open_floored_q <= 1'b1;
      end
    end
  end

  for (genvar track = 0; track < TRACKS; track++) begin : g_track
    odr_wcb_track #(
        .WCB_LINES (WCB_LINES),
        .SEQ_W     (SEQ_W),
        .DESC_DEPTH(DESC_DEPTH),
        .DOORBELLS (DOORBELLS)
    ) u_track (
        .clk         (clk),
        .rst_n       (rst_n),
        .pick        (pick[track]),
        .byte_sel    (byte_sel[track]),
        .wr_line     (wr_line),
        .wr_full     (wr_full),
        .wr_index    (wr_index),
        .contained   (contained),
        .desc_valid  (desc_valid),
        .desc_ready  (desc_ready),
        .desc_addr   (desc_addr),
        .desc_be     (desc_be),
        .place       (place),
        .place_seq   (place_seq),
        .line_open   (line_open),
        .line_merge  (line_merge),
        .tail        (tail),
        .tail_next   (tail_next),
        .commit      (commit),
        .beat_line   (beat_line),
        .beat_be     (beat_be),
        .beat_db     (beat_db),
        .beat_full   (beat_full),
        .beat_index  (beat_index),
        .supersede   (supersede),
        .target      (target),
        .open_floored(open_floored_q),
        .desc_seq    (desc_seq),
        .desc_step   (desc_step),
        .desc_push   (desc_push),
        .desc_count  (desc_count),
        .line_addr   (line_addr),
        .line_be     (line_be),
        .check_valid (check_valid),
        .check_line  (check_line),
        .check_full  (check_full),
        .check_index (check_index),
        .beat_valid  (beat_valid),
        .floor_seq   (floor_seq),
        .entry_valid (entry_valid),
        .entry_seq   (entry_seq),
        .desc_rd_ptr (desc_rd_ptr),
        .desc_mem    (desc_mem),
        .db_addr     (db_addr),
        .db_byte     (db_byte),
        .chosen      (chosen[track]),
        .placed      (placed[track]),
        .pending     (pending[track]),
        .survives    (survives[track]),
        .cancelled   (cancelled[track]),
        .handoff     (handoff[track]),
        .handed      (handed[track]),
        .discarded   (discarded[track]),
        .seq         (seq[track]),
        .ring        (ring[track]),
        .queued      (queued[track]),
        .ahead       (ahead[track]),
        .ok_place    (ok_place[track]),
        .ok_reuse    (ok_reuse[track]),
        .ok_overwrite(ok_overwrite[track]),
        .ok_cancel   (ok_cancel[track]),
        .ok_pass     (ok_pass[track]),
        .ok_handoff  (ok_handoff[track]),
        .ok_ring     (ok_ring[track]),
        .ok_queue    (ok_queue[track]),
        .ok_inv      (ok_inv[track])
    );
  end

  // Check ordering
  always_comb begin
    if (rst_n && !init) begin
      // Hand over a surviving younger byte only once the surviving older one has gone
      a_wcb_order :
      assert (!(handoff[YOUNGER] && survives[YOUNGER] && pending[OLDER] && survives[OLDER]) ||
          handoff[OLDER]);

      // Place each write in a line that is still open to it
      a_wcb_place_open : assert (&ok_place);
      a_wcb_slot_reuse : assert (&ok_reuse);

      // Merge over a byte only with a later write to it
      a_wcb_overwrite_same : assert (&ok_overwrite);

      // Cancel only an older full-cover write of the same doorbell in an uncommitted line
      a_wcb_cancel_legal : assert (&ok_cancel);

      // Send a surviving byte with its line and never send a cancelled one
      a_wcb_byte_pass : assert (&ok_pass);
      a_wcb_byte_handoff : assert (&ok_handoff);

      // Keep the tracked bytes where they were placed
      a_wcb_byte_ring : assert (&ok_ring);
      a_wcb_byte_queue : assert (&ok_queue);

      // Keep the younger write behind the older one
      a_wcb_younger_behind : assert (!(placed[YOUNGER] && !discarded[OLDER]) || placed[OLDER]);
    end
  end

  // Keep the two surviving writes in order at every stage
  // A younger write is picked in a later cycle, so it is never placed ahead of the older one.
  assign both = survives[OLDER] && survives[YOUNGER] && !discarded[OLDER] && !discarded[YOUNGER];

  if (INVARIANTS) begin : g_inv
    always_comb begin
      if (rst_n && !init) begin
        a_wcb_inv_track : assert (&ok_inv);
        a_wcb_inv_chosen : assert (!chosen[YOUNGER] || chosen[OLDER]);
        a_wcb_inv_ring_order :
        assert (!(both && ring[OLDER] && ring[YOUNGER]) ||
            ((seq[OLDER] - desc_seq) <= (seq[YOUNGER] - desc_seq)));
        a_wcb_inv_ring_first :
        assert (!(both && ring[OLDER]) || !(queued[YOUNGER] || handed[YOUNGER]));
        a_wcb_inv_queue_order :
        assert (!(both && queued[OLDER] && queued[YOUNGER]) || (ahead[OLDER] <= ahead[YOUNGER]));
        a_wcb_inv_queue_first : assert (!(both && queued[OLDER]) || !handed[YOUNGER]);
      end
    end
  end

  assign open_floored = open_floored_q;

  // Note a full turn of the line sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrapped_q <= 1'b0;
    end else if (line_open && (tail == '1)) begin
      wrapped_q <= 1'b1;
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n && !init) begin
      c_wcb_order : cover (handoff[YOUNGER] && survives[YOUNGER] && handed[OLDER]);
      c_wcb_cancel :
      cover (handoff[YOUNGER] && survives[YOUNGER] && cancelled[OLDER] && !discarded[OLDER]);
      c_wcb_cancel_back :
      cover (handoff[YOUNGER] && survives[YOUNGER] && cancelled[OLDER] &&
          (seq[OLDER] != seq[YOUNGER]));
      c_wcb_same_line : cover (handoff[OLDER] && handoff[YOUNGER]);
      c_wcb_wrap : cover (wrapped_q && handoff[YOUNGER] && survives[YOUNGER] && cancelled[OLDER]);
    end
  end

endmodule
