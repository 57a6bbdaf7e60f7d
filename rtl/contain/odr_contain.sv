// Error containment and logging

module odr_contain
  import odr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          link_up,
    input  port_ctl_t                     ctl_in,
           odr_ctl_if.ctl                 ctl,
           odr_err_if.snk                 err_tx,
           odr_err_if.snk                 err_cpl,
           odr_err_if.snk                 err_rx,
    output logic          [ERR_TYPES-1:0] err_evt,
    output logic          [ERR_TYPES-1:0] err_status,
    output err_log_t                      err_log,
    output logic                          contained,
    output logic                          drained,
    output logic                          armed
);

  // Sources in header priority order
  localparam int SOURCES = 3;
  localparam int SRC_RX = 0;
  localparam int SRC_CPL = 1;
  localparam int SRC_TX = 2;
  localparam int SRC_CNT_W = $clog2(SOURCES + 1);
  localparam int BACKLOG_W = 3;
  localparam int TOTAL_W = BACKLOG_W + 1;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  logic      [  SOURCES-1:0][ERR_TYPES-1:0]       unit_evt;
  logic      [  SOURCES-1:0]                      unit_hdr_valid;
  logic      [  SOURCES-1:0][          3:0][31:0] unit_hdr;
  logic                                           link_up_q;
  logic                                           link_down;
  logic      [ERR_TYPES-1:0]                      local_evt;
  logic      [ERR_TYPES-1:0]                      evt_all;
  logic                                           trigger;

  logic      [ERR_TYPES-1:0]                      first_code_onehot;
  err_type_e                                      first_code;
  logic      [  SOURCES-1:0]                      first_source;
  logic                                           first_has_hdr;
  logic      [          3:0][         31:0]       first_hdr;
  logic                                           log_capture;

  logic      [ERR_TYPES-1:0][SRC_CNT_W-1:0]       evt_count;
  logic      [ERR_TYPES-1:0][  TOTAL_W-1:0]       evt_total;
  logic      [ERR_TYPES-1:0][BACKLOG_W-1:0]       backlog;
  logic      [ERR_TYPES-1:0]                      count_pulse;

  logic                                           contained_next;
  logic                                           contained_q;
  logic      [          1:0]                      contained_age;
  logic                                           tx_block_q;
  logic                                           armed_q;
  logic                                           release_pulse_q;
  logic                                           units_idle;
  logic                                           release_ok;

  // Gather the unit events
  assign unit_evt[SRC_RX] = err_rx.evt & ~ERR_TRIGGER_ALWAYS;
  assign unit_evt[SRC_CPL] = err_cpl.evt & ~ERR_TRIGGER_ALWAYS;
  assign unit_evt[SRC_TX] = err_tx.evt & ~ERR_TRIGGER_ALWAYS;
  assign unit_hdr_valid = {err_tx.hdr_valid, err_cpl.hdr_valid, err_rx.hdr_valid};
  assign unit_hdr = {err_tx.hdr, err_cpl.hdr, err_rx.hdr};

  // Detect link down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
    end
  end

  assign link_down = link_up_q && !link_up;

  // Merge the events of this cycle
  always_comb begin
    local_evt                 = '0;
    local_evt[ERR_SW_TRIGGER] = ctl_in.sw_trigger;
    local_evt[ERR_LINK_DOWN]  = link_down;
  end

  assign evt_all = unit_evt[SRC_RX] | unit_evt[SRC_CPL] | unit_evt[SRC_TX] | local_evt;
  assign trigger = |(evt_all & (ctl_in.err_trigger | ERR_TRIGGER_ALWAYS));

  // Update the error status
  // An event wins over a clear of the same bit in the same cycle, so that no error is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
    end else begin
      err_status <= (err_status & ~ctl_in.err_clear) | evt_all;
    end
  end

  // Pick the lowest code and the first source that raised it
  assign first_code_onehot = evt_all & ~(evt_all - 1'b1);

  always_comb begin
    first_code = ERR_MALFORMED;
    for (int i = ERR_TYPES - 1; i >= 0; i--) begin
      if (evt_all[i]) begin
        first_code = err_type_e'(i);
      end
    end
  end

  always_comb begin
    first_source = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if ((unit_evt[s] & first_code_onehot) != '0) begin
        first_source    = '0;
        first_source[s] = 1'b1;
      end
    end
  end

  always_comb begin
    first_has_hdr = 1'b0;
    first_hdr     = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (first_source[s] && unit_hdr_valid[s]) begin
        first_has_hdr = 1'b1;
        first_hdr     = unit_hdr[s];
      end
    end
  end

  // Hold the first error until software clears the log
  // An error in the cycle of the clear is taken as the first error after it.
  assign log_capture = (evt_all != '0) && (!err_log.valid || ctl_in.log_clear);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_log <= '0;
    end else if (log_capture) begin
      err_log <= '{valid: 1'b1, has_hdr: first_has_hdr, code: first_code, hdr: first_hdr};
    end else if (ctl_in.log_clear) begin
      err_log <= '0;
    end
  end

  // Count the events of each code
  always_comb begin
    for (int c = 0; c < ERR_TYPES; c++) begin
      evt_count[c] = SRC_CNT_W'(unit_evt[SRC_RX][c]) + SRC_CNT_W'(unit_evt[SRC_CPL][c])
          + SRC_CNT_W'(unit_evt[SRC_TX][c]);
    end
    evt_count[ERR_LINK_DOWN]  = SRC_CNT_W'(link_down);
    evt_count[ERR_SW_TRIGGER] = '0;
  end

  // Serialise the counter pulses
  // Two units can report one code in the same cycle (a poisoned MWr and a poisoned completion),
  // so the extra events wait in a small backlog and are counted in the following cycles.
  always_comb begin
    for (int c = 0; c < ERR_TYPES; c++) begin
      evt_total[c] = TOTAL_W'(backlog[c]) + TOTAL_W'(evt_count[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog     <= '0;
      count_pulse <= '0;
    end else begin
      for (int c = 0; c < ERR_TYPES; c++) begin
        count_pulse[c] <= (evt_total[c] != '0);
        if (evt_total[c] == '0) begin
          backlog[c] <= '0;
        end else if (evt_total[c] - 1'b1 > TOTAL_W'(BACKLOG_MAX)) begin
          backlog[c] <= BACKLOG_MAX;
        end else begin
          backlog[c] <= BACKLOG_W'(evt_total[c] - 1'b1);
        end
      end
    end
  end

  // Count the software trigger in the cycle of its write, so that a read right after it agrees
  always_comb begin
    err_evt                 = count_pulse;
    err_evt[ERR_SW_TRIGGER] = ctl_in.sw_trigger;
  end

  // Decide on release
  assign units_idle = ctl.wcb_idle && ctl.tx_idle && ctl.cpl_idle && ctl.rx_idle;
  assign drained = contained_q && units_idle;
  assign release_ok = ctl_in.release_req && armed_q && drained && link_up && !trigger;

  // Track the containment state
  // contained stays high in the cycle of release_pulse, so that the units reset their queues
  // before they accept new work, and a trigger in that cycle keeps the port contained.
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
  // The three cycles of contained before tx_block let the transmit unit stop its earlier stages
  // through registers, and only the last stage has to act on tx_block in the same cycle.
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
