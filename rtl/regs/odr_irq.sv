// Interrupt-message arbiter

module odr_irq
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
           odr_msi_if.snk              msi      [NUM_PORTS],
    output logic                       msi_valid,
    input  logic                       msi_ready,
    output logic          [PORT_W-1:0] msi_port,
    output logic          [ADDR_W-1:0] msi_addr,
    output logic          [      31:0] msi_data
);

  logic [NUM_PORTS-1:0]             request;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] request_addr;
  logic [NUM_PORTS-1:0][      31:0] request_data;
  logic [NUM_PORTS-1:0]             busy;
  logic [NUM_PORTS-1:0]             eligible;
  logic [NUM_PORTS-1:0]             grant;
  logic [   PORT_W-1:0]             grant_idx;
  logic                             load;
  logic [   ADDR_W-1:0]             grant_addr;
  logic [         31:0]             grant_data;
  logic                             accept;
  logic [NUM_PORTS-1:0]             out_onehot;
  logic [NUM_PORTS-1:0]             pop_q;

  // Flatten the port queues
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign request[p]      = msi[p].valid;
    assign request_addr[p] = msi[p].addr;
    assign request_data[p] = msi[p].data;
    assign msi[p].ready    = pop_q[p];
  end

  // Skip ports whose head is already on the output
  // A message leaves its port queue only in the cycle after msi_ready took it, because the port
  // counts its handshakes to hold back later read data behind the interrupt.
  always_comb begin
    out_onehot = '0;
    out_onehot[msi_port] = msi_valid;
  end

  assign busy = out_onehot | pop_q;
  assign eligible = request & ~busy;

  // Pick the next port round robin
  assign accept = msi_valid && msi_ready;
  assign load = (!msi_valid || msi_ready) && (eligible != '0);

  odr_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .advance  (load),
      .grant    (grant),
      .grant_idx(grant_idx)
  );

  always_comb begin
    grant_addr = '0;
    grant_data = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_addr = grant_addr | (grant[p] ? request_addr[p] : '0);
      grant_data = grant_data | (grant[p] ? request_data[p] : '0);
    end
  end

  // Load the output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi_valid <= 1'b0;
      msi_port  <= '0;
      msi_addr  <= '0;
      msi_data  <= '0;
      pop_q     <= '0;
    end else begin
      pop_q <= accept ? out_onehot : '0;
      if (load) begin
        msi_valid <= 1'b1;
        msi_port  <= grant_idx;
        msi_addr  <= grant_addr;
        msi_data  <= grant_data;
      end else if (accept) begin
        msi_valid <= 1'b0;
      end
    end
  end

endmodule
