// Flop FIFO with two write ports

module odr_rx_fifo2 #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 4,
    parameter  int PEEKS  = 1,
    localparam int PTR_W  = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(DEPTH + 1),
    localparam int LOW_W  = WIDTH / 2,
    localparam int HIGH_W = WIDTH - LOW_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic [      1:0]            in_valid,
    input  logic [      1:0][WIDTH-1:0] in_data,
    output logic [      1:0]            in_room,
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [WIDTH-1:0]            out_data,
    output logic [CNT_W-1:0]            count,
    input  logic [PEEKS-1:0][PTR_W-1:0] peek_ptr,
    output logic [PEEKS-1:0][WIDTH-1:0] peek_data
);

  // Two banks of flops, because two writes per cycle rule out a single-port RAM and one bank
  // of the receive queue would be larger than the flow's largest flop array
  logic [ LOW_W-1:0] mem_low    [DEPTH];
  logic [HIGH_W-1:0] mem_high   [DEPTH];
  logic [ PTR_W-1:0] wr_ptr;
  logic [ PTR_W-1:0] rd_ptr;
  logic [ PTR_W-1:0] second_ptr;
  logic [ CNT_W-1:0] pushes;
  logic              pop;

  // Port 0 holds the older entry, and port 1 moves down when port 0 is idle
  assign in_room[0] = (count <= CNT_W'(DEPTH - 1));
  assign in_room[1] = (count <= CNT_W'(DEPTH - 2));
  assign out_valid  = (count != '0);
  assign out_data   = {mem_high[rd_ptr], mem_low[rd_ptr]};

  // Read any slot for the fence scans of the users
  always_comb begin
    for (int i = 0; i < PEEKS; i++) begin
      peek_data[i] = {mem_high[peek_ptr[i]], mem_low[peek_ptr[i]]};
    end
  end
  assign pop = out_valid && out_ready;
  assign pushes = CNT_W'(in_valid[0]) + CNT_W'(in_valid[1]);
  assign second_ptr = wr_ptr + PTR_W'(in_valid[0]);

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(pushes);
      rd_ptr <= rd_ptr + PTR_W'(pop);
      count  <= count + pushes - CNT_W'(pop);
    end
  end

  // Storage, not reset
  always_ff @(posedge clk) begin
    if (in_valid[0]) begin
      mem_low[wr_ptr]  <= in_data[0][LOW_W-1:0];
      mem_high[wr_ptr] <= in_data[0][WIDTH-1:LOW_W];
    end
    if (in_valid[1]) begin
      mem_low[second_ptr]  <= in_data[1][LOW_W-1:0];
      mem_high[second_ptr] <= in_data[1][WIDTH-1:LOW_W];
    end
  end

endmodule
