// Gate-level reset check

`timescale 1ns / 1ps

// Take the top's signal groups and instance from the harness macros. They are kept in the
// harness because its Verilator build has no include path.
`include "odr_tb.sv"

module odr_gate_reset_tb
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int WCB_LINES = 8,
    parameter int RESET_CYCLES = 8,
    parameter int CHECK_CYCLES = 32,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
);

  localparam real HALF_PERIOD = 0.938;

  logic clk;
  logic rst_n;

  // Packed per-port groups of the top
  `ODR_TB_TOP_GROUPS

  // Host inputs, held idle
  logic [AXI_ID_W-1:0]   s_axi_awid;
  logic [ADDR_W-1:0]     s_axi_awaddr;
  logic [AXI_LEN_W-1:0]  s_axi_awlen;
  logic [2:0]            s_axi_awsize;
  logic [1:0]            s_axi_awburst;
  logic [3:0]            s_axi_awcache;
  logic                  s_axi_awvalid;
  logic [DATA_W-1:0]     s_axi_wdata;
  logic [STRB_W-1:0]     s_axi_wstrb;
  logic                  s_axi_wlast;
  logic                  s_axi_wvalid;
  logic                  s_axi_bready;
  logic [AXI_ID_W-1:0]   s_axi_arid;
  logic [ADDR_W-1:0]     s_axi_araddr;
  logic [AXI_LEN_W-1:0]  s_axi_arlen;
  logic [2:0]            s_axi_arsize;
  logic [1:0]            s_axi_arburst;
  logic [3:0]            s_axi_arcache;
  logic                  s_axi_arvalid;
  logic                  s_axi_rready;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [2:0]            apb_pprot;
  logic                  msi_ready;

  // Host outputs
  logic                  s_axi_awready;
  logic                  s_axi_wready;
  logic [AXI_ID_W-1:0]   s_axi_bid;
  logic [1:0]            s_axi_bresp;
  logic                  s_axi_bvalid;
  logic                  s_axi_arready;
  logic [AXI_ID_W-1:0]   s_axi_rid;
  logic [DATA_W-1:0]     s_axi_rdata;
  logic [1:0]            s_axi_rresp;
  logic                  s_axi_rlast;
  logic                  s_axi_rvalid;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  msi_valid;
  logic [PORT_W-1:0]     msi_port;
  logic [ADDR_W-1:0]     msi_addr;
  logic [31:0]           msi_data;
  logic                  err_irq;

  `ODR_TB_TOP(u_top, rst_n)

  // Gather the control outputs, one flag each
  localparam int CONTROLS = 10 + 12 * NUM_PORTS;

  logic [CONTROLS-1:0] controls;

  assign controls = {
    s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, s_axi_rlast,
    apb_pready, apb_pslverr, msi_valid, err_irq,
    rx_ready, rx_np_release, tx_valid, tx_sop, tx_eop, tx_nullify,
    m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready, m_axi_arvalid, m_axi_rready
  };

  // Name the flag at a bit of controls, for the report
  function automatic string control_name(int bit_index);
    string names[10] = '{"err_irq", "msi_valid", "apb_pslverr", "apb_pready", "s_axi_rlast", "s_axi_rvalid",
                        "s_axi_arready", "s_axi_bvalid", "s_axi_wready", "s_axi_awready"};
    string port_names[12] = '{"m_axi_rready", "m_axi_arvalid", "m_axi_bready", "m_axi_wlast",
                              "m_axi_wvalid", "m_axi_awvalid", "tx_nullify", "tx_eop", "tx_sop",
                              "tx_valid", "rx_np_release", "rx_ready"};
    if (bit_index >= 12 * NUM_PORTS) begin
      return names[bit_index-12*NUM_PORTS];
    end
    return $sformatf("%s[%0d]", port_names[bit_index/NUM_PORTS], bit_index % NUM_PORTS);
  endfunction

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Hold every input idle, with the link down and the host ready
  initial begin
    rst_n = 1'b0;
    {rx_valid, rx_data, rx_sop, rx_sop_pos, rx_eop, rx_eop_dw} = '0;
    tx_ready = '1;
    {fc_p_valid, fc_p_hdr, fc_p_data, fc_np_valid, fc_np_hdr, fc_np_data} = '0;
    {fc_cpl_valid, fc_cpl_hdr, fc_cpl_data, link_up} = '0;
    {m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid} = '0;
    {m_axi_arready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_rvalid} = '0;
    {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awcache} = '0;
    {s_axi_awvalid, s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wvalid, s_axi_bready} = '0;
    {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arcache} = '0;
    {s_axi_arvalid, s_axi_rready} = '0;
    {apb_paddr, apb_psel, apb_penable, apb_pwrite, apb_pwdata, apb_pstrb, apb_pprot} = '0;
    msi_ready = 1'b1;
  end

  // Release reset and check the flags in every cycle after it
  int unknown_cycles;
  int unknown_flags[CONTROLS];

  initial begin
    unknown_cycles = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    $display("gate reset: %0d reset cycles from X, releasing reset", RESET_CYCLES);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        unknown_cycles++;
        for (int index = 0; index < CONTROLS; index++) begin
          if ($isunknown(controls[index])) begin
            unknown_flags[index]++;
          end
        end
      end
    end
    for (int index = 0; index < CONTROLS; index++) begin
      if (unknown_flags[index] != 0) begin
        $display("gate reset: %s unknown in %0d of %0d cycles", control_name(index),
                 unknown_flags[index], CHECK_CYCLES);
      end
    end
    if (unknown_cycles != 0) begin
      $error("gate reset: FAIL, a control output is unknown in %0d cycles after reset", unknown_cycles);
      $fatal(1);
    end
    $display("gate reset: PASS, %0d control flags known in %0d cycles after reset", CONTROLS,
             CHECK_CYCLES);
    $finish;
  end

endmodule
