// Containment checker

// The file holds the checkers of the containment unit and of the port's transmit gate
// verilator lint_off DECLFILENAME
module odr_contain_checker
  import odr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      link_up,
    input port_ctl_t                 ctl_in,
    input logic      [ERR_TYPES-1:0] evt_tx,
    input logic      [ERR_TYPES-1:0] evt_cpl,
    input logic      [ERR_TYPES-1:0] evt_rx,
    input logic      [ERR_TYPES-1:0] rx_detect,
    input logic      [ERR_TYPES-1:0] rx_second,
    input logic                      cpl_repeat,
    input logic                      wcb_idle,
    input logic                      tx_idle,
    input logic                      cpl_idle,
    input logic                      rx_idle,
    input logic                      host_busy,
    input logic                      contained,
    input logic                      tx_block,
    input logic                      release_pulse,
    input logic                      drained,
    input logic                      armed,
    input logic      [ERR_TYPES-1:0][ERR_STEP_W-1:0] err_evt,
    input logic      [ERR_TYPES-1:0]                 err_status,
    input err_log_t                  err_log
);

  localparam logic [ERR_TYPES-1:0] LOCAL_CODES = (1 << ERR_SW_TRIGGER) | (1 << ERR_LINK_DOWN);
  localparam logic [ERR_TYPES-1:0] SW_CODE = 1 << ERR_SW_TRIGGER;
  localparam logic [ERR_TYPES-1:0] AXI_CODE = 1 << ERR_AXI_RESP;
  localparam logic [ERR_TYPES-1:0] TIMEOUT_CODE = 1 << ERR_CPL_TIMEOUT;

  logic                      link_up_q;
  logic                      link_fall;
  logic [ERR_TYPES-1:0]      cpl_new;
  logic [ERR_TYPES-1:0]      events;
  logic                      trigger;
  logic [ERR_TYPES-1:0]      early_events;
  logic [ERR_TYPES-1:0]      early_q;
  logic [ERR_TYPES-1:0]      early_qq;
  logic [ERR_TYPES-1:0]      axi_q;
  logic [ERR_TYPES-1:0]      axi_second_q;
  logic [ERR_TYPES-1:0]      rx_report;
  logic [ERR_TYPES-1:0]      cpl_found;
  logic [ERR_TYPES-1:0]      cpl_found_q;
  logic [ERR_TYPES-1:0]      cpl_report;
  logic [ERR_TYPES-1:0]      reports;
  logic [ERR_TYPES-1:0]      err_clear_q;
  logic                      log_clear_q;
  logic                      idle;
  logic                      release_allowed;
  logic                      armed_model;
  logic [ERR_TYPES-1:0]      status_model;
  logic                      log_valid_model;
  logic [          3:0]      log_code_model;
  logic [          3:0]      first_code;
  logic [ERR_TYPES-1:0][3:0] events_per_code;
  logic                      count_ok;

  // Follow the link and the events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
    end
  end

  assign link_fall = link_up_q && !link_up;

  // Receive-side errors trigger from their detection, and are reported later
  // A completion check report that repeats a receive report neither triggers nor counts.
  assign cpl_new = cpl_repeat ? (evt_cpl & TIMEOUT_CODE) : evt_cpl;

  always_comb begin
    events = (evt_tx | cpl_new | rx_detect) & ~LOCAL_CODES;
    events[ERR_SW_TRIGGER] = ctl_in.sw_trigger;
    events[ERR_LINK_DOWN] = link_fall;
  end

  assign trigger = |(events & (ctl_in.err_trigger | LOCAL_CODES));
  assign idle = wcb_idle && tx_idle && cpl_idle && rx_idle && !host_busy;
  assign release_allowed = ctl_in.release_req && armed_model && contained && idle && link_up
      && !trigger;

  // Align the reports on the error cycle plus two
  // Receive errors reach the unit two cycles after their last beat, AXI response errors one cycle
  // after their handshake, and link down, the software trigger, stalls, completion timeouts and
  // the completion checks' findings in their error cycle.
  assign early_events = (evt_tx & ~LOCAL_CODES) | (evt_cpl & TIMEOUT_CODE) | (events & LOCAL_CODES);
  assign rx_report = evt_rx & ~(AXI_CODE | LOCAL_CODES);
  assign cpl_found = cpl_new & ~(TIMEOUT_CODE | LOCAL_CODES);
  assign reports = rx_report | cpl_report | axi_q | early_qq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_q     <= '0;
      early_qq    <= '0;
      cpl_found_q  <= '0;
      cpl_report   <= '0;
      axi_q        <= '0;
      axi_second_q <= '0;
      err_clear_q  <= '0;
      log_clear_q <= 1'b0;
    end else begin
      early_q     <= early_events;
      early_qq    <= early_q;
      cpl_found_q  <= cpl_found;
      cpl_report   <= cpl_found_q;
      axi_q        <= evt_rx & AXI_CODE;
      axi_second_q <= rx_second & AXI_CODE;
      err_clear_q <= ctl_in.err_clear;
      log_clear_q <= ctl_in.log_clear;
    end
  end

  // Model ARM, status and the first-error log
  always_comb begin
    first_code = '0;
    for (int i = ERR_TYPES - 1; i >= 0; i--) begin
      if (reports[i]) begin
        first_code = 4'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_model     <= 1'b0;
      status_model    <= '0;
      log_valid_model <= 1'b0;
      log_code_model  <= '0;
    end else begin
      if (ctl_in.release_req || release_pulse) begin
        armed_model <= 1'b0;
      end else if (ctl_in.arm && contained) begin
        armed_model <= 1'b1;
      end
      status_model <= (status_model & ~ctl_in.err_clear)
          | (reports & ~SW_CODE & ~(ctl_in.err_clear | err_clear_q)) | (events & SW_CODE);
      if ((reports != '0) && !log_valid_model && !ctl_in.log_clear && !log_clear_q) begin
        log_valid_model <= 1'b1;
        log_code_model  <= first_code;
      end else if (ctl_in.log_clear) begin
        log_valid_model <= 1'b0;
        log_code_model  <= '0;
      end
    end
  end

  // Count every report of each code in its report cycle
  always_comb begin
    count_ok = 1'b1;
    for (int c = 0; c < ERR_TYPES; c++) begin
      events_per_code[c] = 4'(rx_report[c]) + 4'(cpl_report[c]) + 4'(axi_q[c]) + 4'(early_qq[c]) +
          4'(rx_second[c] && rx_report[c]) + 4'(axi_second_q[c]);
      if (c == ERR_SW_TRIGGER) begin
        events_per_code[c] = 4'(events[c]);
      end
      if (events_per_code[c] != 4'(err_evt[c])) begin
        count_ok = 1'b0;
      end
    end
  end

  // Enter on every trigger, and only on a trigger
  a_contain_enter :
  assert property (@(posedge clk) disable iff (!rst_n) trigger |=> contained)
  else $error("odr_contain: trigger not followed by contained");
  c_contain_enter :
  cover property (@(posedge clk) disable iff (!rst_n) !contained && trigger);

  a_contain_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !contained && !trigger |=> !contained)
  else $error("odr_contain: contained rose without a trigger");
  c_contain_rise :
  cover property (@(posedge clk) disable iff (!rst_n) !contained ##1 !contained);

  // Stay contained until release_pulse
  a_contain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) contained && !release_pulse |=> contained)
  else $error("odr_contain: contained fell without release_pulse");
  c_contain_hold :
  cover property (@(posedge clk) disable iff (!rst_n) contained && trigger);

  a_contain_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pulse && !trigger |=> !contained && !release_pulse)
  else $error("odr_contain: still contained after release_pulse");
  c_contain_leave :
  cover property (@(posedge clk) disable iff (!rst_n) release_pulse);

  // Release only when armed, drained and with the link up
  a_contain_release :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (release_pulse == $past(
      release_allowed
  )))
  else
    $error(
        "odr_contain: release_pulse %0b, release allowed %0b", release_pulse, $past(release_allowed)
    );
  c_contain_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_in.release_req && contained && !release_allowed);

  a_contain_pulse_contained :
  assert property (@(posedge clk) disable iff (!rst_n) release_pulse |-> contained)
  else $error("odr_contain: release_pulse outside containment");
  c_contain_pulse_contained :
  cover property (@(posedge clk) disable iff (!rst_n) release_pulse && trigger);

  a_contain_armed :
  assert property (@(posedge clk) disable iff (!rst_n) armed == armed_model)
  else $error("odr_contain: ARMED %0b, expected %0b", armed, armed_model);
  c_contain_armed :
  cover property (@(posedge clk) disable iff (!rst_n) armed && ctl_in.release_req && !idle);

  a_contain_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained == (contained && $past(contained) && idle))
  else $error("odr_contain: DRAINED %0b with contained %0b and idle %0b", drained, contained, idle);
  c_contain_drained :
  cover property (@(posedge clk) disable iff (!rst_n) contained && !drained ##1 drained);

  // Block TLP starts by the fourth cycle and until release
  a_contain_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n) contained && $past(
      contained
  ) && $past(
      contained, 2
  ) && $past(
      contained, 3
  ) |-> tx_block)
  else $error("odr_contain: tx_block low four cycles into containment");
  c_contain_block_bound :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tx_block));

  a_contain_block_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tx_block |-> contained)
  else $error("odr_contain: tx_block outside containment");
  c_contain_block_hold :
  cover property (@(posedge clk) disable iff (!rst_n) tx_block && release_pulse);

  a_contain_block_keep :
  assert property (@(posedge clk) disable iff (!rst_n) tx_block && !release_pulse |=> tx_block)
  else $error("odr_contain: tx_block fell before release");
  c_contain_block_keep :
  cover property (@(posedge clk) disable iff (!rst_n) tx_block && trigger);

  // Record status, log and counts
  a_contain_status :
  assert property (@(posedge clk) disable iff (!rst_n) err_status == status_model)
  else $error("odr_contain: ERR_STATUS %04x, expected %04x", err_status, status_model);
  c_contain_status :
  cover property (@(posedge clk) disable iff (!rst_n) (err_clear_q & reports) != '0);

  a_contain_log :
  assert property (@(posedge clk) disable iff (!rst_n)
      (err_log.valid == log_valid_model) && (!log_valid_model || (err_log.code == log_code_model)))
  else
    $error(
        "odr_contain: log valid %0b code %0d, expected valid %0b code %0d",
        err_log.valid,
        err_log.code,
        log_valid_model,
        log_code_model
    );
  c_contain_log :
  cover property (@(posedge clk) disable iff (!rst_n) log_clear_q && (reports != '0));

  a_contain_log_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_log.valid && !ctl_in.log_clear |=> $stable(
      err_log
  ))
  else $error("odr_contain: logged error changed before a clear");
  c_contain_log_hold :
  cover property (@(posedge clk) disable iff (!rst_n) err_log.valid && err_log.has_hdr);

  a_contain_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("odr_contain: error counts out of step with the reports");
  c_contain_count :
  cover property (@(posedge clk) disable iff (!rst_n) (events_per_code[ERR_POISONED] > 4'd1));

  a_contain_count_second :
  assert property (@(posedge clk) disable iff (!rst_n) ((rx_second & ~AXI_CODE) & ~rx_report) == '0)
  else $error("odr_contain: second receive report %0h without a first", rx_second);
  c_contain_count_second :
  cover property (@(posedge clk) disable iff (!rst_n) (err_evt[ERR_AXI_RESP] > ERR_STEP_W'(1)));

endmodule

module odr_contain_tx_checker
  import odr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      link_up,
    input port_ctl_t                 ctl_in,
    input logic      [ERR_TYPES-1:0] rx_detect,
    input logic      [ERR_TYPES-1:0] evt_tx,
    input logic      [ERR_TYPES-1:0] evt_cpl,
    input logic                      cpl_repeat,
    input logic                      contained,
    input logic                      tx_block,
    input logic                      release_pulse,
    input logic                      tx_valid,
    input logic                      tx_ready,
    input logic                      tx_sop,
    input logic                      tx_eop,
    input logic                      tx_nullify,
    input logic      [   STRB_W-1:0] wstrb,
    input logic                      wvalid,
    input logic                      wready,
    input logic      [          1:0] bresp,
    input logic                      bvalid,
    input logic                      bready,
    input logic      [          1:0] rresp,
    input logic                      rvalid,
    input logic                      rready
);

  localparam logic [ERR_TYPES-1:0] LOCAL_CODES = (1 << ERR_SW_TRIGGER) | (1 << ERR_LINK_DOWN);
  localparam logic [ERR_TYPES-1:0] TIMEOUT_CODE = 1 << ERR_CPL_TIMEOUT;
  localparam logic [ERR_TYPES-1:0] AXI_CODE = 1 << ERR_AXI_RESP;
  localparam int KINDS = 6;
  localparam int KIND_RX = 0;
  localparam int KIND_AXI = 1;
  localparam int KIND_SW = 2;
  localparam int KIND_LINK = 3;
  localparam int KIND_TX = 4;
  localparam int KIND_CPL = 5;
  localparam int BOUND = 4;
  localparam int AGE_W = 3;

  logic                              link_up_q;
  logic [ERR_TYPES-1:0]              trigger_mask;
  logic                              axi_error;
  logic [    KINDS-1:0]              kind_trigger;
  logic                              any_trigger;
  logic                              leave;
  logic [    KINDS-1:0]              live;
  logic [    KINDS-1:0][AGE_W-1:0]   age;
  logic                              tlp_start;
  logic                              w_held;
  logic                              w_first;

  // Follow the link and the DMA responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      w_held    <= 1'b0;
    end else begin
      link_up_q <= link_up;
      w_held    <= wvalid && !wready;
    end
  end

  // Sort the triggers of this cycle by kind
  assign trigger_mask = ctl_in.err_trigger | LOCAL_CODES;
  assign axi_error = (bvalid && bready && (bresp != AXI_OKAY)) ||
      (rvalid && rready && (rresp != AXI_OKAY));
  assign kind_trigger[KIND_RX] = (rx_detect & ~(AXI_CODE | LOCAL_CODES) & trigger_mask) != '0;
  assign kind_trigger[KIND_AXI] = axi_error && trigger_mask[ERR_AXI_RESP];
  assign kind_trigger[KIND_SW] = ctl_in.sw_trigger;
  assign kind_trigger[KIND_LINK] = link_up_q && !link_up;
  assign kind_trigger[KIND_TX] = (evt_tx & ~LOCAL_CODES & trigger_mask) != '0;
  assign kind_trigger[KIND_CPL] = ((cpl_repeat ? (evt_cpl & TIMEOUT_CODE) : evt_cpl) & ~LOCAL_CODES
      & trigger_mask) != '0;
  assign any_trigger = kind_trigger != '0;
  assign leave = release_pulse && !any_trigger;

  // Count the cycles since the first trigger of each kind in this containment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      age  <= '0;
    end else begin
      for (int k = 0; k < KINDS; k++) begin
        if (kind_trigger[k] && !(live[k] && !leave)) begin
          live[k] <= 1'b1;
          age[k]  <= AGE_W'(1);
        end else if (leave) begin
          live[k] <= 1'b0;
        end else if (live[k] && (age[k] < AGE_W'(BOUND))) begin
          age[k] <= age[k] + 1'b1;
        end
      end
    end
  end

  // A start beat that left nullified on its own is not a TLP
  assign tlp_start = tx_valid && tx_ready && tx_sop && !(tx_eop && tx_nullify);
  assign w_first = wvalid && !w_held;

  // Enter containment in the cycle after every trigger
  a_contain_port_enter :
  assert property (@(posedge clk) disable iff (!rst_n) any_trigger |=> contained)
  else $error("odr_contain: port not contained in the cycle after a trigger");
  c_contain_port_enter :
  cover property (@(posedge clk) disable iff (!rst_n) kind_trigger[KIND_AXI] && !contained);

  // No TLP starts from the fourth cycle after the trigger, for each kind of trigger
  a_contain_start_rx :
  assert property (@(posedge clk) disable iff (!rst_n)
      live[KIND_RX] && (age[KIND_RX] == AGE_W'(BOUND)) |-> !tlp_start)
  else $error("odr_contain: TLP started 4 or more cycles after a receive error trigger");
  c_contain_start_rx :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_trigger[KIND_RX] && !contained && tx_valid);

  a_contain_start_axi :
  assert property (@(posedge clk) disable iff (!rst_n)
      live[KIND_AXI] && (age[KIND_AXI] == AGE_W'(BOUND)) |-> !tlp_start)
  else $error("odr_contain: TLP started 4 or more cycles after an AXI error response");
  c_contain_start_axi :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_trigger[KIND_AXI] && !contained && tx_valid);

  a_contain_start_sw :
  assert property (@(posedge clk) disable iff (!rst_n)
      live[KIND_SW] && (age[KIND_SW] == AGE_W'(BOUND)) |-> !tlp_start)
  else $error("odr_contain: TLP started 4 or more cycles after the software trigger");
  c_contain_start_sw :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_trigger[KIND_SW] && !contained && tx_valid);

  a_contain_start_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      live[KIND_LINK] && (age[KIND_LINK] == AGE_W'(BOUND)) |-> !tlp_start)
  else $error("odr_contain: TLP started 4 or more cycles after link down");
  c_contain_start_link :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_trigger[KIND_LINK] && !contained && tx_valid);

  a_contain_start_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      live[KIND_TX] && (age[KIND_TX] == AGE_W'(BOUND)) |-> !tlp_start)
  else $error("odr_contain: TLP started 4 or more cycles after a transmit stall");
  c_contain_start_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_trigger[KIND_TX] && !contained && tx_valid);

  a_contain_start_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      live[KIND_CPL] && (age[KIND_CPL] == AGE_W'(BOUND)) |-> !tlp_start)
  else $error("odr_contain: TLP started 4 or more cycles after a completion error trigger");
  c_contain_start_cpl :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_trigger[KIND_CPL] && !contained && tx_valid);

  // Zero the strobes of every W beat first offered from the cycle after any trigger
  a_contain_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) (live != '0) && w_first |-> (wstrb == '0))
  else $error("odr_contain: W beat first offered after a trigger with strobes %0h", wstrb);
  c_contain_wstrb :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(live != '0) && w_first);

  // No TLP starts while blocked, except a start beat already waiting for ready
  a_contain_tx_start :
  assert property (@(posedge clk) disable iff (!rst_n) tx_block && tx_valid && tx_sop |-> $past(
      tx_valid && !tx_ready && tx_sop
  ))
  else $error("odr_contain: TLP started with tx_block high");
  c_contain_tx_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tx_block) && tx_valid && !tx_ready);

  // Every beat that leaves while blocked ends its TLP nullified
  a_contain_tx_nullify :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_block && tx_valid && tx_ready |-> tx_eop && tx_nullify)
  else $error("odr_contain: beat without tx_eop and tx_nullify left with tx_block high");
  c_contain_tx_nullify :
  cover property (@(posedge clk) disable iff (!rst_n) tx_block && tx_valid && tx_ready);

endmodule

module odr_contain_host_checker #(
    parameter int NUM_PORTS = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 awvalid,
    input logic                 awready,
    input logic                 bvalid,
    input logic                 bready,
    input logic                 arvalid,
    input logic                 arready,
    input logic                 rvalid,
    input logic                 rready,
    input logic                 rlast,
    input logic [NUM_PORTS-1:0] host_busy
);

  localparam int COUNT_W = 16;

  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] reads_open;

  // Count host requests from their address handshake to their response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + COUNT_W'(awvalid && awready) - COUNT_W'(bvalid && bready);
      reads_open  <= reads_open + COUNT_W'(arvalid && arready)
          - COUNT_W'(rvalid && rready && rlast);
    end
  end

  // No port holds a host request once every one is answered
  a_contain_host_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writes_open == '0) && (reads_open == '0) |-> (host_busy == '0))
  else $error("odr_contain: host_busy %b with no host request outstanding", host_busy);
  c_contain_host_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      (host_busy != '0) ##1 (host_busy == '0) && (writes_open == '0) && (reads_open == '0));

endmodule

bind odr_mmio odr_contain_host_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_contain_host_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .awvalid  (host.awvalid),
    .awready  (host.awready),
    .bvalid   (host.bvalid),
    .bready   (host.bready),
    .arvalid  (host.arvalid),
    .arready  (host.arready),
    .rvalid   (host.rvalid),
    .rready   (host.rready),
    .rlast    (host.rlast),
    .host_busy(host_busy)
);

bind odr_contain odr_contain_checker u_contain_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (link_up),
    .ctl_in       (ctl_in),
    .evt_tx       (err_tx.evt),
    .evt_cpl      (err_cpl.evt),
    .evt_rx       (err_rx.evt),
    .rx_detect    (ctl.rx_detect),
    .rx_second    (ctl.rx_second),
    .cpl_repeat   (ctl.cpl_repeat),
    .wcb_idle     (ctl.wcb_idle),
    .tx_idle      (ctl.tx_idle),
    .cpl_idle     (ctl.cpl_idle),
    .rx_idle      (ctl.rx_idle),
    .host_busy    (host_busy),
    .contained    (ctl.contained),
    .tx_block     (ctl.tx_block),
    .release_pulse(ctl.release_pulse),
    .drained      (drained),
    .armed        (armed),
    .err_evt      (err_evt),
    .err_status   (err_status),
    .err_log      (err_log)
);

bind odr_port odr_contain_tx_checker u_contain_tx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (link_up),
    .ctl_in       (ctl),
    .rx_detect    (ctl_if.rx_detect),
    .evt_tx       (err_tx_if.evt),
    .evt_cpl      (err_cpl_if.evt),
    .cpl_repeat   (ctl_if.cpl_repeat),
    .contained    (ctl_if.contained),
    .tx_block     (ctl_if.tx_block),
    .release_pulse(ctl_if.release_pulse),
    .tx_valid     (tx.valid),
    .tx_ready     (tx.ready),
    .tx_sop       (tx.sop),
    .tx_eop       (tx.eop),
    .tx_nullify   (tx.nullify),
    .wstrb        (dma.wstrb),
    .wvalid       (dma.wvalid),
    .wready       (dma.wready),
    .bresp        (dma.bresp),
    .bvalid       (dma.bvalid),
    .bready       (dma.bready),
    .rresp        (dma.rresp),
    .rvalid       (dma.rvalid),
    .rready       (dma.rready)
);

// verilator lint_on DECLFILENAME
