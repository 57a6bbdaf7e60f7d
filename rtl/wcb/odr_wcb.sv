// Write-combining buffer

module odr_wcb
  import odr_pkg::*;
#(
    parameter int WCB_LINES = 8,
    parameter int SEQ_W = $clog2(WCB_LINES) + 2,
    parameter int TIME_W = 17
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
  localparam int BARRIER_DEPTH = 4;
  localparam int BARRIER_CNT_W = $clog2(BARRIER_DEPTH + 1);
  localparam int DESC_DEPTH = 2;
  localparam bit USE_RAM = WCB_LINES > 8;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [IDX_W-1:0] slot_t;

  // Cycle count for deadlines
  logic [TIME_W-1:0] now_q;

  // Beat pipeline, with taps read by the checkers
  logic accept;
  logic accept_merge;
  // verilator lint_off UNUSEDSIGNAL
  logic slot_room;
  // verilator lint_on UNUSEDSIGNAL
  seq_t lines_needed;
  logic check_valid;
  logic [LINE_ADDR_W-1:0] check_line;
  logic check_opens;
  logic check_full;
  logic [DB_IDX_W-1:0] check_index;
  logic check_same_line;
  logic beat_valid;
  logic [LINE_ADDR_W-1:0] beat_line;
  logic [DATA_W-1:0] beat_data;
  logic [LINE_BYTES-1:0] beat_be;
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
  logic [TIME_W-1:0] beat_deadline;
  logic beat_merge;
  logic place;
  logic line_open;
  logic line_merge;

  // Supersede
  // verilator lint_off UNUSEDSIGNAL
  seq_t beat_target;
  // verilator lint_on UNUSEDSIGNAL
  logic supersede;
  slot_t target_slot;
  logic inherit;
  logic [TIME_W-1:0] victim_deadline;
  logic [TIME_W-1:0] place_deadline;
  logic table_write;
  // verilator lint_off UNUSEDSIGNAL
  seq_t floor_q;
  // verilator lint_on UNUSEDSIGNAL
  logic table_read_valid;
  seq_t table_read_seq;
  seq_t free_count;

  // Ring pointers and open line
  seq_t tail_q;
  seq_t tail_next;
  seq_t commit_q;
  seq_t commit_next;
  seq_t sent_q;
  seq_t sent_lag;
  seq_t data_seq;
  seq_t occupancy;
  seq_t open_seq;
  seq_t place_seq;
  slot_t tail_slot;
  slot_t open_slot;
  logic open_valid;
  logic open_live;
  logic open_due_q;
  logic [TIME_W-1:0] open_deadline_q;
  logic seal_q;
  logic close_valid;
  logic close_committed;
  logic [WCB_LINES-1:0] line_reached;
  // verilator lint_off UNUSEDSIGNAL
  logic write_open_q;
  seq_t write_start_q;
  // verilator lint_on UNUSEDSIGNAL

  // Commit causes, read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic flush;
  logic commit_all;
  logic commit_oldest;
  logic seal_want;
  logic seal_hold;
  logic expire_apply;
  logic expire_step;
  logic expire_hold;
  logic deadline_commit;
  // verilator lint_on UNUSEDSIGNAL

  // Line state
  logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES];
  logic [LINE_BYTES-1:0] line_be[WCB_LINES];
  logic [WCB_LINES-1:0] line_db;
  logic [WCB_LINES-1:0] line_live;
  logic [TIME_W-1:0] line_deadline[WCB_LINES];
  logic [LINE_W-1:0] staging;

  // Descriptor side
  seq_t desc_seq_q;
  logic desc_step;
  logic desc_push;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  // Data side
  logic data_out_valid;
  logic data_idle;
  logic data_step;

  // Data steps, read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic bypass;
  logic store_read;
  logic read_pending;
  // verilator lint_on UNUSEDSIGNAL

  // Barriers and containment
  logic barrier_push;
  logic [BARRIER_CNT_W-1:0] barrier_count;
  logic [BARRIER_CNT_W-1:0] armed_count;
  logic barrier_idle;
  logic drop;
  logic ring_clear;
  seq_t clear_seq;

  // Drop the ring in containment and restart it on release
  // In containment the pointers are held at tail, so nothing is offered and any stamp taken
  // before is reached at once. Release returns every counter to zero.
  assign drop = ctl.contained;
  assign ring_clear = ctl.contained || ctl.release_pulse;
  assign clear_seq = ctl.release_pulse ? '0 : tail_q;

  // Take beats and decide merges
  odr_wcb_beat #(
      .WCB_LINES    (WCB_LINES),
      .SEQ_W        (SEQ_W),
      .TIME_W       (TIME_W),
      .BARRIER_DEPTH(BARRIER_DEPTH)
  ) u_beat (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (wr.valid),
      .wr_ready       (wr.ready),
      .wr_addr        (wr.addr),
      .wr_data        (wr.data),
      .wr_strb        (wr.strb),
      .wr_first       (wr.first),
      .wr_last        (wr.last),
      .wr_combine     (wr.combine),
      .wr_barrier     (wr.barrier),
      .wr_db_touch    (wr.db_touch),
      .wr_db_full     (wr.db_full),
      .wr_db_index    (wr.db_index),
      .hold_limit     (cfg.hold_limit),
      .now            (now_q),
      .drop           (drop),
      .occupancy      (occupancy),
      .sent_lag       (sent_lag),
      .open_live      (open_live),
      .open_due       (open_due_q),
      .seal           (seal_q),
      .barrier_count  (barrier_count),
      .armed_count    (armed_count),
      .barrier_push   (barrier_push),
      .accept         (accept),
      .accept_merge   (accept_merge),
      .slot_room      (slot_room),
      .lines_needed   (lines_needed),
      .check_valid    (check_valid),
      .check_line     (check_line),
      .check_opens    (check_opens),
      .check_full     (check_full),
      .check_index    (check_index),
      .check_same_line(check_same_line),
      .beat_valid     (beat_valid),
      .beat_line      (beat_line),
      .beat_data      (beat_data),
      .beat_be        (beat_be),
      .beat_first     (beat_first),
      .beat_last      (beat_last),
      .beat_combinable(beat_combinable),
      .beat_opens     (beat_opens),
      .beat_barrier   (beat_barrier),
      .beat_db        (beat_db),
      .beat_full      (beat_full),
      .beat_index     (beat_index),
      .beat_deadline  (beat_deadline),
      .beat_merge     (beat_merge),
      .place          (place),
      .line_open      (line_open),
      .line_merge     (line_merge)
  );

  // Read the doorbell entry of the beat being taken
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

  // Decide supersedes and the floor
  odr_wcb_supersede #(
      .WCB_LINES(WCB_LINES),
      .SEQ_W    (SEQ_W),
      .TIME_W   (TIME_W)
  ) u_supersede (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ring_clear),
      .clear_seq      (clear_seq),
      .accept         (accept),
      .table_valid    (table_read_valid),
      .table_seq      (table_read_seq),
      .check_valid    (check_valid),
      .check_line     (check_line),
      .check_full     (check_full),
      .check_index    (check_index),
      .check_same_line(check_same_line),
      .place          (place),
      .beat_valid     (beat_valid),
      .beat_merge     (beat_merge),
      .beat_db        (beat_db),
      .beat_full      (beat_full),
      .beat_index     (beat_index),
      .beat_deadline  (beat_deadline),
      .place_seq      (place_seq),
      .seal           (seal_want),
      .tail           (tail_q),
      .tail_next      (tail_next),
      .commit         (commit_q),
      .commit_next    (commit_next),
      .line_addr      (line_addr),
      .line_deadline  (line_deadline),
      .line_reached   (line_reached),
      .open_deadline  (open_deadline_q),
      .beat_target    (beat_target),
      .supersede      (supersede),
      .target_slot    (target_slot),
      .inherit        (inherit),
      .victim_deadline(victim_deadline),
      .place_deadline (place_deadline),
      .table_write    (table_write),
      .floor_q        (floor_q)
  );

  // Move the ring pointers
  odr_wcb_commit #(
      .WCB_LINES(WCB_LINES),
      .SEQ_W    (SEQ_W),
      .TIME_W   (TIME_W)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .drop           (drop),
      .clear          (ring_clear),
      .clear_seq      (clear_seq),
      .release_pulse  (ctl.release_pulse),
      .flush_request  (seq.flush_np || seq.flush_cpl),
      .now            (now_q),
      .wr_valid       (wr.valid),
      .accept         (accept),
      .accept_merge   (accept_merge),
      .lines_needed   (lines_needed),
      .check_valid    (check_valid),
      .check_opens    (check_opens),
      .place          (place),
      .beat_merge     (beat_merge),
      .line_open      (line_open),
      .line_merge     (line_merge),
      .beat_first     (beat_first),
      .beat_last      (beat_last),
      .beat_combinable(beat_combinable),
      .inherit        (inherit),
      .place_deadline (place_deadline),
      .line_deadline  (line_deadline),
      .data_step      (data_step),
      .desc_seq       (desc_seq_q),
      .line_live      (line_live),
      .tail_q         (tail_q),
      .tail_next      (tail_next),
      .commit_q       (commit_q),
      .commit_next    (commit_next),
      .occupancy      (occupancy),
      .open_seq       (open_seq),
      .place_seq      (place_seq),
      .open_valid     (open_valid),
      .open_live      (open_live),
      .open_due_q     (open_due_q),
      .open_deadline_q(open_deadline_q),
      .seal_q         (seal_q),
      .close_valid    (close_valid),
      .close_committed(close_committed),
      .flush          (flush),
      .commit_all     (commit_all),
      .commit_oldest  (commit_oldest),
      .seal_want      (seal_want),
      .seal_hold      (seal_hold),
      .expire_apply   (expire_apply),
      .expire_step    (expire_step),
      .expire_hold    (expire_hold),
      .deadline_commit(deadline_commit),
      .write_open_q   (write_open_q),
      .write_start_q  (write_start_q)
  );

  assign tail_slot = tail_q[IDX_W-1:0];
  assign sent_lag  = tail_q - sent_q;
  assign open_slot = open_seq[IDX_W-1:0];

  // Keep line state, staging and the cycle count
  odr_wcb_lines #(
      .WCB_LINES(WCB_LINES),
      .TIME_W   (TIME_W)
  ) u_lines (
      .clk            (clk),
      .rst_n          (rst_n),
      .release_pulse  (ctl.release_pulse),
      .now            (now_q),
      .line_open      (line_open),
      .line_merge     (line_merge),
      .tail_slot      (tail_slot),
      .open_slot      (open_slot),
      .beat_line      (beat_line),
      .beat_data      (beat_data),
      .beat_be        (beat_be),
      .beat_db        (beat_db),
      .place_deadline (place_deadline),
      .supersede      (supersede),
      .target_slot    (target_slot),
      .inherit        (inherit),
      .victim_deadline(victim_deadline),
      .line_addr      (line_addr),
      .line_be        (line_be),
      .line_db        (line_db),
      .line_live      (line_live),
      .line_deadline  (line_deadline),
      .line_reached   (line_reached),
      .staging        (staging)
  );

  // Offer descriptors up to commit
  odr_wcb_desc #(
      .WCB_LINES(WCB_LINES),
      .SEQ_W    (SEQ_W),
      .DEPTH    (DESC_DEPTH)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ring_clear),
      .clear_seq (clear_seq),
      .drop      (drop),
      .commit    (commit_q),
      .line_addr (line_addr),
      .line_be   (line_be),
      .line_db   (line_db),
      .line_live (line_live),
      .desc_seq  (desc_seq_q),
      .desc_step (desc_step),
      .desc_push (desc_push),
      .desc_count(desc_count),
      .desc_valid(line.desc_valid),
      .desc_ready(line.desc_ready),
      .desc_addr (line.desc_addr),
      .desc_be   (line.desc_be),
      .desc_db   (line.desc_db),
      .desc_more (line.desc_more)
  );

  // Fetch line data behind the descriptors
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
      .store_read     (store_read),
      .read_pending   (read_pending)
  );

  assign line.data_valid = data_out_valid && !drop;

  // Free doorbell entries as the data pointer passes their lines
  assign free_count = SEQ_W'(data_step);

  // Track barriers
  assign barrier_push = beat_valid && beat_barrier && beat_last;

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
