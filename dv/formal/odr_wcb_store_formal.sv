// Line store proof harness

module odr_wcb_store_formal #(
    parameter  int LINES      = 4,
    parameter  int WIDTH      = 2,
    parameter  bit INVARIANTS = 1'b1,
    localparam int IDX_W      = $clog2(LINES),
    localparam int RAM_ADDR_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Store ports
    input logic             write_en,
    input logic [IDX_W-1:0] write_slot,
    input logic [WIDTH-1:0] write_data,
    input logic             read_en,
    input logic [IDX_W-1:0] read_slot,

    // Choice of the tracked slot, held from the first cycle
    input logic [IDX_W-1:0] pick_slot
);

  logic             init_q = 1'b1;
  logic [IDX_W-1:0] pick_q;
  logic [WIDTH-1:0] read_data;
  logic             held_q;
  logic [WIDTH-1:0] value_q;
  logic             moved_q;
  logic             read_q;
  logic             read_moved_q;
  logic [WIDTH-1:0] expect_q;
  logic             pick_write;
  logic             pick_read;
  logic [WIDTH-1:0] placed;

  odr_wcb_store #(
      .LINES  (LINES),
      .USE_RAM(1'b1),
      .WIDTH  (WIDTH)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (write_en),
      .write_slot(write_slot),
      .write_data(write_data),
      .read_en   (read_en),
      .read_slot (read_slot),
      .read_data (read_data)
  );

  // Hold the first cycle in reset
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    pick_q <= pick_slot;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (pick_slot == pick_q);
    end
  end

  // Assume the data side never reads the line being written
  // Its read waits while the data pointer is at the open line, which is the only line written.
  always_comb begin
    assume (!(read_en && write_en && (read_slot == write_slot)));
  end

  // Follow the tracked slot
  assign pick_write = write_en && (write_slot == pick_slot);
  assign pick_read  = read_en && (read_slot == pick_slot) && held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q  <= 1'b0;
      moved_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      if (pick_write) begin
        held_q  <= 1'b1;
        moved_q <= held_q && (u_store.write_bank != u_store.g_ram.slot_bank[pick_slot]);
      end
      read_q <= pick_read;
    end
    if (pick_write) begin
      value_q <= write_data;
    end
    expect_q     <= value_q;
    read_moved_q <= moved_q;
  end

  // Find the tracked line in the bank that its flag names
  always_comb begin
    if (u_store.g_ram.slot_bank[pick_slot]) begin
      placed = u_store.g_ram.g_bank[1].u_ram.g_flops.mem[RAM_ADDR_W'(pick_slot)];
    end else begin
      placed = u_store.g_ram.g_bank[0].u_ram.g_flops.mem[RAM_ADDR_W'(pick_slot)];
    end
  end

  // Check every read of the tracked slot and the bank of every write
  always_comb begin
    if (rst_n && !init_q) begin
      a_wcb_store_read : assert (!read_q || (read_data == expect_q));
      a_wcb_store_bank :
      assert (!(read_en && write_en) || (u_store.read_bank != u_store.write_bank));
      if (INVARIANTS) begin
        a_wcb_store_placed : assert (!held_q || (placed == value_q));
      end
      c_wcb_store_read : cover (read_q && read_moved_q);
      c_wcb_store_bank :
      cover (read_en && write_en && (read_slot[0] == write_slot[0]) && u_store.read_bank);
    end
  end

endmodule
