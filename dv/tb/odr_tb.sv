// Odemira-RC testbench harness

// Per-port ports of the harness, named p<n>_<signal>
`define ODR_TB_PORT_IO(n) \
    input  logic                  p``n``_rx_valid, \
    output logic                  p``n``_rx_ready, \
    input  logic [DATA_W-1:0]     p``n``_rx_data, \
    input  logic                  p``n``_rx_sop, \
    input  logic                  p``n``_rx_sop_pos, \
    input  logic                  p``n``_rx_eop, \
    input  logic [DW_IDX_W-1:0]   p``n``_rx_eop_dw, \
    output logic                  p``n``_rx_np_release, \
    output logic                  p``n``_tx_valid, \
    input  logic                  p``n``_tx_ready, \
    output logic [DATA_W-1:0]     p``n``_tx_data, \
    output logic                  p``n``_tx_sop, \
    output logic                  p``n``_tx_eop, \
    output logic [DW_IDX_W-1:0]   p``n``_tx_eop_dw, \
    output logic                  p``n``_tx_nullify, \
    input  logic                  p``n``_fc_p_valid, \
    input  logic [FC_HDR_W-1:0]   p``n``_fc_p_hdr, \
    input  logic [FC_DATA_W-1:0]  p``n``_fc_p_data, \
    input  logic                  p``n``_fc_np_valid, \
    input  logic [FC_HDR_W-1:0]   p``n``_fc_np_hdr, \
    input  logic [FC_DATA_W-1:0]  p``n``_fc_np_data, \
    input  logic                  p``n``_fc_cpl_valid, \
    input  logic [FC_HDR_W-1:0]   p``n``_fc_cpl_hdr, \
    input  logic [FC_DATA_W-1:0]  p``n``_fc_cpl_data, \
    input  logic                  p``n``_link_up, \
    output logic [AXI_ID_W-1:0]   p``n``_m_axi_awid, \
    output logic [ADDR_W-1:0]     p``n``_m_axi_awaddr, \
    output logic [AXI_LEN_W-1:0]  p``n``_m_axi_awlen, \
    output logic [2:0]            p``n``_m_axi_awsize, \
    output logic [1:0]            p``n``_m_axi_awburst, \
    output logic                  p``n``_m_axi_awvalid, \
    input  logic                  p``n``_m_axi_awready, \
    output logic [DATA_W-1:0]     p``n``_m_axi_wdata, \
    output logic [STRB_W-1:0]     p``n``_m_axi_wstrb, \
    output logic                  p``n``_m_axi_wlast, \
    output logic                  p``n``_m_axi_wvalid, \
    input  logic                  p``n``_m_axi_wready, \
    input  logic [AXI_ID_W-1:0]   p``n``_m_axi_bid, \
    input  logic [1:0]            p``n``_m_axi_bresp, \
    input  logic                  p``n``_m_axi_bvalid, \
    output logic                  p``n``_m_axi_bready, \
    output logic [AXI_ID_W-1:0]   p``n``_m_axi_arid, \
    output logic [ADDR_W-1:0]     p``n``_m_axi_araddr, \
    output logic [AXI_LEN_W-1:0]  p``n``_m_axi_arlen, \
    output logic [2:0]            p``n``_m_axi_arsize, \
    output logic [1:0]            p``n``_m_axi_arburst, \
    output logic                  p``n``_m_axi_arvalid, \
    input  logic                  p``n``_m_axi_arready, \
    input  logic [AXI_ID_W-1:0]   p``n``_m_axi_rid, \
    input  logic [DATA_W-1:0]     p``n``_m_axi_rdata, \
    input  logic [1:0]            p``n``_m_axi_rresp, \
    input  logic                  p``n``_m_axi_rlast, \
    input  logic                  p``n``_m_axi_rvalid, \
    output logic                  p``n``_m_axi_rready,

// Connect port n of the packed arrays, or tie its outputs low when the build has no port n
`define ODR_TB_PORT_MAP(n) \
  if (NUM_PORTS > n) begin : g_port``n \
    assign rx_valid[n]      = p``n``_rx_valid; \
    assign rx_data[n]       = p``n``_rx_data; \
    assign rx_sop[n]        = p``n``_rx_sop; \
    assign rx_sop_pos[n]    = p``n``_rx_sop_pos; \
    assign rx_eop[n]        = p``n``_rx_eop; \
    assign rx_eop_dw[n]     = p``n``_rx_eop_dw; \
    assign tx_ready[n]      = p``n``_tx_ready; \
    assign fc_p_valid[n]    = p``n``_fc_p_valid; \
    assign fc_p_hdr[n]      = p``n``_fc_p_hdr; \
    assign fc_p_data[n]     = p``n``_fc_p_data; \
    assign fc_np_valid[n]   = p``n``_fc_np_valid; \
    assign fc_np_hdr[n]     = p``n``_fc_np_hdr; \
    assign fc_np_data[n]    = p``n``_fc_np_data; \
    assign fc_cpl_valid[n]  = p``n``_fc_cpl_valid; \
    assign fc_cpl_hdr[n]    = p``n``_fc_cpl_hdr; \
    assign fc_cpl_data[n]   = p``n``_fc_cpl_data; \
    assign link_up[n]       = p``n``_link_up; \
    assign m_axi_awready[n] = p``n``_m_axi_awready; \
    assign m_axi_wready[n]  = p``n``_m_axi_wready; \
    assign m_axi_bid[n]     = p``n``_m_axi_bid; \
    assign m_axi_bresp[n]   = p``n``_m_axi_bresp; \
    assign m_axi_bvalid[n]  = p``n``_m_axi_bvalid; \
    assign m_axi_arready[n] = p``n``_m_axi_arready; \
    assign m_axi_rid[n]     = p``n``_m_axi_rid; \
    assign m_axi_rdata[n]   = p``n``_m_axi_rdata; \
    assign m_axi_rresp[n]   = p``n``_m_axi_rresp; \
    assign m_axi_rlast[n]   = p``n``_m_axi_rlast; \
    assign m_axi_rvalid[n]  = p``n``_m_axi_rvalid; \
    assign p``n``_rx_ready       = rx_ready[n]; \
    assign p``n``_rx_np_release  = rx_np_release[n]; \
    assign p``n``_tx_valid       = tx_valid[n]; \
    assign p``n``_tx_data        = tx_data[n]; \
    assign p``n``_tx_sop         = tx_sop[n]; \
    assign p``n``_tx_eop         = tx_eop[n]; \
    assign p``n``_tx_eop_dw      = tx_eop_dw[n]; \
    assign p``n``_tx_nullify     = tx_nullify[n]; \
    assign p``n``_m_axi_awid     = m_axi_awid[n]; \
    assign p``n``_m_axi_awaddr   = m_axi_awaddr[n]; \
    assign p``n``_m_axi_awlen    = m_axi_awlen[n]; \
    assign p``n``_m_axi_awsize   = m_axi_awsize[n]; \
    assign p``n``_m_axi_awburst  = m_axi_awburst[n]; \
    assign p``n``_m_axi_awvalid  = m_axi_awvalid[n]; \
    assign p``n``_m_axi_wdata    = m_axi_wdata[n]; \
    assign p``n``_m_axi_wstrb    = m_axi_wstrb[n]; \
    assign p``n``_m_axi_wlast    = m_axi_wlast[n]; \
    assign p``n``_m_axi_wvalid   = m_axi_wvalid[n]; \
    assign p``n``_m_axi_bready   = m_axi_bready[n]; \
    assign p``n``_m_axi_arid     = m_axi_arid[n]; \
    assign p``n``_m_axi_araddr   = m_axi_araddr[n]; \
    assign p``n``_m_axi_arlen    = m_axi_arlen[n]; \
    assign p``n``_m_axi_arsize   = m_axi_arsize[n]; \
    assign p``n``_m_axi_arburst  = m_axi_arburst[n]; \
    assign p``n``_m_axi_arvalid  = m_axi_arvalid[n]; \
    assign p``n``_m_axi_rready   = m_axi_rready[n]; \
  end else begin : g_absent``n \
    assign p``n``_rx_ready       = 1'b0; \
    assign p``n``_rx_np_release  = 1'b0; \
    assign p``n``_tx_valid       = 1'b0; \
    assign p``n``_tx_data        = '0; \
    assign p``n``_tx_sop         = 1'b0; \
    assign p``n``_tx_eop         = 1'b0; \
    assign p``n``_tx_eop_dw      = '0; \
    assign p``n``_tx_nullify     = 1'b0; \
    assign p``n``_m_axi_awid     = '0; \
    assign p``n``_m_axi_awaddr   = '0; \
    assign p``n``_m_axi_awlen    = '0; \
    assign p``n``_m_axi_awsize   = '0; \
    assign p``n``_m_axi_awburst  = '0; \
    assign p``n``_m_axi_awvalid  = 1'b0; \
    assign p``n``_m_axi_wdata    = '0; \
    assign p``n``_m_axi_wstrb    = '0; \
    assign p``n``_m_axi_wlast    = 1'b0; \
    assign p``n``_m_axi_wvalid   = 1'b0; \
    assign p``n``_m_axi_bready   = 1'b0; \
    assign p``n``_m_axi_arid     = '0; \
    assign p``n``_m_axi_araddr   = '0; \
    assign p``n``_m_axi_arlen    = '0; \
    assign p``n``_m_axi_arsize   = '0; \
    assign p``n``_m_axi_arburst  = '0; \
    assign p``n``_m_axi_arvalid  = 1'b0; \
    assign p``n``_m_axi_rready   = 1'b0; \
  end

// Packed per-port groups of the top
`define ODR_TB_TOP_GROUPS \
  logic [NUM_PORTS-1:0]                 rx_valid; \
  logic [NUM_PORTS-1:0]                 rx_ready; \
  logic [NUM_PORTS-1:0][DATA_W-1:0]     rx_data; \
  logic [NUM_PORTS-1:0]                 rx_sop; \
  logic [NUM_PORTS-1:0]                 rx_sop_pos; \
  logic [NUM_PORTS-1:0]                 rx_eop; \
  logic [NUM_PORTS-1:0][DW_IDX_W-1:0]   rx_eop_dw; \
  logic [NUM_PORTS-1:0]                 rx_np_release; \
  logic [NUM_PORTS-1:0]                 tx_valid; \
  logic [NUM_PORTS-1:0]                 tx_ready; \
  logic [NUM_PORTS-1:0][DATA_W-1:0]     tx_data; \
  logic [NUM_PORTS-1:0]                 tx_sop; \
  logic [NUM_PORTS-1:0]                 tx_eop; \
  logic [NUM_PORTS-1:0][DW_IDX_W-1:0]   tx_eop_dw; \
  logic [NUM_PORTS-1:0]                 tx_nullify; \
  logic [NUM_PORTS-1:0]                 fc_p_valid; \
  logic [NUM_PORTS-1:0][FC_HDR_W-1:0]   fc_p_hdr; \
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0]  fc_p_data; \
  logic [NUM_PORTS-1:0]                 fc_np_valid; \
  logic [NUM_PORTS-1:0][FC_HDR_W-1:0]   fc_np_hdr; \
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0]  fc_np_data; \
  logic [NUM_PORTS-1:0]                 fc_cpl_valid; \
  logic [NUM_PORTS-1:0][FC_HDR_W-1:0]   fc_cpl_hdr; \
  logic [NUM_PORTS-1:0][FC_DATA_W-1:0]  fc_cpl_data; \
  logic [NUM_PORTS-1:0]                 link_up; \
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   m_axi_awid; \
  logic [NUM_PORTS-1:0][ADDR_W-1:0]     m_axi_awaddr; \
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  m_axi_awlen; \
  logic [NUM_PORTS-1:0][2:0]            m_axi_awsize; \
  logic [NUM_PORTS-1:0][1:0]            m_axi_awburst; \
  logic [NUM_PORTS-1:0]                 m_axi_awvalid; \
  logic [NUM_PORTS-1:0]                 m_axi_awready; \
  logic [NUM_PORTS-1:0][DATA_W-1:0]     m_axi_wdata; \
  logic [NUM_PORTS-1:0][STRB_W-1:0]     m_axi_wstrb; \
  logic [NUM_PORTS-1:0]                 m_axi_wlast; \
  logic [NUM_PORTS-1:0]                 m_axi_wvalid; \
  logic [NUM_PORTS-1:0]                 m_axi_wready; \
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   m_axi_bid; \
  logic [NUM_PORTS-1:0][1:0]            m_axi_bresp; \
  logic [NUM_PORTS-1:0]                 m_axi_bvalid; \
  logic [NUM_PORTS-1:0]                 m_axi_bready; \
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   m_axi_arid; \
  logic [NUM_PORTS-1:0][ADDR_W-1:0]     m_axi_araddr; \
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  m_axi_arlen; \
  logic [NUM_PORTS-1:0][2:0]            m_axi_arsize; \
  logic [NUM_PORTS-1:0][1:0]            m_axi_arburst; \
  logic [NUM_PORTS-1:0]                 m_axi_arvalid; \
  logic [NUM_PORTS-1:0]                 m_axi_arready; \
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   m_axi_rid; \
  logic [NUM_PORTS-1:0][DATA_W-1:0]     m_axi_rdata; \
  logic [NUM_PORTS-1:0][1:0]            m_axi_rresp; \
  logic [NUM_PORTS-1:0]                 m_axi_rlast; \
  logic [NUM_PORTS-1:0]                 m_axi_rvalid; \
  logic [NUM_PORTS-1:0]                 m_axi_rready;

// Top instance, each port connected to the signal of the same name
`define ODR_TB_TOP(name, reset) \
  odr_top #( \
      .NUM_PORTS(NUM_PORTS), \
      .WCB_LINES(WCB_LINES) \
  ) name ( \
      .clk          (clk), \
      .rst_n        (reset), \
      .s_axi_awid   (s_axi_awid), \
      .s_axi_awaddr (s_axi_awaddr), \
      .s_axi_awlen  (s_axi_awlen), \
      .s_axi_awsize (s_axi_awsize), \
      .s_axi_awburst(s_axi_awburst), \
      .s_axi_awcache(s_axi_awcache), \
      .s_axi_awvalid(s_axi_awvalid), \
      .s_axi_awready(s_axi_awready), \
      .s_axi_wdata  (s_axi_wdata), \
      .s_axi_wstrb  (s_axi_wstrb), \
      .s_axi_wlast  (s_axi_wlast), \
      .s_axi_wvalid (s_axi_wvalid), \
      .s_axi_wready (s_axi_wready), \
      .s_axi_bid    (s_axi_bid), \
      .s_axi_bresp  (s_axi_bresp), \
      .s_axi_bvalid (s_axi_bvalid), \
      .s_axi_bready (s_axi_bready), \
      .s_axi_arid   (s_axi_arid), \
      .s_axi_araddr (s_axi_araddr), \
      .s_axi_arlen  (s_axi_arlen), \
      .s_axi_arsize (s_axi_arsize), \
      .s_axi_arburst(s_axi_arburst), \
      .s_axi_arcache(s_axi_arcache), \
      .s_axi_arvalid(s_axi_arvalid), \
      .s_axi_arready(s_axi_arready), \
      .s_axi_rid    (s_axi_rid), \
      .s_axi_rdata  (s_axi_rdata), \
      .s_axi_rresp  (s_axi_rresp), \
      .s_axi_rlast  (s_axi_rlast), \
      .s_axi_rvalid (s_axi_rvalid), \
      .s_axi_rready (s_axi_rready), \
      .apb_paddr    (apb_paddr), \
      .apb_psel     (apb_psel), \
      .apb_penable  (apb_penable), \
      .apb_pwrite   (apb_pwrite), \
      .apb_pwdata   (apb_pwdata), \
      .apb_pstrb    (apb_pstrb), \
      .apb_pprot    (apb_pprot), \
      .apb_prdata   (apb_prdata), \
      .apb_pready   (apb_pready), \
      .apb_pslverr  (apb_pslverr), \
      .msi_valid    (msi_valid), \
      .msi_ready    (msi_ready), \
      .msi_port     (msi_port), \
      .msi_addr     (msi_addr), \
      .msi_data     (msi_data), \
      .err_irq      (err_irq), \
      .rx_valid     (rx_valid), \
      .rx_ready     (rx_ready), \
      .rx_data      (rx_data), \
      .rx_sop       (rx_sop), \
      .rx_sop_pos   (rx_sop_pos), \
      .rx_eop       (rx_eop), \
      .rx_eop_dw    (rx_eop_dw), \
      .rx_np_release(rx_np_release), \
      .tx_valid     (tx_valid), \
      .tx_ready     (tx_ready), \
      .tx_data      (tx_data), \
      .tx_sop       (tx_sop), \
      .tx_eop       (tx_eop), \
      .tx_eop_dw    (tx_eop_dw), \
      .tx_nullify   (tx_nullify), \
      .fc_p_valid   (fc_p_valid), \
      .fc_p_hdr     (fc_p_hdr), \
      .fc_p_data    (fc_p_data), \
      .fc_np_valid  (fc_np_valid), \
      .fc_np_hdr    (fc_np_hdr), \
      .fc_np_data   (fc_np_data), \
      .fc_cpl_valid (fc_cpl_valid), \
      .fc_cpl_hdr   (fc_cpl_hdr), \
      .fc_cpl_data  (fc_cpl_data), \
      .link_up      (link_up), \
      .m_axi_awid   (m_axi_awid), \
      .m_axi_awaddr (m_axi_awaddr), \
      .m_axi_awlen  (m_axi_awlen), \
      .m_axi_awsize (m_axi_awsize), \
      .m_axi_awburst(m_axi_awburst), \
      .m_axi_awvalid(m_axi_awvalid), \
      .m_axi_awready(m_axi_awready), \
      .m_axi_wdata  (m_axi_wdata), \
      .m_axi_wstrb  (m_axi_wstrb), \
      .m_axi_wlast  (m_axi_wlast), \
      .m_axi_wvalid (m_axi_wvalid), \
      .m_axi_wready (m_axi_wready), \
      .m_axi_bid    (m_axi_bid), \
      .m_axi_bresp  (m_axi_bresp), \
      .m_axi_bvalid (m_axi_bvalid), \
      .m_axi_bready (m_axi_bready), \
      .m_axi_arid   (m_axi_arid), \
      .m_axi_araddr (m_axi_araddr), \
      .m_axi_arlen  (m_axi_arlen), \
      .m_axi_arsize (m_axi_arsize), \
      .m_axi_arburst(m_axi_arburst), \
      .m_axi_arvalid(m_axi_arvalid), \
      .m_axi_arready(m_axi_arready), \
      .m_axi_rid    (m_axi_rid), \
      .m_axi_rdata  (m_axi_rdata), \
      .m_axi_rresp  (m_axi_rresp), \
      .m_axi_rlast  (m_axi_rlast), \
      .m_axi_rvalid (m_axi_rvalid), \
      .m_axi_rready (m_axi_rready) \
  );

module odr_tb
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int WCB_LINES = 8,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Build parameters for the environment
    output logic [7:0] tb_num_ports,
    output logic [7:0] tb_wcb_lines,

    // Ports 0 to 7
    `ODR_TB_PORT_IO(0)
    `ODR_TB_PORT_IO(1)
    `ODR_TB_PORT_IO(2)
    `ODR_TB_PORT_IO(3)
    `ODR_TB_PORT_IO(4)
    `ODR_TB_PORT_IO(5)
    `ODR_TB_PORT_IO(6)
    `ODR_TB_PORT_IO(7)

    // Host MMIO slave
    input  logic [AXI_ID_W-1:0]  s_axi_awid,
    input  logic [ADDR_W-1:0]    s_axi_awaddr,
    input  logic [AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [2:0]           s_axi_awsize,
    input  logic [1:0]           s_axi_awburst,
    input  logic [3:0]           s_axi_awcache,
    input  logic                 s_axi_awvalid,
    output logic                 s_axi_awready,
    input  logic [DATA_W-1:0]    s_axi_wdata,
    input  logic [STRB_W-1:0]    s_axi_wstrb,
    input  logic                 s_axi_wlast,
    input  logic                 s_axi_wvalid,
    output logic                 s_axi_wready,
    output logic [AXI_ID_W-1:0]  s_axi_bid,
    output logic [1:0]           s_axi_bresp,
    output logic                 s_axi_bvalid,
    input  logic                 s_axi_bready,
    input  logic [AXI_ID_W-1:0]  s_axi_arid,
    input  logic [ADDR_W-1:0]    s_axi_araddr,
    input  logic [AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [2:0]           s_axi_arsize,
    input  logic [1:0]           s_axi_arburst,
    input  logic [3:0]           s_axi_arcache,
    input  logic                 s_axi_arvalid,
    output logic                 s_axi_arready,
    output logic [AXI_ID_W-1:0]  s_axi_rid,
    output logic [DATA_W-1:0]    s_axi_rdata,
    output logic [1:0]           s_axi_rresp,
    output logic                 s_axi_rlast,
    output logic                 s_axi_rvalid,
    input  logic                 s_axi_rready,

    // Registers
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [3:0]            apb_pstrb,
    input  logic [2:0]            apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Interrupts
    output logic              msi_valid,
    input  logic              msi_ready,
    output logic [PORT_W-1:0] msi_port,
    output logic [ADDR_W-1:0] msi_addr,
    output logic [31:0]       msi_data,
    output logic              err_irq
);

  // Packed per-port groups of the top
  `ODR_TB_TOP_GROUPS

  assign tb_num_ports = 8'(NUM_PORTS);
  assign tb_wcb_lines = 8'(WCB_LINES);

  // Hold the block in reset from time 0 until the environment has driven rst_n low at a clock edge.
  // Random initial state can leave rst_n high at the first edge, where the checkers would see random state.
  logic reset_seen = 1'b0;
  logic block_rst_n;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign block_rst_n = rst_n & reset_seen;

  // Split the packed groups
  `ODR_TB_PORT_MAP(0)
  `ODR_TB_PORT_MAP(1)
  `ODR_TB_PORT_MAP(2)
  `ODR_TB_PORT_MAP(3)
  `ODR_TB_PORT_MAP(4)
  `ODR_TB_PORT_MAP(5)
  `ODR_TB_PORT_MAP(6)
  `ODR_TB_PORT_MAP(7)

  `ODR_TB_TOP(u_dut, block_rst_n)

endmodule

`undef ODR_TB_PORT_IO
`undef ODR_TB_PORT_MAP
