// Write-combining order checker

module odr_wcb_order_checker
  import odr_pkg::*;
#(
    parameter  int WCB_LINES  = 8,
    parameter  int SEQ_W      = 5,
    parameter  int DESC_DEPTH = 2,
    parameter  int SEND_BOUND = WCB_LINES + 4,
    localparam int IDX_W      = $clog2(WCB_LINES),
    localparam int ID_W       = 32
) (
    input logic clk,
    input logic rst_n,
    input logic contained,
    input logic release_pulse,

    // Beats through the two input stages
    input logic accept,
    input logic check_valid,

    // Placement and supersede
    input logic                  place,
    input logic                  line_open,
    input logic                  line_merge,
    input logic [     SEQ_W-1:0] tail,
    input logic [     SEQ_W-1:0] commit,
    input logic [LINE_ADDR_W-1:0] beat_line,
    input logic [LINE_BYTES-1:0] beat_be,
    input logic                  beat_db,
    input logic                  beat_full,
    input logic [  DB_IDX_W-1:0] beat_index,
    input logic                  supersede,
    input logic [     SEQ_W-1:0] target,

    // Descriptors
    input logic                  desc_push,
    input logic                  desc_step,
    input logic [     SEQ_W-1:0] desc_seq,
    input logic                  desc_valid,
    input logic                  desc_ready,
    input logic [LINE_BYTES-1:0] desc_be,

    // Line data
    input logic                 data_valid,
    input logic                 data_ready,
    input logic [    SEQ_W-1:0] data_seq,
    input logic                 data_idle,
    input logic [WCB_LINES-1:0] line_live,
    input logic                 data_push,
    input logic                 data_pop,
    input logic                 data_empty,

    // Line contents
    input logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES],
    input logic [ LINE_BYTES-1:0] line_be  [WCB_LINES]
);

  localparam int QUEUE_W = $clog2(DESC_DEPTH + 1);
  localparam int WAIT_W = $clog2(SEND_BOUND + 2);
  localparam int HALF = 2 ** (SEQ_W - 1);
  localparam int ENTRY_W = $clog2(DESC_DEPTH);

  typedef logic [ID_W-1:0] id_t;

  logic                  ring_clear;
  id_t                   accept_id_q;
  id_t                   check_id_q;
  id_t                   beat_id_q;

  // Owner of every byte, with the doorbell it belongs to
  id_t                   owner_q        [WCB_LINES][LINE_BYTES];
  logic [LINE_BYTES-1:0] owner_full_q   [WCB_LINES];
  logic [  DB_IDX_W-1:0] owner_index_q  [WCB_LINES][LINE_BYTES];
  logic [LINE_BYTES-1:0] expect_q       [WCB_LINES];
  logic [ WCB_LINES-1:0] floored_q;
  logic                  raised_q;
  id_t                   raise_id_q;
  logic [    DB_MAX-1:0] latest_valid_q;
  id_t                   latest_id_q    [DB_MAX];

  // Descriptors between the ring and the line port
  logic [LINE_BYTES-1:0] queue_be_q     [DESC_DEPTH];
  id_t                   queue_first_q  [DESC_DEPTH];
  id_t                   queue_last_q   [DESC_DEPTH];
  logic [   QUEUE_W-1:0] queue_count_q;
  logic                  handed_q;
  id_t                   handed_last_q;

  logic [     IDX_W-1:0] tail_slot;
  logic [     IDX_W-1:0] open_slot;
  logic [     IDX_W-1:0] target_slot;
  logic [     IDX_W-1:0] desc_slot;
  logic                  raiser;
  logic [LINE_BYTES-1:0] cancelled;
  logic                  cancel_ok;
  logic [ WCB_LINES-1:0] held;
  logic [ WCB_LINES-1:0] skew;
  id_t                   push_first;
  id_t                   push_last;
  logic                  pop;
  logic                  send_wait;
  logic [ WCB_LINES-1:0] send_held;
  logic [    WAIT_W-1:0] send_wait_q;
  logic                  lag_wait_q;
  logic [       SEQ_W:0] lag_opens_q;

  assign ring_clear  = contained || release_pulse;
  assign tail_slot   = tail[IDX_W-1:0];
  assign open_slot   = IDX_W'(tail - 1'b1);
  assign target_slot = target[IDX_W-1:0];
  assign desc_slot   = desc_seq[IDX_W-1:0];
  assign raiser      = beat_db && !beat_full;
  assign pop         = desc_valid && desc_ready;

  // Number beats as the buffer takes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_id_q <= '0;
    end else if (accept) begin
      accept_id_q <= accept_id_q + 1'b1;
    end
    if (accept) begin
      check_id_q <= accept_id_q;
    end
    if (check_valid) begin
      beat_id_q <= check_id_q;
    end
  end

  // Judge the bytes that a supersede clears
  // A cleared byte must hold the latest full-cover write of the same doorbell, placed after the
  // last write that raised the floor and in a line that no such write has reached.
  always_comb begin
    cancelled = supersede ? (beat_be & expect_q[target_slot]) : '0;
    cancel_ok = ((target - commit) < (tail - commit)) && !floored_q[target_slot];
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      id_t owner;
      owner = owner_q[target_slot][byte_idx];
      if (cancelled[byte_idx]) begin
        if (!owner_full_q[target_slot][byte_idx] ||
            (owner_index_q[target_slot][byte_idx] != beat_index) ||
            !latest_valid_q[beat_index] || (latest_id_q[beat_index] != owner) ||
            (raised_q && ($signed(owner - raise_id_q) <= 0))) begin
          cancel_ok = 1'b0;
        end
      end
    end
  end

  // Follow byte ownership in the ring
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      floored_q      <= '0;
      raised_q       <= 1'b0;
      latest_valid_q <= '0;
    end else if (place) begin
      if (raiser) begin
        raised_q   <= 1'b1;
        raise_id_q <= beat_id_q;
      end
      if (beat_full) begin
        latest_valid_q[beat_index] <= 1'b1;
        latest_id_q[beat_index]    <= beat_id_q;
      end
      if (line_open) begin
        floored_q[tail_slot] <= raiser;
      end else if (raiser) begin
        floored_q[open_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (supersede) begin
      expect_q[target_slot] <= expect_q[target_slot] & ~beat_be;
    end
    if (place && (line_open || line_merge)) begin
      logic [IDX_W-1:0] slot;
      slot = line_open ? tail_slot : open_slot;
      if (line_open) begin
        expect_q[slot] <= beat_be;
      end else begin
        expect_q[slot] <= (supersede && (target_slot == slot)) ?
            ((expect_q[slot] & ~beat_be) | beat_be) : (expect_q[slot] | beat_be);
      end
      for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
        if (beat_be[byte_idx]) begin
          owner_q[slot][byte_idx]       <= beat_id_q;
          owner_full_q[slot][byte_idx]  <= beat_full;
          owner_index_q[slot][byte_idx] <= beat_index;
        end
      end
    end
  end

  // Compare held lines with the bytes expected in them
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(slot) - desc_slot;
      held[slot] = SEQ_W'(offset) < (tail - desc_seq);
      skew[slot] = held[slot] && (line_be[slot] != expect_q[slot]);
    end
  end

  // Note the oldest and youngest owner of a line leaving the ring
  always_comb begin
    logic any;
    any = 1'b0;
    push_first = '0;
    push_last = '0;
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      id_t owner;
      owner = owner_q[desc_slot][byte_idx];
      if (expect_q[desc_slot][byte_idx]) begin
        if (!any || ($signed(owner - push_first) < 0)) begin
          push_first = owner;
        end
        if (!any || ($signed(owner - push_last) > 0)) begin
          push_last = owner;
        end
        any = 1'b1;
      end
    end
  end

  // Queue descriptors in step with the buffer
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      queue_count_q <= '0;
      handed_q      <= 1'b0;
    end else begin
      if (pop) begin
        for (int entry = 0; entry < DESC_DEPTH - 1; entry++) begin
          queue_be_q[entry]    <= queue_be_q[entry+1];
          queue_first_q[entry] <= queue_first_q[entry+1];
          queue_last_q[entry]  <= queue_last_q[entry+1];
        end
        handed_q      <= 1'b1;
        handed_last_q <= queue_last_q[0];
      end
      if (desc_push) begin
        logic [ENTRY_W-1:0] entry;
        entry = ENTRY_W'(queue_count_q - QUEUE_W'(pop));
        queue_be_q[entry]    <= line_be[desc_slot];
        queue_first_q[entry] <= push_first;
        queue_last_q[entry]  <= push_last;
      end
      queue_count_q <= queue_count_q + QUEUE_W'(desc_push) - QUEUE_W'(pop);
    end
  end

  // Count the cycles without a line sent while committed lines wait and the transmit side is ready
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(slot) - data_seq[IDX_W-1:0];
      send_held[slot] = line_live[slot] && (SEQ_W'(offset) < (commit - data_seq));
    end
  end

  assign send_wait = desc_ready && data_ready && !(data_valid && data_ready) &&
      ((send_held != '0) || !data_idle);

  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear || !send_wait) begin
      send_wait_q <= '0;
    end else if (send_wait_q != WAIT_W'(SEND_BOUND + 1)) begin
      send_wait_q <= send_wait_q + 1'b1;
    end
  end

  // Count the lines opened while a line pushed into the empty data queue waits unsent
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      lag_wait_q  <= 1'b0;
      lag_opens_q <= '0;
    end else if (!lag_wait_q) begin
      lag_wait_q  <= data_push && data_empty;
      lag_opens_q <= '0;
    end else if (data_pop) begin
      lag_wait_q <= 1'b0;
    end else if (place && line_open && (lag_opens_q != '1)) begin
      lag_opens_q <= lag_opens_q + 1'b1;
    end
  end

  // Place a beat only in a line that has not gone to the line port
  a_wcb_place_open :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      place && line_merge |-> (tail != desc_seq) &&
      !(desc_step && (desc_seq == tail - 1'b1)))
  else $error("odr_wcb: beat merged into line %0d after it left", tail - 1'b1);
  c_wcb_place_open :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear)
      place && line_merge && ((tail - desc_seq) == SEQ_W'(1)));

  a_wcb_slot_reuse :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      place && line_open |-> (tail - desc_seq) < SEQ_W'(WCB_LINES))
  else $error("odr_wcb: line opened over line %0d before it left", tail);
  c_wcb_slot_reuse :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear)
      place && line_open && ((tail - desc_seq) == SEQ_W'(WCB_LINES - 1)));

  // Merge over bytes only with a write to the same line
  a_wcb_overwrite_same :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      place && line_merge |-> line_addr[open_slot] == beat_line)
  else $error("odr_wcb: beat for line %h merged into line %h", beat_line, line_addr[open_slot]);
  c_wcb_overwrite_same :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear)
      place && line_merge && ((expect_q[open_slot] & beat_be) != '0));

  // Skip only a line whose bytes were all cancelled
  a_wcb_skip_dead :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      desc_step && !desc_push |-> expect_q[desc_slot] == '0)
  else $error("odr_wcb: line %0d skipped with bytes %h still to send", desc_seq, expect_q[desc_slot]);
  c_wcb_skip_dead :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear) desc_step && !desc_push);

  // Hand over lines in write order
  a_wcb_order :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      pop && handed_q |-> $signed(queue_first_q[0] - handed_last_q) > 0)
  else $error("odr_wcb: beat %0d handed over after beat %0d", queue_first_q[0], handed_last_q);
  c_wcb_order :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear)
      pop && handed_q && (queue_first_q[0] != queue_last_q[0]));

  // Cancel only an older full-cover write of the same doorbell
  a_wcb_cancel_legal :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      cancelled != '0 |-> cancel_ok)
  else $error("odr_wcb: supersede in line %0d cleared bytes %h it must keep", target, cancelled);
  c_wcb_cancel_legal :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear)
      (cancelled != '0) && line_merge && (target_slot == open_slot));

  // Keep every surviving byte and no cancelled one
  a_wcb_bytes_kept :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear) skew == '0)
  else $error("odr_wcb: lines %b hold bytes other than their writes left", skew);
  c_wcb_bytes_kept :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear)
      supersede && (target_slot != open_slot));

  // Hand over each line with the bytes it had when it left the ring
  a_wcb_desc_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      pop |-> (queue_count_q != '0) && (desc_be == queue_be_q[0]))
  else $error("odr_wcb: descriptor bytes %h differ from the line's %h", desc_be, queue_be_q[0]);
  c_wcb_desc_bytes :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear)
      pop && (queue_count_q == QUEUE_W'(DESC_DEPTH)));

  // Send a committed line within the bound once the transmit side stays ready
  a_wcb_progress :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear)
      32'(send_wait_q) <= SEND_BOUND)
  else $error("odr_wcb: no line sent for %0d cycles with line %0d committed", send_wait_q, data_seq);
  c_wcb_progress :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear) send_wait_q != '0);

  // Keep sent within half the sequence range of the tail, where the stamp compares hold
  a_wcb_sent_lag :
  assert property (@(posedge clk) disable iff (!rst_n || ring_clear) 32'(lag_opens_q) < HALF)
  else $error("odr_wcb: %0d lines opened while line %0d waits unsent", lag_opens_q, data_seq);
  c_wcb_sent_lag :
  cover property (@(posedge clk) disable iff (!rst_n || ring_clear) lag_opens_q >= (SEQ_W + 1)'(2));

endmodule

bind odr_wcb odr_wcb_order_checker #(
    .WCB_LINES(WCB_LINES),
    .SEQ_W    (SEQ_W)
) u_wcb_order_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .contained    (ctl.contained),
    .release_pulse(ctl.release_pulse),
    .accept       (accept),
    .check_valid  (check_valid),
    .place        (place),
    .line_open    (line_open),
    .line_merge   (line_merge),
    .tail         (tail_q),
    .commit       (commit_q),
    .beat_line    (beat_line),
    .beat_be      (beat_be),
    .beat_db      (beat_db),
    .beat_full    (beat_full),
    .beat_index   (beat_index),
    .supersede    (supersede),
    .target       (beat_target),
    .desc_push    (desc_push),
    .desc_step    (desc_step),
    .desc_seq     (desc_seq_q),
    .desc_valid   (line.desc_valid),
    .desc_ready   (line.desc_ready),
    .desc_be      (line.desc_be),
    .data_valid   (line.data_valid),
    .data_ready   (line.data_ready),
    .data_seq     (data_seq),
    .data_idle    (u_data.idle),
    .line_live    (line_live),
    .data_push    (u_data.u_data_fifo.push),
    .data_pop     (u_data.u_data_fifo.pop),
    .data_empty   (u_data.u_data_fifo.count == '0),
    .line_addr    (line_addr),
    .line_be      (line_be)
);
