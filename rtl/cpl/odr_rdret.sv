// Host read return

module odr_rdret
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic            clk,
    input logic            rst_n,
    input glb_cfg_t        glb_cfg,
          odr_axi_if.slave_r host,
          odr_rdord_if.snk rdord,
          odr_rd_if.snk    rd[NUM_PORTS]
);

  // PLACEHOLDER until the read return lands
  assign host.rvalid = 1'b0;
  assign host.rid = '0;
  assign host.rdata = '0;
  assign host.rresp = '0;
  assign host.rlast = 1'b0;
  assign rdord.ready = 1'b1;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign rd[p].sel_valid = 1'b0;
    assign rd[p].sel_id = '0;
    assign rd[p].beat_ready = 1'b1;
  end

endmodule
