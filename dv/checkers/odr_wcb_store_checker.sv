// Write-combining line store checker

module odr_wcb_store_checker #(
    parameter  int LINES   = 8,
    parameter  bit USE_RAM = 1'b0,
    parameter  int WIDTH   = 512,
    localparam int IDX_W   = $clog2(LINES)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             write_en,
    input logic [IDX_W-1:0] write_slot,
    input logic [WIDTH-1:0] write_data,
    input logic             read_en,
    input logic [IDX_W-1:0] read_slot,
    input logic [WIDTH-1:0] read_data,
    input logic             read_bank,
    input logic             write_bank
);

  logic [WIDTH-1:0] shadow      [LINES];
  logic [LINES-1:0] written_q;
  logic [LINES-1:0] bank_q;
  logic [LINES-1:0] moved_q;
  logic             read_q;
  logic [IDX_W-1:0] read_slot_q;
  logic [WIDTH-1:0] expect_q;

  // Mirror every line written and note slots that changed bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      moved_q   <= '0;
    end else if (write_en) begin
      written_q[write_slot] <= 1'b1;
      moved_q[write_slot]   <= written_q[write_slot] && (bank_q[write_slot] != write_bank);
    end
    if (write_en) begin
      shadow[write_slot] <= write_data;
      bank_q[write_slot] <= write_bank;
    end
  end

  // Note the line that each read should return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_en;
    end
    read_slot_q <= read_slot;
    expect_q    <= shadow[read_slot];
  end

  // Read only lines that were written
  a_wcb_store_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> written_q[read_slot])
  else $error("odr_wcb_store: read of slot %0d, never written", read_slot);
  c_wcb_store_written :
  cover property (@(posedge clk) disable iff (!rst_n) read_en && (written_q == '1));

  // Never read the slot being written
  a_wcb_store_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_en && write_en |-> read_slot != write_slot)
  else $error("odr_wcb_store: read and write of slot %0d in one cycle", read_slot);
  c_wcb_store_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_en && write_en && (read_slot[0] == write_slot[0]));

  // Give a read and a write of one cycle different banks
  a_wcb_store_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      USE_RAM && read_en && write_en |-> read_bank != write_bank)
  else
    $error(
        "odr_wcb_store: read of slot %0d and write of slot %0d in bank %0d",
        read_slot,
        write_slot,
        read_bank
    );
  c_wcb_store_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      USE_RAM && read_en && write_en && (read_slot[0] == write_slot[0]) && read_bank);

  // Return the line last written to the slot read
  a_wcb_store_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> read_data == expect_q)
  else $error("odr_wcb_store: slot %0d read back other data than last written", read_slot_q);
  c_wcb_store_data :
  cover property (@(posedge clk) disable iff (!rst_n) read_en && moved_q[read_slot]);

endmodule

bind odr_wcb_store odr_wcb_store_checker #(
    .LINES  (LINES),
    .USE_RAM(USE_RAM),
    .WIDTH  (WIDTH)
) u_wcb_store_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_en  (write_en),
    .write_slot(write_slot),
    .write_data(write_data),
    .read_en   (read_en),
    .read_slot (read_slot),
    .read_data (read_data),
    .read_bank (read_bank),
    .write_bank(write_bank)
);
