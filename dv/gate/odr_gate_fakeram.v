// ASAP7 fakeram simulation model

`timescale 1ns / 1ps

module odr_gate_fakeram #(
    parameter integer ADDR_W = 6,
    parameter integer WIDTH  = 256
) (
    output reg  [ WIDTH-1:0] rd_out,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire              we_in,
    input  wire [ WIDTH-1:0] wd_in,
    input  wire              clk,
    input  wire              ce_in
);

  // Clock to read data, from the macros' liberty views
  localparam real READ_DELAY = 0.218;
  localparam integer DEPTH = 1 << ADDR_W;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer entry;

  // Read data holds through a write, as the RTL wrapper's behavioral array does. An unknown
  // enable or write address spoils every entry, so that an X cannot hide in the array.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || (we_in && ^addr_in === 1'bx)))) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        mem[entry] <= {WIDTH{1'bx}};
      end
      rd_out <= #(READ_DELAY) {WIDTH{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= #(READ_DELAY) (^addr_in === 1'bx) ? {WIDTH{1'bx}} : mem[addr_in];
    end
  end

endmodule
