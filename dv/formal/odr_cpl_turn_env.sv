// Generation turn cover environment

module odr_cpl_turn_env
  import odr_pkg::*;
(
    input logic [1:0] np_kind,
    input logic       tick_us,
    input logic       sent_valid,
    input logic [1:0] look_start,
    input logic       cpl_waiting,
    input logic       cpl_poisoned,
    input logic [2:0] cpl_status,
    input logic       cpl_foreign,
    input logic       cpl_has_data,
    input logic       fence_open,
    input logic       contained,
    input logic       release_pulse,
    input logic [2:0] watch
);

  // Narrow the harness to clean configuration writes on tag 0
  // A turn takes four requests on one index that completions end and a fifth that a completion
  // ends after the wrap, about 30 cycles from reset. The free harness did not get through the
  // steps below that depth in reasonable time, so this task leaves out reads, sends, timeouts,
  // screen marks, closed fences, containment and failed completions, which a turn does not need.
  always_comb begin
    assume (np_kind == 2'(NP_CFGWR));
    assume (!tick_us && !sent_valid && (look_start == '0));
    assume (cpl_waiting && !cpl_poisoned && (cpl_status == CPL_SC) && !cpl_foreign);
    assume (!cpl_has_data && fence_open);
    assume (!contained && !release_pulse);
    assume (watch == '0);
  end

endmodule

bind odr_cpl_formal odr_cpl_turn_env u_turn_env (
    .np_kind      (np_kind),
    .tick_us      (tick_us),
    .sent_valid   (sent_valid),
    .look_start   (cpl_look_start),
    .cpl_waiting  (cpl_waiting),
    .cpl_poisoned (cpl_poisoned),
    .cpl_status   (cpl_status),
    .cpl_foreign  (cpl_foreign),
    .cpl_has_data (cpl_has_data),
    .fence_open   (fence_open),
    .contained    (contained),
    .release_pulse(release_pulse),
    .watch        (watch)
);
