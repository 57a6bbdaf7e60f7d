// Odemira-RC top level

module odr_top
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int WCB_LINES = 8,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Host MMIO slave
    input  logic [ AXI_ID_W-1:0] s_axi_awid,
    input  logic [   ADDR_W-1:0] s_axi_awaddr,
    input  logic [AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [          2:0] s_axi_awsize,
    input  logic [          1:0] s_axi_awburst,
    input  logic [          3:0] s_axi_awcache,
    input  logic                 s_axi_awvalid,
    output logic                 s_axi_awready,
    input  logic [   DATA_W-1:0] s_axi_wdata,
    input  logic [   STRB_W-1:0] s_axi_wstrb,
    input  logic                 s_axi_wlast,
    input  logic                 s_axi_wvalid,
    output logic                 s_axi_wready,
    output logic [ AXI_ID_W-1:0] s_axi_bid,
    output logic [          1:0] s_axi_bresp,
    output logic                 s_axi_bvalid,
    input  logic                 s_axi_bready,
    input  logic [ AXI_ID_W-1:0] s_axi_arid,
    input  logic [   ADDR_W-1:0] s_axi_araddr,
    input  logic [AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [          2:0] s_axi_arsize,
    input  logic [          1:0] s_axi_arburst,
    input  logic [          3:0] s_axi_arcache,
    input  logic                 s_axi_arvalid,
    output logic                 s_axi_arready,
    output logic [ AXI_ID_W-1:0] s_axi_rid,
    output logic [   DATA_W-1:0] s_axi_rdata,
    output logic [          1:0] s_axi_rresp,
    output logic                 s_axi_rlast,
    output logic                 s_axi_rvalid,
    input  logic                 s_axi_rready,

    // Registers
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    // Protection attributes are accepted for APB4 compatibility and not checked
    // verilator lint_off UNUSEDSIGNAL
    input  logic [           2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Interrupts
    output logic              msi_valid,
    input  logic              msi_ready,
    output logic [PORT_W-1:0] msi_port,
    output logic [ADDR_W-1:0] msi_addr,
    output logic [      31:0] msi_data,
    output logic              err_irq,

    // TLP receive
    input  logic [NUM_PORTS-1:0]               rx_valid,
    output logic [NUM_PORTS-1:0]               rx_ready,
    input  logic [NUM_PORTS-1:0][  DATA_W-1:0] rx_data,
    input  logic [NUM_PORTS-1:0]               rx_sop,
    input  logic [NUM_PORTS-1:0]               rx_sop_pos,
    input  logic [NUM_PORTS-1:0]               rx_eop,
    input  logic [NUM_PORTS-1:0][DW_IDX_W-1:0] rx_eop_dw,
    output logic [NUM_PORTS-1:0]               rx_np_release,

    // TLP transmit
    output logic [NUM_PORTS-1:0]               tx_valid,
    input  logic [NUM_PORTS-1:0]               tx_ready,
    output logic [NUM_PORTS-1:0][  DATA_W-1:0] tx_data,
    output logic [NUM_PORTS-1:0]               tx_sop,
    output logic [NUM_PORTS-1:0]               tx_eop,
    output logic [NUM_PORTS-1:0][DW_IDX_W-1:0] tx_eop_dw,
    output logic [NUM_PORTS-1:0]               tx_nullify,

    // Credit updates and link
    input logic [NUM_PORTS-1:0]                fc_p_valid,
    input logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_p_hdr,
    input logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_p_data,
    input logic [NUM_PORTS-1:0]                fc_np_valid,
    input logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_np_hdr,
    input logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_np_data,
    input logic [NUM_PORTS-1:0]                fc_cpl_valid,
    input logic [NUM_PORTS-1:0][ FC_HDR_W-1:0] fc_cpl_hdr,
    input logic [NUM_PORTS-1:0][FC_DATA_W-1:0] fc_cpl_data,
    input logic [NUM_PORTS-1:0]                link_up,

    // DMA masters
    output logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] m_axi_awid,
    output logic [NUM_PORTS-1:0][   ADDR_W-1:0] m_axi_awaddr,
    output logic [NUM_PORTS-1:0][AXI_LEN_W-1:0] m_axi_awlen,
    output logic [NUM_PORTS-1:0][          2:0] m_axi_awsize,
    output logic [NUM_PORTS-1:0][          1:0] m_axi_awburst,
    output logic [NUM_PORTS-1:0]                m_axi_awvalid,
    input  logic [NUM_PORTS-1:0]                m_axi_awready,
    output logic [NUM_PORTS-1:0][   DATA_W-1:0] m_axi_wdata,
    output logic [NUM_PORTS-1:0][   STRB_W-1:0] m_axi_wstrb,
    output logic [NUM_PORTS-1:0]                m_axi_wlast,
    output logic [NUM_PORTS-1:0]                m_axi_wvalid,
    input  logic [NUM_PORTS-1:0]                m_axi_wready,
    input  logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] m_axi_bid,
    input  logic [NUM_PORTS-1:0][          1:0] m_axi_bresp,
    input  logic [NUM_PORTS-1:0]                m_axi_bvalid,
    output logic [NUM_PORTS-1:0]                m_axi_bready,
    output logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] m_axi_arid,
    output logic [NUM_PORTS-1:0][   ADDR_W-1:0] m_axi_araddr,
    output logic [NUM_PORTS-1:0][AXI_LEN_W-1:0] m_axi_arlen,
    output logic [NUM_PORTS-1:0][          2:0] m_axi_arsize,
    output logic [NUM_PORTS-1:0][          1:0] m_axi_arburst,
    output logic [NUM_PORTS-1:0]                m_axi_arvalid,
    input  logic [NUM_PORTS-1:0]                m_axi_arready,
    input  logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] m_axi_rid,
    input  logic [NUM_PORTS-1:0][   DATA_W-1:0] m_axi_rdata,
    input  logic [NUM_PORTS-1:0][          1:0] m_axi_rresp,
    input  logic [NUM_PORTS-1:0]                m_axi_rlast,
    input  logic [NUM_PORTS-1:0]                m_axi_rvalid,
    output logic [NUM_PORTS-1:0]                m_axi_rready
);

  localparam int SEQ_W = $clog2(WCB_LINES) + 2;

  port_cfg_t  port_cfg [NUM_PORTS];
  port_ctl_t  port_ctl [NUM_PORTS];
  port_stat_t port_stat[NUM_PORTS];
  glb_cfg_t   glb_cfg;
  logic       tick_us;

  odr_axi_if #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) host_if ();

  odr_apb_if apb_if ();
  odr_wr_if wr_if[NUM_PORTS] ();
  odr_np_if np_if[NUM_PORTS] ();
  odr_rd_if rd_if[NUM_PORTS] ();
  odr_msi_if msi_if[NUM_PORTS] ();
  odr_rdord_if #(.PORT_W(PORT_W)) rdord_if ();

  // Host slave
  assign host_if.awid    = s_axi_awid;
  assign host_if.awaddr  = s_axi_awaddr;
  assign host_if.awlen   = s_axi_awlen;
  assign host_if.awsize  = s_axi_awsize;
  assign host_if.awburst = s_axi_awburst;
  assign host_if.awcache = s_axi_awcache;
  assign host_if.awvalid = s_axi_awvalid;
  assign s_axi_awready   = host_if.awready;
  assign host_if.wdata   = s_axi_wdata;
  assign host_if.wstrb   = s_axi_wstrb;
  assign host_if.wlast   = s_axi_wlast;
  assign host_if.wvalid  = s_axi_wvalid;
  assign s_axi_wready    = host_if.wready;
  assign s_axi_bid       = host_if.bid;
  assign s_axi_bresp     = host_if.bresp;
  assign s_axi_bvalid    = host_if.bvalid;
  assign host_if.bready  = s_axi_bready;
  assign host_if.arid    = s_axi_arid;
  assign host_if.araddr  = s_axi_araddr;
  assign host_if.arlen   = s_axi_arlen;
  assign host_if.arsize  = s_axi_arsize;
  assign host_if.arburst = s_axi_arburst;
  assign host_if.arcache = s_axi_arcache;
  assign host_if.arvalid = s_axi_arvalid;
  assign s_axi_arready   = host_if.arready;
  assign s_axi_rid       = host_if.rid;
  assign s_axi_rdata     = host_if.rdata;
  assign s_axi_rresp     = host_if.rresp;
  assign s_axi_rlast     = host_if.rlast;
  assign s_axi_rvalid    = host_if.rvalid;
  assign host_if.rready  = s_axi_rready;

  // Register port
  assign apb_if.paddr    = apb_paddr;
  assign apb_if.psel     = apb_psel;
  assign apb_if.penable  = apb_penable;
  assign apb_if.pwrite   = apb_pwrite;
  assign apb_if.pwdata   = apb_pwdata;
  assign apb_if.pstrb    = apb_pstrb;
  assign apb_prdata      = apb_if.prdata;
  assign apb_pready      = apb_if.pready;
  assign apb_pslverr     = apb_if.pslverr;

  // Microsecond tick for timeouts
  odr_tick u_tick (
      .clk     (clk),
      .rst_n   (rst_n),
      .prescale(glb_cfg.tick_prescale),
      .tick    (tick_us)
  );

  odr_mmio #(
      .NUM_PORTS(NUM_PORTS)
  ) u_mmio (
      .clk     (clk),
      .rst_n   (rst_n),
      .host    (host_if),
      .wr      (wr_if),
      .np      (np_if),
      .rdord   (rdord_if),
      .port_cfg(port_cfg),
      .glb_cfg (glb_cfg)
  );

  odr_rdret #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rdret (
      .clk    (clk),
      .rst_n  (rst_n),
      .glb_cfg(glb_cfg),
      .host   (host_if),
      .rdord  (rdord_if),
      .rd     (rd_if)
  );

  odr_irq #(
      .NUM_PORTS(NUM_PORTS)
  ) u_irq (
      .clk      (clk),
      .rst_n    (rst_n),
      .msi      (msi_if),
      .msi_valid(msi_valid),
      .msi_ready(msi_ready),
      .msi_port (msi_port),
      .msi_addr (msi_addr),
      .msi_data (msi_data)
  );

  odr_regs #(
      .NUM_PORTS(NUM_PORTS),
      .WCB_LINES(WCB_LINES)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb      (apb_if),
      .port_cfg (port_cfg),
      .port_ctl (port_ctl),
      .glb_cfg  (glb_cfg),
      .port_stat(port_stat),
      .err_irq  (err_irq)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    odr_tlp_if rx_if ();
    odr_tlp_if tx_if ();
    odr_fc_if fc_if ();
    odr_axi_if #(
        .ID_W  (AXI_ID_W),
        .ADDR_W(ADDR_W),
        .DATA_W(DATA_W)
    ) dma_if ();

    // Receive stream
    assign rx_if.valid      = rx_valid[p];
    assign rx_ready[p]      = rx_if.ready;
    assign rx_if.data       = rx_data[p];
    assign rx_if.sop        = rx_sop[p];
    assign rx_if.sop_pos    = rx_sop_pos[p];
    assign rx_if.eop        = rx_eop[p];
    assign rx_if.eop_dw     = rx_eop_dw[p];
    assign rx_if.nullify    = 1'b0;

    // Transmit stream
    assign tx_valid[p]      = tx_if.valid;
    assign tx_if.ready      = tx_ready[p];
    assign tx_data[p]       = tx_if.data;
    assign tx_sop[p]        = tx_if.sop;
    assign tx_eop[p]        = tx_if.eop;
    assign tx_eop_dw[p]     = tx_if.eop_dw;
    assign tx_nullify[p]    = tx_if.nullify;

    // Credit updates
    assign fc_if.p_valid    = fc_p_valid[p];
    assign fc_if.p_hdr      = fc_p_hdr[p];
    assign fc_if.p_data     = fc_p_data[p];
    assign fc_if.np_valid   = fc_np_valid[p];
    assign fc_if.np_hdr     = fc_np_hdr[p];
    assign fc_if.np_data    = fc_np_data[p];
    assign fc_if.cpl_valid  = fc_cpl_valid[p];
    assign fc_if.cpl_hdr    = fc_cpl_hdr[p];
    assign fc_if.cpl_data   = fc_cpl_data[p];

    // DMA master
    assign m_axi_awid[p]    = dma_if.awid;
    assign m_axi_awaddr[p]  = dma_if.awaddr;
    assign m_axi_awlen[p]   = dma_if.awlen;
    assign m_axi_awsize[p]  = dma_if.awsize;
    assign m_axi_awburst[p] = dma_if.awburst;
    assign m_axi_awvalid[p] = dma_if.awvalid;
    assign dma_if.awready   = m_axi_awready[p];
    assign m_axi_wdata[p]   = dma_if.wdata;
    assign m_axi_wstrb[p]   = dma_if.wstrb;
    assign m_axi_wlast[p]   = dma_if.wlast;
    assign m_axi_wvalid[p]  = dma_if.wvalid;
    assign dma_if.wready    = m_axi_wready[p];
    assign dma_if.bid       = m_axi_bid[p];
    assign dma_if.bresp     = m_axi_bresp[p];
    assign dma_if.bvalid    = m_axi_bvalid[p];
    assign m_axi_bready[p]  = dma_if.bready;
    assign m_axi_arid[p]    = dma_if.arid;
    assign m_axi_araddr[p]  = dma_if.araddr;
    assign m_axi_arlen[p]   = dma_if.arlen;
    assign m_axi_arsize[p]  = dma_if.arsize;
    assign m_axi_arburst[p] = dma_if.arburst;
    assign m_axi_arvalid[p] = dma_if.arvalid;
    assign dma_if.arready   = m_axi_arready[p];
    assign dma_if.rid       = m_axi_rid[p];
    assign dma_if.rdata     = m_axi_rdata[p];
    assign dma_if.rresp     = m_axi_rresp[p];
    assign dma_if.rlast     = m_axi_rlast[p];
    assign dma_if.rvalid    = m_axi_rvalid[p];
    assign m_axi_rready[p]  = dma_if.rready;

    odr_port #(
        .WCB_LINES(WCB_LINES),
        .SEQ_W    (SEQ_W)
    ) u_port (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (port_cfg[p]),
        .glb_cfg      (glb_cfg),
        .ctl          (port_ctl[p]),
        .stat         (port_stat[p]),
        .tick_us      (tick_us),
        .wr           (wr_if[p]),
        .np           (np_if[p]),
        .rd           (rd_if[p]),
        .rx           (rx_if),
        .tx           (tx_if),
        .fc           (fc_if),
        .link_up      (link_up[p]),
        .dma          (dma_if),
        .rx_np_release(rx_np_release[p]),
        .msi          (msi_if[p])
    );
  end

endmodule
