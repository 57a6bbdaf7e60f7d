// Error containment and logging

module odr_contain
  import odr_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          link_up,
    input  port_ctl_t                                     ctl_in,
           odr_ctl_if.ctl                                 ctl,
           odr_err_if.snk                                 err_tx,
           odr_err_if.snk                                 err_cpl,
           odr_err_if.snk                                 err_rx,
    input  logic                                          host_busy,
    output logic          [ERR_TYPES-1:0][ERR_STEP_W-1:0] err_evt,
    output logic          [ERR_TYPES-1:0]                 err_status,
    output err_log_t                                      err_log,
    output logic                                          contained,
    output logic                                          drained,
    output logic                                          armed
);

  // Report sources in header priority order
  // The log, status and counters take an error at the receive parser's lag of REPORT_LAG cycles.
  // Every other source is delayed to match.
  localparam int REPORT_LAG = 2;
  localparam int SOURCES = 4;
  localparam int SRC_RX = 0;
  localparam int SRC_CPL = 1;
  localparam int SRC_AXI = 2;
  localparam int SRC_DIRECT = 3;
  localparam logic [ERR_TYPES-1:0] AXI_CODES = ERR_TYPES'(1) << ERR_AXI_RESP;
  localparam logic [ERR_TYPES-1:0] TIMER_CODES = ERR_TYPES'(1) << ERR_CPL_TIMEOUT;
  localparam logic [ERR_TYPES-1:0] SW_CODES = ERR_TYPES'(1) << ERR_SW_TRIGGER;

  logic                                            link_up_q;
  logic                                            link_down;
  logic      [ ERR_TYPES-1:0]                      local_evt;
  logic      [ ERR_TYPES-1:0]                      cpl_evt;
  logic      [ ERR_TYPES-1:0]                      evt_all;
  logic                                            trigger;

  logic      [ ERR_TYPES-1:0]                      axi_evt_q;
  logic      [ ERR_TYPES-1:0]                      axi_second_q;
  logic      [ ERR_TYPES-1:0]                      rx_second;
  logic      [ ERR_TYPES-1:0]                      direct_evt;
  logic      [REPORT_LAG-1:0][ERR_TYPES-1:0]       direct_evt_q;
  logic      [ ERR_TYPES-1:0]                      check_evt;
  logic                                            check_hdr_valid;
  logic      [REPORT_LAG-1:0][ERR_TYPES-1:0]       check_evt_q;
  logic      [REPORT_LAG-1:0]                      check_hdr_valid_q;
  logic      [REPORT_LAG-1:0][          3:0][31:0] check_hdr_q;
  logic      [   SOURCES-1:0][ERR_TYPES-1:0]       report_evt;
  logic      [   SOURCES-1:0]                      report_hdr_valid;
  logic      [   SOURCES-1:0][          3:0][31:0] report_hdr;
  logic      [ ERR_TYPES-1:0]                      report_all;
  logic      [ ERR_TYPES-1:0]                      err_clear_q;
  logic                                            log_clear_q;

  logic      [ ERR_TYPES-1:0]                      first_code_onehot;
  err_type_e                                       first_code;
  logic      [   SOURCES-1:0]                      first_source;
  logic                                            first_has_hdr;
  logic      [           3:0][         31:0]       first_hdr;
  logic                                            log_capture;

  logic                                            contained_next;
  logic                                            contained_q;
  logic      [           1:0]                      contained_age;
  logic                                            tx_block_q;
  logic                                            armed_q;
  logic                                            release_pulse_q;
  logic                                            units_idle;
  logic                                            release_ok;

  // Detect link down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
    end
  end

  assign link_down = link_up_q && !link_up;

  // Merge this cycle's trigger events
  // Receive errors are taken from the receive unit's detection, not its later report, so that
  // contained rises in the cycle after the beat at fault.
  always_comb begin
    local_evt                 = '0;
    local_evt[ERR_SW_TRIGGER] = ctl_in.sw_trigger;
    local_evt[ERR_LINK_DOWN]  = link_down;
  end

  // Drop the completion errors that the receive unit found at the header
  assign cpl_evt = err_cpl.evt & (ctl.cpl_repeat ? TIMER_CODES : '1);

  assign evt_all = ((ctl.rx_detect | cpl_evt | err_tx.evt) & ~ERR_TRIGGER_ALWAYS) | local_evt;
  assign trigger = |(evt_all & (ctl_in.err_trigger | ERR_TRIGGER_ALWAYS));

  // Delay the early sources to the report stage
  assign direct_evt = (err_tx.evt & ~ERR_TRIGGER_ALWAYS) | (cpl_evt & TIMER_CODES) | local_evt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_evt_q    <= '0;
      axi_second_q <= '0;
      direct_evt_q <= '0;
      err_clear_q  <= '0;
      log_clear_q  <= 1'b0;
    end else begin
      axi_evt_q    <= err_rx.evt & AXI_CODES;
      axi_second_q <= ctl.rx_second & AXI_CODES;
      direct_evt_q <= {direct_evt_q[REPORT_LAG-2:0], direct_evt};
      err_clear_q  <= ctl_in.err_clear;
      log_clear_q  <= ctl_in.log_clear;
    end
  end

  // Delay the completion checks' findings to the report stage
  assign check_evt = cpl_evt & ~(TIMER_CODES | ERR_TRIGGER_ALWAYS);
  assign check_hdr_valid = err_cpl.hdr_valid && !ctl.cpl_repeat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_evt_q       <= '0;
      check_hdr_valid_q <= '0;
    end else begin
      check_evt_q       <= {check_evt_q[REPORT_LAG-2:0], check_evt};
      check_hdr_valid_q <= {check_hdr_valid_q[REPORT_LAG-2:0], check_hdr_valid};
    end
  end

  always_ff @(posedge clk) begin
    check_hdr_q <= {check_hdr_q[REPORT_LAG-2:0], err_cpl.hdr};
  end

  // Gather the reports
  assign report_evt[SRC_RX] = err_rx.evt & ~(AXI_CODES | ERR_TRIGGER_ALWAYS);
  assign report_evt[SRC_CPL] = check_evt_q[REPORT_LAG-1];
  assign report_evt[SRC_AXI] = axi_evt_q;
  assign report_evt[SRC_DIRECT] = direct_evt_q[REPORT_LAG-1];
  assign report_hdr_valid = {2'b00, check_hdr_valid_q[REPORT_LAG-1], err_rx.hdr_valid};
  assign report_hdr = {{2{128'd0}}, check_hdr_q[REPORT_LAG-1], err_rx.hdr};
  assign report_all = report_evt[SRC_RX] | report_evt[SRC_CPL] | report_evt[SRC_AXI]
      | report_evt[SRC_DIRECT];

  // Update the error status
  // A W1C also drops the next cycle's reports, which carry errors from before the write. The
  // software trigger sets its bit in its own cycle, so that the next access sees it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
    end else begin
      err_status <= (err_status & ~ctl_in.err_clear)
          | (report_all & ~SW_CODES & ~(ctl_in.err_clear | err_clear_q))
          | (local_evt & SW_CODES);
    end
  end

  // Pick the lowest code and the first source that raised it
  assign first_code_onehot = report_all & ~(report_all - 1'b1);

  always_comb begin
    first_code = ERR_MALFORMED;
    for (int i = ERR_TYPES - 1; i >= 0; i--) begin
      if (report_all[i]) begin
        first_code = err_type_e'(i);
      end
    end
  end

  always_comb begin
    first_source = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if ((report_evt[s] & first_code_onehot) != '0) begin
        first_source    = '0;
        first_source[s] = 1'b1;
      end
    end
  end

  always_comb begin
    first_has_hdr = 1'b0;
    first_hdr     = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (first_source[s] && report_hdr_valid[s]) begin
        first_has_hdr = 1'b1;
        first_hdr     = report_hdr[s];
      end
    end
  end

  // Hold the first error until cleared
  // Reports in the cycle of a clear and the next one predate the clear and are not logged.
  assign log_capture = (report_all != '0) && !err_log.valid && !ctl_in.log_clear && !log_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_log <= '0;
    end else if (log_capture) begin
      err_log <= '{valid: 1'b1, has_hdr: first_has_hdr, code: first_code, hdr: first_hdr};
    end else if (ctl_in.log_clear) begin
      err_log <= '0;
    end
  end

  // Count the reports of each code, with the second reports of the receive unit
  // The software trigger is counted in the cycle of its write, like its status bit.
  assign rx_second = ctl.rx_second & ~(AXI_CODES | ERR_TRIGGER_ALWAYS);

  always_comb begin
    for (int c = 0; c < ERR_TYPES; c++) begin
      err_evt[c] = '0;
      for (int s = 0; s < SOURCES; s++) begin
        err_evt[c] = err_evt[c] + ERR_STEP_W'(report_evt[s][c]);
      end
      err_evt[c] = err_evt[c] + ERR_STEP_W'(rx_second[c]) + ERR_STEP_W'(axi_second_q[c]);
    end
    err_evt[ERR_SW_TRIGGER] = ERR_STEP_W'(ctl_in.sw_trigger);
  end

  // Decide on release
  // The first contained cycle never drains, because the idle flags still show the trigger cycle,
  // in which the completion checks can take a completion's last beat that no unit still holds.
  assign units_idle = ctl.wcb_idle && ctl.tx_idle && ctl.cpl_idle && ctl.rx_idle;
  assign drained = contained_q && contained_age[0] && units_idle && !host_busy;
  assign release_ok = ctl_in.release_req && armed_q && drained && link_up && !trigger;

  // Track the containment state
  // contained stays high in the release_pulse cycle, so that the units flush before new work.
  assign contained_next = trigger || (contained_q && !release_pulse_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contained_q     <= 1'b0;
      armed_q         <= 1'b0;
      release_pulse_q <= 1'b0;
    end else begin
      contained_q     <= contained_next;
      release_pulse_q <= release_ok;
      if (ctl_in.release_req || release_pulse_q) begin
        armed_q <= 1'b0;
      end else if (ctl_in.arm && contained_q) begin
        armed_q <= 1'b1;
      end
    end
  end

  // Block TLP starts from the fourth cycle after the trigger
  // The lead lets the transmit unit stop its earlier stages from registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contained_age <= '0;
      tx_block_q    <= 1'b0;
    end else begin
      contained_age <= {contained_next && contained_age[0], contained_next && contained_q};
      tx_block_q    <= contained_next && contained_age[1];
    end
  end

  assign ctl.contained = contained_q;
  assign ctl.tx_block = tx_block_q;
  assign ctl.release_pulse = release_pulse_q;
  assign contained = contained_q;
  assign armed = armed_q;

endmodule
