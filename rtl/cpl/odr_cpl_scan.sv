// Completion timeout scan

module odr_cpl_scan
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       contained,
    input  logic                       tick_us,
    input  logic       [         19:0] timeout_us,
    // Tag table
    input  tag_state_e                 state        [TAGS],
    input  logic       [     TAGS-1:0] armed,
    input  logic       [TAG_GEN_W-1:0] gen          [TAGS],
    // Request sent
    input  logic                       sent_valid,
    input  logic       [          7:0] sent_tag,
    output logic                       sent_hit,
    output logic       [    TAG_W-1:0] sent_idx,
    // Timeout
    output logic                       timeout_valid,
    output logic       [    TAG_W-1:0] timeout_idx
);

  localparam int US_W = 21;

  logic [ US_W-1:0] now_us_q;
  logic [ US_W-1:0] now_us_next;
  logic [ US_W-1:0] sent_us_q       [TAGS];
  logic [TAG_W-1:0] scan_q;
  logic             scan2_valid_q;
  logic [TAG_W-1:0] scan2_idx_q;
  logic [ US_W-1:0] scan2_elapsed_q;

  // Count microseconds
  assign now_us_next = tick_us ? now_us_q + 1'b1 : now_us_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_us_q <= '0;
    end else begin
      now_us_q <= now_us_next;
    end
  end

  // Note the send time of a request
  assign sent_idx = sent_tag[TAG_W-1:0];
  assign sent_hit = sent_valid &&
      (32'(sent_tag[TAG_IDX_W-1:0]) < TAGS) &&
      (state[sent_idx] == TAG_WAIT) &&
      (gen[sent_idx] == sent_tag[7:6]);

  always_ff @(posedge clk) begin
    if (sent_hit) begin
      sent_us_q[sent_idx] <= now_us_q;
    end
  end

  // Visit one tag per cycle, so each deadline is seen within 64 cycles of its microsecond.
  // A send to the visited tag while its age is in flight cancels the visit.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_q        <= '0;
      scan2_valid_q <= 1'b0;
    end else begin
      scan_q <= scan_q + 1'b1;
      scan2_valid_q <= (state[scan_q] == TAG_WAIT) && armed[scan_q] &&
          !(sent_hit && (sent_idx == scan_q));
    end
  end

  // Age the visited tag against the next microsecond count
  // The age is formed in one stage, because the hold takes the decision a cycle after this one
  // and the error cycle stays where a two-stage age put it.
  always_ff @(posedge clk) begin
    scan2_idx_q     <= scan_q;
    scan2_elapsed_q <= now_us_next - sent_us_q[scan_q];
  end

  assign timeout_idx = scan2_idx_q;
  assign timeout_valid = scan2_valid_q && (scan2_elapsed_q > US_W'(timeout_us)) &&
      !(sent_hit && (sent_idx == scan2_idx_q)) && !contained;

endmodule
