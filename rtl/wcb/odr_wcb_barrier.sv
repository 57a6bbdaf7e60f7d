// Write-combining barrier tracking

module odr_wcb_barrier #(
    parameter  int SEQ_W      = 5,
    parameter  int DEPTH      = 4,
    localparam int CNT_W      = $clog2(DEPTH + 1),
    localparam int LINE_CNT_W = 10,
    localparam int FAIL_W     = CNT_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic contained,
    input logic clear,

    // Barrier placed in the update stage, due once lines below target have been sent
    input logic             push,
    input logic [SEQ_W-1:0] target,

    // Descriptors issued and lines transmitted
    input logic [SEQ_W-1:0] desc_seq,
    input logic             desc_push,
    input logic             done,

    output logic [CNT_W-1:0] waiting_count,
    output logic [CNT_W-1:0] armed_count,
    output logic             idle,
    output logic             barrier_done,
    output logic             barrier_fail
);

  logic [LINE_CNT_W-1:0] desc_count_q;
  logic [LINE_CNT_W-1:0] done_count_q;
  logic                  barrier_wait;
  logic                  barrier_issued;
  logic                  wait_pop;
  logic [     SEQ_W-1:0] barrier_seq;
  logic [     SEQ_W-1:0] barrier_distance;
  logic                  barrier_armed;
  logic                  armed_pop;
  logic                  barrier_pass;
  logic [LINE_CNT_W-1:0] barrier_target;
  logic [LINE_CNT_W-1:0] done_distance;
  logic [    FAIL_W-1:0] fail_count_q;
  logic                  fail_emit;
  logic                  fail_take;

  // Count descriptors issued and lines transmitted
  // The two counts differ by at most a ring plus the lines held in the transmit unit, far
  // inside the half range that the compare below needs.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      desc_count_q <= '0;
      done_count_q <= '0;
    end else begin
      desc_count_q <= desc_count_q + LINE_CNT_W'(desc_push);
      done_count_q <= done_count_q + LINE_CNT_W'(done);
    end
  end

  // Queue barrier targets in sequence space
  odr_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(DEPTH)
  ) u_wait_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (push && !contained),
      // Room is checked from the counts a beat ahead, so the queue's own ready is not used.
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (target),
      .out_valid(barrier_wait),
      .out_ready(wait_pop),
      .out_data (barrier_seq),
      .count    (waiting_count)
  );

  // Turn a target into a descriptor count once the descriptor pointer has passed it
  // Sequence space is four rings deep, so the pointer is past a target when it is less than
  // two rings ahead of it. A pointer already beyond the target also counts the lines issued
  // since, which only delays the response by those lines.
  assign barrier_distance = desc_seq - barrier_seq;
  assign barrier_issued   = barrier_wait && !barrier_distance[SEQ_W-1] && !contained;
  assign wait_pop         = barrier_issued || (barrier_wait && contained);

  odr_fifo #(
      .WIDTH(LINE_CNT_W),
      .DEPTH(DEPTH)
  ) u_armed_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (barrier_issued),
      // Both queues share the room check of the write port.
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  (desc_count_q),
      .out_valid(barrier_armed),
      .out_ready(armed_pop),
      .out_data (barrier_target),
      .count    (armed_count)
  );

  // Answer once the transmit side has reported that many lines
  assign done_distance = done_count_q - barrier_target;
  assign barrier_pass  = barrier_armed && !done_distance[LINE_CNT_W-1] && !contained;
  assign armed_pop     = barrier_pass || (barrier_armed && contained);

  // Count barriers discarded by containment
  // Each queue gives up one barrier a cycle and the write port at most one more, so the count
  // stays below twice the queue depth plus one.
  assign fail_emit     = fail_count_q != '0;
  assign fail_take     = fail_emit && !barrier_pass;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fail_count_q <= '0;
    end else begin
      fail_count_q <= fail_count_q + FAIL_W'(push && contained) +
          FAIL_W'(barrier_wait && contained) + FAIL_W'(barrier_armed && contained) -
          FAIL_W'(fail_take);
    end
  end

  // Report one barrier a cycle, passed ones first
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      barrier_done <= 1'b0;
      barrier_fail <= 1'b0;
    end else begin
      barrier_done <= barrier_pass || fail_take;
      barrier_fail <= fail_take;
    end
  end

  assign idle = !barrier_wait && !barrier_armed && !fail_emit;

endmodule
