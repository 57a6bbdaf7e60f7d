// ASAP7 fakeram 256x256 simulation model

`timescale 1ns / 1ps

module fakeram7_256x256 (
    output wire [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  odr_gate_fakeram #(
      .ADDR_W(8),
      .WIDTH (256)
  ) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
