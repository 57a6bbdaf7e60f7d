// Completion tracker

module odr_cpl
  import odr_pkg::*;
#(
    parameter int SEQ_W = 5
) (
    input  logic               clk,
    input  logic               rst_n,
    input  port_cfg_t          cfg,
    input  glb_cfg_t           glb_cfg,
    input  logic               tick_us,
           odr_np_if.snk       np,
           odr_seq_if.np       seq,
           odr_npreq_if.src    npreq,
           odr_cplin_if.snk    cplin,
           odr_rd_if.src       rd,
           odr_ctl_if.cpl      ctl,
           odr_err_if.src      err,
    output logic [TAG_IDX_W:0] tags_used
);

  // PLACEHOLDER until the tracker lands
  assign np.ready = 1'b0;
  assign np.wdone_valid = 1'b0;
  assign np.wdone_id = '0;
  assign np.wdone_slot = '0;
  assign np.wdone_resp = '0;
  assign seq.flush_np = 1'b0;
  assign npreq.valid = 1'b0;
  assign npreq.kind = NP_MRD;
  assign npreq.addr = '0;
  assign npreq.bdf = '0;
  assign npreq.len = '0;
  assign npreq.first_be = '0;
  assign npreq.last_be = '0;
  assign npreq.wdata = '0;
  assign npreq.tag = '0;
  assign npreq.stamp = '0;
  assign cplin.ready = 1'b1;
  assign rd.head_valid = '0;
  assign rd.head_ready = '0;
  assign rd.sel_ready = 1'b0;
  assign rd.beat_valid = 1'b0;
  assign rd.beat_data = '0;
  assign rd.beat_resp = '0;
  assign rd.beat_last = 1'b0;
  assign rd.beat_rlast = 1'b0;
  assign ctl.cpl_idle = 1'b1;
  assign err.evt = '0;
  assign err.hdr_valid = 1'b0;
  assign err.hdr = '0;
  assign tags_used = '0;

endmodule
