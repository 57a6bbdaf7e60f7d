// MMIO host requests held per port

module odr_mmio_count #(
    parameter int NUM_PORTS = 2,
    parameter int MAX_COUNT = 64,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Request in decode, and the cycle it leaves decode
    input logic              decode_valid,
    input logic              decode_done,
    input logic [PORT_W-1:0] decode_port,

    // Request answered to the host
    input logic              retire_valid,
    input logic [PORT_W-1:0] retire_port,

    // Ports that hold a request, the one in decode included
    output logic [NUM_PORTS-1:0] port_busy
);

  localparam int COUNT_W = $clog2(MAX_COUNT + 1);

  logic [NUM_PORTS-1:0][COUNT_W-1:0] port_count;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] port_next;
  logic [NUM_PORTS-1:0]              port_held;

  // Count from decode to the host answer
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_next[p] = port_count[p]
          + COUNT_W'(decode_done && (decode_port == PORT_W'(p)))
          - COUNT_W'(retire_valid && (retire_port == PORT_W'(p)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_count <= '0;
      port_held  <= '0;
    end else begin
      port_count <= port_next;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_held[p] <= port_next[p] != '0;
      end
    end
  end

  // Flag the port of the request in decode at once
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_busy[p] = port_held[p] || (decode_valid && (decode_port == PORT_W'(p)));
    end
  end

endmodule
