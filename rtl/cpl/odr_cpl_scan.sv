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
    output logic       [    TAG_W-1:0] timeout_idx,
    // Request failed by its timeout
    input  logic                       timeout_fire,
    input  logic       [    TAG_W-1:0] timeout_slot,
    // Resting tags
    output logic       [     TAGS-1:0] resting
);

  localparam int US_W = 21;

  logic [ US_W-1:0] now_us_q;
  logic [ US_W-1:0] now_us_next;
  logic [ US_W-1:0] sent_us_q       [TAGS];
  logic [TAG_W-1:0] scan_q;
  logic             scan2_valid_q;
  logic             rest2_valid_q;
  logic [TAG_W-1:0] scan2_idx_q;
  logic [ US_W-1:0] scan2_elapsed_q;
  logic             aged;
  logic             rest_over;

  // Rest starts
  logic             fire_q;
  logic [TAG_W-1:0] fire_slot_q;
  logic [ TAGS-1:0] rest_begin;
  logic [ TAGS-1:0] resting_q;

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

  // Register the timeout, and start the rest from it
  // The timeout decision is already a long path, so the rest starts in the cycle after it, which
  // is the first cycle in which the tag no longer waits. The start time counts the tick of that
  // cycle, so the rest is aged over the ticks that follow it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_q <= 1'b0;
    end else begin
      fire_q <= timeout_fire;
    end
  end

  always_ff @(posedge clk) begin
    fire_slot_q <= timeout_slot;
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      rest_begin[t] = fire_q && (fire_slot_q == TAG_W'(t));
    end
  end

  // Keep one start time per tag, of its send or of its rest
  // A rest begins only after the tag stopped waiting, so it never meets a send of its own tag.
  always_ff @(posedge clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (rest_begin[t]) begin
        sent_us_q[t] <= now_us_next;
      end else if (sent_hit && (sent_idx == TAG_W'(t))) begin
        sent_us_q[t] <= now_us_q;
      end
    end
  end

  // Visit one tag per cycle, so each deadline is seen within 64 cycles of its microsecond.
  // A send to the visited tag while its age is in flight cancels the visit.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_q        <= '0;
      scan2_valid_q <= 1'b0;
      rest2_valid_q <= 1'b0;
    end else begin
      scan_q <= scan_q + 1'b1;
      scan2_valid_q <= (state[scan_q] == TAG_WAIT) && armed[scan_q] &&
          !(sent_hit && (sent_idx == scan_q));
      rest2_valid_q <= resting_q[scan_q];
    end
  end

  // Age the visited tag against the next microsecond count
  // The age is formed in one stage, because the hold takes the decision a cycle after this one
  // and the error cycle stays where a two-stage age put it.
  always_ff @(posedge clk) begin
    scan2_idx_q     <= scan_q;
    scan2_elapsed_q <= now_us_next - sent_us_q[scan_q];
  end

  assign aged = scan2_elapsed_q > US_W'(timeout_us);
  assign timeout_idx = scan2_idx_q;
  assign timeout_valid = scan2_valid_q && aged && !(sent_hit && (sent_idx == scan2_idx_q)) &&
      !contained;

  // End a rest at the examination that finds it aged as a timeout would be, and end every rest
  // in containment
  // A timeout taken in the trigger cycle starts its rest in the first contained cycle, so
  // containment also wins over a start.
  assign rest_over = rest2_valid_q && aged;

  always_ff @(posedge clk) begin
    if (!rst_n || contained) begin
      resting_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (rest_begin[t]) begin
          resting_q[t] <= 1'b1;
        end else if (rest_over && (scan2_idx_q == TAG_W'(t))) begin
          resting_q[t] <= 1'b0;
        end
      end
    end
  end

  assign resting = resting_q;

endmodule
