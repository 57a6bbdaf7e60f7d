// Inbound path

module odr_rx
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // Only the Max Payload Size and the MSI window are read until completions and MSI-X
    // are built.
    // verilator lint_off UNUSEDSIGNAL
    input  port_cfg_t        cfg,
    input  glb_cfg_t         glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             link_up,
           odr_tlp_if.snk    rx,
           odr_axi_if.master dma,
    output logic             rx_np_release,
           odr_cplin_if.src  cplin,
           odr_tlp_if.src    cpl_tlp,
           odr_msi_if.src    msi,
           odr_ctl_if.rx     ctl,
           odr_err_if.src    err
);

  localparam int IN_W = DATA_W + 3 + DW_IDX_W;

  logic                    in_valid;
  logic                    in_ready;
  logic     [    IN_W-1:0] in_data;
  logic     [  DATA_W-1:0] beat_data;
  logic                    beat_sop;
  logic                    beat_sop_pos;
  logic                    beat_eop;
  logic     [DW_IDX_W-1:0] beat_eop_dw;
  logic                    parsed_valid;
  logic                    parsed_ready;
  rx_beat_t                parsed_beat;

  // Error events have no consumer until the error unit is connected.
  // verilator lint_off UNUSEDSIGNAL
  rx_err_t                 rx_err;
  // verilator lint_on UNUSEDSIGNAL

  // Receive register
  odr_skid #(
      .WIDTH(IN_W)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx.valid),
      .in_ready (rx.ready),
      .in_data  ({rx.data, rx.sop, rx.sop_pos, rx.eop, rx.eop_dw}),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data (in_data)
  );

  assign {beat_data, beat_sop, beat_sop_pos, beat_eop, beat_eop_dw} = in_data;

  // Parser
  odr_rx_parse u_parse (
      .clk              (clk),
      .rst_n            (rst_n),
      .mps              (cfg.mps),
      .msi_en           (glb_cfg.msi_en),
      .msi_base         (glb_cfg.msi_base),
      .msi_mask         (glb_cfg.msi_mask),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_data          (beat_data),
      .in_sop           (beat_sop),
      .in_sop_pos       (beat_sop_pos),
      .in_eop           (beat_eop),
      .in_eop_dw        (beat_eop_dw),
      .out_valid        (parsed_valid),
      .out_ready        (parsed_ready),
      .out_beat         (parsed_beat),
      .np_release       (rx_np_release),
      .err_malformed_old(rx_err.malformed_old),
      .err_malformed_new(rx_err.malformed_new),
      .err_poisoned     (rx_err.poisoned)
  );

  // DMA write engine
  odr_rx_dma u_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (parsed_valid),
      .in_ready    (parsed_ready),
      .in_beat     (parsed_beat),
      .dma         (dma),
      .err_axi_resp(rx_err.axi_resp)
  );

  // PLACEHOLDER completions, CplD formation, MSI-X, containment and error report
  logic unused_new;
  assign unused_new = ^{link_up, cplin.ready, cpl_tlp.ready, msi.ready, ctl.contained,
                        ctl.release_pulse};
  assign cplin.valid = 1'b0;
  assign cplin.sop = 1'b0;
  assign cplin.eop = 1'b0;
  assign cplin.hdr = '0;
  assign cplin.raw = '0;
  assign cplin.data = '0;
  assign cplin.dw_en = '0;
  assign cplin.wr_fence = '0;
  assign cplin.msi_fence = '0;
  assign cplin.bresp_count = '0;
  assign cplin.msi_count = '0;
  assign cpl_tlp.valid = 1'b0;
  assign cpl_tlp.data = '0;
  assign cpl_tlp.sop = 1'b0;
  assign cpl_tlp.sop_pos = 1'b0;
  assign cpl_tlp.eop = 1'b0;
  assign cpl_tlp.eop_dw = '0;
  assign cpl_tlp.nullify = 1'b0;
  assign msi.valid = 1'b0;
  assign msi.addr = '0;
  assign msi.data = '0;
  assign ctl.rx_idle = 1'b1;
  assign err.evt = '0;
  assign err.hdr_valid = 1'b0;
  assign err.hdr = '0;

endmodule
