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
    input logic                wr_valid,
    input logic                wr_ready,
    input logic [    WR_W-1:0] wr_payload,
    input logic [  STRB_W-1:0] wr_strb,
    input logic                wr_first,
    input logic                wr_last,
    input logic                wr_db_touch,
    input logic                wr_db_full,
    input logic [DB_IDX_W-1:0] wr_db_index,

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
    input logic                     commit_oldest,
    input logic                     line_open,
    input logic                     line_merge,
    input logic                     beat_opens,
    input logic                     open_valid,
    input logic                     desc_push,
    input logic                     bypass,
    input logic                     store_read,
    input logic                     read_pending,
    input logic                     barrier_push,
    input logic [BARRIER_CNT_W-1:0] barrier_count,
    input logic [BARRIER_CNT_W-1:0] armed_count,
    input logic                     desc_more,
    input logic                     barrier_done,
    input logic                     barrier_fail,

    // Flush and containment
    input logic flush,
    input logic contained,
    input logic release_pulse,
    input logic wcb_idle,

    // Deadlines
    input logic [TIME_W-1:0] now,
    input logic [TIME_W-1:0] deadline   [WCB_LINES],
    input logic              write_open,
    input logic [ SEQ_W-1:0] write_start,
    input logic              deadline_commit,
    input logic              expire_hold,
    input logic [ SEQ_W-1:0] commit_next,

    // Line contents
    input logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES],
    input logic [ LINE_BYTES-1:0] line_be  [WCB_LINES],
    input logic [  WCB_LINES-1:0] line_live,

    // Supersede
    input logic                   beat_valid,
    input logic                   beat_first,
    input logic                   beat_last,
    input logic [LINE_ADDR_W-1:0] beat_line,
    input logic [ LINE_BYTES-1:0] beat_be,
    input logic                   beat_full,
    input logic                   supersede,
    input logic [      SEQ_W-1:0] target,
    input logic [      SEQ_W-1:0] floor_seq,
    input logic [     DB_MAX-1:0] table_valid,
    input logic [      SEQ_W-1:0] table_seq  [DB_MAX]
);

  localparam int IDX_W = $clog2(WCB_LINES);
  localparam int HOLD_SLACK = 8;
  localparam int RELEASE_W = $clog2(HOLD_SLACK + 1);

  logic [     SEQ_W-1:0] occupancy;
  logic [     SEQ_W-1:0] held_lines;
  logic                  flush_wait_q;
  logic [     SEQ_W-1:0] flush_stamp_q;
  logic [           2:0] flush_age_q;
  logic                  flush_covered;
  logic [     SEQ_W-1:0] commit_offset;
  logic [     SEQ_W-1:0] desc_offset;
  logic [     SEQ_W-1:0] data_offset;
  logic [   COUNT_W-1:0] desc_count_q;
  logic [   COUNT_W-1:0] data_count_q;
  logic [   COUNT_W-1:0] desc_ahead;
  logic [   COUNT_W-1:0] done_count_q;
  logic [   COUNT_W-1:0] done_behind;
  logic [ WCB_LINES-1:0] overdue;
  logic [ WCB_LINES-1:0] uncommitted;
  logic [ WCB_LINES-1:0] late_now;
  logic [ WCB_LINES-1:0] late_q;
  logic [ WCB_LINES-1:0] wrapped;
  logic [ WCB_LINES-1:0] overdue_late;
  logic [ WCB_LINES-1:0] arriving;
  logic [     SEQ_W-1:0] first_seq_q;
  logic [     SEQ_W-1:0] last_commit_q;
  logic [ RELEASE_W-1:0] release_q            [WCB_LINES];
  logic [     SEQ_W-1:0] floor_offset;
  logic [     SEQ_W-1:0] target_offset;
  logic [     SEQ_W-1:0] target_commit_offset;
  logic [     IDX_W-1:0] target_slot;
  logic [ WCB_LINES-1:0] committed;
  logic [ WCB_LINES-1:0] held;
  logic [ WCB_LINES-1:0] committed_q;
  logic [ WCB_LINES-1:0] be_changed;
  logic [ WCB_LINES-1:0] be_lost;
  logic [ WCB_LINES-1:0] opened_q;
  logic [ WCB_LINES-1:0] dead_mismatch;
  logic [    DB_MAX-1:0] table_stale;
  logic [    DB_MAX-1:0] table_sole;
  logic [LINE_BYTES-1:0] be_q                 [WCB_LINES];
  logic [LINE_BYTES-1:0] clear_q;
  logic                  supersede_q;
  logic [     IDX_W-1:0] target_slot_q;
  logic                  full_cover_strb;
  logic                  merge_placed;
  logic                  multi_first;
  logic                  multi_open_q;
  logic                  multi_open;
  logic [     SEQ_W-1:0] multi_start_q;
  logic [     SEQ_W-1:0] multi_start;
  logic [     SEQ_W-1:0] multi_offset;

  logic                  desc_taken_q;
  logic                  wr_stalled_q;
  logic                  desc_stalled_q;
  logic                  data_stalled_q;
  logic [      WR_W-1:0] wr_payload_q;
  logic [    DESC_W-1:0] desc_payload_q;
  logic [    LINE_W-1:0] data_q;

  // Remember stalled handshakes
  always_ff @(posedge clk) begin
    if (!rst_n || release_pulse) begin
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

  // Measure the ring from the data pointer, which frees slots
  assign occupancy     = tail - data_seq;
  assign held_lines    = tail - sent;
  assign commit_offset = commit - data_seq;
  assign desc_offset   = desc_seq - data_seq;
  assign data_offset   = '0;

  // Count descriptors copied out and data taken, restarting with containment
  always_ff @(posedge clk) begin
    if (!rst_n || contained || release_pulse) begin
      desc_count_q <= '0;
      data_count_q <= '0;
      done_count_q <= '0;
    end else begin
      desc_count_q <= desc_count_q + COUNT_W'(desc_push);
      data_count_q <= data_count_q + COUNT_W'(data_valid && data_ready);
      done_count_q <= done_count_q + COUNT_W'(done);
    end
  end

  assign desc_ahead = desc_count_q - data_count_q;

  // Place the floor and the supersede target in the ring
  assign floor_offset = floor_seq - data_seq;
  assign target_offset = target - data_seq;
  assign target_commit_offset = target - commit;
  assign target_slot = target[IDX_W-1:0];

  // Mark committed slots and find byte enables that changed
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(slot) - data_seq[IDX_W-1:0];
      committed[slot] = SEQ_W'(offset) < commit_offset;
      held[slot] = SEQ_W'(offset) < occupancy;
      be_changed[slot] = line_be[slot] != be_q[slot];
      be_lost[slot] = |(be_q[slot] & ~line_be[slot] &
          ~((supersede_q && (target_slot_q == IDX_W'(slot))) ? clear_q : '0));
      dead_mismatch[slot] = line_live[slot] != (|line_be[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_q <= '0;
      opened_q    <= '0;
      supersede_q <= 1'b0;
    end else begin
      committed_q <= committed;
      opened_q    <= line_open ? (WCB_LINES'(1) << tail[IDX_W-1:0]) : '0;
      supersede_q <= supersede;
    end
    be_q          <= line_be;
    clear_q       <= beat_be;
    target_slot_q <= target_slot;
  end

  // Find table entries that name a line no longer in the ring
  always_comb begin
    for (int entry = 0; entry < DB_MAX; entry++) begin
      logic [SEQ_W-1:0] offset;
      offset = table_seq[entry] - data_seq;
      table_stale[entry] = table_valid[entry] && (offset >= occupancy);
      table_sole[entry]  = table_valid[entry] && (offset == '0) && (occupancy == SEQ_W'(1));
    end
  end

  // Check that a full-cover beat is one whole DW of one beat
  always_comb begin
    full_cover_strb = 1'b0;
    for (int dw = 0; dw < STRB_W / 4; dw++) begin
      if (wr_strb == (STRB_W'(4'hf) << (4 * dw))) begin
        full_cover_strb = 1'b1;
      end
    end
  end
  assign done_behind = data_count_q - done_count_q;

  // Keep the last commit pointer
  always_ff @(posedge clk) begin
    last_commit_q <= commit;
  end

  // Note the line of each first beat
  always_ff @(posedge clk) begin
    if (line_open && beat_first) begin
      first_seq_q <= tail;
    end else if (line_merge && beat_first) begin
      first_seq_q <= tail - 1'b1;
    end
  end

  // Mark lines held for a write still arriving
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(slot) - commit[IDX_W-1:0];
      arriving[slot] = write_open && (SEQ_W'(offset) >= (write_start - commit));
    end
  end

  // Time the release of held lines
  // A held line is due from the cycle its write completes, so it gets the usual slack from then.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      if (!rst_n) begin
        release_q[slot] <= '0;
      end else if (arriving[slot]) begin
        release_q[slot] <= RELEASE_W'(HOLD_SLACK);
      end else if (release_q[slot] != '0) begin
        release_q[slot] <= release_q[slot] - 1'b1;
      end
    end
  end

  // Find uncommitted lines past the hold bound
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic [ IDX_W-1:0] offset;
      logic [TIME_W-1:0] elapsed;
      offset = IDX_W'(slot) - commit[IDX_W-1:0];
      elapsed = now - deadline[slot];
      uncommitted[slot] = SEQ_W'(offset) < (tail - commit);
      late_now[slot] = !elapsed[TIME_W-1] && (elapsed > TIME_W'(HOLD_SLACK));
      wrapped[slot] = elapsed[TIME_W-1];
      overdue[slot] = uncommitted[slot] && late_now[slot] && !arriving[slot] &&
          (release_q[slot] == '0);
      overdue_late[slot] = uncommitted[slot] && late_q[slot] && !arriving[slot] &&
          (release_q[slot] == '0);
    end
  end

  // Remember a line past its hold bound until its slot opens again
  // The difference from the deadline turns negative again 2^(TIME_W-1) cycles after it, so a
  // line held that long under a multi-beat write is tracked by this flag alone.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      if (!rst_n || release_pulse || (line_open && (tail[IDX_W-1:0] == IDX_W'(slot)))) begin
        late_q[slot] <= 1'b0;
      end else if (late_now[slot]) begin
        late_q[slot] <= 1'b1;
      end
    end
  end

  // Follow the multi-beat write being placed
  // The write's first line is taken from the placement, and a commit by another cause that
  // passes it moves it up to the commit pointer.
  assign multi_first = (line_open || line_merge) && beat_first && !beat_last;
  assign multi_offset = multi_start_q - commit;

  always_comb begin
    if (multi_first) begin
      multi_start = line_open ? tail : tail - 1'b1;
    end else if (multi_offset > (tail - commit)) begin
      multi_start = commit;
    end else begin
      multi_start = multi_start_q;
    end
  end

  assign multi_open = multi_first || (multi_open_q && !((line_open || line_merge) && beat_last));

  always_ff @(posedge clk) begin
    if (!rst_n || contained || release_pulse) begin
      multi_open_q <= 1'b0;
    end else if (beat_valid && (line_open || line_merge)) begin
      multi_open_q <= !beat_last;
    end
    multi_start_q <= multi_start;
  end

  // Hold write beats until taken
  a_wcb_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stalled_q |-> wr_valid && (wr_payload == wr_payload_q))
  else $error("odr_wcb: write beat changed while stalled");
  c_wcb_wr_stable :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready);

  // Hold descriptors until taken, except where containment withdraws them
  a_wcb_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_stalled_q && !contained |-> desc_valid && (desc_payload == desc_payload_q))
  else $error("odr_wcb: descriptor changed while stalled");
  c_wcb_desc_stable :
  cover property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready);

  // Hold line data until taken, except where containment withdraws it
  a_wcb_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_stalled_q && !contained |-> data_valid && (data == data_q))
  else $error("odr_wcb: line data changed while stalled");
  c_wcb_data_stable :
  cover property (@(posedge clk) disable iff (!rst_n) data_valid && !data_ready);

  // Keep occupancy within the ring
  a_wcb_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= SEQ_W'(WCB_LINES))
  else $error("odr_wcb: %0d lines in a ring of %0d", occupancy, WCB_LINES);
  c_wcb_occupancy :
  cover property (@(posedge clk) disable iff (!rst_n) occupancy == SEQ_W'(WCB_LINES));

  // Keep commit between the data pointer and tail
  a_wcb_commit_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit_offset <= occupancy)
  else $error("odr_wcb: commit %0d outside data %0d and tail %0d", commit, data_seq, tail);
  c_wcb_commit_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      (commit_offset != '0) && (commit_offset != occupancy));

  // Keep sent behind data, data behind descriptors and descriptors behind commit
  a_wcb_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_lines >= occupancy) && (desc_offset <= commit_offset))
  else
    $error(
        "odr_wcb: data %0d, descriptor %0d and commit %0d out of order", data_seq, desc_seq, commit
    );
  c_wcb_pointer_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      (held_lines != occupancy) && (desc_offset != '0) && (desc_offset != commit_offset));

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
  assert property (@(posedge clk) disable iff (!rst_n) desc_ahead <= COUNT_W'(held_lines))
  else $error("odr_wcb: %0d descriptors ahead of data with %0d lines held", desc_ahead, held_lines);
  c_wcb_desc_data_count :
  cover property (@(posedge clk) disable iff (!rst_n) desc_ahead >= COUNT_W'(2));

  // Open a line only with a free slot
  a_wcb_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) line_open |-> occupancy < SEQ_W'(WCB_LINES))
  else $error("odr_wcb: line opened in a full ring");
  c_wcb_open_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_open && (occupancy == SEQ_W'(WCB_LINES - 1)));

  // Commit for a full ring short of the youngest line
  a_wcb_ring_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_oldest |-> (tail - commit) > SEQ_W'(1))
  else $error("odr_wcb: full-ring commit of the youngest line %0d", commit);
  c_wcb_ring_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_oldest && (commit != sent));

  // Commit a live line for ring pressure only while the transmit side takes descriptors
  a_wcb_ring_demand :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_oldest && line_live[commit[IDX_W-1:0]] |-> (commit - desc_seq) < SEQ_W'(2))
  else
    $error(
        "odr_wcb: ring-pressure commit of line %0d with descriptors from %0d not yet offered",
        commit,
        desc_seq
    );
  c_wcb_ring_demand :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_oldest && !line_live[commit[IDX_W-1:0]] && (tail - commit) > SEQ_W'(2));

  // Accept a beat only with a slot kept for it or a merge predicted
  a_wcb_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_ready && !contained |-> slot_room)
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

  // Commit a line held past the range of the deadline compare once its write has arrived
  a_wcb_hold_late :
  assert property (@(posedge clk) disable iff (!rst_n) overdue_late == '0)
  else $error("odr_wcb: uncommitted lines %b held past their deadline", overdue_late);
  c_wcb_hold_late :
  cover property (@(posedge clk) disable iff (!rst_n) (uncommitted & late_q & wrapped) != '0);

  // Hold every line of a write still arriving
  // The start may follow the commit pointer once a flush has committed the first line.
  a_wcb_write_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_open |-> ((write_start - commit) <= (tail - commit)) &&
      ((write_start == first_seq_q) || (write_start == commit)))
  else $error("odr_wcb: write held from line %0d, first beat in %0d", write_start, first_seq_q);
  c_wcb_write_start :
  cover property (@(posedge clk) disable iff (!rst_n) write_open && (first_seq_q != tail));

  // Move commit only towards the tail
  a_wcb_commit_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit - last_commit_q) <= (tail - last_commit_q))
  else $error("odr_wcb: commit moved from %0d to %0d with tail %0d", last_commit_q, commit, tail);
  c_wcb_commit_forward :
  cover property (@(posedge clk) disable iff (!rst_n) (commit - last_commit_q) > SEQ_W'(1));

  // Classify full-cover beats consistently
  a_wcb_full_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_db_full |-> wr_first && wr_last && wr_db_touch && full_cover_strb)
  else $error("odr_wcb: full-cover beat of doorbell %0d is not one whole DW", wr_db_index);
  c_wcb_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_ready && wr_db_full);

  // Supersede only in an uncommitted line
  a_wcb_supersede_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      supersede |-> beat_valid && beat_full && (target_commit_offset < (tail - commit)))
  else
    $error("odr_wcb: supersede in line %0d outside commit %0d and tail %0d", target, commit, tail);
  c_wcb_supersede_uncommitted :
  cover property (@(posedge clk) disable iff (!rst_n) supersede && (commit != sent));

  // Supersede only at or above the floor
  a_wcb_supersede_floor :
  assert property (@(posedge clk) disable iff (!rst_n) supersede |-> target_offset >= floor_offset)
  else $error("odr_wcb: supersede in line %0d below floor %0d", target, floor_seq);
  c_wcb_supersede_floor :
  cover property (@(posedge clk) disable iff (!rst_n) supersede && (floor_seq != commit));

  // Supersede only in a line holding the doorbell's address
  a_wcb_supersede_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      supersede |-> line_addr[target_slot] == beat_line)
  else
    $error(
        "odr_wcb: supersede in line %0d at %h for a doorbell at %h",
        target,
        line_addr[target_slot],
        beat_line
    );
  c_wcb_supersede_addr :
  cover property (@(posedge clk) disable iff (!rst_n)
      supersede && (target_commit_offset != (tail - commit - 1'b1)));

  // Clear bytes only by a supersede and only the doorbell's own
  a_wcb_clear_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) (be_lost & ~opened_q) == '0)
  else $error("odr_wcb: byte enables of lines %b cleared outside a supersede", be_lost & ~opened_q);
  c_wcb_clear_bytes :
  cover property (@(posedge clk) disable iff (!rst_n) supersede_q && !line_live[target_slot_q]);

  // Never change a committed line
  a_wcb_committed_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (committed & committed_q & be_changed) == '0)
  else
    $error(
        "odr_wcb: byte enables of committed lines %b changed", committed & committed_q & be_changed
    );
  c_wcb_committed_stable :
  cover property (@(posedge clk) disable iff (!rst_n) supersede && (committed != '0));

  // Keep live flags in step with byte enables
  a_wcb_live_flag :
  assert property (@(posedge clk) disable iff (!rst_n) (dead_mismatch & held) == '0)
  else $error("odr_wcb: live flags of lines %b disagree with their enables", dead_mismatch & held);
  c_wcb_live_flag :
  cover property (@(posedge clk) disable iff (!rst_n) (committed & ~line_live) != '0);

  // Keep the floor between commit and tail
  a_wcb_floor_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (floor_offset >= commit_offset) && (floor_offset <= occupancy))
  else $error("odr_wcb: floor %0d outside commit %0d and tail %0d", floor_seq, commit, tail);
  c_wcb_floor_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      (floor_offset != commit_offset) && (floor_offset != occupancy));

  // Point table entries only at lines in the ring
  a_wcb_table_live :
  assert property (@(posedge clk) disable iff (!rst_n) table_stale == '0)
  else $error("odr_wcb: doorbell entries %b name freed lines", table_stale);
  c_wcb_table_live :
  cover property (@(posedge clk) disable iff (!rst_n) table_sole != '0);

  // Open a line only for a beat counted as opening one at its handshake
  // A beat counted as opening may still merge, which only leaves its slot unused.
  a_wcb_merge_predicted :
  assert property (@(posedge clk) disable iff (!rst_n) line_open |-> beat_opens)
  else $error("odr_wcb: beat predicted to merge opened a line");
  c_wcb_merge_predicted :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_merge && (occupancy == SEQ_W'(WCB_LINES)));

  // Track the oldest flush until commit reaches its stamp
  assign flush_covered = (tail - commit) <= (tail - flush_stamp_q);

  always_ff @(posedge clk) begin
    if (!rst_n || contained || release_pulse) begin
      flush_wait_q <= 1'b0;
      flush_age_q  <= '0;
    end else if (flush_wait_q && !flush_covered) begin
      flush_age_q <= flush_age_q + 1'b1;
    end else if (flush) begin
      flush_wait_q  <= 1'b1;
      flush_stamp_q <= tail;
      flush_age_q   <= '0;
    end else begin
      flush_wait_q <= 1'b0;
    end
  end

  // Commit every line opened before a flush, the open line included
  a_wcb_flush_commit :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wait_q |-> flush_age_q < 3'd4)
  else $error("odr_wcb: flush at tail %0d not committed, commit %0d", flush_stamp_q, commit);
  c_wcb_flush_commit :
  cover property (@(posedge clk) disable iff (!rst_n) flush && open_valid && (tail != commit));

  // Find beats that were decided at the handshake to merge as they are placed
  assign merge_placed = beat_valid && !beat_opens && !contained;

  // Keep a line uncommitted until the beats decided to merge into it have merged
  // Such a beat reaches the youngest line, so a commit that overtook it shows as commit equal to
  // tail. A commit in the cycle of the merge takes effect after it and is allowed.
  a_wcb_flush_merge :
  assert property (@(posedge clk) disable iff (!rst_n) merge_placed |-> commit != tail)
  else $error("odr_wcb: open line %0d committed under a predicted merge", tail - 1'b1);
  c_wcb_flush_merge :
  cover property (@(posedge clk) disable iff (!rst_n)
      flush ##[1:2] (merge_placed && line_merge) ##1 (commit == tail));

  // Never commit a line by its deadline under a multi-beat write still being placed
  a_wcb_deadline_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      deadline_commit && multi_open |-> (commit_next - commit) <= (multi_start - commit))
  else
    $error(
        "odr_wcb: deadline commit to %0d over line %0d of an open multi-beat write",
        commit_next,
        multi_start
    );
  c_wcb_deadline_write :
  cover property (@(posedge clk) disable iff (!rst_n) expire_hold && multi_open);

  // Offer nothing while contained
  a_wcb_contained_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      contained |-> !desc_valid && !data_valid && !desc_more && !line_open && !line_merge)
  else $error("odr_wcb: line offered or placed while contained");
  c_wcb_contained_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) contained && wr_valid);

  // Take every beat while contained
  a_wcb_contained_ready :
  assert property (@(posedge clk) disable iff (!rst_n) contained |-> wr_ready)
  else $error("odr_wcb: write beat held while contained");
  c_wcb_contained_ready :
  cover property (@(posedge clk) disable iff (!rst_n) contained && barrier_fail);

  // Fail a barrier only with its done pulse
  a_wcb_barrier_fail :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_fail |-> barrier_done)
  else $error("odr_wcb: barrier_fail without barrier_done");
  c_wcb_barrier_fail :
  cover property (@(posedge clk) disable iff (!rst_n) barrier_fail);

  // Restart the counters on release
  a_wcb_release_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pulse |=> (tail == '0) && (commit == '0) && (sent == '0) && (data_seq == '0))
  else $error("odr_wcb: counters not cleared by release");
  c_wcb_release_reset :
  cover property (@(posedge clk) disable iff (!rst_n) release_pulse && wcb_idle);

  // Report idle only with nothing held
  a_wcb_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      wcb_idle |-> (tail == sent) && !desc_valid && !data_valid && !line_open && !line_merge)
  else $error("odr_wcb: idle with lines held");
  c_wcb_idle :
  cover property (@(posedge clk) disable iff (!rst_n) wcb_idle && !contained);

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
    .wr_strb(wr.strb),
    .wr_first(wr.first),
    .wr_last(wr.last),
    .wr_db_touch(wr.db_touch),
    .wr_db_full(wr.db_full),
    .wr_db_index(wr.db_index),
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
    .data_seq(data_seq),
    .slot_room(slot_room),
    .commit_oldest(commit_oldest),
    .line_open(line_open),
    .line_merge(line_merge),
    .beat_opens(beat_opens),
    .open_valid(open_valid),
    .desc_push(desc_push),
    .bypass(bypass),
    .store_read(store_read),
    .read_pending(read_pending),
    .barrier_push(barrier_push),
    .barrier_count(barrier_count),
    .armed_count(armed_count),
    .desc_more(line.desc_more),
    .barrier_done(wr.barrier_done),
    .barrier_fail(wr.barrier_fail),
    .flush(flush),
    .contained(ctl.contained),
    .release_pulse(ctl.release_pulse),
    .wcb_idle(ctl.wcb_idle),
    .now(now_q),
    .deadline(line_deadline),
    .write_open(write_open_q),
    .write_start(write_start_q),
    .deadline_commit(deadline_commit),
    .expire_hold(expire_hold),
    .commit_next(commit_next),
    .line_addr(line_addr),
    .line_be(line_be),
    .line_live(line_live),
    .beat_valid(beat_valid),
    .beat_first(beat_first),
    .beat_last(beat_last),
    .beat_line(beat_line),
    .beat_be(beat_be),
    .beat_full(beat_full),
    .supersede(supersede),
    .target(beat_target),
    .floor_seq(floor_q),
    .table_valid(u_doorbell.entry_valid_q),
    .table_seq(u_doorbell.entry_seq_q)
);
