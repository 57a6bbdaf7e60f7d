// Completion source head

module odr_tx_cplq
  import odr_pkg::*;
  import odr_tx_pkg::*;
#(
    parameter int SEQ_W = 5
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  logic [    SEQ_W-1:0] tail,
    input  logic [    SEQ_W-1:0] sent,
    input  logic [  DRAIN_W-1:0] done_count,
    input  logic [  DRAIN_W-1:0] held_lines,
    output logic                 flush_cpl,
    input  logic                 head_valid,
    input  logic                 head_sop,
    input  logic [         31:0] head_dw0,
    output logic [FC_DATA_W-1:0] credit_need,
    input  logic                 credit_ok,
    output logic                 waiting,
    output logic                 req_valid,
    input  logic                 req_take
);

  logic                   stamped;
  logic                   stamp_reached;
  logic                   marked;
  logic                   done;
  logic                   drained;
  logic     [DRAIN_W-1:0] target;
  logic     [DRAIN_W-1:0] left;
  logic     [  SEQ_W-1:0] stamp;
  logic                   stamp_now;
  logic     [  SEQ_W-1:0] ahead;
  // Only the format and length of the first header DW are read
  // verilator lint_off UNUSEDSIGNAL
  tlp_dw0_t               dw0;
  // verilator lint_on UNUSEDSIGNAL
  logic     [       10:0] length;

  // Stamp a completion as it reaches the head, in the cycle of the flush pulse
  assign stamp_now = head_valid && head_sop && !stamped && !flush;
  assign flush_cpl = stamp_now;

  assign ahead     = sent - stamp;

  // Data credits from the header length, where a zero length field means 1024 DWs
  assign dw0       = head_dw0;
  assign length    = (dw0.length == '0) ? 11'd1024 : {1'b0, dw0.length};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stamped       <= 1'b0;
      stamp_reached <= 1'b0;
    end else if (stamp_now) begin
      stamped       <= 1'b1;
      stamp_reached <= 1'b0;
    end else if (req_take) begin
      stamped       <= 1'b0;
      stamp_reached <= 1'b0;
    end else if (stamped && !stamp_reached) begin
      stamp_reached <= !ahead[SEQ_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_now) begin
      stamp       <= tail;
      credit_need <= dw0.fmt[1] ? FC_DATA_W'((length + 11'd3) >> 2) : '0;
    end
  end

  // Wait for the posted lines held in the unit when the stamp was reached
  assign left = done_count - target;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || stamp_now || req_take) begin
      marked <= 1'b0;
    end else if (stamp_reached && !marked) begin
      marked <= 1'b1;
      target <= done_count + held_lines;
    end
  end

  // Keep the lines counted once done, because posted lines go on while the completion waits for
  // credit and the gap to the target is only valid within half its range
  assign drained = done || (marked && !left[DRAIN_W-1]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || stamp_now || req_take) begin
      done <= 1'b0;
    end else begin
      done <= drained;
    end
  end

  // Grant only on an evaluation made after the last take
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= stamped && drained && credit_ok && !req_take;
    end
  end

  assign waiting = stamped;

endmodule
