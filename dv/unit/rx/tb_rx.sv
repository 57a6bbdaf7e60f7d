// Inbound path testbench

module tb_rx
  import odr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     link_up,
    input  logic                     contained,
    input  logic                     release_pulse,
    input  logic [              2:0] mps,
    input  logic [             15:0] requester_id,
    // Receive stream
    input  logic                     rx_valid,
    output logic                     rx_ready,
    input  logic [       DATA_W-1:0] rx_data,
    input  logic                     rx_sop,
    input  logic                     rx_sop_pos,
    input  logic                     rx_eop,
    input  logic [     DW_IDX_W-1:0] rx_eop_dw,
    output logic                     rx_np_release,
    // DMA master
    output logic                     awvalid,
    input  logic                     awready,
    output logic [       ADDR_W-1:0] awaddr,
    output logic [              7:0] awlen,
    output logic                     wvalid,
    input  logic                     wready,
    output logic [       DATA_W-1:0] wdata,
    output logic [     DATA_W/8-1:0] wstrb,
    output logic                     wlast,
    input  logic                     bvalid,
    output logic                     bready,
    output logic                     arvalid,
    input  logic                     arready,
    output logic [       ADDR_W-1:0] araddr,
    output logic [              7:0] arlen,
    input  logic                     rvalid,
    output logic                     rready,
    input  logic [       DATA_W-1:0] rdata,
    input  logic                     rlast,
    // Completions to the tracker
    output logic                     cplin_valid,
    input  logic                     cplin_ready,
    output logic                     cplin_sop,
    output logic                     cplin_eop,
    output logic [              7:0] cplin_tag,
    output logic [              9:0] cplin_length,
    output logic [  DW_PER_BEAT-1:0] cplin_dw_en,
    output logic [       DATA_W-1:0] cplin_data,
    input  logic [              1:0] look_waiting,
    // Outbound completions
    output logic                     cpl_valid,
    output logic [       DATA_W-1:0] cpl_data,
    output logic                     cpl_sop,
    output logic                     cpl_eop,
    output logic [     DW_IDX_W-1:0] cpl_eop_dw,
    // Errors and drain
    output logic [    ERR_TYPES-1:0] rx_detect,
    output logic [    ERR_TYPES-1:0] rx_second,
    output logic [    ERR_TYPES-1:0] err_evt,
    output logic                     err_hdr_valid,
    output logic [        4*32-1:0] err_hdr,
    output logic                     rx_idle
);

  port_cfg_t cfg;
  glb_cfg_t  glb_cfg;

  odr_tlp_if rx_if ();
  odr_tlp_if cpl_tlp_if ();
  odr_cplin_if cplin_if ();
  odr_msi_if msi_if ();
  odr_ctl_if ctl_if ();
  odr_err_if err_if ();
  odr_axi_if #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) dma_if ();

  // Settings
  always_comb begin
    cfg = '0;
    cfg.mps = mps;
    cfg.requester_id = requester_id;
    glb_cfg = '0;
  end

  // Receive stream
  assign rx_if.valid = rx_valid;
  assign rx_ready = rx_if.ready;
  assign rx_if.data = rx_data;
  assign rx_if.sop = rx_sop;
  assign rx_if.sop_pos = rx_sop_pos;
  assign rx_if.eop = rx_eop;
  assign rx_if.eop_dw = rx_eop_dw;
  assign rx_if.nullify = 1'b0;

  // DMA master
  assign awvalid = dma_if.awvalid;
  assign dma_if.awready = awready;
  assign awaddr = dma_if.awaddr;
  assign awlen = dma_if.awlen;
  assign wvalid = dma_if.wvalid;
  assign dma_if.wready = wready;
  assign wdata = dma_if.wdata;
  assign wstrb = dma_if.wstrb;
  assign wlast = dma_if.wlast;
  assign dma_if.bvalid = bvalid;
  assign dma_if.bid = '0;
  assign dma_if.bresp = AXI_OKAY;
  assign bready = dma_if.bready;
  assign arvalid = dma_if.arvalid;
  assign dma_if.arready = arready;
  assign araddr = dma_if.araddr;
  assign arlen = dma_if.arlen;
  assign dma_if.rid = '0;
  assign dma_if.rdata = rdata;
  assign dma_if.rresp = AXI_OKAY;
  assign dma_if.rlast = rlast;
  assign dma_if.rvalid = rvalid;
  assign rready = dma_if.rready;

  // Completions to the tracker
  assign cplin_valid = cplin_if.valid;
  assign cplin_if.ready = cplin_ready;
  assign cplin_sop = cplin_if.sop;
  assign cplin_eop = cplin_if.eop;
  assign cplin_tag = cplin_if.hdr.tag;
  assign cplin_length = cplin_if.hdr.length;
  assign cplin_dw_en = cplin_if.dw_en;
  assign cplin_data = cplin_if.data;
  assign cplin_if.look_waiting = look_waiting;

  // Outbound completions and MSI-X are always taken
  assign cpl_tlp_if.ready = 1'b1;
  assign cpl_valid = cpl_tlp_if.valid;
  assign cpl_data = cpl_tlp_if.data;
  assign cpl_sop = cpl_tlp_if.sop;
  assign cpl_eop = cpl_tlp_if.eop;
  assign cpl_eop_dw = cpl_tlp_if.eop_dw;
  assign msi_if.ready = 1'b1;

  // Containment from the test
  assign ctl_if.contained = contained;
  assign ctl_if.release_pulse = release_pulse;
  assign ctl_if.tx_block = 1'b0;
  assign rx_detect = ctl_if.rx_detect;
  assign rx_second = ctl_if.rx_second;
  assign rx_idle = ctl_if.rx_idle;

  assign err_evt = err_if.evt;
  assign err_hdr_valid = err_if.hdr_valid;
  assign err_hdr = err_if.hdr;

  odr_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .glb_cfg      (glb_cfg),
      .link_up      (link_up),
      .rx           (rx_if),
      .dma          (dma_if),
      .rx_np_release(rx_np_release),
      .cplin        (cplin_if),
      .cpl_tlp      (cpl_tlp_if),
      .msi          (msi_if),
      .ctl          (ctl_if),
      .err          (err_if)
  );

endmodule
