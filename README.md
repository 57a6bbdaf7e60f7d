# Odemira-RC

Odemira-RC is the transaction layer of a PCIe root complex for storage hosts.
It has two or eight Gen5 x4 root ports with 256-bit TLP paths, a
write-combining buffer per port that coalesces NVMe doorbell writes without
breaking posted-write ordering, and a DMA master per port for inbound
traffic. It runs on one clock, with a target of 533 MHz on ASAP7. The block
is written in SystemVerilog and verified with cocotb under Verilator.

```
                 +-------------------------------------------------------------+
   host AXI4     |  odr_mmio            odr_port (one per root port)           |
   slave  ------>|  decode, B order --> odr_wcb --lines--> odr_tx ------------>|--> TLP transmit
                 |                     merge, commit       runs, credits,      |
                 |                                         header, rotate      |
   APB    ------>|  odr_regs                                                   |
                 |  windows, settings, odr_rx <------------------------------  |<-- TLP receive
                 |  counters           parse, DMA writes                       |
                 |                          |                                  |
                 +--------------------------|----------------------------------+
                                            v
                                     DMA AXI4 master (one per port)
```

## Builds

| Build | `NUM_PORTS` | `WCB_LINES` | File list |
|---|---|---|---|
| small | 2 | 8 | `rtl/odr_small.f` |
| large | 8 | 32 | `rtl/odr_large.f` |

Both builds come from the same source and differ only in the two top-level
parameters of `odr_top`.

## Features

This release contains the main posted paths in both directions.

- Host MMIO slave: AW and W at one beat per cycle, two-stage decode of every
  memory and configuration window of every port, DECERR for a miss, an error
  response for FIXED and WRAP bursts, early B for bufferable writes, B for a
  barrier after transmission, and per-ID B order across ports.
- Write-combining buffer: a ring of 8 or 32 lines with byte enables in flops,
  line data in flops (small build) or behind the single-port RAM wrapper
  (large build), open-line merge for combinable windows, commit for
  non-combinable writes, barriers, a full ring and hold deadlines, and a
  staging bypass that sends a line straight to the transmit unit.
- Transmit unit: MWr runs with the PCIe byte-enable rules, Max Payload Size
  and 4 KB splits, 3- and 4-DW headers, posted header and data credit checks,
  and one beat per cycle on the transmit stream.
- Receive path: parsing at one beat per cycle with TLPs starting at DW0 or
  DW4, header checks for malformed TLPs, and the DMA write engine (one AXI
  write per MWr, exact strobes, 16 writes outstanding, BRESP count as the
  upstream fence).
- Registers: the complete APB register map and the C header `sw/odr_regs.h`.

These features are not built yet, and their outputs stay idle: MMIO reads and
configuration accesses (AR is not accepted, and configuration-window writes get
the error response), doorbell supersede, the non-posted and completion
transmit sources, the completion tracker and read return, inbound DMA reads
and completions, MSI-X, and error containment. Inbound non-posted requests and
completions are consumed and dropped, and error status is recorded only for
the software trigger and link down.

## Using it

The specification of everything seen at the ports and registers is in
`doc/interface.rst`. Registers are described for software in
`sw/odr_regs.h`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level cocotb tests under pytest, with assertions on |
| `make model` | the Murphi models of the ordering protocol (outside CI, needs `rumur`) |

The test command is `make lint elab test`, which is what `.ci/run` calls after
installing the Python packages of `dv/requirements.txt`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues
