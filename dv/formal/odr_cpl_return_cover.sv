// Tag return covers of the tracker

module odr_cpl_return_cover
  import odr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rd_free_valid,
    input logic wd_go
);

  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= !rst_n;
  end

  // Reach each return alone, and keep the two apart
  always_comb begin
    if (rst_n && !init_q) begin
      c_read_return : cover (rd_free_valid);
      c_write_end : cover (wd_go);
      a_return_apart : assert (!(rd_free_valid && wd_go));
    end
  end

endmodule

bind odr_cpl odr_cpl_return_cover u_return_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_free_valid(rd_free_valid),
    .wd_go        (wd_go)
);
