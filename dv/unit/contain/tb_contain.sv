// Containment unit testbench

module tb_contain
  import odr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            link_up,
    // Register controls
    input  logic                            sw_trigger,
    input  logic                            arm,
    input  logic                            release_req,
    input  logic                            log_clear,
    input  logic [           ERR_TYPES-1:0] err_clear,
    input  logic [           ERR_TYPES-1:0] err_trigger,
    // Unit reports
    input  logic [           ERR_TYPES-1:0] tx_evt,
    input  logic [           ERR_TYPES-1:0] cpl_evt,
    input  logic                            cpl_hdr_valid,
    input  logic [                4*32-1:0] cpl_hdr,
    input  logic                            cpl_repeat,
    input  logic [           ERR_TYPES-1:0] rx_evt,
    input  logic                            rx_hdr_valid,
    input  logic [                4*32-1:0] rx_hdr,
    input  logic [           ERR_TYPES-1:0] rx_detect,
    input  logic [           ERR_TYPES-1:0] rx_second,
    input  logic                            units_idle,
    input  logic                            host_busy,
    // Results
    output logic [ERR_TYPES*ERR_STEP_W-1:0] err_evt,
    output logic [           ERR_TYPES-1:0] err_status,
    output logic                            log_valid,
    output logic                            log_has_hdr,
    output logic [                     3:0] log_code,
    output logic [                4*32-1:0] log_hdr,
    output logic                            contained,
    output logic                            drained,
    output logic                            armed,
    output logic                            tx_block,
    output logic                            release_pulse
);

  port_ctl_t                                 ctl_in;
  err_log_t                                  err_log;
  logic      [ERR_TYPES-1:0][ERR_STEP_W-1:0] err_counts;

  odr_ctl_if ctl_if ();
  odr_err_if err_tx_if ();
  odr_err_if err_cpl_if ();
  odr_err_if err_rx_if ();

  // Register controls
  assign ctl_in = '{
          sw_trigger: sw_trigger,
          arm: arm,
          release_req: release_req,
          log_clear: log_clear,
          err_clear: err_clear,
          err_trigger: err_trigger
      };

  // Unit reports
  assign err_tx_if.evt = tx_evt;
  assign err_tx_if.hdr_valid = 1'b0;
  assign err_tx_if.hdr = '0;
  assign err_cpl_if.evt = cpl_evt;
  assign err_cpl_if.hdr_valid = cpl_hdr_valid;
  assign err_cpl_if.hdr = cpl_hdr;
  assign err_rx_if.evt = rx_evt;
  assign err_rx_if.hdr_valid = rx_hdr_valid;
  assign err_rx_if.hdr = rx_hdr;
  assign ctl_if.rx_detect = rx_detect;
  assign ctl_if.rx_second = rx_second;
  assign ctl_if.cpl_repeat = cpl_repeat;
  assign ctl_if.wcb_idle = units_idle;
  assign ctl_if.tx_idle = units_idle;
  assign ctl_if.cpl_idle = units_idle;
  assign ctl_if.rx_idle = units_idle;

  // Results
  assign err_evt = err_counts;
  assign log_valid = err_log.valid;
  assign log_has_hdr = err_log.has_hdr;
  assign log_code = err_log.code;
  assign log_hdr = err_log.hdr;
  assign tx_block = ctl_if.tx_block;
  assign release_pulse = ctl_if.release_pulse;

  odr_contain u_contain (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_up),
      .ctl_in    (ctl_in),
      .ctl       (ctl_if),
      .err_tx    (err_tx_if),
      .err_cpl   (err_cpl_if),
      .err_rx    (err_rx_if),
      .host_busy (host_busy),
      .err_evt   (err_counts),
      .err_status(err_status),
      .err_log   (err_log),
      .contained (contained),
      .drained   (drained),
      .armed     (armed)
  );

endmodule
