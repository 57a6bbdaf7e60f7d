// Posted request register

module odr_tx_pstage
  import odr_pkg::*;
  import odr_tx_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    flush,
    input  logic    in_valid,
    output logic    in_ready,
    input  tx_req_t in_req,
    output logic    out_valid,
    input  logic    out_ready,
    output tx_req_t out_req
);

  logic load;

  // Cut the credit test off the formation timing path
  assign load     = (!out_valid || out_ready) && !flush;
  assign in_ready = load;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load && in_valid) begin
      out_req <= in_req;
    end
  end

endmodule
