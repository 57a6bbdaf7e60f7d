// One tracked write byte in the write-combining buffer

module odr_wcb_track
  import odr_pkg::*;
#(
    parameter  int WCB_LINES  = 4,
    parameter  int SEQ_W      = 4,
    parameter  int DESC_DEPTH = 2,
    parameter  int DOORBELLS  = 2,
    localparam int IDX_W      = $clog2(WCB_LINES),
    localparam int CNT_W      = $clog2(DESC_DEPTH + 1),
    localparam int PTR_W      = (DESC_DEPTH > 1) ? $clog2(DESC_DEPTH) : 1,
    localparam int DESC_W     = LINE_ADDR_W + LINE_BYTES + 1
) (
    input logic clk,
    input logic rst_n,

    // Beat taken at the write port, and the tracked byte of its line
    input logic                   pick,
    input logic [ LINE_OFF_W-1:0] byte_sel,
    input logic [LINE_ADDR_W-1:0] wr_line,
    input logic                   wr_full,
    input logic [   DB_IDX_W-1:0] wr_index,
    input logic                   contained,

    // Line port
    input logic                   desc_valid,
    input logic                   desc_ready,
    input logic [LINE_ADDR_W-1:0] desc_addr,
    input logic [ LINE_BYTES-1:0] desc_be,

    // Placement and supersede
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
    input logic                   open_floored,

    // Descriptor pointer and queue
    input logic [SEQ_W-1:0] desc_seq,
    input logic             desc_step,
    input logic             desc_push,
    input logic [CNT_W-1:0] desc_count,

    // Line contents
    input logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES],
    input logic [ LINE_BYTES-1:0] line_be  [WCB_LINES],

    // State for the invariants
    input logic                   check_valid,
    input logic [LINE_ADDR_W-1:0] check_line,
    input logic                   check_full,
    input logic [   DB_IDX_W-1:0] check_index,
    input logic                   beat_valid,
    input logic [      SEQ_W-1:0] floor_seq,
    input logic [     DB_MAX-1:0] entry_valid,
    input logic [      SEQ_W-1:0] entry_seq  [    DB_MAX],
    input logic [      PTR_W-1:0] desc_rd_ptr,
    input logic [     DESC_W-1:0] desc_mem   [DESC_DEPTH],
    input logic [LINE_ADDR_W-1:0] db_addr    [ DOORBELLS],
    input logic [ LINE_OFF_W-1:0] db_byte    [ DOORBELLS],

    // Life of the tracked byte
    output logic chosen,
    output logic placed,
    output logic pending,
    output logic survives,
    output logic cancelled,
    output logic handoff,
    output logic handed,
    output logic discarded,
    output logic [SEQ_W-1:0] seq,
    output logic ring,
    output logic queued,
    output logic [CNT_W-1:0] ahead,

    // Rule checks
    output logic ok_place,
    output logic ok_reuse,
    output logic ok_overwrite,
    output logic ok_cancel,
    output logic ok_pass,
    output logic ok_handoff,
    output logic ok_ring,
    output logic ok_queue,
    output logic ok_inv
);

  logic                   chosen_q;
  logic                   check_q;
  logic                   beat_q;
  logic                   ring_q;
  logic                   queued_q;
  logic [      CNT_W-1:0] ahead_q;
  logic                   handed_q;
  logic                   discard_q;
  logic                   survive_q;
  logic                   cancel_q;
  logic                   expect_q;
  logic                   known_q;
  logic                   floor_q;
  logic                   later_q;
  logic [      SEQ_W-1:0] seq_q;
  logic [LINE_ADDR_W-1:0] line_q;
  logic                   full_q;
  logic [   DB_IDX_W-1:0] index_q;

  logic [      IDX_W-1:0] slot;
  logic                   own_place;
  logic                   merge_hit;
  logic                   clear_hit;
  logic                   open_hit;
  logic                   pass;
  logic                   pop;
  logic                   cancel;
  logic                   legal;
  logic                   line_bit;
  logic [      SEQ_W-1:0] ring_offset;
  logic [      SEQ_W-1:0] ring_size;
  logic [      PTR_W-1:0] entry;
  logic [LINE_ADDR_W-1:0] entry_addr;
  logic [ LINE_BYTES-1:0] entry_be;
  logic                   committed;
  logic                   inv_stage;
  logic                   inv_life;
  logic                   inv_doorbell;
  logic                   inv_pipe;
  logic                   inv_queue;
  logic                   inv_floor;
  logic                   inv_later;
  logic                   on_doorbell;

  assign slot = seq_q[IDX_W-1:0];
  assign own_place = beat_q && place;
  assign merge_hit = ring_q && line_merge && (place_seq[IDX_W-1:0] == slot) && beat_be[byte_sel];
  assign clear_hit = ring_q && supersede && (target[IDX_W-1:0] == slot) && beat_be[byte_sel];
  assign open_hit = ring_q && line_open && (tail[IDX_W-1:0] == slot);
  assign pass = ring_q && desc_step && (desc_seq == seq_q);
  assign pop = desc_valid && desc_ready;
  assign handoff = queued_q && pop && (ahead_q == '0);
  assign line_bit = line_be[slot][byte_sel];
  assign cancel = clear_hit && survive_q;

  // Judge a cancel by the supersede rule
  // Only a later full-cover write of the same doorbell can cancel, and only while the line is
  // uncommitted, no write since has raised the floor and no other full-cover write of that
  // doorbell has been placed in between.
  assign legal = full_q && beat_full && (beat_index == index_q) && (beat_line == line_q) &&
      !floor_q && !later_q && ((seq_q - commit) < (tail - commit));

  // Follow the byte from the write port to the line port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_q  <= 1'b0;
      check_q   <= 1'b0;
      beat_q    <= 1'b0;
      ring_q    <= 1'b0;
      queued_q  <= 1'b0;
      ahead_q   <= '0;
      handed_q  <= 1'b0;
      discard_q <= 1'b0;
      survive_q <= 1'b0;
      cancel_q  <= 1'b0;
      expect_q  <= 1'b0;
      known_q   <= 1'b0;
      floor_q   <= 1'b0;
      later_q   <= 1'b0;
    end else if (contained && chosen_q && !handed_q) begin
      check_q   <= 1'b0;
      beat_q    <= 1'b0;
      ring_q    <= 1'b0;
      queued_q  <= 1'b0;
      discard_q <= 1'b1;
      survive_q <= 1'b0;
    end else begin
      check_q <= pick;
      if (pick) begin
        chosen_q  <= 1'b1;
        survive_q <= 1'b1;
        expect_q  <= 1'b1;
        known_q   <= 1'b1;
      end
      beat_q <= check_q;
      if (own_place) begin
        ring_q  <= 1'b1;
        floor_q <= line_merge && open_floored;
      end

      // Note later writes that protect the byte or take it over
      if (ring_q && place && beat_db && !beat_full) begin
        floor_q <= 1'b1;
      end
      if (ring_q && place && beat_full && (beat_index == index_q)) begin
        later_q <= 1'b1;
      end
      if (clear_hit) begin
        survive_q <= 1'b0;
        expect_q  <= 1'b0;
      end
      if (cancel) begin
        cancel_q <= 1'b1;
      end
      if (merge_hit) begin
        survive_q <= 1'b0;
        known_q   <= 1'b0;
      end

      // Leave the ring and queue for the line port
      if (pass) begin
        ring_q   <= 1'b0;
        queued_q <= desc_push;
        ahead_q  <= desc_count - CNT_W'(pop && (desc_count != '0));
        if (!desc_push) begin
          handed_q <= 1'b1;
        end
      end else if (queued_q && pop) begin
        if (ahead_q == '0) begin
          queued_q <= 1'b0;
          handed_q <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      line_q  <= wr_line;
      full_q  <= wr_full;
      index_q <= wr_index;
    end
    if (own_place) begin
      seq_q <= place_seq;
    end
  end

  // Check every step against the ordering rules
  assign ring_offset = seq_q - desc_seq;
  assign ring_size   = tail - desc_seq;

  always_comb begin
    ok_place = 1'b1;
    ok_reuse = 1'b1;
    ok_overwrite = 1'b1;
    ok_cancel = 1'b1;
    ok_pass = 1'b1;
    ok_handoff = 1'b1;
    ok_ring = 1'b1;
    ok_queue = 1'b1;

    // Place only in a line of the beat's own address that has not gone to the line port
    if (own_place) begin
      ok_place = (beat_line == line_q) && beat_be[byte_sel] &&
          ((place_seq - desc_seq) < (tail_next - desc_seq)) &&
          !(desc_step && (desc_seq == place_seq));
    end

    // Reuse the slot only after its line has gone
    ok_reuse = !open_hit;

    // Merge over the byte only with a later write to the same address
    if (merge_hit) begin
      ok_overwrite = beat_line == line_q;
    end

    // Cancel only by the supersede rule
    if (cancel) begin
      ok_cancel = legal;
    end

    // Keep a surviving byte and drop a cancelled one, and skip only a line without it
    if (pass && known_q) begin
      ok_pass = (line_bit == expect_q) && (desc_push || !expect_q);
    end

    if (handoff) begin
      ok_handoff = (desc_addr == line_q) && (!known_q || (desc_be[byte_sel] == expect_q));
    end

    // Keep the tracked line in the ring with the byte as expected
    if (ring_q) begin
      ok_ring = (ring_offset < ring_size) && (line_addr[slot] == line_q) &&
          (!known_q || (line_bit == expect_q));
    end

    if (queued_q) begin
      ok_queue = ahead_q < desc_count;
    end
  end

  // Check the invariants that make the rules inductive
  assign entry = PTR_W'((32'(desc_rd_ptr) + 32'(ahead_q)) % DESC_DEPTH);
  assign {entry_addr, entry_be} = desc_mem[entry][DESC_W-1:1];
  assign committed = (seq_q - commit) >= (tail - commit);

  // Give the byte exactly one stage once it is chosen
  assign inv_stage = chosen_q ? ((3'(check_q) + 3'(beat_q) + 3'(ring_q) + 3'(queued_q) +
                                  3'(handed_q) + 3'(discard_q)) == 3'd1) :
      !(check_q || beat_q || ring_q || queued_q || handed_q || discard_q || survive_q ||
        cancel_q || later_q);

  assign inv_life = (!survive_q || (expect_q && known_q)) &&
      (!(check_q || beat_q) || (!later_q && survive_q && !cancel_q));

  // Keep a full-cover write on the DW of its own doorbell
  assign inv_doorbell = !(chosen_q && full_q) ||
      ((32'(index_q) < DOORBELLS) && (line_q == db_addr[index_q]) &&
       (byte_sel[LINE_OFF_W-1:2] == db_byte[index_q][LINE_OFF_W-1:2]));

  // Hold the beat in the pipeline with its own fields
  assign inv_pipe = (!check_q || (check_valid && (check_line == line_q) &&
                                  (check_full == full_q) && (check_index == index_q))) &&
      (!beat_q || (beat_valid && (beat_line == line_q) && beat_be[byte_sel] &&
                   (beat_full == full_q) && (beat_index == index_q)));

  // Keep a queued byte in its descriptor
  assign inv_queue = !queued_q || ((ahead_q < desc_count) && (entry_addr == line_q) &&
                                   (!known_q || (entry_be[byte_sel] == expect_q)));

  // Keep the floor above a surviving doorbell byte that no supersede may cancel
  always_comb begin
    on_doorbell = 1'b0;
    for (int db = 0; db < DOORBELLS; db++) begin
      if ((line_q == db_addr[db]) && (byte_sel[LINE_OFF_W-1:2] == db_byte[db][LINE_OFF_W-1:2])) begin
        on_doorbell = 1'b1;
      end
    end
  end

  assign inv_floor = !(ring_q && survive_q && on_doorbell && (!full_q || floor_q) && !committed) ||
      ((floor_seq - commit) > (seq_q - commit));

  // Move the doorbell entry off a byte that a later full-cover write took over
  assign inv_later = !(ring_q && survive_q && full_q && later_q && entry_valid[index_q]) ||
      (entry_seq[index_q] != seq_q);

  assign ok_inv = inv_stage && inv_life && inv_doorbell && inv_pipe && inv_queue && inv_floor &&
      inv_later;

  assign chosen = chosen_q;
  assign placed = ring_q || queued_q || handed_q;
  assign pending = chosen_q && !handed_q && !discard_q;
  assign survives = survive_q;
  assign cancelled = cancel_q;
  assign handed = handed_q;
  assign discarded = discard_q;
  assign seq = seq_q;
  assign ring = ring_q;
  assign queued = queued_q;
  assign ahead = ahead_q;

endmodule
