// Write-combining buffer proof harness

module odr_wcb_formal
  import odr_pkg::*;
#(
    parameter  int WCB_LINES  = 4,
    parameter  int SEQ_W      = $clog2(WCB_LINES) + 2,
    parameter  int LINE_SEL   = 1,
    parameter  int HOLD_W     = 2,
    parameter  int DOORBELLS  = 2,
    parameter  int DWS        = 2,
    parameter  bit INVARIANTS = 1'b1,
    parameter  int SEND_BOUND = 5,
    parameter  bit LAG        = 1'b0,
    localparam int DW_SEL_W   = $clog2(DWS)
) (
    input logic clk,
    input logic rst_n,

    // Write beats
    input logic                wr_valid,
    input logic [LINE_SEL-1:0] wr_line,
    input logic                wr_upper,
    input logic [     DWS-1:0] wr_dw_en,
    input logic                wr_first,
    input logic                wr_last,
    input logic                wr_combine,
    input logic                wr_barrier,
    input logic                wr_db_touch,
    input logic                wr_db_full,
    input logic                wr_db_index,

    // Transmit side
    input logic desc_ready,
    input logic data_ready,
    input logic done,

    // Flushes and containment
    input logic flush_np,
    input logic flush_cpl,
    input logic contained,
    input logic release_pulse,

    // Hold limit and doorbell places, any values held from the first cycle
    input logic [  HOLD_W-1:0] hold_limit,
    input logic [LINE_SEL-1:0] db_line   [DOORBELLS],
    input logic                db_upper  [DOORBELLS],
    input logic [DW_SEL_W-1:0] db_dw     [DOORBELLS],

    // Choice of the tracked beats, and their bytes held from the first cycle
    input logic                  pick_older,
    input logic                  pick_younger,
    input logic [LINE_OFF_W-1:0] older_byte,
    input logic [LINE_OFF_W-1:0] younger_byte
);

  localparam int WR_W = LINE_SEL + 1 + DWS + 7;

  port_cfg_t cfg;
  wcb_evt_t  evt;

  odr_wr_if wr ();
  odr_line_if line ();
  odr_seq_if #(.SEQ_W(SEQ_W)) seq ();
  odr_ctl_if ctl ();

  logic                 init_q = 1'b1;
  logic [   HOLD_W-1:0] hold_limit_q;
  logic [ LINE_SEL-1:0] db_line_q       [DOORBELLS];
  logic                 db_upper_q      [DOORBELLS];
  logic [ DW_SEL_W-1:0] db_dw_q         [DOORBELLS];
  logic [DOORBELLS-1:0] db_hit;
  logic [DOORBELLS-1:0] db_alone;
  logic                 wr_stall_q;
  logic [     WR_W-1:0] wr_payload;
  logic [     WR_W-1:0] wr_payload_q;
  logic                 in_write_q;
  logic                 write_combine_q;
  logic                 write_barrier_q;
  logic                 contained_q;
  logic                 release_pulse_q;


  // Drive the unit from free inputs
  // Lines are chosen from 2^LINE_SEL addresses, strobes cover whole DWs among the lowest DWS
  // of each beat, and data is zero, because ordering depends on neither data nor partial DWs.
  always_comb begin
    cfg = '0;
    cfg.hold_limit = 16'(hold_limit);
  end

  assign wr.valid = wr_valid;
  assign wr.addr  = {{(BEAT_ADDR_W - LINE_SEL - 1) {1'b0}}, wr_line, wr_upper};
  assign wr.data  = '0;
  always_comb begin
    wr.strb = '0;
    for (int dw = 0; dw < DWS; dw++) begin
      wr.strb[4*dw+:4] = {4{wr_dw_en[dw]}};
    end
  end
  assign wr.first = wr_first;
  assign wr.last = wr_last;
  assign wr.combine = wr_combine;
  assign wr.barrier = wr_barrier;
  assign wr.db_touch = wr_db_touch;
  assign wr.db_full = wr_db_full;
  assign wr.db_index = {{(DB_IDX_W - 1) {1'b0}}, wr_db_index};

  assign line.desc_ready = desc_ready;
  assign line.data_ready = data_ready;
  assign line.done = done;

  assign seq.flush_np = flush_np;
  assign seq.flush_cpl = flush_cpl;

  assign ctl.contained = contained;
  assign ctl.release_pulse = release_pulse;

  odr_wcb #(
      .WCB_LINES(WCB_LINES),
      .SEQ_W    (SEQ_W)
  ) u_wcb (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .wr   (wr),
      .line (line),
      .seq  (seq),
      .ctl  (ctl),
      .evt  (evt)
  );

  // Hold the first cycle in reset
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Hold the chosen constants
  always_ff @(posedge clk) begin
    hold_limit_q <= hold_limit;
    db_line_q    <= db_line;
    db_upper_q   <= db_upper;
    db_dw_q      <= db_dw;
  end

  always_comb begin
    if (!init_q) begin
      assume (hold_limit == hold_limit_q);
      for (int db = 0; db < DOORBELLS; db++) begin
        assume ((db_line[db] == db_line_q[db]) && (db_upper[db] == db_upper_q[db]) &&
            (db_dw[db] == db_dw_q[db]));
      end
    end
  end

  // Assume the target decodes doorbells from the address
  // A beat touches a doorbell when it enables the doorbell's DW, and a full-cover beat
  // enables that DW alone and names its doorbell.
  always_comb begin
    for (int db = 0; db < DOORBELLS; db++) begin
      db_hit[db]   = (wr_line == db_line[db]) && (wr_upper == db_upper[db]) && wr_dw_en[db_dw[db]];
      db_alone[db] = db_hit[db] && (wr_dw_en == (DWS'(1) << db_dw[db]));
    end
    assume ((db_line[0] != db_line[1]) || (db_upper[0] != db_upper[1]) || (db_dw[0] != db_dw[1]));
    if (wr_valid) begin
      assume (wr_db_touch == (db_hit != '0));
      if (wr_db_full) begin
        assume (wr_first && wr_last && db_alone[wr_db_index]);
      end else if (wr_first && wr_last) begin
        assume (db_alone == '0);
      end
    end
  end

  // Remember the interface state of the last cycle
  assign wr_payload = {
    wr_line,
    wr_upper,
    wr_dw_en,
    wr_first,
    wr_last,
    wr_combine,
    wr_barrier,
    wr_db_touch,
    wr_db_full,
    wr_db_index
  };

  always_ff @(posedge clk) begin
    wr_stall_q      <= rst_n && wr.valid && !wr.ready;
    wr_payload_q    <= wr_payload;
    contained_q     <= rst_n && contained;
    release_pulse_q <= release_pulse;
  end

  // Follow the beats of a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_write_q <= 1'b0;
    end else if (wr.valid && wr.ready) begin
      in_write_q      <= !wr_last;
      write_combine_q <= wr_combine;
      write_barrier_q <= wr_barrier;
    end
  end

  // Assume the write source keeps valid and payload until ready
  always_comb begin
    if (rst_n && wr_stall_q) begin
      assume (wr_valid && (wr_payload == wr_payload_q));
    end
  end

  // Assume beats arrive as whole writes with one set of attributes
  always_comb begin
    if (rst_n && wr_valid) begin
      assume (wr_first == !in_write_q);
      if (in_write_q) begin
        assume ((wr_combine == write_combine_q) && (wr_barrier == write_barrier_q));
      end
    end
  end

  // Assume containment holds until its release
  always_comb begin
    if (rst_n && contained_q && !release_pulse_q) begin
      assume (contained);
    end
    if (release_pulse) begin
      assume (contained);
    end
  end

  logic                   open_floored;
  logic [LINE_ADDR_W-1:0] db_addr      [DOORBELLS];
  logic [ LINE_OFF_W-1:0] db_byte      [DOORBELLS];

  // Name the line and first byte of every doorbell
  always_comb begin
    for (int db = 0; db < DOORBELLS; db++) begin
      db_addr[db] = LINE_ADDR_W'(db_line[db]);
      db_byte[db] = {db_upper[db], (LINE_OFF_W - 3)'(db_dw[db]), 2'b00};
    end
  end

  odr_wcb_order #(
      .WCB_LINES (WCB_LINES),
      .SEQ_W     (SEQ_W),
      .DOORBELLS (DOORBELLS),
      .INVARIANTS(INVARIANTS)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init_q),
      .pick_older  (pick_older),
      .pick_younger(pick_younger),
      .older_byte  (older_byte),
      .younger_byte(younger_byte),
      .accept      (wr.valid && wr.ready),
      .wr_line     (wr.addr[BEAT_ADDR_W-1:1]),
      .wr_upper    (wr.addr[0]),
      .wr_strb     (wr.strb),
      .wr_full     (wr.db_full),
      .wr_index    (wr.db_index),
      .contained   (contained),
      .desc_valid  (line.desc_valid),
      .desc_ready  (line.desc_ready),
      .desc_addr   (line.desc_addr),
      .desc_be     (line.desc_be),
      .place       (u_wcb.place),
      .place_seq   (u_wcb.place_seq),
      .line_open   (u_wcb.line_open),
      .line_merge  (u_wcb.line_merge),
      .tail        (u_wcb.tail_q),
      .tail_next   (u_wcb.tail_next),
      .commit      (u_wcb.commit_q),
      .beat_line   (u_wcb.beat_line),
      .beat_be     (u_wcb.beat_be),
      .beat_db     (u_wcb.beat_db),
      .beat_full   (u_wcb.beat_full),
      .beat_index  (u_wcb.beat_index),
      .supersede   (u_wcb.supersede),
      .target      (u_wcb.beat_target),
      .desc_seq    (u_wcb.desc_seq_q),
      .desc_step   (u_wcb.desc_step),
      .desc_push   (u_wcb.desc_push),
      .desc_count  (u_wcb.desc_count),
      .line_addr   (u_wcb.line_addr),
      .line_be     (u_wcb.line_be),
      .check_valid (u_wcb.check_valid),
      .check_line  (u_wcb.check_line),
      .check_full  (u_wcb.check_full),
      .check_index (u_wcb.check_index),
      .beat_valid  (u_wcb.beat_valid),
      .floor_seq   (u_wcb.floor_q),
      .entry_valid (u_wcb.u_doorbell.entry_valid_q),
      .entry_seq   (u_wcb.u_doorbell.entry_seq_q),
      .desc_rd_ptr (u_wcb.u_desc.u_fifo.rd_ptr),
      .desc_mem    (u_wcb.u_desc.u_fifo.mem),
      .db_addr     (db_addr),
      .db_byte     (db_byte),
      .open_floored(open_floored)
  );

  // Check that committed lines leave while the transmit side is ready
  odr_wcb_progress #(
      .WCB_LINES(WCB_LINES),
      .SEQ_W    (SEQ_W),
      .BOUND    (SEND_BOUND)
  ) u_progress (
      .clk       (clk),
      .rst_n     (rst_n),
      .init      (init_q),
      .ring_clear(contained || release_pulse),
      .desc_ready(desc_ready),
      .data_valid(line.data_valid),
      .data_ready(data_ready),
      .commit    (u_wcb.commit_q),
      .data_seq  (u_wcb.data_seq),
      .line_live (u_wcb.line_live),
      .data_busy (!u_wcb.u_data.idle)
  );

  // Check how far the sent pointer falls behind the tail
  if (LAG) begin : g_lag
    odr_wcb_lag #(
        .SEQ_W(SEQ_W)
    ) u_lag (
        .clk       (clk),
        .rst_n     (rst_n),
        .init      (init_q),
        .ring_clear(contained || release_pulse),
        .line_open (u_wcb.line_open),
        .data_push (u_wcb.u_data.u_data_fifo.push),
        .data_pop  (u_wcb.u_data.u_data_fifo.pop),
        .data_count(u_wcb.u_data.u_data_fifo.count)
    );
  end

  // Add the invariants that make the proof inductive
  if (INVARIANTS) begin : g_inv
    odr_wcb_inv #(
        .WCB_LINES(WCB_LINES),
        .SEQ_W    (SEQ_W),
        .DOORBELLS(DOORBELLS)
    ) u_inv (
        .clk            (clk),
        .rst_n          (rst_n),
        .init           (init_q),
        .contained      (contained),
        .release_pulse  (release_pulse),
        .tail           (u_wcb.tail_q),
        .commit         (u_wcb.commit_q),
        .desc_seq       (u_wcb.desc_seq_q),
        .data_seq       (u_wcb.data_seq),
        .data_copy      (u_wcb.u_commit.data_seq),
        .floor_seq      (u_wcb.floor_q),
        .write_start    (u_wcb.write_start_q),
        .write_open     (u_wcb.write_open_q),
        .open_valid     (u_wcb.open_valid),
        .check_valid    (u_wcb.check_valid),
        .check_opens    (u_wcb.check_opens),
        .check_same_line(u_wcb.check_same_line),
        .check_line     (u_wcb.check_line),
        .beat_valid     (u_wcb.beat_valid),
        .beat_opens     (u_wcb.beat_opens),
        .beat_merge     (u_wcb.beat_merge),
        .beat_first     (u_wcb.beat_first),
        .beat_line      (u_wcb.beat_line),
        .line_addr      (u_wcb.line_addr),
        .line_be        (u_wcb.line_be),
        .line_live      (u_wcb.line_live),
        .entry_valid    (u_wcb.u_doorbell.entry_valid_q),
        .entry_seq      (u_wcb.u_doorbell.entry_seq_q),
        .open_floored   (open_floored),
        .in_write       (in_write_q)
    );
  end

endmodule
