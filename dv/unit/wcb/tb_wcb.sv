// Write-combining buffer testbench top

module tb_wcb
  import odr_pkg::*;
#(
    parameter int WCB_LINES = 8,
    parameter int TIME_W = 17,
    localparam int SEQ_W = $clog2(WCB_LINES) + 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [           15:0] hold_limit,
    input  logic                   wr_valid,
    output logic                   wr_ready,
    input  logic [BEAT_ADDR_W-1:0] wr_addr,
    input  logic [     DATA_W-1:0] wr_data,
    input  logic [     STRB_W-1:0] wr_strb,
    input  logic                   wr_first,
    input  logic                   wr_last,
    input  logic                   wr_combine,
    input  logic                   wr_barrier,
    input  logic                   wr_db_touch,
    input  logic                   wr_db_full,
    input  logic [   DB_IDX_W-1:0] wr_db_index,
    output logic                   wr_barrier_done,
    output logic                   wr_barrier_fail,
    output logic                   desc_valid,
    input  logic                   desc_ready,
    output logic [LINE_ADDR_W-1:0] desc_addr,
    output logic [ LINE_BYTES-1:0] desc_be,
    output logic                   desc_db,
    output logic                   desc_more,
    output logic                   data_valid,
    input  logic                   data_ready,
    output logic [     LINE_W-1:0] data,
    input  logic                   line_done,
    output logic [      SEQ_W-1:0] seq_tail,
    output logic [      SEQ_W-1:0] seq_commit,
    output logic [      SEQ_W-1:0] seq_sent,
    input  logic                   flush_np,
    input  logic                   flush_cpl,
    input  logic                   contained,
    input  logic                   release_pulse,
    output logic                   wcb_idle,
    output logic                   evt_db_write,
    output logic                   evt_merge,
    output logic                   evt_supersede
);

  port_cfg_t cfg;
  wcb_evt_t  evt;

  odr_wr_if wr ();
  odr_line_if line ();
  odr_seq_if #(.SEQ_W(SEQ_W)) seq ();
  odr_ctl_if ctl ();

  // Drive the configuration
  always_comb begin
    cfg = '0;
    cfg.mem_en = 1'b1;
    cfg.mem_combine = 1'b1;
    cfg.hold_limit = hold_limit;
  end

  // Connect the write port
  assign wr.valid = wr_valid;
  assign wr.addr = wr_addr;
  assign wr.data = wr_data;
  assign wr.strb = wr_strb;
  assign wr.first = wr_first;
  assign wr.last = wr_last;
  assign wr.combine = wr_combine;
  assign wr.barrier = wr_barrier;
  assign wr.db_touch = wr_db_touch;
  assign wr.db_full = wr_db_full;
  assign wr.db_index = wr_db_index;
  assign wr_ready = wr.ready;
  assign wr_barrier_done = wr.barrier_done;
  assign wr_barrier_fail = wr.barrier_fail;

  // Connect the line port
  assign desc_valid = line.desc_valid;
  assign line.desc_ready = desc_ready;
  assign desc_addr = line.desc_addr;
  assign desc_be = line.desc_be;
  assign desc_db = line.desc_db;
  assign desc_more = line.desc_more;
  assign data_valid = line.data_valid;
  assign line.data_ready = data_ready;
  assign data = line.data;
  assign line.done = line_done;

  assign seq_tail = seq.tail;
  assign seq_commit = seq.commit;
  assign seq_sent = seq.sent;

  // Connect flush and containment
  assign seq.flush_np = flush_np;
  assign seq.flush_cpl = flush_cpl;
  assign ctl.contained = contained;
  assign ctl.release_pulse = release_pulse;
  assign ctl.tx_block = 1'b0;
  assign wcb_idle = ctl.wcb_idle;

  assign evt_db_write = evt.db_write;
  assign evt_merge = evt.merge;
  assign evt_supersede = evt.supersede;

  odr_wcb #(
      .WCB_LINES(WCB_LINES),
      .SEQ_W    (SEQ_W),
      .TIME_W   (TIME_W)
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

endmodule
