// Completion tracker testbench

module tb_cpl
  import odr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [             15:0] requester_id,
    input  logic                     rcb128,
    input  logic                     err_all_ones,
    input  logic [             19:0] cpl_timeout_us,
    input  logic                     tick_us,
    input  logic                     contained,
    input  logic                     release_pulse,
    // Requests
    input  logic                     np_valid,
    output logic                     np_ready,
    input  logic [              1:0] np_kind,
    input  logic [       ADDR_W-1:2] np_addr,
    input  logic [             15:0] np_bdf,
    input  logic [     NP_LEN_W-1:0] np_len,
    input  logic [              3:0] np_first_be,
    input  logic [              3:0] np_last_be,
    input  logic [             31:0] np_wdata,
    input  logic [     AXI_ID_W-1:0] np_id,
    input  logic [HOST_B_SLOT_W-1:0] np_b_slot,
    input  logic [              7:0] np_shape_addr,
    input  logic [              2:0] np_shape_size,
    input  logic [              7:0] np_shape_beats_m1,
    input  logic                     np_shape_rlast,
    output logic                     wdone_valid,
    output logic [     AXI_ID_W-1:0] wdone_id,
    output logic [HOST_B_SLOT_W-1:0] wdone_slot,
    output logic [              1:0] wdone_resp,
    input  logic [              4:0] seq_tail,
    input  logic [              4:0] seq_sent,
    output logic                     flush_np,
    // Transmit side
    output logic                     npreq_valid,
    input  logic                     npreq_ready,
    output logic [              1:0] npreq_kind,
    output logic [       ADDR_W-1:2] npreq_addr,
    output logic [     NP_LEN_W-1:0] npreq_len,
    output logic [              3:0] npreq_first_be,
    output logic [              3:0] npreq_last_be,
    output logic [              7:0] npreq_tag,
    output logic [              4:0] npreq_stamp,
    output logic                     npreq_reached,
    input  logic                     sent_valid,
    input  logic [              7:0] sent_tag,
    // Completions
    input  logic                     cpl_valid,
    output logic                     cpl_ready,
    input  logic                     cpl_sop,
    input  logic                     cpl_eop,
    input  logic [              2:0] cpl_status,
    input  logic [             11:0] cpl_byte_count,
    input  logic [             15:0] cpl_requester_id,
    input  logic [              7:0] cpl_tag,
    input  logic [              6:0] cpl_lower_addr,
    input  logic [              9:0] cpl_length,
    input  logic                     cpl_has_data,
    input  logic                     cpl_poisoned,
    input  logic [       DATA_W-1:0] cpl_data,
    input  logic [  DW_PER_BEAT-1:0] cpl_dw_en,
    input  logic [   UP_FENCE_W-1:0] cpl_wr_fence,
    input  logic [   UP_FENCE_W-1:0] cpl_msi_fence,
    input  logic                     cpl_waiting,
    input  logic [   UP_FENCE_W-1:0] bresp_count,
    input  logic [   UP_FENCE_W-1:0] msi_count,
    input  logic [              7:0] look_tag,
    input  logic [              1:0] look_start,
    output logic                     look_waiting,
    // Read order and R
    input  logic                     ord_valid,
    output logic                     ord_ready,
    input  logic [     AXI_ID_W-1:0] ord_id,
    input  logic                     ord_local,
    input  logic [    AXI_LEN_W-1:0] ord_len,
    input  logic [              1:0] ord_resp,
    input  logic                     ord_ones,
    output logic [     AXI_ID_W-1:0] rid,
    output logic [       DATA_W-1:0] rdata,
    output logic [              1:0] rresp,
    output logic                     rlast,
    output logic                     rvalid,
    input  logic                     rready,
    // Status
    output logic [    ERR_TYPES-1:0] err_evt,
    output logic                     err_repeat,
    output logic                     err_hdr_valid,
    output logic [             31:0] err_hdr2,
    output logic [      TAG_IDX_W:0] tags_used,
    output logic                     cpl_idle
);

  port_cfg_t cfg;
  glb_cfg_t  glb_cfg;

  odr_np_if np_if ();
  odr_seq_if #(.SEQ_W(5)) seq_if ();
  odr_npreq_if #(.SEQ_W(5)) npreq_if ();
  odr_cplin_if cplin_if ();
  odr_rd_if rd_if[1] ();
  odr_rdord_if #(.PORT_W(1)) rdord_if ();
  odr_ctl_if ctl_if ();
  odr_err_if err_if ();
  odr_axi_if #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) host_if ();

  // Settings
  always_comb begin
    cfg = '0;
    cfg.requester_id = requester_id;
    cfg.rcb128 = rcb128;
    glb_cfg = '0;
    glb_cfg.err_all_ones = err_all_ones;
    glb_cfg.cpl_timeout_us = cpl_timeout_us;
  end

  // Request side
  assign np_if.valid = np_valid;
  assign np_ready = np_if.ready;
  assign np_if.kind = np_kind_e'(np_kind);
  assign np_if.addr = np_addr;
  assign np_if.bdf = np_bdf;
  assign np_if.len = np_len;
  assign np_if.first_be = np_first_be;
  assign np_if.last_be = np_last_be;
  assign np_if.wdata = np_wdata;
  assign np_if.id = np_id;
  assign np_if.b_slot = np_b_slot;
  assign np_if.shape = '{
          addr: np_shape_addr,
          size: np_shape_size,
          beats_m1: np_shape_beats_m1,
          rlast: np_shape_rlast
      };
  assign np_if.contained = contained;
  assign wdone_valid = np_if.wdone_valid;
  assign wdone_id = np_if.wdone_id;
  assign wdone_slot = np_if.wdone_slot;
  assign wdone_resp = np_if.wdone_resp;
  assign seq_if.tail = seq_tail;
  assign seq_if.commit = seq_tail;
  assign seq_if.sent = seq_sent;
  assign seq_if.flush_cpl = 1'b0;
  assign flush_np = seq_if.flush_np;

  // Transmit side
  assign npreq_valid = npreq_if.valid;
  assign npreq_if.ready = npreq_ready;
  assign npreq_kind = npreq_if.kind;
  assign npreq_addr = npreq_if.addr;
  assign npreq_len = npreq_if.len;
  assign npreq_first_be = npreq_if.first_be;
  assign npreq_last_be = npreq_if.last_be;
  assign npreq_tag = npreq_if.tag;
  assign npreq_stamp = npreq_if.stamp;
  assign npreq_reached = npreq_if.reached;
  assign npreq_if.sent_valid = sent_valid;
  assign npreq_if.sent_tag = sent_tag;

  // Completion side
  assign cplin_if.valid = cpl_valid;
  assign cpl_ready = cplin_if.ready;
  assign cplin_if.sop = cpl_sop;
  assign cplin_if.eop = cpl_eop;
  assign cplin_if.hdr = '{
          completer_id: 16'h0100,
          status: cpl_status,
          bcm: 1'b0,
          byte_count: cpl_byte_count,
          requester_id: cpl_requester_id,
          tag: cpl_tag,
          lower_addr: cpl_lower_addr,
          length: cpl_length,
          has_data: cpl_has_data,
          poisoned: cpl_poisoned
      };
  assign cplin_if.raw = {
    32'(cpl_tag), {cpl_requester_id, cpl_tag, 1'b0, cpl_lower_addr}, 32'(cpl_byte_count), 32'h4a
  };
  assign cplin_if.data = cpl_data;
  assign cplin_if.dw_en = cpl_dw_en;
  assign cplin_if.wr_fence = cpl_wr_fence;
  assign cplin_if.msi_fence = cpl_msi_fence;
  assign cplin_if.bresp_count = bresp_count;
  assign cplin_if.msi_count = msi_count;

  // Stand in for the receive screen, which looks up one tag at both start positions
  assign cplin_if.look_tag = {look_tag, look_tag};
  assign cplin_if.look_start = look_start;
  assign look_waiting = cplin_if.look_waiting[0];
  assign cplin_if.waiting = cpl_waiting;

  // Read order and R
  assign rdord_if.valid = ord_valid;
  assign ord_ready = rdord_if.ready;
  assign rdord_if.id = ord_id;
  assign rdord_if.local_resp = ord_local;
  assign rdord_if.port = 1'b0;
  assign rdord_if.len = ord_len;
  assign rdord_if.resp = ord_resp;
  assign rdord_if.ones = ord_ones;
  assign rid = host_if.rid;
  assign rdata = host_if.rdata;
  assign rresp = host_if.rresp;
  assign rlast = host_if.rlast;
  assign rvalid = host_if.rvalid;
  assign host_if.rready = rready;

  // Containment
  assign ctl_if.contained = contained;
  assign ctl_if.release_pulse = release_pulse;
  assign ctl_if.tx_block = contained;
  assign cpl_idle = ctl_if.cpl_idle;
  assign err_evt = err_if.evt;
  assign err_repeat = ctl_if.cpl_repeat;
  assign err_hdr_valid = err_if.hdr_valid;
  assign err_hdr2 = err_if.hdr[2];

  odr_cpl #(
      .SEQ_W(5)
  ) u_cpl (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .glb_cfg  (glb_cfg),
      .tick_us  (tick_us),
      .np       (np_if),
      .seq      (seq_if),
      .npreq    (npreq_if),
      .cplin    (cplin_if),
      .rd       (rd_if[0]),
      .ctl      (ctl_if),
      .err      (err_if),
      .tags_used(tags_used)
  );

  odr_rdret #(
      .NUM_PORTS(1)
  ) u_rdret (
      .clk    (clk),
      .rst_n  (rst_n),
      .glb_cfg(glb_cfg),
      .host   (host_if),
      .rdord  (rdord_if),
      .rd     (rd_if)
  );

endmodule
