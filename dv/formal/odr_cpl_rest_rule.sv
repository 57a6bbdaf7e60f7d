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
    input logic [ TAGS-1:0] resting,
    input logic             rest_q
);

  // Rest only after a timeout, and never in containment after its first cycle or at a release
  // The first contained cycle is the cycle after the trigger, in which containment ends the rests.
  always_comb begin
    if (rst_n && !init) begin
      a_cpl_rest_cause : assert (!resting[watch] || rest_q);
      a_cpl_rest_contained : assert (!(contained && contained_q) || (resting == '0));
      a_cpl_rest_release : assert (!release_q || (resting == '0));
    end
  end

endmodule

bind odr_cpl_own odr_cpl_rest_rule #(
    .TAGS(TAGS)
) u_rest_rule (
    .clk        (clk),
    .rst_n      (rst_n),
    .init       (init_q),
    .watch      (watch),
    .contained  (contained),
    .contained_q(contained_q),
    .release_q  (release_q),
    .resting    (resting),
    .rest_q     (rest_q)
);
