# Odemira-RC

Odemira-RC is the transaction layer of a PCIe root complex for storage hosts.
It has two or eight Gen5 x4 root ports with 256-bit TLP paths, a
write-combining buffer per port that coalesces NVMe doorbell writes without
breaking posted-write ordering, 64 non-posted tags per port, a DMA master per
port for inbound traffic, and per-port error containment. It runs on one
clock, with a target of 533 MHz on ASAP7. The block is written in
SystemVerilog and verified with cocotb under Verilator.

```
                 +---------------------------------------------------------------+
   host AXI4     | odr_mmio              odr_port (one per root port)            |
   slave AW/W/AR |  decode, segments,                                            |
   ------------->|  B order ---writes---> odr_wcb ---lines---> odr_tx ---------->|--> TLP transmit
                 |       \                merge, supersede,    P / NP / Cpl,     |
                 |        \--reads-->     commit, flush        credits, stamps   |
                 |            odr_cpl --tagged requests--------^      ^          |
   host AXI4 R   | odr_rdret  tags, checks,                           | CplD     |
   <-------------|  per-ID    reassembly <--completions--- odr_rx ----+          |<-- TLP receive
                 |  order     timeout                      parse, DMA writes,    |
   APB --------->| odr_regs                                DMA reads, MSI-X      |
   err_irq <-----|  registers, counters                        |                 |
   msi_* <-------| odr_irq <----------------MSI-X--------------+                 |
                 |                       odr_contain: errors, log, containment   |
                 +---------------------------------------------|-----------------+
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

- Host MMIO slave: registered AW and AR slices, one W beat per cycle,
  two-stage decode of every memory and configuration window of every port,
  DECERR for a miss, the error response for FIXED and WRAP bursts, early B
  for bufferable writes, B for a barrier after transmission, B for a
  configuration write after its completion, at most 4 writes per ID in
  flight, and per-ID B order across ports.
- Host reads: splitting into MRd segments that never cross 256 bytes, a
  request queue of 4 per port, CfgRd0 and CfgWr0 for the ECAM window with
  local answers for other devices and shapes, and per-ID R order across
  ports with interleaving at segment boundaries.
- Write-combining buffer: a ring of 8 or 32 lines, open-line merge that needs
  no free line, commit for non-combinable writes, barriers, reads,
  completions, a full ring and hold deadlines, a queue of closed lines in
  flops ahead of the large build's single-port line store, and doorbell
  supersede with its table, floor and deadline inheritance.
- Transmit unit: posted, non-posted and completion sources under PCIe
  ordering with line-sequence stamps, round-robin arbitration at TLP
  boundaries, header and data credit checks of all three types with refunds
  for nullified TLPs, MWr runs across lines with the byte-enable, Max
  Payload Size and 4 KB rules, and a stall timer per source.
- Completion tracker: 64 tags per port with a 2-bit generation, completion
  checks by request type, poisoned, UR, CA and CRS handling, a 16 KiB
  reassembly buffer in one 256 x 512 RAM, completion timeout in microsecond
  ticks, and release of read data behind earlier inbound writes and MSI-X
  writes.
- Inbound path: parsing at one beat per cycle with TLPs starting at DW0 or
  DW4, malformed-TLP checks, DMA writes (one AXI write per MWr, 16
  outstanding, BRESP count as the upstream fence), DMA reads (a 32-entry NP
  queue, AXI reads of at most 256 bytes with 64 outstanding, a 16 KiB
  completion buffer, CplD formation at the completion boundary), UR
  completions, MSI-X detection with its fence, and `rx_np_release` for every
  accepted non-posted TLP.
- Errors and containment: 16 error types with class, trigger mask, status,
  counters and a first-error header log, the error interrupt, containment
  from the cycle after the trigger with no TLP start from the fourth cycle
  (received TLPs are screened at the port input), nullify on a waiting beat,
  every AXI transaction answered once in either response mode, drain
  status, and release by ARM then RELEASE.
- Registers: the complete APB register map with flop outputs, and the C
  header `sw/odr_regs.h`.

## Using it

The specification of everything seen at the ports and registers is in
`doc/interface.rst`. Registers are described for software in
`sw/odr_regs.h`. The plan reviews are in `doc/design_review.rst`, the ordering
models in `doc/models.rst` and the testbench in `doc/verification.rst` and
`dv/README.rst`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on both builds |
| `make elab` | Yosys elaboration of both builds, with and without hierarchy, failing on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level cocotb tests under pytest, one worker per core, with assertions on |
| `make model` | the Murphi models of the ordering protocol (outside CI, needs `rumur`) |
| `make synth` | OpenROAD flow synthesis on ASAP7 and pre-placement timing at the slow corner of the `small`, `large` or `large_port` build (`SYNTH_BUILDS`), with cells and worst slack per unit (outside CI, needs `FLOW_HOME`) |
| `make formal` | SymbiYosys proofs of supersede order on a 4-line buffer and of tag ownership on an 8-tag tracker (outside CI) |
| `make mutants` | the 30 deliberate faults of `dv/mutants/mutants.tsv`, each applied to a copy of the design and run against its test (outside CI) |

The test command is `make lint elab test`, which is what `.ci/run` calls after
installing the Python packages of `dv/requirements.txt`. A run of `.ci/run` in a
fresh clone took about 11 minutes on 8 cores, of which `make test` took 8
(285 passed, 4 listed known issues).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Inbound 256-byte posted writes, W beats per cycle on each port, every port at once | 0.90 | 0.941 on every port of both builds | `make test` (`test_inbound_throughput`) |
| Doorbell coalescing, doorbell writes per doorbell TLP, 32-line buffer, one MMIO read per 1,000 cycles | 4 | 11.2 (16,043 writes, 1,430 TLPs) | `make test` (`test_doorbell_large[test_coalescing_benchmark-seed20240607]`) |
| Doorbell coalescing, 8-line buffer | 4 | 1.02 (13,525 writes, 13,282 TLPs, known miss) | `make test` (`test_doorbell[test_coalescing_benchmark-seed20240607]`) |
| Latest TLP start after a containment trigger, every trigger type but a completion error (see the known issues) | 4 cycles | 1 cycle (24 containment tests, a TLP started after the trigger in one) | `make test` (`test_contain`, `test_errors`) |
| 16 single-beat reads outstanding, one per ID, answered after the trigger | 64 cycles | 25 cycles | `make test` (`test_contain[test_read_answer_latency]`) |
| 64 tags out on 256-byte segments (512 R beats), last beat after the trigger | reported | 521 cycles | `make test` (`test_contain[test_read_answer_latency_full]`) |
| One-DW non-combinable writes, MWr per cycle | 1 | 1.00 small, 0.81 large (known issue) | `make test` (`test_one_dw_throughput`) |
| Single-beat read segments of one AXI ID, R beats per cycle | reported | 1.00 | `make test` (`dv/unit/cpl`, `test_read_rate`) |
| Small build at the slow corner before placement, worst setup slack at 1,876 ps (660,391 cells, 111,422 um2) | 0 ps or more | +114.7 ps (from `link_up` into the transmit unit), no failing endpoint | `make synth` (`SYNTH_BUILDS=small`) |
| One port of the large build (32-line buffer, two-port top) at the slow corner before placement (699,476 cells, 128,108 um2) | 0 ps or more | +143.4 ps (from `tx_ready` into the transmit unit; the 32-line buffer's worst is +191.8 ps), no failing endpoint | `make synth` (`SYNTH_BUILDS=large_port`) |
| Message model, states and time on one core | under 5 minutes | 7.9 million states, 161 s | `make model` |
| Buffer pipeline model, states and time on one core | under 5 minutes | 1.76 million states, 158 s | `make model` |
| Supersede never reorders surviving writes, 4-line buffer | proof | bounded proof, depth 13, 296 s (k-induction did not close) | `make formal` |
| Each tag owned once, 8-tag tracker | proof | bounded proof, depth 13, 175 s (k-induction did not close) | `make formal` |
| Mutants killed of 30 | 28 or more, at most 2 waived | 29 killed, 1 waived as equivalent (m18); 24 rows were last run before the latest RTL changes, 6 on the current design | `make mutants` |

Cells and worst setup slack per unit of the small build, from `make synth`
(`SYNTH_BUILDS=small`), with both ports' units added together:

| Unit | Cells | Worst slack (ps) |
|---|---|---|
| `odr_rx` | 224,044 | 478.2 |
| `odr_cpl` | 189,816 | 623.6 |
| `odr_wcb` | 99,891 | 544.9 |
| `odr_tx` | 67,062 | 114.7 |
| `odr_mmio` | 43,381 | 687.8 |
| `odr_rdret` | 17,561 | 722.9 |
| `odr_regs` | 15,530 | 863.7 |
| `odr_contain` | 2,590 | 911.2 |
| `odr_irq` | 280 | 1,030.4 |
| `odr_tick` | 211 | 1,265.8 |
| top level | 25 | 796.9 |

## Known issues

Each line gives the failing case, missed target or missing feature and its
reason. Tests of these cases stay in the suite, marked as expected failures
with the same reason, so that CI passes while they remain visible.

| Item | Reason |
|---|---|
| 8-line coalescing is 1.02 against 4 | With 16 queues each ringing about once per 16 writes, 8 lines hold about 14 writes, so the earlier value of a doorbell has nearly always been committed when the next ring arrives. The target is met on the 32-line buffer. |
| `test_one_dw_throughput` reaches 0.81 MWr per cycle on the large build | The closed lines overflow the 4-line flop queue into the line store, which has two single-port banks by slot parity. With the 32-line ring full, an input stall shifts the parity, so a close write and a read meet on one bank and the read is skipped about one cycle in five. The small build reaches 1.00. |
| A line's deadline 1 to 5 cycles after a multi-beat write's first beat is taken (`dv/unit/wcb`, `test_deadline_under_write`) | The line can still be committed under that write, against the rule that a line being filled is held until the write's last beat, because the deadline flags are computed ahead of the hold. The bytes still arrive in order. |
| `test_system[test_system_random-seed20240607]` | At cycle 10000 a configuration write's B arrives before the device has sent its CfgWr0 completion, where the specification answers a configuration write after its completion. The cause, the design or the test's handling of a port around its release, has not been found yet. |
| One port sends at most one MSI-X message every three cycles | A message leaves its port queue only in the cycle after `msi_ready` took it, so that read data never passes an MSI-X write that is not yet delivered. |
| The receive NP queue is 4,576 bits of flops | It takes two requests in one cycle when one beat ends two non-posted TLPs, which a single-port RAM cannot do. It is held in two banks. |
| A completion error selected in `ERR_TRIGGER` (unexpected, poisoned, UR, CA or CRS completion) | It contains the port only when the completion checks report it, several cycles after the completion's last beat, so the 4-cycle transmit bound counts from that report and not from the last beat. Every other trigger contains the port from the next cycle. |
| A UR, CA, CRS, unexpected or poisoned completion that ends within about 3 cycles before a trigger | It is reported by the completion checks at least 5 cycles after its last beat, and the checks report nothing once the port is contained, so it is neither logged nor counted. |
| Two TLPs of one beat that raise the same error code, or B and R AXI errors in one cycle | They are counted once, where every error must be counted. |
| A received MWr whose DW count differs from its header | Its bytes that were received in range are written before the mismatch is seen, as the specification states. |
| Timing at 533 MHz | The figures are pre-placement, with the reset left out, and were taken before the last changes to the containment unit, the receive path's input screen, the MSI-X queue and the tracker's tag parameter, which have not been synthesized. The whole large build was not timed: its synthesis had mapped 21 of its 45 unit modules after 2 hours on this machine, so one port of the large build (`large_port`) is timed in its place. No layout has been made. |
| Two registers of the completion checks are not reset | `cur_end_q` and `cur_idx_q` in `odr_cpl_check` rely on the receive side's flush at release, so a stale entry cannot reach the fence queue in the assembled design, but the tracker alone does not guarantee it (the tracker proof assumes the flush). |
| Beat framing written twice | The receive screen at the port input repeats the parser's framing of a beat (`odr_rx_screen`, `odr_rx_parse`), because it must decide in the cycle of the handshake. A shared framing module would remove the copy. |
| Formal proofs are bounded | Both proofs pass to depth 13. k-induction fails on states that reset never reaches, and neither abc pdr nor the induction step with added invariants finished within 25 minutes. |
| Coverage and layout | Not built yet. CI runs `make lint`, `make elab` and `make test`; `make formal`, `make mutants` and `make synth` run outside it. |
