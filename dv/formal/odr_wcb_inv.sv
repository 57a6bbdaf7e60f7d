// Buffer invariants that make the ordering proof inductive

module odr_wcb_inv
  import odr_pkg::*;
#(
    parameter  int WCB_LINES = 4,
    parameter  int SEQ_W     = 4,
    parameter  int DOORBELLS = 2,
    localparam int IDX_W     = $clog2(WCB_LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic contained,
    input logic release_pulse,

    // Ring pointers
    input logic [SEQ_W-1:0] tail,
    input logic [SEQ_W-1:0] commit,
    input logic [SEQ_W-1:0] desc_seq,
    input logic [SEQ_W-1:0] data_seq,
    input logic [SEQ_W-1:0] data_copy,
    input logic [SEQ_W-1:0] floor_seq,
    input logic [SEQ_W-1:0] write_start,
    input logic             write_open,
    input logic             open_valid,

    // Pipeline
    input logic                   check_valid,
    input logic                   check_opens,
    input logic                   check_same_line,
    input logic [LINE_ADDR_W-1:0] check_line,
    input logic                   beat_valid,
    input logic                   beat_opens,
    input logic                   beat_merge,
    input logic                   beat_first,
    input logic [LINE_ADDR_W-1:0] beat_line,

    // Lines
    input logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES],
    input logic [ LINE_BYTES-1:0] line_be  [WCB_LINES],
    input logic [  WCB_LINES-1:0] line_live,

    // Doorbell table
    input logic [DB_MAX-1:0] entry_valid,
    input logic [ SEQ_W-1:0] entry_seq  [DB_MAX],

    // Harness state
    input logic open_floored,
    input logic in_write
);

  logic [    SEQ_W-1:0] occupancy;
  logic [    SEQ_W-1:0] open_seq;
  logic                 open_live;
  logic [    IDX_W-1:0] open_slot;
  logic [WCB_LINES-1:0] bad_live;
  logic [DOORBELLS-1:0] bad_entry;
  logic                 bad_unused;
  logic [    SEQ_W-1:0] pending_opens;
  logic                 cleared_q;

  // Note a ring clear, after which a beat predicted to merge may open a line instead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else begin
      cleared_q <= contained || release_pulse;
    end
  end

  assign occupancy = tail - data_seq;
  assign open_seq = tail - 1'b1;
  assign open_slot = open_seq[IDX_W-1:0];
  assign open_live = open_valid && (commit != tail);
  assign pending_opens = SEQ_W'(beat_valid && !contained && !beat_merge) +
      SEQ_W'(check_valid && check_opens);

  // Match the live flag to the bytes of every line in the ring
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(slot) - data_seq[IDX_W-1:0];
      bad_live[slot] = (SEQ_W'(offset) < occupancy) && (line_live[slot] != (line_be[slot] != '0));
    end
  end

  // Keep doorbell entries on lines in the ring
  always_comb begin
    for (int db = 0; db < DOORBELLS; db++) begin
      bad_entry[db] = entry_valid[db] && ((entry_seq[db] - data_seq) >= occupancy);
    end
    bad_unused = (entry_valid >> DOORBELLS) != '0;
  end

  // Check the invariants
  always_comb begin
    if (rst_n && !init) begin
      // Keep the pointers in ring order and the ring within its lines
      a_wcb_inv_occupancy : assert ((32'(occupancy) + 32'(pending_opens)) <= WCB_LINES);
      a_wcb_inv_pointers :
      assert (((desc_seq - data_seq) <= (commit - data_seq)) && ((commit - data_seq) <= occupancy));
      a_wcb_inv_data_copy : assert (data_copy == data_seq);
      a_wcb_inv_floor : assert ((floor_seq - commit) <= (tail - commit));
      a_wcb_inv_floored : assert (!open_floored || (floor_seq == tail));

      // Hold the open line and the write that fills it
      a_wcb_inv_open : assert (!open_valid || (occupancy != '0));
      a_wcb_inv_write_start :
      assert (((write_start - commit) <= (tail - commit)) &&
          (!write_open || ((write_start - commit) < (tail - commit)) || (write_start == commit)));
      a_wcb_inv_write_open :
      assert (!(!check_valid && !beat_valid && (write_open != in_write)) || !open_valid);
      a_wcb_inv_orphan :
      assert (!(beat_valid && !beat_first && !write_open && !contained) || !open_valid);

      // Keep line flags and doorbell entries in step with the lines
      a_wcb_inv_live : assert (bad_live == '0);
      a_wcb_inv_entry : assert ((bad_entry == '0) && !bad_unused);

      // Keep the merge prediction and the line it compares with
      a_wcb_inv_predict :
      assert (!(beat_valid && !beat_opens && !contained && !cleared_q) || beat_merge);
      a_wcb_inv_same_line :
      assert (!(beat_valid && beat_merge) || (line_addr[open_slot] == beat_line));
      a_wcb_inv_check_line :
      assert (!(check_valid && !beat_valid && open_live) ||
          (check_same_line == (line_addr[open_slot] == check_line)));
      a_wcb_inv_last_line :
      assert (!(!check_valid && !beat_valid && open_live) || (line_addr[open_slot] == check_line));
      a_wcb_inv_beat_line : assert (!(beat_valid && !check_valid) || (beat_line == check_line));
    end
  end

endmodule
