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
  localparam int DATA_DEPTH = 2;
  localparam int DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam int DESC_W = LINE_ADDR_W + LINE_BYTES + 1;
  localparam int LINE_CNT_W = 10;
  localparam int ENTRY_W = SEQ_W + LINE_W;
  localparam bit USE_RAM = WCB_LINES > 8;
  localparam int COMMIT_AHEAD = 2;
  localparam logic [SEQ_W-1:0] RING_SIZE = SEQ_W'(WCB_LINES);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [IDX_W-1:0] slot_t;
  typedef logic [LINE_CNT_W-1:0] count_t;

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
  logic check_barrier;
  logic check_db;
  logic check_full;
  logic [DB_IDX_W-1:0] check_index;
  logic check_same_line;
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
  logic beat_barrier;
  logic beat_db;
  logic beat_full;
  logic [DB_IDX_W-1:0] beat_index;
  logic beat_candidate;
  seq_t beat_target;
  logic beat_same_line;
  logic [TIME_W-1:0] beat_deadline;
  logic [LINE_BYTES-1:0] beat_be;
  logic beat_merge;
  logic accept;
  logic [1:0] lines_ahead;
  seq_t lines_needed;
  seq_t lines_short;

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
  seq_t sent_next;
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
  logic expire_apply;
  logic expire_valid;
  seq_t expire_seq;
  logic write_open_q;
  seq_t write_start_q;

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
  logic [DESC_W-1:0] desc_out;
  count_t desc_count_q;
  count_t done_count_q;

  // Data side
  seq_t data_seq_q;
  seq_t read_seq_q;
  slot_t data_slot;
  logic data_pending;
  logic data_live;
  logic data_at_open;
  logic data_room;
  logic data_skip;
  logic bypass;
  logic store_read;
  logic store_write;
  logic read_pending;
  logic [LINE_W-1:0] store_data;
  logic entry_valid;
  logic entry_in_ready;
  logic [ENTRY_W-1:0] entry_in;
  logic [ENTRY_W-1:0] entry_out;
  logic [DATA_CNT_W-1:0] entry_count;
  logic data_pop;
  logic data_idle;
  seq_t pop_seq;

  // Barrier tracking
  logic barrier_last;
  logic barrier_push;
  logic barrier_room;
  logic [BARRIER_CNT_W-1:0] barrier_count;
  logic [BARRIER_CNT_W-1:0] armed_count;
  logic [BARRIER_CNT_W:0] barrier_total;
  logic barrier_wait;
  logic barrier_issued;
  seq_t barrier_seq;
  seq_t barrier_distance;
  logic barrier_armed;
  logic barrier_pop;
  count_t barrier_target;
  count_t done_distance;
  logic barrier_done_q;

  // Count cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Register the beat and read its doorbell entry
  // Beats are held at the port while the ring or the barrier queue could fill, so a beat in the
  // update stage never waits and its deadline, counted from the handshake, keeps its bound. The
  // beat in the check stage is counted as opening a line because it may still do so.
  assign lines_ahead = 2'(line_open) + 2'(check_valid);
  assign lines_needed = occupancy + SEQ_W'(lines_ahead) + 1'b1;
  assign slot_room = lines_needed <= RING_SIZE;
  assign barrier_total = (BARRIER_CNT_W + 1)'(barrier_count) + (BARRIER_CNT_W + 1)'(armed_count) +
      (BARRIER_CNT_W + 1)'(barrier_push) +
      (BARRIER_CNT_W + 1)'(check_valid && check_barrier && check_last);
  assign barrier_room = barrier_total < (BARRIER_CNT_W + 1)'(BARRIER_DEPTH);
  assign wr.ready = slot_room && (barrier_room || !(wr.barrier && wr.last));
  assign accept = wr.valid && wr.ready;

  odr_wcb_doorbell #(
      .SEQ_W(SEQ_W)
  ) u_doorbell (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_index (wr.db_index),
      .read_valid (table_read_valid),
      .read_seq   (table_read_seq),
      .write_en   (table_write),
      .write_index(beat_index),
      .write_seq  (place_seq),
      .free_start (sent_q),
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
      check_combinable  <= wr.combine && !wr.barrier && (cfg.hold_limit != '0);
      check_barrier     <= wr.barrier;
      check_db          <= wr.db_touch;
      check_full        <= wr.db_full;
      check_index       <= wr.db_index;
      check_same_line   <= wr.addr[BEAT_ADDR_W-1:1] == check_line;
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
      beat_barrier    <= check_barrier;
      beat_db         <= check_db;
      beat_full       <= check_full;
      beat_index      <= check_index;
      beat_same_line  <= check_same_line;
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
  assign occupancy = tail_q - sent_q;
  assign open_committed = open_valid && (commit_q == tail_q);
  assign open_live = open_valid && !open_committed;
  assign beat_merge = open_live && beat_same_line && (!beat_first || beat_combinable);

  assign barrier_last = beat_barrier && beat_last;
  assign line_open = beat_valid && !beat_merge;
  assign line_merge = beat_valid && beat_merge;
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
  assign supersede = beat_valid && beat_candidate && (target_offset < uncommitted_count) &&
      (target_offset >= floor_offset) && !line_reached[target_slot];

  // Pass on the earlier deadline
  assign victim_deadline = line_deadline[target_slot];
  assign base_deadline = beat_merge ? open_deadline_q : beat_deadline;
  assign deadline_gap = victim_deadline - base_deadline;
  assign victim_first = deadline_gap[TIME_W-1];
  assign inherit = supersede && victim_first;
  assign place_deadline = inherit ? victim_deadline : base_deadline;

  // Record full-cover writes and raise the floor
  assign table_write = beat_valid && beat_full;
  assign floor_raise = beat_valid && beat_db && !beat_full;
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

  // Pick the furthest commit point
  // A beat held for a slot commits the oldest uncommitted line in each cycle until the
  // committed lines cover the slots it lacks and COMMIT_AHEAD more. The extra lines keep the
  // transmit side fed while earlier ones are freed, so the ring turns over at the transmit rate
  // rather than at one commit-to-free round trip per line.
  assign commit_all = beat_valid && beat_last && !beat_combinable;
  assign lines_short = lines_needed + SEQ_W'(COMMIT_AHEAD) - RING_SIZE;
  assign commit_oldest = wr.valid && ((lines_needed + SEQ_W'(COMMIT_AHEAD)) > RING_SIZE) &&
      (commit_offset < lines_short) && (commit_q != tail_q);
  assign commit_offset = commit_q - sent_q;
  assign expire_offset = expire_seq - sent_q;

  // A target computed two cycles ago can lie below sent by now, which wraps its offset past the
  // occupancy, so such a target is dropped.
  assign expire_apply = expire_valid && (expire_offset > commit_offset) &&
      (expire_offset <= occupancy);

  always_comb begin
    if (commit_all) begin
      commit_next = tail_next;
    end else if (expire_apply) begin
      commit_next = expire_seq;
    end else if (commit_oldest) begin
      commit_next = commit_q + 1'b1;
    end else begin
      commit_next = commit_q;
    end
  end

  // Update pointers and the open flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q     <= '0;
      commit_q   <= '0;
      sent_q     <= '0;
      floor_q    <= '0;
      open_valid <= 1'b0;
    end else begin
      tail_q   <= tail_next;
      commit_q <= commit_next;
      sent_q   <= sent_next;
      floor_q  <= floor_next;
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
  // A write enters the buffer with its last beat, so the lines that it opened are kept out of
  // the deadline scan until then. Otherwise a hold of zero would commit the first line of a
  // multi-beat write under its later beats and split the write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open_q <= 1'b0;
    end else if (beat_valid) begin
      write_open_q <= !beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_first) begin
      write_start_q <= tail_q;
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
    end else begin
      desc_seq_q <= desc_seq_q + SEQ_W'(desc_step);
    end
  end

  odr_skid #(
      .WIDTH(DESC_W)
  ) u_desc_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_offer),
      .in_ready (desc_in_ready),
      .in_data  ({line_addr[desc_slot], line_be[desc_slot], line_db[desc_slot]}),
      .out_valid(line.desc_valid),
      .out_ready(line.desc_ready),
      .out_data (desc_out)
  );

  assign {line.desc_addr, line.desc_be, line.desc_db} = desc_out;

  // Flag committed lines on their way to the transmit side
  // The flag is registered to keep the planner's wait off the pointer compare. It can stay high
  // for a cycle after its line was taken, which the transmit side covers with its own pipeline.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_more_q <= 1'b0;
    end else begin
      desc_more_q <= desc_offer || line.desc_valid;
    end
  end

  assign line.desc_more = desc_more_q;

  // Fetch line data behind the descriptors
  // Data never passes the descriptor pointer, so a slot is freed only after its descriptor has
  // been copied out.
  assign data_slot = data_seq_q[IDX_W-1:0];
  assign data_live = line_live[data_slot];
  assign data_pending = (data_seq_q != commit_q) && ((data_seq_q != desc_seq_q) || desc_step);
  assign data_at_open = open_valid && (data_seq_q == open_seq);
  assign data_room = (entry_count + DATA_CNT_W'(read_pending)) < DATA_CNT_W'(DATA_DEPTH);
  assign data_skip = data_pending && !data_live;

  // Send a closing line straight from staging
  assign bypass = data_pending && data_live && data_at_open && close_valid && !read_pending &&
      entry_in_ready;

  // Read the store when the close write leaves the port free
  assign store_read = data_pending && data_live && !data_at_open && data_room &&
      !(USE_RAM && close_valid);
  assign store_write = close_valid && !bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_seq_q   <= '0;
      read_pending <= 1'b0;
    end else begin
      data_seq_q   <= data_seq_q + SEQ_W'(data_skip || bypass || store_read);
      read_pending <= store_read;
    end
  end

  always_ff @(posedge clk) begin
    if (store_read) begin
      read_seq_q <= data_seq_q;
    end
  end

  odr_wcb_store #(
      .LINES  (WCB_LINES),
      .USE_RAM(USE_RAM)
  ) u_store (
      .clk       (clk),
      .write_en  (store_write),
      .write_slot(open_slot),
      .write_data(staging),
      .read_en   (store_read),
      .read_slot (data_slot),
      .read_data (store_data)
  );

  // Queue line data for the transmit side
  assign entry_valid = read_pending || bypass;
  assign entry_in = read_pending ? {read_seq_q, store_data} : {open_seq, staging};

  odr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (entry_valid),
      .in_ready (entry_in_ready),
      .in_data  (entry_in),
      .out_valid(line.data_valid),
      .out_ready(line.data_ready),
      .out_data (entry_out),
      .count    (entry_count)
  );

  assign {pop_seq, line.data} = entry_out;

  // Free lines whose data was taken
  // With nothing queued or in flight, every line below the data pointer has been taken or was
  // dead, so sent catches up in one step.
  assign data_pop = line.data_valid && line.data_ready;
  assign data_idle = (entry_count == '0) && !read_pending;

  always_comb begin
    if (data_pop) begin
      sent_next = pop_seq + 1'b1;
    end else if (data_idle) begin
      sent_next = data_seq_q;
    end else begin
      sent_next = sent_q;
    end
  end

  assign free_count = sent_next - sent_q;

  // Count descriptors issued and lines transmitted
  // The two counts differ by at most a ring plus the lines held in the transmit unit, far
  // inside the half range that the compare below needs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_count_q <= '0;
      done_count_q <= '0;
    end else begin
      desc_count_q <= desc_count_q + LINE_CNT_W'(desc_push);
      done_count_q <= done_count_q + LINE_CNT_W'(line.done);
    end
  end

  // Queue barrier targets in sequence space
  assign barrier_push = beat_valid && barrier_last;

  odr_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(BARRIER_DEPTH)
  ) u_barrier_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (barrier_push),
      // Room is checked from the counts a beat ahead, so the queue's own ready is not used.
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (tail_next),
      .out_valid(barrier_wait),
      .out_ready(barrier_issued),
      .out_data (barrier_seq),
      .count    (barrier_count)
  );

  // Turn a target into a descriptor count once the descriptor pointer has passed it
  // Sequence space is four rings deep, so the pointer is past a target when it is less than
  // two rings ahead of it. A pointer already beyond the target also counts the lines issued
  // since, which only delays the response by those lines.
  assign barrier_distance = desc_seq_q - barrier_seq;
  assign barrier_issued   = barrier_wait && !barrier_distance[SEQ_W-1];

  odr_fifo #(
      .WIDTH(LINE_CNT_W),
      .DEPTH(BARRIER_DEPTH)
  ) u_armed_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (barrier_issued),
      // Both queues share the room check above.
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (desc_count_q),
      .out_valid(barrier_armed),
      .out_ready(barrier_pop),
      .out_data (barrier_target),
      .count    (armed_count)
  );

  // Answer once the transmit side has reported that many lines
  assign done_distance = done_count_q - barrier_target;
  assign barrier_pop   = barrier_armed && !done_distance[LINE_CNT_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      barrier_done_q <= 1'b0;
    end else begin
      barrier_done_q <= barrier_pop;
    end
  end

  assign wr.barrier_done = barrier_done_q;

  // Export sequence counters
  // PLACEHOLDER flush, containment and barrier failure
  logic unused_new;
  assign unused_new = ^{seq.flush_np, seq.flush_cpl, ctl.contained, ctl.release_pulse};
  assign ctl.wcb_idle = 1'b1;
  assign wr.barrier_fail = 1'b0;

  assign seq.tail = tail_q;
  assign seq.commit = commit_q;
  assign seq.sent = sent_q;

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.db_write  <= beat_valid && beat_db;
      evt.merge     <= line_merge;
      evt.supersede <= supersede;
    end
  end

endmodule
