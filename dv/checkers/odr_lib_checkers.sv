// Common library checkers

// One file holds the checkers of every library module, so module names differ from the file name
// verilator lint_off DECLFILENAME
module odr_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [CNT_W-1:0] count
);

  logic             push;
  logic             pop;
  logic [CNT_W-1:0] count_next;

  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign count_next = flush ? '0 : count + CNT_W'(push) - CNT_W'(pop);

  // Push only with room
  a_fifo_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == CNT_W'(DEPTH)) |-> !push)
  else $error("odr_fifo: push while full");
  c_fifo_no_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) (count == CNT_W'(DEPTH)) && in_valid);

  // Pop only with data
  a_fifo_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !pop)
  else $error("odr_fifo: pop while empty");
  c_fifo_no_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) (count == '0) && out_ready);

  // Track occupancy
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(count_next))
  else $error("odr_fifo: count does not follow push and pop");
  c_fifo_count :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  a_fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("odr_fifo: count %0d above depth %0d", count, DEPTH);
  c_fifo_count_range :
  cover property (@(posedge clk) disable iff (!rst_n) count == CNT_W'(DEPTH));

endmodule

module odr_skid_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic             stalled_q;
  logic [WIDTH-1:0] stalled_data_q;

  // Remember a stalled output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= out_valid && !out_ready;
    end
    stalled_data_q <= out_data;
  end

  // Hold the output until taken
  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      stalled_q |-> out_valid && (out_data == stalled_data_q))
  else $error("odr_skid: output changed while not ready");
  c_skid_hold :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule

module odr_credit_checker (
    input logic clk,
    input logic rst_n,
    input logic ok,
    input logic consume
);

  // Consume only with credit
  a_credit_consume_ok :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> ok)
  else $error("odr_credit: consume without credit");
  c_credit_consume_ok :
  cover property (@(posedge clk) disable iff (!rst_n) consume);

endmodule

bind odr_fifo odr_fifo_checker #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);

bind odr_skid odr_skid_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind odr_credit odr_credit_checker u_credit_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .ok     (ok),
    .consume(consume)
);

// verilator lint_on DECLFILENAME
