// Write-combining descriptor queue

module odr_wcb_desc
  import odr_pkg::*;
#(
    parameter  int WCB_LINES = 8,
    parameter  int SEQ_W     = $clog2(WCB_LINES) + 2,
    parameter  int DEPTH     = 2,
    localparam int IDX_W     = $clog2(WCB_LINES),
    localparam int COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ring cleared by containment or release, and withdrawn in containment
    input logic             clear,
    input logic [SEQ_W-1:0] clear_seq,
    input logic             drop,

    // Committed lines
    input logic [      SEQ_W-1:0] commit,
    input logic [LINE_ADDR_W-1:0] line_addr[WCB_LINES],
    input logic [ LINE_BYTES-1:0] line_be  [WCB_LINES],
    input logic [  WCB_LINES-1:0] line_db,
    input logic [  WCB_LINES-1:0] line_live,

    // Descriptor pointer
    output logic [  SEQ_W-1:0] desc_seq,
    output logic               desc_step,
    output logic               desc_push,
    output logic [COUNT_W-1:0] desc_count,

    // Descriptors to the transmit side
    output logic                   desc_valid,
    input  logic                   desc_ready,
    output logic [LINE_ADDR_W-1:0] desc_addr,
    output logic [ LINE_BYTES-1:0] desc_be,
    output logic                   desc_db,
    output logic                   desc_more
);

  localparam int DESC_W = LINE_ADDR_W + LINE_BYTES + 1;

  logic [ IDX_W-1:0] desc_slot;
  logic              desc_pending;
  logic              desc_offer;
  logic              desc_in_ready;
  logic              desc_out_valid;
  logic [DESC_W-1:0] desc_out;
  logic              desc_more_q;

  // Offer descriptors up to commit
  assign desc_slot = desc_seq[IDX_W-1:0];
  assign desc_pending = desc_seq != commit;
  assign desc_offer = desc_pending && line_live[desc_slot];
  assign desc_step = desc_pending && (!line_live[desc_slot] || desc_in_ready);
  assign desc_push = desc_offer && desc_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_seq <= '0;
    end else if (clear) begin
      desc_seq <= clear_seq;
    end else begin
      desc_seq <= desc_seq + SEQ_W'(desc_step);
    end
  end

  odr_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (desc_offer),
      .in_ready (desc_in_ready),
      .in_data  ({line_addr[desc_slot], line_be[desc_slot], line_db[desc_slot]}),
      .out_valid(desc_out_valid),
      .out_ready(desc_ready),
      .out_data (desc_out),
      .count    (desc_count)
  );

  // Withdraw lines at once in containment
  // The transmit unit drops its posted state in the same cycle, so valid may fall here without
  // a handshake.
  assign desc_valid = desc_out_valid && !drop;
  assign {desc_addr, desc_be, desc_db} = desc_out;

  // Flag committed lines on their way to the transmit side
  // The flag is registered to keep the planner's wait off the pointer compare. It can stay high
  // for a cycle after its line was taken, which the transmit side covers with its own pipeline.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      desc_more_q <= 1'b0;
    end else begin
      desc_more_q <= desc_offer || desc_out_valid;
    end
  end

  assign desc_more = desc_more_q && !drop;

endmodule
