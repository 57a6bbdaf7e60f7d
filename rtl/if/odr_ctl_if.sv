// Containment control between a port's containment unit and its other units

interface odr_ctl_if;

  // Containment state
  logic contained;
  logic tx_block;
  logic release_pulse;

  // Nothing of the unit is outstanding
  logic wcb_idle;
  logic tx_idle;
  logic cpl_idle;
  logic rx_idle;

  // contained rises in the cycle after the trigger and stays high until release_pulse.
  // tx_block is high from the fourth cycle after the trigger, when the transmit stream must
  // start no TLP. release_pulse returns the unit's queues, buffers and tags to their reset
  // state. contained is still high in the cycle of release_pulse and falls in the next one,
  // together with tx_block, unless a new trigger arrives in the release_pulse cycle.
  // cpl_idle means no host read or configuration access of the port is outstanding,
  // rx_idle that no DMA transaction is outstanding on the port's AXI master.

  modport ctl(
      output contained, tx_block, release_pulse,
      input wcb_idle, tx_idle, cpl_idle, rx_idle
  );

  modport wcb(input contained, release_pulse, output wcb_idle);
  modport tx(input contained, tx_block, release_pulse, output tx_idle);
  modport cpl(input contained, release_pulse, output cpl_idle);
  modport rx(input contained, release_pulse, output rx_idle);
  modport mon(input contained, tx_block, release_pulse, wcb_idle, tx_idle, cpl_idle, rx_idle);

endinterface
