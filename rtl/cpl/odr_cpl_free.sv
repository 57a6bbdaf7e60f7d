// Free tag list with three write ports

module odr_cpl_free #(
    parameter  int TAGS  = 64,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    // Tags of one cycle are listed in port order, and an idle port lets the later ones move down
    input  logic [      2:0]            in_valid,
    input  logic [      2:0][TAG_W-1:0] in_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic [TAG_W-1:0]            out_data,
    output logic [  TAG_W:0]            count
);

  // The list holds each tag at most once, so it never overflows, and the pointers wrap at the
  // tag count, which is a power of two
  logic [TAG_W-1:0] mem        [TAGS];
  logic [TAG_W-1:0] wr_ptr;
  logic [TAG_W-1:0] rd_ptr;
  logic [TAG_W-1:0] second_ptr;
  logic [TAG_W-1:0] third_ptr;
  logic [  TAG_W:0] pushes;
  logic             pop;

  assign out_valid = (count != '0);
  assign out_data = mem[rd_ptr];
  assign pop = out_valid && out_ready;
  assign pushes = (TAG_W + 1)'(in_valid[0]) + (TAG_W + 1)'(in_valid[1]) + (TAG_W + 1)'(in_valid[2]);
  assign second_ptr = wr_ptr + TAG_W'(in_valid[0]);
  assign third_ptr = second_ptr + TAG_W'(in_valid[1]);

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + TAG_W'(pushes);
      rd_ptr <= rd_ptr + TAG_W'(pop);
      count  <= count + pushes - (TAG_W + 1)'(pop);
    end
  end

  // Storage, not reset
  always_ff @(posedge clk) begin
    if (in_valid[0]) begin
      mem[wr_ptr] <= in_data[0];
    end
    if (in_valid[1]) begin
      mem[second_ptr] <= in_data[1];
    end
    if (in_valid[2]) begin
      mem[third_ptr] <= in_data[2];
    end
  end

endmodule
