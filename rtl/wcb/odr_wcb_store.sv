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
    // Split the lines over two banks by slot parity, so that the write of a closing line and the
    // read of an older line of the other parity meet in one cycle. The 64-entry macro is the
    // smallest one, so only the lower entries of each bank are used.
    localparam int BANKS = 2;
    localparam int RAM_DEPTH = 64;
    localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

    logic [BANKS-1:0][LINE_W-1:0] bank_data;
    logic read_bank_q;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                  bank_write;
      logic                  bank_read;
      logic [RAM_ADDR_W-1:0] bank_addr;

      // Give the bank's port to the write
      assign bank_write = write_en && (write_slot[0] == 1'(bank));
      assign bank_read = read_en && (read_slot[0] == 1'(bank));
      assign bank_addr = bank_write ? RAM_ADDR_W'(write_slot[IDX_W-1:1]) :
          RAM_ADDR_W'(read_slot[IDX_W-1:1]);

      odr_spram #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(LINE_W)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(write_data),
          .rdata(bank_data[bank])
      );
    end

    // Select the bank that was read
    always_ff @(posedge clk) begin
      if (read_en) begin
        read_bank_q <= read_slot[0];
      end
    end

    assign read_data = bank_data[read_bank_q];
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
