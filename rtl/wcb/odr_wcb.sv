// Write-combining buffer

module odr_wcb
  import odr_pkg::*;
#(
    parameter int WCB_LINES = 8,
    parameter int SEQ_W = $clog2(WCB_LINES) + 2
) (
    input logic clk,
    input logic rst_n,

    // Only the hold limit is read here, because doorbells are decoded in the MMIO target.
    // verilator lint_off UNUSEDSIGNAL
    input port_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    odr_wr_if.snk    wr,
    odr_line_if.src  line,
    odr_seq_if.src   seq,
    odr_ctl_if.wcb   ctl,
    output wcb_evt_t evt
);

  localparam int IDX_W = $clog2(WCB_LINES);
  localparam int TIME_W = 17;
  localparam int BARRIER_DEPTH = 4;
  localparam int BARRIER_CNT_W = $clog2(BARRIER_DEPTH + 1);
  localparam int DESC_W = LINE_ADDR_W + LINE_BYTES + 1;
  localparam int DESC_DEPTH = 2;
  localparam bit USE_RAM = WCB_LINES > 8;
  localparam int COMMIT_AHEAD = 1;
  localparam logic [SEQ_W-1:0] RING_SIZE = SEQ_W'(WCB_LINES);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [IDX_W-1:0] slot_t;

  // Cycle count for deadlines
  logic [TIME_W-1:0] now_q;

  // Beat in the check stage
  logic check_valid;
  logic [LINE_ADDR_W-1:0] check_line;
  logic check_upper;
  logic [DATA_W-1:0] check_data;
  logic [STRB_W-1:0] check_strb;
  logic check_first;
  logic check_last;
  logic check_combinable;
  logic check_opens;
  logic check_barrier;
  logic check_db;
  logic check_full;
  logic [DB_IDX_W-1:0] check_index;
  logic check_same_line;
  logic check_blocked;
  logic [TIME_W-1:0] check_deadline;
  logic check_entry_valid;
  seq_t check_entry_seq;
  logic check_forward;
  logic check_addr_match;
  logic check_candidate;
  seq_t check_target;

  // Beat in the update stage
  logic beat_valid;
  logic [LINE_ADDR_W-1:0] beat_line;
  logic beat_upper;
  logic [DATA_W-1:0] beat_data;
  logic [STRB_W-1:0] beat_strb;
  logic beat_first;
  logic beat_last;
  logic beat_combinable;
  // verilator lint_off UNUSEDSIGNAL
  logic beat_opens;
  // verilator lint_on UNUSEDSIGNAL
  logic beat_barrier;
  logic beat_db;
  logic beat_full;
  logic [DB_IDX_W-1:0] beat_index;
  logic beat_candidate;
  seq_t beat_target;
  logic beat_same_line;
  logic beat_blocked;
  logic [TIME_W-1:0] beat_deadline;
  logic [LINE_BYTES-1:0] beat_be;
  logic beat_merge;
  logic accept;
  logic wr_combinable;
  logic wr_same_line;
  logic wr_blocked;
  logic youngest_open;
  logic accept_merge;
  logic [1:0] lines_ahead;
  seq_t lines_needed;
  seq_t lines_short;
  logic ring_pressure;

  // Supersede
  seq_t floor_q;
  seq_t floor_next;
  seq_t place_seq;
  seq_t target_offset;
  seq_t floor_offset;
  seq_t uncommitted_count;
  slot_t target_slot;
  logic [WCB_LINES-1:0] line_reached;
  logic floor_raise;
  logic floor_passed;
  logic supersede;
  logic victim_first;
  logic inherit;
  logic [TIME_W-1:0] victim_deadline;
  logic [TIME_W-1:0] base_deadline;
  logic [TIME_W-1:0] place_deadline;
  logic [TIME_W-1:0] open_deadline_q;
  logic [TIME_W-1:0] deadline_gap;
  logic table_read_valid;
  seq_t table_read_seq;
  logic table_write;
  seq_t free_count;

  // Ring pointers and open line
  seq_t tail_q;
  seq_t commit_q;
  seq_t sent_q;
  seq_t tail_next;
  seq_t commit_next;
  seq_t data_seq;
  seq_t open_seq;
  seq_t occupancy;
  seq_t commit_offset;
  seq_t expire_offset;
  slot_t tail_slot;
  slot_t open_slot;
  logic open_valid;
  logic open_committed;
  logic open_live;
  logic slot_room;
  logic line_open;
  logic line_merge;
  logic close_valid;
  logic commit_all;
  logic commit_oldest;
  logic flush;
  logic merge_inflight;
  logic seal_q;
  logic seal_want;
  logic seal_hold;
  logic close_committed;
  logic expire_apply;
  logic expire_step;
  logic expire_hold;
  logic hold_valid;
  seq_t hold_seq;
  seq_t hold_offset;
  seq_t expire_target;
  logic [TIME_W-1:0] open_elapsed;
  logic open_reached;
  logic open_due_q;
  logic expire_valid;
  seq_t expire_seq;
  logic write_open_q;
  seq_t write_start_q;
  seq_t write_start_next;
  logic write_passed;

  // Deadline commits, read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic deadline_commit;
  // verilator lint_on UNUSEDSIGNAL

  // Line state
  logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES];
  logic [LINE_BYTES-1:0] line_be[WCB_LINES];
  logic [WCB_LINES-1:0] line_db;
  logic [WCB_LINES-1:0] line_live;
  logic [TIME_W-1:0] line_deadline[WCB_LINES];
  logic [LINE_BYTES-1:0] line_be_next[WCB_LINES];
  logic [WCB_LINES-1:0] line_be_write;
  logic [LINE_W-1:0] staging;

  // Descriptor side
  seq_t desc_seq_q;
  slot_t desc_slot;
  logic desc_pending;
  logic desc_offer;
  logic desc_step;
  logic desc_in_ready;
  logic desc_push;
  logic desc_more_q;
  logic desc_out_valid;
  logic [DESC_W-1:0] desc_out;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  // Data side
  logic data_out_valid;
  logic data_idle;
  logic data_step;

  // Data steps, read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic bypass;
  logic near_push;
  logic near_pop;
  logic store_read;
  logic store_write;
  logic read_pending;
  // verilator lint_on UNUSEDSIGNAL

  // Barriers and containment
  logic barrier_last;
  logic barrier_push;
  logic barrier_room;
  logic [BARRIER_CNT_W-1:0] barrier_count;
  logic [BARRIER_CNT_W-1:0] armed_count;
  logic [BARRIER_CNT_W:0] barrier_total;
  logic barrier_idle;
  logic drop;
  logic ring_clear;
  seq_t clear_seq;
  logic place;

  // Drop the ring in containment and restart it on release
  // In containment the pointers are held at tail, so nothing is offered and any stamp taken
  // before is reached at once. Release returns every counter to zero.
  assign drop = ctl.contained;
  assign ring_clear = ctl.contained || ctl.release_pulse;
  assign clear_seq = ctl.release_pulse ? '0 : tail_q;

  // Count cycles
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.release_pulse) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Predict whether the beat merges
  // The youngest line, once the beats ahead are placed, is the line of the last beat accepted,
  // so its address is check_line. It stays open unless that beat ends a non-combinable write,
  // because commits that would close it under a predicted merge are held back below. A beat
  // predicted to merge always merges and needs no free slot. A beat counted as opening a line
  // may still merge, which only leaves its slot unused.
  assign wr_combinable = wr.combine && !wr.barrier && (cfg.hold_limit != '0);

  always_comb begin
    if (check_valid) begin
      youngest_open = !(check_last && !check_combinable);
    end else if (beat_valid) begin
      youngest_open = !(beat_last && !beat_combinable);
    end else begin
      youngest_open = open_live;
    end
  end

  assign wr_same_line = wr.addr[BEAT_ADDR_W-1:1] == check_line;
  assign accept_merge = youngest_open && !seal_q && !drop && wr_same_line &&
      (!wr.first || (wr_combinable && !wr_blocked));

  // Keep a new write out of an open line past its deadline
  // The flag names the line that is open now, so it does not apply when a beat ahead opens a
  // younger line, which the new write merges into instead.
  assign wr_blocked = open_due_q && !(check_valid && check_opens) && !line_open;

  // Check for a free slot and barrier room
  // Beats are held at the port while the ring or the barrier queue could fill, so a beat in the
  // update stage never waits and its deadline, counted from the handshake, keeps its bound.
  assign lines_ahead = 2'(line_open) + 2'(check_valid && check_opens);
  assign lines_needed = occupancy + SEQ_W'(lines_ahead) + 1'b1;
  assign slot_room = accept_merge || (lines_needed <= RING_SIZE);
  assign barrier_total = (BARRIER_CNT_W + 1)'(barrier_count) + (BARRIER_CNT_W + 1)'(armed_count) +
      (BARRIER_CNT_W + 1)'(barrier_push) +
      (BARRIER_CNT_W + 1)'(check_valid && check_barrier && check_last);
  assign barrier_room = barrier_total < (BARRIER_CNT_W + 1)'(BARRIER_DEPTH);
  assign wr.ready = drop || (slot_room && (barrier_room || !(wr.barrier && wr.last)));
  assign accept = wr.valid && wr.ready;

  // Register the beat and read its doorbell entry
  odr_wcb_doorbell #(
      .SEQ_W(SEQ_W)
  ) u_doorbell (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ring_clear),
      .read_index (wr.db_index),
      .read_valid (table_read_valid),
      .read_seq   (table_read_seq),
      .write_en   (table_write),
      .write_index(beat_index),
      .write_seq  (place_seq),
      .free_start (data_seq),
      .free_count (free_count)
  );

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
      check_line        <= wr.addr[BEAT_ADDR_W-1:1];
      check_upper       <= wr.addr[0];
      check_data        <= wr.data;
      check_strb        <= wr.strb;
      check_first       <= wr.first;
      check_last        <= wr.last;
      check_combinable  <= wr_combinable;
      check_opens       <= !accept_merge;
      check_barrier     <= wr.barrier;
      check_db          <= wr.db_touch;
      check_full        <= wr.db_full;
      check_index       <= wr.db_index;
      check_same_line   <= wr_same_line;
      check_blocked     <= wr.first && wr_blocked;
      check_deadline    <= now_q + TIME_W'(cfg.hold_limit);
      check_entry_valid <= table_read_valid;
      check_entry_seq   <= table_read_seq;
    end
  end

  // Check the entry against the line it names
  // The beat ahead is placed in this cycle and has not written its entry, so a full-cover write
  // of the same doorbell there is taken as the target instead.
  assign check_forward = beat_valid && beat_full && (beat_index == check_index);
  assign check_addr_match = line_addr[check_entry_seq[IDX_W-1:0]] == check_line;
  assign check_candidate = check_full &&
      (check_forward ? check_same_line : (check_entry_valid && check_addr_match));
  assign check_target = check_forward ? place_seq : check_entry_seq;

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
      beat_candidate  <= check_candidate;
      beat_target     <= check_target;
    end
  end

  assign beat_be = beat_upper ? {beat_strb, {STRB_W{1'b0}}} : {{STRB_W{1'b0}}, beat_strb};

  // Decide merge or open
  assign open_seq = tail_q - 1'b1;
  assign open_slot = open_seq[IDX_W-1:0];
  assign tail_slot = tail_q[IDX_W-1:0];
  assign occupancy = tail_q - data_seq;
  assign open_committed = open_valid && (commit_q == tail_q);
  assign open_live = open_valid && !open_committed;
  assign beat_merge = open_live && beat_same_line &&
      (!beat_first || (beat_combinable && !beat_blocked));

  assign place = beat_valid && !drop;
  assign barrier_last = beat_barrier && beat_last;
  assign line_open = place && !beat_merge;
  assign line_merge = place && beat_merge;
  assign close_valid = open_valid && (open_committed || line_open);
  assign tail_next = tail_q + SEQ_W'(line_open);
  assign place_seq = beat_merge ? open_seq : tail_q;

  // Decide the supersede
  // The entry was checked a cycle ago, so the commit and floor tests are made here against the
  // pointers that every earlier beat has already moved. A line past its deadline counts as
  // committed, so a doorbell rung without pause still reaches the device.
  assign target_slot = beat_target[IDX_W-1:0];
  assign target_offset = beat_target - commit_q;
  assign floor_offset = floor_q - commit_q;
  assign uncommitted_count = tail_q - commit_q;
  assign supersede = place && beat_candidate && (target_offset < uncommitted_count) &&
      (target_offset >= floor_offset) && !line_reached[target_slot];

  // Pass on the earlier deadline
  assign victim_deadline = line_deadline[target_slot];
  assign base_deadline = beat_merge ? open_deadline_q : beat_deadline;
  assign deadline_gap = victim_deadline - base_deadline;
  assign victim_first = deadline_gap[TIME_W-1];
  assign inherit = supersede && victim_first;
  assign place_deadline = inherit ? victim_deadline : base_deadline;

  // Record full-cover writes and raise the floor
  assign table_write = place && beat_full;
  assign floor_raise = place && beat_db && !beat_full;
  assign floor_passed = (commit_next - commit_q) > floor_offset;

  always_comb begin
    if (floor_raise) begin
      floor_next = tail_next;
    end else if (floor_passed) begin
      floor_next = commit_next;
    end else begin
      floor_next = floor_q;
    end
  end

  // Commit ahead for a beat that needs a slot
  // A beat held for a slot commits the oldest uncommitted line in each cycle until the
  // committed lines cover the slots it lacks and COMMIT_AHEAD more. The open line is left
  // alone, because lines that are committed leave on their own and every merge into the open
  // line needs no slot.
  assign commit_all = place && beat_last && !beat_combinable;
  assign ring_pressure = wr.valid && !accept_merge && !drop &&
      ((lines_needed + SEQ_W'(COMMIT_AHEAD)) > RING_SIZE);
  assign lines_short = lines_needed + SEQ_W'(COMMIT_AHEAD) - RING_SIZE;
  assign commit_oldest = ring_pressure && (commit_offset < lines_short) &&
      ((tail_q - commit_q) > SEQ_W'(1));
  assign commit_offset = commit_q - data_seq;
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
  // the cycle in which the deadline is reached, and it is cleared when another line opens.
  assign open_elapsed = now_q - open_deadline_q;
  assign open_reached = !open_elapsed[TIME_W-1] || (open_elapsed == '1);

  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      open_due_q <= 1'b0;
    end else begin
      open_due_q <= open_valid && open_reached && !line_open && !(line_merge && inherit);
    end
  end

  // Hold back a flush of the open line under a predicted merge
  // A flush while a beat that was predicted to merge is still in the pipeline commits the older
  // lines at once and the open line once that beat has merged. No merge is predicted meanwhile,
  // so the delay is at most two cycles. The open flag stays high for a cycle after its line is
  // committed, and a hold in that cycle would move the commit pointer back over a line already
  // sent, so only a live open line is held.
  assign flush = (seq.flush_np || seq.flush_cpl) && !drop;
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

  // Update pointers and the open flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q     <= '0;
      commit_q   <= '0;
      floor_q    <= '0;
      seal_q     <= 1'b0;
      open_valid <= 1'b0;
    end else if (ring_clear) begin
      tail_q     <= clear_seq;
      commit_q   <= clear_seq;
      floor_q    <= clear_seq;
      seal_q     <= 1'b0;
      open_valid <= 1'b0;
    end else begin
      tail_q   <= tail_next;
      commit_q <= commit_next;
      floor_q  <= floor_next;
      seal_q   <= seal_hold;
      if (line_open) begin
        open_valid <= 1'b1;
      end else if (close_valid) begin
        open_valid <= 1'b0;
      end
    end
  end

  // Work out byte enables
  // The clear is applied before the beat's own bytes, because the superseding write may be
  // merged into the line that it clears.
  always_comb begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      logic clear;
      logic open;
      logic merge;
      clear = supersede && (target_slot == slot_t'(slot));
      open = line_open && (tail_slot == slot_t'(slot));
      merge = line_merge && (open_slot == slot_t'(slot));
      line_be_next[slot] = clear ? (line_be[slot] & ~beat_be) : line_be[slot];
      if (open) begin
        line_be_next[slot] = beat_be;
      end else if (merge) begin
        line_be_next[slot] = line_be_next[slot] | beat_be;
      end
      line_be_write[slot] = clear || open || merge;
    end
  end

  // Write line state
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      if (line_be_write[slot]) begin
        line_be[slot]   <= line_be_next[slot];
        line_live[slot] <= |line_be_next[slot];
      end
      if (line_open && (tail_slot == slot_t'(slot))) begin
        line_addr[slot]     <= beat_line;
        line_db[slot]       <= beat_db;
        line_deadline[slot] <= place_deadline;
      end else if (line_merge && (open_slot == slot_t'(slot))) begin
        line_db[slot] <= line_db[slot] | beat_db;
        if (inherit) begin
          line_deadline[slot] <= victim_deadline;
        end
      end
    end
  end

  // Track the open line's deadline
  always_ff @(posedge clk) begin
    if (line_open || (line_merge && inherit)) begin
      open_deadline_q <= place_deadline;
    end
  end

  // Merge bytes into staging
  // Bytes that the new line does not enable are cleared, so no data of an older line leaves
  // with it.
  always_ff @(posedge clk) begin
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      if ((line_open || line_merge) && beat_be[byte_idx]) begin
        staging[byte_idx*8+:8] <= beat_data[(byte_idx%STRB_W)*8+:8];
      end else if (line_open) begin
        staging[byte_idx*8+:8] <= '0;
      end
    end
  end

  // Track the lines of a write whose last beat is still to come
  // A write enters the buffer with its last beat, so the lines that it fills are kept out of
  // the deadline scan until then. Otherwise a hold of zero would commit the first line of a
  // multi-beat write under its later beats and split the write.
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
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
    end else if (ring_clear) begin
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
      .clear       (ctl.release_pulse),
      .now         (now_q),
      .deadline    (line_deadline),
      .commit      (commit_q),
      .tail        (tail_q),
      .write_open  (write_open_q),
      .write_start (write_start_q),
      .reached     (line_reached),
      .expire_valid(expire_valid),
      .expire_seq  (expire_seq)
  );

  // Offer descriptors up to commit
  assign desc_slot = desc_seq_q[IDX_W-1:0];
  assign desc_pending = desc_seq_q != commit_q;
  assign desc_offer = desc_pending && line_live[desc_slot];
  assign desc_step = desc_pending && (!line_live[desc_slot] || desc_in_ready);
  assign desc_push = desc_offer && desc_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_seq_q <= '0;
    end else if (ring_clear) begin
      desc_seq_q <= clear_seq;
    end else begin
      desc_seq_q <= desc_seq_q + SEQ_W'(desc_step);
    end
  end

  odr_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ring_clear),
      .in_valid (desc_offer),
      .in_ready (desc_in_ready),
      .in_data  ({line_addr[desc_slot], line_be[desc_slot], line_db[desc_slot]}),
      .out_valid(desc_out_valid),
      .out_ready(line.desc_ready),
      .out_data (desc_out),
      .count    (desc_count)
  );

  // Withdraw lines at once in containment
  // The transmit unit drops its posted state in the same cycle, so valid may fall here without
  // a handshake.
  assign line.desc_valid = desc_out_valid && !drop;
  assign {line.desc_addr, line.desc_be, line.desc_db} = desc_out;

  // Flag committed lines on their way to the transmit side
  // The flag is registered to keep the planner's wait off the pointer compare. It can stay high
  // for a cycle after its line was taken, which the transmit side covers with its own pipeline.
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      desc_more_q <= 1'b0;
    end else begin
      desc_more_q <= desc_offer || desc_out_valid;
    end
  end

  assign line.desc_more  = desc_more_q && !drop;

  // Fetch line data behind the descriptors
  // A closing line is committed when the commit pointer already covers it or moves over it in
  // this cycle.
  assign close_committed = open_committed || ((open_seq - commit_q) < (commit_next - commit_q));

  odr_wcb_data #(
      .LINES  (WCB_LINES),
      .SEQ_W  (SEQ_W),
      .USE_RAM(USE_RAM)
  ) u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ring_clear),
      .clear_seq      (clear_seq),
      .commit         (commit_q),
      .desc_seq       (desc_seq_q),
      .desc_step      (desc_step),
      .live           (line_live),
      .open_valid     (open_valid),
      .open_seq       (open_seq),
      .close_valid    (close_valid),
      .close_committed(close_committed),
      .close_data     (staging),
      .data_seq       (data_seq),
      .data_step      (data_step),
      .sent           (sent_q),
      .idle           (data_idle),
      .out_valid      (data_out_valid),
      .out_ready      (line.data_ready),
      .out_data       (line.data),
      .bypass         (bypass),
      .near_push      (near_push),
      .near_pop       (near_pop),
      .store_read     (store_read),
      .store_write    (store_write),
      .read_pending   (read_pending)
  );

  assign line.data_valid = data_out_valid && !drop;

  // Free doorbell entries as the data pointer passes their lines
  assign free_count = SEQ_W'(data_step);

  // Track barriers
  assign barrier_push = beat_valid && barrier_last;

  odr_wcb_barrier #(
      .SEQ_W(SEQ_W),
      .DEPTH(BARRIER_DEPTH)
  ) u_barrier (
      .clk          (clk),
      .rst_n        (rst_n),
      .contained    (drop),
      .clear        (ctl.release_pulse),
      .push         (barrier_push),
      .target       (tail_next),
      .desc_seq     (desc_seq_q),
      .desc_push    (desc_push),
      .done         (line.done),
      .waiting_count(barrier_count),
      .armed_count  (armed_count),
      .idle         (barrier_idle),
      .barrier_done (wr.barrier_done),
      .barrier_fail (wr.barrier_fail)
  );

  // Export sequence counters
  assign seq.tail = tail_q;
  assign seq.commit = commit_q;
  assign seq.sent = sent_q;

  assign ctl.wcb_idle = !check_valid && !beat_valid && (sent_q == tail_q) && data_idle &&
      (desc_count == '0) && barrier_idle;

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.db_write  <= place && beat_db;
      evt.merge     <= line_merge;
      evt.supersede <= supersede;
    end
  end

endmodule
