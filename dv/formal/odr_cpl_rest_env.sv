// Rest cover environment

module odr_cpl_rest_env
  import odr_pkg::*;
(
    input logic [1:0] np_kind,
    input logic       timeout_us,
    input logic [7:0] sent_tag,
    input logic       cpl_poisoned,
    input logic [2:0] cpl_status,
    input logic       cpl_foreign,
    input logic       cpl_has_data,
    input logic       fence_open,
    input logic       release_pulse,
    input logic [2:0] watch
);

  // Narrow the harness to configuration writes on tag 0 that time out
  // A rest that ends while its index is held takes a send, a screen mark, a timeout, the write
  // response and a second examination, about 20 cycles from reset. The timeout is 0, so a tick
  // and one scan round end a rest, and every send names index 0. Containment may come, but no
  // release, because a release only follows a drained tracker.
  always_comb begin
    assume (np_kind == 2'(NP_CFGWR));
    assume ((timeout_us == 1'b0) && (sent_tag[5:0] == '0));
    assume (!cpl_poisoned && (cpl_status == CPL_SC) && !cpl_foreign && !cpl_has_data);
    assume (fence_open && !release_pulse);
    assume (watch == '0);
  end

endmodule

bind odr_cpl_formal odr_cpl_rest_env u_rest_env (
    .np_kind      (np_kind),
    .timeout_us   (timeout_us),
    .sent_tag     (sent_tag),
    .cpl_poisoned (cpl_poisoned),
    .cpl_status   (cpl_status),
    .cpl_foreign  (cpl_foreign),
    .cpl_has_data (cpl_has_data),
    .fence_open   (fence_open),
    .release_pulse(release_pulse),
    .watch        (watch)
);
