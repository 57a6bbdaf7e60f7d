// Containment control between a port's containment unit and its other units

interface odr_ctl_if;

  import odr_pkg::*;

  // Containment state
  logic contained;
  logic tx_block;
  logic release_pulse;

  // Nothing of the unit is outstanding
  logic wcb_idle;
  logic tx_idle;
  logic cpl_idle;
  logic rx_idle;

  // Receive errors in their error cycle
  logic [ERR_TYPES-1:0] rx_detect;

  // Second receive report of a code in one cycle
  logic [ERR_TYPES-1:0] rx_second;

  // Completion check report that repeats a receive report
  logic cpl_repeat;

  // contained rises in the cycle after the trigger and stays high until release_pulse.
  // tx_block is high from the fourth cycle after the trigger, when the transmit stream must
  // start no TLP. release_pulse returns the unit's queues, buffers and tags to their reset
  // state. contained is still high in the cycle of release_pulse and falls in the next one,
  // together with tx_block, unless a new trigger arrives in the release_pulse cycle.
  // rx_detect carries, by error code, the receive-side errors in their error cycle: the beat of a
  // received TLP at fault as it is taken at the port's input, and the handshake of an error
  // response on the DMA master. It is the receive unit's trigger source, and its report to the
  // log, status and counters comes later through odr_err_if.
  // rx_second marks, by code, a second report of the code in the cycle of the receive unit's
  // odr_err_if report: two TLPs of one beat that raise the same code, or a B and an R error
  // response together. It only feeds the error counters.
  // cpl_repeat marks that the completion errors of the tracker's odr_err_if report in this cycle
  // were reported by the receive unit from the completion's header, so they neither trigger nor
  // count again. It does not cover the completion timeout.
  // cpl_idle means no host read or configuration access of the port is outstanding and, while
  // contained, no completion is in the checks. rx_idle means no DMA transaction is outstanding
  // on the port's AXI master and no TLP received before containment is still in the receive
  // path.

  modport ctl(
      output contained, tx_block, release_pulse,
      input wcb_idle, tx_idle, cpl_idle, rx_idle, rx_detect, rx_second, cpl_repeat
  );

  modport wcb(input contained, release_pulse, output wcb_idle);
  modport tx(input contained, tx_block, release_pulse, output tx_idle);
  modport cpl(input contained, release_pulse, output cpl_idle, cpl_repeat);
  modport rx(input contained, release_pulse, output rx_idle, rx_detect, rx_second);
  modport mon(
      input contained, tx_block, release_pulse, wcb_idle, tx_idle, cpl_idle, rx_idle, rx_detect,
      input rx_second, cpl_repeat
  );

endinterface
