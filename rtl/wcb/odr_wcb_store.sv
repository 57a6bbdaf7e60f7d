// Write-combining line store

module odr_wcb_store
  import odr_pkg::*;
#(
    parameter  int LINES   = 8,
    parameter  bit USE_RAM = 1'b0,
    parameter  int WIDTH   = LINE_W,
    localparam int IDX_W   = $clog2(LINES)
) (
    input  logic             clk,
    // Only the RAM store has state to reset
    // verilator lint_off UNUSEDSIGNAL
    input  logic             rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             write_en,
    input  logic [IDX_W-1:0] write_slot,
    input  logic [WIDTH-1:0] write_data,
    input  logic             read_en,
    input  logic [IDX_W-1:0] read_slot,
    output logic [WIDTH-1:0] read_data
);

  // Banks of the RAM store, read by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic read_bank;
  logic write_bank;
  // verilator lint_on UNUSEDSIGNAL

  if (USE_RAM) begin : g_ram
    // Every slot has a place in both banks. A closing line is written into the bank that the read
    // leaves free, and a flag per slot names the bank that holds its line, so a read and a write
    // never meet in one bank and neither waits. Only the lower entries of a macro are used.
    localparam int BANKS = 2;
    localparam int RAM_DEPTH = (LINES <= 64) ? 64 : 256;
    localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

    logic [LINES-1:0] slot_bank;
    logic [BANKS-1:0][WIDTH-1:0] bank_data;
    logic read_bank_q;

    // Choose the banks
    assign read_bank  = slot_bank[read_slot];
    assign write_bank = read_en && !read_bank;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                  bank_write;
      logic                  bank_read;
      logic [RAM_ADDR_W-1:0] bank_addr;

      assign bank_write = write_en && (write_bank == 1'(bank));
      assign bank_read  = read_en && (read_bank == 1'(bank));
      assign bank_addr  = bank_write ? RAM_ADDR_W'(write_slot) : RAM_ADDR_W'(read_slot);

      odr_spram #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(write_data),
          .rdata(bank_data[bank])
      );
    end

    // Record the bank of every written line
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_bank <= '0;
      end else if (write_en) begin
        slot_bank[write_slot] <= write_bank;
      end
    end

    // Select the bank that was read
    always_ff @(posedge clk) begin
      if (read_en) begin
        read_bank_q <= read_bank;
      end
    end

    assign read_data = bank_data[read_bank_q];
  end else begin : g_flops
    logic [WIDTH-1:0] lines[LINES];

    assign read_bank  = 1'b0;
    assign write_bank = 1'b0;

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
