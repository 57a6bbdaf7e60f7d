// Transmit source select

module odr_tx_sel
  import odr_pkg::*;
  import odr_tx_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    p_valid,
    output logic    p_ready,
    input  tx_req_t p_req,
    output logic    out_valid,
    input  logic    out_ready,
    output tx_req_t out_req
);

  logic load;

  // Posted is the only source, so it is granted whenever the stage is free
  assign load    = !out_valid || out_ready;
  assign p_ready = load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load && p_valid) begin
      out_req <= p_req;
    end
  end

endmodule
