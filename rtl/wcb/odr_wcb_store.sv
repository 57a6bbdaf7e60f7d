// Write-combining line store

module odr_wcb_store
  import odr_pkg::*;
#(
    parameter  int LINES   = 8,
    parameter  bit USE_RAM = 1'b0,
    localparam int IDX_W   = $clog2(LINES)
) (
    input  logic              clk,
    input  logic              write_en,
    input  logic [ IDX_W-1:0] write_slot,
    input  logic [LINE_W-1:0] write_data,
    input  logic              read_en,
    input  logic [ IDX_W-1:0] read_slot,
    output logic [LINE_W-1:0] read_data
);

  if (USE_RAM) begin : g_ram
    // The 64-entry macro is the smallest one, so only the lower entries are used.
    localparam int RAM_DEPTH = 64;
    localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

    logic [RAM_ADDR_W-1:0] ram_addr;

    // Give the single port to the write
    assign ram_addr = write_en ? RAM_ADDR_W'(write_slot) : RAM_ADDR_W'(read_slot);

    odr_spram #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(LINE_W)
    ) u_ram (
        .clk  (clk),
        .ce   (write_en || read_en),
        .we   (write_en),
        .addr (ram_addr),
        .wdata(write_data),
        .rdata(read_data)
    );
  end else begin : g_flops
    logic [LINE_W-1:0] lines[LINES];

    // Write and read ports
    always_ff @(posedge clk) begin
      if (write_en) begin
        lines[write_slot] <= write_data;
      end
      if (read_en) begin
        read_data <= lines[read_slot];
      end
    end
  end

endmodule
