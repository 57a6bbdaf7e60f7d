// Write-combining commit and ring pointers

module odr_wcb_commit
  import odr_pkg::*;
#(
    parameter int WCB_LINES = 8,
    parameter int SEQ_W     = $clog2(WCB_LINES) + 2,
    parameter int TIME_W    = 17
) (
    input logic clk,
    input logic rst_n,

    // Containment and release
    input logic             drop,
    input logic             clear,
    input logic [SEQ_W-1:0] clear_seq,
    input logic             release_pulse,

    // Flush requests and time
    input logic              flush_request,
    input logic [TIME_W-1:0] now,

    // Beat pipeline
    input logic             wr_valid,
    input logic             accept,
    input logic             accept_merge,
    input logic [SEQ_W-1:0] lines_needed,
    input logic             check_valid,
    input logic             check_opens,
    input logic             place,
    input logic             beat_merge,
    input logic             line_open,
    input logic             line_merge,
    input logic             beat_first,
    input logic             beat_last,
    input logic             beat_combinable,

    // Deadlines of placed beats and lines
    input logic              inherit,
    input logic [TIME_W-1:0] place_deadline,
    input logic [TIME_W-1:0] line_deadline [WCB_LINES],

    // Transmit side, which frees slots
    input logic                 data_step,
    input logic [    SEQ_W-1:0] desc_seq,
    input logic [WCB_LINES-1:0] line_live,

    // Ring pointers and the open line
    output logic [ SEQ_W-1:0] tail_q,
    output logic [ SEQ_W-1:0] tail_next,
    output logic [ SEQ_W-1:0] commit_q,
    output logic [ SEQ_W-1:0] commit_next,
    output logic [ SEQ_W-1:0] occupancy,
    output logic [ SEQ_W-1:0] open_seq,
    output logic [ SEQ_W-1:0] place_seq,
    output logic              open_valid,
    output logic              open_live,
    output logic              open_due_q,
    output logic [TIME_W-1:0] open_deadline_q,
    output logic              seal_q,
    output logic              close_valid,
    output logic              close_committed,

    // Commit causes
    output logic flush,
    output logic commit_all,
    output logic commit_oldest,
    output logic seal_want,
    output logic seal_hold,
    output logic expire_apply,
    output logic expire_step,
    output logic expire_hold,
    output logic deadline_commit,

    // Write still arriving
    output logic             write_open_q,
    output logic [SEQ_W-1:0] write_start_q
);

  localparam int IDX_W = $clog2(WCB_LINES);
  localparam int COMMIT_AHEAD = 2;
  localparam int DESC_AHEAD = 2;
  localparam logic [SEQ_W-1:0] RING_SIZE = SEQ_W'(WCB_LINES);

  logic [ SEQ_W-1:0] data_seq;
  logic              open_committed;
  logic              ring_pressure;
  logic [ SEQ_W-1:0] lines_short;
  logic [ SEQ_W-1:0] commit_offset;
  logic [ SEQ_W-1:0] desc_waiting;
  logic              commit_dead;
  logic              commit_demand;
  logic              expire_valid;
  logic [ SEQ_W-1:0] expire_seq;
  logic [ SEQ_W-1:0] expire_offset;
  logic [ SEQ_W-1:0] expire_target;
  logic              merge_inflight;
  logic              hold_valid;
  logic [ SEQ_W-1:0] hold_seq;
  logic [ SEQ_W-1:0] hold_offset;
  logic [TIME_W-1:0] open_elapsed;
  logic              open_reached;
  logic [ SEQ_W-1:0] write_start_next;
  logic              write_passed;
  logic              cover_tail;
  logic              cover_tail_next;
  logic              cover_expire;
  logic              cover_hold;
  logic              cover_oldest;
  logic              close_cover;

  // Keep a copy of the data pointer
  // The data path registers its own pointer, but reading that one here would run a path from
  // its flop through the commit decision into near_push. The copy moves on data_step and the
  // clear exactly as the data path's pointer does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_seq <= '0;
    end else if (clear) begin
      data_seq <= clear_seq;
    end else begin
      data_seq <= data_seq + SEQ_W'(data_step);
    end
  end

  // Place the beat in the ring
  assign open_seq = tail_q - 1'b1;
  assign occupancy = tail_q - data_seq;
  assign open_committed = open_valid && (commit_q == tail_q);
  assign open_live = open_valid && !open_committed;
  assign close_valid = open_valid && (open_committed || line_open);
  assign tail_next = tail_q + SEQ_W'(line_open);
  assign place_seq = beat_merge ? open_seq : tail_q;

  // Commit ahead for a beat that needs a slot
  // A beat held for a slot commits the oldest uncommitted line in each cycle until the
  // committed lines cover the slots it lacks and COMMIT_AHEAD more, which hides the two cycles
  // from a commit to its free slot. The open line is left alone, because lines that are
  // committed leave on their own and every merge into the open line needs no slot.
  assign commit_all = place && beat_last && !beat_combinable;
  assign ring_pressure = wr_valid && !accept_merge && !drop &&
      ((lines_needed + SEQ_W'(COMMIT_AHEAD)) > RING_SIZE);
  assign lines_short = lines_needed + SEQ_W'(COMMIT_AHEAD) - RING_SIZE;
  assign commit_offset = commit_q - data_seq;

  // Commit only what the transmit side takes soon
  // A committed line frees its slot only once its descriptor has been taken, so lines
  // committed past that point would only be lost to supersede and merge.
  assign desc_waiting = commit_q - desc_seq;
  assign commit_demand = desc_waiting < SEQ_W'(DESC_AHEAD);

  // Commit a dead line at the head of the uncommitted lines at once
  // It has nothing to send and can no longer merge, so this only returns its slot sooner.
  assign commit_dead = !line_live[commit_q[IDX_W-1:0]] && ((tail_q - commit_q) > SEQ_W'(1));

  assign commit_oldest = ((ring_pressure && (commit_offset < lines_short) && commit_demand) ||
      commit_dead) && ((tail_q - commit_q) > SEQ_W'(1));
  assign expire_offset = expire_seq - data_seq;

  // A target computed two cycles ago can lie below the data pointer by now, which wraps its
  // offset past the occupancy, so such a target is dropped.
  assign expire_apply = expire_valid && (expire_offset > commit_offset) &&
      (expire_offset <= occupancy);

  // Stop a deadline short of the lines that a write is still filling
  // The scan flags are two cycles old, so a write that started since then is caught here. A
  // multi-beat write holds its lines from its first beat's handshake to the placement of its
  // last beat, and a predicted merge holds the open line until it has merged. The flags are
  // raised again in every cycle, so the held lines are committed once the hold ends.
  assign merge_inflight = (check_valid && !check_opens) || (accept && accept_merge);
  assign hold_valid = write_open_q ||
      (open_live && !line_open && (merge_inflight || (line_merge && beat_first && !beat_last)));
  assign hold_seq = write_open_q ? write_start_q : open_seq;
  assign hold_offset = hold_seq - data_seq;
  assign expire_hold = expire_apply && hold_valid && (expire_offset > hold_offset);
  assign expire_target = expire_hold ? hold_seq : expire_seq;
  assign expire_step = expire_apply && (!expire_hold || (hold_offset > commit_offset));

  // Keep new writes out of an open line at its deadline
  // Without this a stream of writes into the line would hold it for good. The flag is set from
  // the cycle in which the deadline is reached, and it is cleared when another line opens. It
  // stays set while the line is open, because a line held under a multi-beat write can pass its
  // deadline by more than the compare's range.
  assign open_elapsed = now - open_deadline_q;
  assign open_reached = !open_elapsed[TIME_W-1] || (open_elapsed == '1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_due_q <= 1'b0;
    end else begin
      open_due_q <= open_valid && (open_reached || open_due_q) && !line_open &&
          !(line_merge && inherit);
    end
  end

  // Track the open line's deadline
  always_ff @(posedge clk) begin
    if (line_open || (line_merge && inherit)) begin
      open_deadline_q <= place_deadline;
    end
  end

  // Hold back a flush of the open line under a predicted merge
  // A flush while a beat that was predicted to merge is still in the pipeline commits the older
  // lines at once and the open line once that beat has merged. No merge is predicted meanwhile,
  // so the delay is at most two cycles. The open flag stays high for a cycle after its line is
  // committed, and a hold in that cycle would move the commit pointer back over a line already
  // sent, so only a live open line is held.
  assign flush = flush_request && !drop;
  assign seal_want = flush || seal_q;
  assign seal_hold = seal_want && merge_inflight && !line_open && open_live;

  always_comb begin
    if (commit_all) begin
      commit_next = tail_next;
    end else if (seal_want && !seal_hold) begin
      commit_next = tail_q;
    end else if (seal_hold) begin
      commit_next = open_seq;
    end else if (expire_step) begin
      commit_next = expire_target;
    end else if (commit_oldest) begin
      commit_next = commit_q + 1'b1;
    end else begin
      commit_next = commit_q;
    end
  end

  assign deadline_commit = !commit_all && !seal_want && expire_step;

  // Check each commit target against the open line
  // A closing line is committed when the commit pointer already covers it or moves over it in
  // this cycle. Each target is compared with the open line from registered pointers, and the
  // commit causes only pick the result, which keeps the subtract and compare of commit_next off
  // the path into near_push.
  assign cover_tail = tail_q != commit_q;
  assign cover_tail_next = cover_tail && !(line_open && ((tail_q + 1'b1) == commit_q));
  assign cover_expire = (open_seq - commit_q) < (expire_seq - commit_q);
  assign cover_hold = (open_seq - commit_q) < (hold_seq - commit_q);
  assign cover_oldest = open_seq == commit_q;

  always_comb begin
    if (commit_all) begin
      close_cover = cover_tail_next;
    end else if (seal_want && !seal_hold) begin
      close_cover = cover_tail;
    end else if (seal_hold) begin
      close_cover = 1'b0;
    end else if (expire_step) begin
      close_cover = expire_hold ? cover_hold : cover_expire;
    end else if (commit_oldest) begin
      close_cover = cover_oldest;
    end else begin
      close_cover = 1'b0;
    end
  end

  assign close_committed = open_committed || close_cover;

  // Update pointers and the open flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q     <= '0;
      commit_q   <= '0;
      seal_q     <= 1'b0;
      open_valid <= 1'b0;
    end else if (clear) begin
      tail_q     <= clear_seq;
      commit_q   <= clear_seq;
      seal_q     <= 1'b0;
      open_valid <= 1'b0;
    end else begin
      tail_q   <= tail_next;
      commit_q <= commit_next;
      seal_q   <= seal_hold;
      if (line_open) begin
        open_valid <= 1'b1;
      end else if (close_valid) begin
        open_valid <= 1'b0;
      end
    end
  end

  // Track the lines of a write whose last beat is still to come
  // A write enters the buffer with its last beat, so the lines that it fills are kept out of
  // the deadline scan until then. Otherwise a hold of zero would commit the first line of a
  // multi-beat write under its later beats and split the write.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_open_q <= 1'b0;
    end else if (place) begin
      write_open_q <= !beat_last;
    end
  end

  // Start from the line of the first beat
  // A first beat that merges lands in the open line below the tail, which must be held as well,
  // or its deadline can commit it under the later beats of the write. A flush can commit the
  // start, so the start then follows the commit pointer to keep its ring offset valid.
  assign write_start_next = (place && beat_first) ? place_seq : write_start_q;
  assign write_passed = (commit_next - commit_q) > (write_start_next - commit_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_start_q <= '0;
    end else if (clear) begin
      write_start_q <= clear_seq;
    end else if (write_passed) begin
      write_start_q <= commit_next;
    end else begin
      write_start_q <= write_start_next;
    end
  end

  // Scan deadlines of uncommitted lines
  odr_wcb_deadline #(
      .LINES (WCB_LINES),
      .SEQ_W (SEQ_W),
      .TIME_W(TIME_W)
  ) u_deadline (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (release_pulse),
      .deadline    (line_deadline),
      .commit      (commit_q),
      .tail        (tail_q),
      .line_open   (line_open),
      .write_open  (write_open_q),
      .write_start (write_start_q),
      .expire_valid(expire_valid),
      .expire_seq  (expire_seq)
  );

endmodule
