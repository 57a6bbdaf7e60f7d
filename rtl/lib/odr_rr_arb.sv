// Round-robin arbiter

module odr_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx
);

  logic [N-1:0] mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req & mask;

  // Lowest request above the last grant, else lowest request
  always_comb begin
    masked_grant = masked_req & ~(masked_req - 1'b1);
    plain_grant  = req & ~(req - 1'b1);
    grant        = (masked_req != '0) ? masked_grant : plain_grant;
  end

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_idx = IDX_W'(i);
      end
    end
  end

  // Priority moves past the granted requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && (req != '0)) begin
      mask <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
