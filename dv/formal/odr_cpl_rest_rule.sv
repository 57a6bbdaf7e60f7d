// Rest rule of the tracker

module odr_cpl_rest_rule #(
    parameter  int TAGS  = 8,
    localparam int TAG_W = $clog2(TAGS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init,
    input logic [TAG_W-1:0] watch,
    input logic             contained,
    input logic             contained_q,
    input logic             release_q,
    input logic             timeout_fire,
    input logic [TAG_W-1:0] timeout_idx,
    input logic [ TAGS-1:0] resting
);

  logic timeout;
  logic timeout_q;
  logic cause_q;

  // Follow the watched index from its timeout for as long as its flag stays up
  // The flag rises in the second cycle after the timeout, so the model holds over the cycle
  // between.
  assign timeout = timeout_fire && (timeout_idx == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q <= 1'b0;
      cause_q   <= 1'b0;
    end else begin
      timeout_q <= timeout;
      cause_q   <= timeout || (cause_q && (timeout_q || resting[watch]));
    end
  end

  // Rest only after a timeout, and never in containment after its first cycle or at a release
  // The first contained cycle is the cycle after the trigger, in which containment ends the rests.
  always_comb begin
    if (rst_n && !init) begin
      a_cpl_rest_cause : assert (!resting[watch] || cause_q);
      a_cpl_rest_contained : assert (!(contained && contained_q) || (resting == '0));
      a_cpl_rest_release : assert (!release_q || (resting == '0));
    end
  end

endmodule

bind odr_cpl_own odr_cpl_rest_rule #(
    .TAGS(TAGS)
) u_rest_rule (
    .clk         (clk),
    .rst_n       (rst_n),
    .init        (init_q),
    .watch       (watch),
    .contained   (contained),
    .contained_q (contained_q),
    .release_q   (release_q),
    .timeout_fire(timeout_fire),
    .timeout_idx (timeout_idx),
    .resting     (resting)
);
