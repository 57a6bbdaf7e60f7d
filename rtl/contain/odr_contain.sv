// Error containment and logging

module odr_contain
  import odr_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 link_up,
    input  port_ctl_t            ctl_in,
           odr_ctl_if.ctl        ctl,
           odr_err_if.snk        err_tx,
           odr_err_if.snk        err_cpl,
           odr_err_if.snk        err_rx,
    output logic [ERR_TYPES-1:0] err_evt,
    output logic [ERR_TYPES-1:0] err_status,
    output err_log_t             err_log,
    output logic                 contained,
    output logic                 drained,
    output logic                 armed
);

  // PLACEHOLDER until containment lands
  assign ctl.contained = 1'b0;
  assign ctl.tx_block = 1'b0;
  assign ctl.release_pulse = 1'b0;
  assign err_evt = '0;
  assign err_status = '0;
  assign err_log = '0;
  assign contained = 1'b0;
  assign drained = 1'b1;
  assign armed = 1'b0;

endmodule
