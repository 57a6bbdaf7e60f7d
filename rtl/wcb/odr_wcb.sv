// Write-combining buffer

module odr_wcb
  import odr_pkg::*;
#(
    parameter int WCB_LINES = 8,
    parameter int SEQ_W = $clog2(WCB_LINES) + 2
) (
    input logic clk,
    input logic rst_n,

    // Only the hold limit is read until doorbell supersede is built.
    // verilator lint_off UNUSEDSIGNAL
    input port_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    odr_wr_if.snk    wr,
    odr_line_if.src  line,
    odr_seq_if.src   seq,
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
  localparam logic [SEQ_W-1:0] RING_SIZE = SEQ_W'(WCB_LINES);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [IDX_W-1:0] slot_t;
  typedef logic [LINE_CNT_W-1:0] count_t;

  // Cycle count for deadlines
  logic [TIME_W-1:0] now_q;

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
  logic beat_any;
  logic beat_same_line;
  logic [TIME_W-1:0] beat_deadline;
  logic [LINE_BYTES-1:0] beat_be;
  logic beat_merge;
  logic accept;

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

  // Line state
  logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES];
  logic [LINE_BYTES-1:0] line_be[WCB_LINES];
  logic [WCB_LINES-1:0] line_db;
  logic [WCB_LINES-1:0] line_live;
  logic [TIME_W-1:0] line_deadline[WCB_LINES];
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

  // Doorbell supersede is not built yet, so the beat's doorbell index and full-cover flag are
  // not read.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_db;
  assign unused_db = wr.db_full ^ (^wr.db_index);
  // verilator lint_on UNUSEDSIGNAL

  // Count cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Register the beat
  // Beats are held at the port while the ring or the barrier queue could fill, so a beat in the
  // update stage never waits and its deadline, counted from the handshake, keeps its bound.
  // This stage is where a doorbell table read will go, ahead of the update stage.
  assign slot_room = (occupancy + SEQ_W'(line_open)) < RING_SIZE;
  assign barrier_total = (BARRIER_CNT_W + 1)'(barrier_count) + (BARRIER_CNT_W + 1)'(armed_count) +
      (BARRIER_CNT_W + 1)'(barrier_push);
  assign barrier_room = barrier_total < (BARRIER_CNT_W + 1)'(BARRIER_DEPTH);
  assign wr.ready = slot_room && (barrier_room || !(wr.barrier && wr.last));
  assign accept = wr.valid && wr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_line       <= wr.addr[BEAT_ADDR_W-1:1];
      beat_upper      <= wr.addr[0];
      beat_data       <= wr.data;
      beat_strb       <= wr.strb;
      beat_first      <= wr.first;
      beat_last       <= wr.last;
      beat_combinable <= wr.combine && !wr.barrier && (cfg.hold_limit != '0);
      beat_barrier    <= wr.barrier;
      beat_db         <= wr.db_touch;
      beat_any        <= |wr.strb;
      beat_same_line  <= wr.addr[BEAT_ADDR_W-1:1] == beat_line;
      beat_deadline   <= now_q + TIME_W'(cfg.hold_limit);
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

  // Pick the furthest commit point
  assign commit_all = beat_valid && beat_last && !beat_combinable;
  assign commit_oldest = wr.valid && !slot_room && (commit_q == sent_q);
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
      commit_next = sent_q + 1'b1;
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
      open_valid <= 1'b0;
    end else begin
      tail_q   <= tail_next;
      commit_q <= commit_next;
      sent_q   <= sent_next;
      if (line_open) begin
        open_valid <= 1'b1;
      end else if (close_valid) begin
        open_valid <= 1'b0;
      end
    end
  end

  // Write line state
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WCB_LINES; slot++) begin
      if (line_open && (tail_slot == slot_t'(slot))) begin
        line_addr[slot]     <= beat_line;
        line_be[slot]       <= beat_be;
        line_db[slot]       <= beat_db;
        line_live[slot]     <= beat_any;
        line_deadline[slot] <= beat_deadline;
      end else if (line_merge && (open_slot == slot_t'(slot))) begin
        line_be[slot]   <= line_be[slot] | beat_be;
        line_db[slot]   <= line_db[slot] | beat_db;
        line_live[slot] <= line_live[slot] | beat_any;
      end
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
      evt.supersede <= 1'b0;
    end
  end

endmodule
