// Interrupt-message arbiter

module odr_irq
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
           odr_msi_if.snk     msi      [NUM_PORTS],
    output logic              msi_valid,
    input  logic              msi_ready,
    output logic [PORT_W-1:0] msi_port,
    output logic [ADDR_W-1:0] msi_addr,
    output logic [      31:0] msi_data
);

  // PLACEHOLDER until MSI-X lands
  assign msi_valid = 1'b0;
  assign msi_port = '0;
  assign msi_addr = '0;
  assign msi_data = '0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign msi[p].ready = 1'b1;
  end

endmodule
