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
  flight, at most 8 reads per ID from AR to last R beat, and per-ID B order
  across ports.
- Host reads: splitting into MRd segments that never cross 256 bytes, a
  request queue of 4 per port, CfgRd0 and CfgWr0 for the ECAM window with
  local answers for other devices and shapes, and per-ID R order across
  ports with interleaving at segment boundaries.
- Write-combining buffer: a ring of 8 or 32 lines, open-line merge that needs
  no free line, commit for non-combinable writes, barriers, reads,
  completions and hold deadlines, commits under ring pressure paced by what
  the transmit side takes, a line held under a multi-beat write until its
  last beat, a tail kept within twice the ring of the oldest unsent line, a
  queue of closed lines in flops ahead of the large build's line store,
  whose two single-port banks each hold every line, so that a closing line is
  written into the bank that the read leaves free, a reached deadline kept
  until its line opens again, and doorbell supersede with its table, floor
  and deadline inheritance.
- Transmit unit: posted, non-posted and completion sources under PCIe
  ordering with line-sequence stamps, round-robin arbitration at TLP
  boundaries, header and data credit checks of all three types with refunds
  for nullified TLPs within the link period that granted them, MWr runs across lines with the byte-enable, Max
  Payload Size and 4 KB rules, and a stall timer per source.
- Completion tracker: 64 tags per port with a 2-bit generation that advances
  once for every request, an ended tag held off the free list until every
  completion that the receive screen took for it is judged, a timed-out
  tag index kept out of use for one further timeout period, a stamp whose
  lines have left kept as reached while its request waits for the transmit
  unit, completion
  checks by request type, poisoned, UR, CA and CRS handling, a CplD that
  ends before its Length failing its request and one that ends after it
  applied with the DWs of its Length, a 16 KiB reassembly buffer in one 256 x 512 RAM, completion timeout in microsecond
  ticks with a completion received by its timeout cycle applied first, and
  release of read data behind earlier inbound writes and MSI-X writes.
- Inbound path: parsing at one beat per cycle with TLPs starting at DW0 or
  DW4, malformed-TLP checks, DMA writes (one AXI write per MWr, 16
  outstanding, BRESP count as the upstream fence, kept once passed by every
  waiting entry), DMA reads (a 32-entry NP queue, AXI reads of at most 256
  bytes with 64 outstanding, a 16 KiB completion buffer, CplD formation at
  the completion boundary), UR completions, MSI-X detection with its fence,
  and `rx_np_release` for every non-posted TLP accepted while `link_up` is
  high.
- Errors and containment: 16 error types with class, trigger mask, status,
  counters that take several errors of one code in a cycle, and a
  first-error header log, the error interrupt, containment from the cycle
  after the trigger with no TLP start from the fourth cycle (received TLPs,
  and completions with their tag's state, are screened at the port input),
  nullify on a waiting beat, every AXI transaction answered once in either
  response mode, error counts for completions received before containment
  and judged after it, drain status that also counts the host requests of
  the port and waits for those completions to be judged, and release by ARM
  then RELEASE.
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
| `make test` | unit and top-level cocotb tests under pytest, one worker per core, with assertions on, each run also counting RTL lines, branches and cover properties for `make coverage` |
| `make coverage` | merges the counts of the last `make test` with `verilator_coverage` and reports lines and branches per unit against 90%, the testbench cover points against the test plan's groups in `doc/verification.rst` and the checker cover properties never reached, failing on a unit below target, a missed bin, a planned group not sampled, a cover that never fires and is not among the five listed in `doc/verification.rst`, or missing or stale data |
| `make formal` | SymbiYosys proofs by k-induction of supersede order and line progress on a 4-line buffer, of the large build's line store, of tag ownership on an 8-tag tracker and of the credit refunds of the transmit output stage, their cover runs, a bounded check of the sent-pointer lag and the six reach tasks of `dv/formal/odr_reach.sby` (`FORMAL_JOBS` tasks at a time, one per core by default) |
| `make mutants` | the 30 deliberate faults of `dv/mutants/mutants.tsv`, each applied to a copy of the design and run against its test, in parallel workers |
| `make model` | the Murphi models of the ordering protocol (outside CI, needs `rumur`) |
| `make synth` | OpenROAD flow synthesis on ASAP7 and pre-placement timing at the slow corner of the `small` or `large` build (`SYNTH_BUILDS`), with cells, area and worst slack per unit. The large build is timed by port: `odr_port` is synthesized on its own with the large build's parameters and the same port delays, and its OpenSTA timing model stands for each of the eight ports when the top is timed (outside CI, needs `FLOW_HOME`) |
| `make pnr` | the stock OpenROAD flow on the units named in `PNR_UNITS`, each as its own layout from `syn/pnr.mk` and `syn/pnr.sdc`, with a check of slack at both corners, router DRC and unrouted nets (outside CI) |
| `make through` | the input-to-output paths of each unit in `PNR_UNITS`, synthesized as `make pnr` synthesizes it and timed at the slow corner before placement, with one line per output bus giving the bits reached, the worst delay from the input port and the input buses that reach it (outside CI, needs `FLOW_HOME`) |
| `make blocksta` | OpenSTA timing of the small build at both corners across the unit layouts of `make pnr`, which are read from `PNR_RESULTS` (`build/pnr` by default, with `%` standing for the unit name if you give a pattern). The parents are mapped to cells around a black box for each laid-out module, each instance is given its unit's routed netlist and parasitics, and the top constraints are applied with the reset timed and clocks propagated. It reports worst setup and hold slack, failing endpoints and the worst paths between instances, the glue and the block's ports. The routed pieces of a net between units are joined at the unit ports, and wires outside the units carry no parasitics. A unit without a layout is timed as an empty black box and fails the target (outside CI, needs `FLOW_HOME`) |
| `make gate` | the small build's netlist from `make synth` under Icarus, started from X, with a reset check of every control output and one top-level test (outside CI) |

The test command is `make lint elab test coverage formal mutants`, which is
what `.ci/run` calls after installing the packages it uses. It runs `make lint
elab` beside `make test` and `make formal` beside `make mutants`, so that both
cores of a 2-core machine stay busy, and prints the log of each side run when
that run ends. Every simulation build compiles through ccache, whose cache is
placed in `build/ccache`. The evaluation code and the Verilator runtime are
compiled at `-O2`, and the code that runs once is left at `-O0`. The mutation
copies are built without coverage counts, after one build of the unmutated
design, so that each copy compiles only the generated files that its fault
changes. A run of `.ci/run` in a fresh clone with an empty HOME on all 8
cores passed in 21 minutes (1,247 s) on the current design (632 tests). Held
to 2 cores with `taskset -c 0,1` while layouts ran on the other six, a run on
an earlier design (595 tests) passed in 39 minutes (2,338 s), about 33% of a
two-hour limit. The table gives these runs, a 2-core run on a still earlier
design (571 tests) and the first 2-core runs (368 tests), before and after the
build sharing and the side runs above:

| Target | 2 cores, before (s) | 2 cores, after (s) | 2 cores, 571 tests (s) | 2 cores, 595 tests (s) | 8 cores, current design (s) |
|---|---|---|---|---|---|
| `make lint` | 26 | 53, beside `make test` | 96, beside `make test` | 38, beside `make test` | 41, beside `make test` |
| `make elab` | 141 | 301, beside `make test` | 441, beside `make test` | 201, beside `make test` | 167, beside `make test` |
| `make test` | 1,952 (368 passed, 3 listed known issues) | 1,880 (368 passed, 3 listed known issues) | 2,596 (561 passed, 10 listed known issues) | 1,620 (585 passed, 10 listed known issues) | 943 (622 passed, 10 listed known issues) |
| `make coverage` | 10 | 8 | 9 | 7 | 8 |
| `make formal` | 325 | 1,443, beside `make mutants` | 1,146, beside `make mutants` | 705, beside `make mutants` | 289, beside `make mutants` |
| `make mutants` | 3,563 (28 killed, 2 waived) | 1,131 (28 killed, 2 waived, 1,824 s of processor time) | 1,258 (28 killed, 2 waived, 1,620 s of processor time) | 611 (28 killed, 2 waived, 985 s of processor time) | 247 (28 killed, 2 waived, 1,293 s of processor time) |

Random and reset tests can be run at other seeds outside CI with
`ODR_SEEDS`, for example `ODR_SEEDS=1-20 python3 -m pytest -n 2 -k
test_random_reads_mix`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Inbound 256-byte posted writes, W beats per cycle on each port, every port at once | 0.90 | 0.941 on both ports of the small build, and every port of the large build passes the 0.90 check | `make test` (`test_inbound_throughput`) |
| Doorbell coalescing, doorbell writes per doorbell TLP, 32-line buffer, one MMIO read per 1,000 cycles | 4 | 12.1 (16,044 writes, 1,324 TLPs), queues ring every 20.0 cycles against 20 offered | `make test` (`test_doorbell_large[test_coalescing_benchmark-seed20240607]`) |
| Doorbell coalescing, 8-line buffer | 4 | 1.22 (16,044 writes, 13,157 TLPs, known miss), 1.20 and 1.21 at seeds 11 and 12, queues ring every 20.0 cycles against 20 offered | `make test` (`test_doorbell[test_coalescing_benchmark-seed20240607]`) |
| Doorbell coalescing bound, an ideal ring replaying the benchmark's host trace, doorbell writes per doorbell TLP | below 4 at 8 lines, above 4 at 32 lines | 2.44 at 8 lines and 12.37 at 32 lines on the small build's trace, 2.51 and 12.30 on the large build's | `make test` (`test_coalescing_benchmark` on both builds, each asserting both) |
| One doorbell rung with a write offered every cycle, hold limit 256 | reported | 1.000 writes per cycle and 0.0040 doorbell TLPs per write (16 for 4,000) on both builds | `make test` (`test_single_doorbell_rate`) |
| Latest TLP start after a containment trigger, every trigger type | 4 cycles | 1 cycle (once, after a software trigger), and no TLP started after any of the 10 completion-error triggers | `make test` (`test_contain`, `test_errors`, `test_error_counts`) |
| 16 single-beat reads outstanding, one per ID, answered after the trigger | 64 cycles | 24 cycles | `make test` (`test_contain[test_read_answer_latency]`) |
| 64 tags out on 256-byte segments (512 R beats), last beat after the trigger | 64 cycles | 520 cycles (known miss) | `make test` (`test_contain[test_read_answer_latency_full]`) |
| Host reads answered after a software trigger, by R beats owed at the trigger | 64 cycles | 8 cycles plus one per owed beat at every load from 16 to 512 beats, so 64 cycles hold up to 56 beats (24 cycles for 16 single-beat reads, 136 for 128, 520 for 512) | `make test` (`test_contain[test_read_answer_latency_load]`) |
| One-DW non-combinable writes, MWr per cycle | 1 | 1.00 on both builds | `make test` (`test_one_dw_throughput`) |
| DMA writes outstanding on one port with the BRESPs held | 16 or more | 16 | `make test` (`test_inbound_edges[test_dma_writes_outstanding]`) |
| DMA reads outstanding on one port with R held, 70 MRds of 256 bytes | 64 | 64 | `make test` (`test_inbound_edges[test_dma_reads_outstanding]`) |
| Single-beat read segments of one AXI ID, R beats per cycle | reported | 1.00 | `make test` (`dv/unit/cpl`, `test_read_rate`) |
| Segments of four words behind one-beat segments of one ID, released behind a low RREADY, R beats once RREADY rises | one per cycle | 26 beats in 26 cycles | `make test` (`dv/unit/cpl`, `test_read_rate_long_behind_short`) |
| Released read segments of 2 to 8 beats on several IDs while other completions are written, R beats inside a segment | one per cycle | no empty cycle, 4 rounds at each of 3 seeds in the unit test and 480 reads at each of 3 seeds on both builds | `make test` (`dv/unit/cpl` `test_read_rate_during_writes`, `test_read_stream`) |
| 16 released one-beat reads on 16 IDs beside the CplDs of eight 256-byte reads at line rate, cycles for the R beats | 16 | 27 on both builds (known miss) | `make test` (`test_review_cases[test_single_beats_beside_cplds]`) |
| Eight released 256-byte segments (64 R beats) beside the 32-byte CplDs of 48 4-byte reads, whose bytes run to the end of their beat, cycles | 64 | 87 on both builds, runs of 4 empty cycles at 5 of the 7 segment boundaries and of 3 at one more (known miss) | `make test` (`test_review_cases[test_segments_beside_short_cplds]`) |
| Eight released 256-byte segments of 8 IDs beside 32-byte CplDs at line rate, cycles | 64 | 83 on both builds, runs of 4 empty cycles at 4 of the 7 segment boundaries and of 3 at one more (known miss) | `make test` (`test_review_cases[test_segments_beside_32_byte_cplds]`) |
| One ID's released reads of 1 or 2 beats behind a low RREADY, R beats once RREADY rises | one per cycle from the first cycle | no empty cycle, 24 rounds at each of 3 seeds on the small build and 1 on the large | `make test` (`test_read_chain[test_chain_backlog-seed20240607]`) |
| 2,000 mixed reads on 16 IDs across 256-byte segments with random RREADY, empty R cycles with RREADY high and a segment released | none | none, at 3 seeds on the small build and 1 on the large | `make test` (`test_read_chain[test_chain_all_ids-seed20240607]`) |
| RTL lines covered, per unit | 90% | 99.6% (`mmio`) to 100%, 99.9% over all units, `top` has no points | `make coverage` |
| RTL branches covered, per unit | 90% | 100% in every unit | `make coverage` |
| Testbench cover point bins hit | every bin | every bin of 29 groups | `make coverage` |
| Checker cover properties reached | every cover | 285 of 290 (5 never fire, each with its reason in `doc/verification.rst`) | `make coverage` |
| Supersede never reorders surviving writes, 4-line buffer | proof | proved by k-induction of length 8 | `make formal` |
| A committed live line with both readies high, 4-line buffer | bounded wait | sent within 5 cycles, proved in the same task | `make formal` |
| Each tag owned once and never twice on the free list, also across a release, and given out only when no completion taken for it waits to be judged and its index does not rest, 8-tag tracker | proof | proved by k-induction of length 2 | `make formal` |
| A tag index rests only after its own timeout, and no index rests after a contained cycle, 8-tag tracker | proof | proved by k-induction of length 2 (`cpl_rest_rule`) | `make formal` |
| Credits of the transmit output stage, per source: consumed in the link period equal to those sent whole, held and returned, and returned only for TLPs that do not leave whole | proof | proved by k-induction of length 2 | `make formal` |
| Sent pointer within half the sequence range of the tail, 4-line buffer | check | passes, bounded to 20 cycles (induction did not close) | `make formal` |
| Mutants killed of 30 | 28 or more, at most 2 waived | 28 killed, 2 waived as argued equivalent, not proved (m09, m18) | `make mutants` |
| Small build at the slow corner before placement, worst setup slack at 1,876 ps | 0 ps or more | +116.0 ps (from `rx_sop_pos` into port 0's containment unit), no failing endpoint, 751,027 cells, 123,408.7 um2 | `make synth` (`SYNTH_BUILDS=small`) |
| Port of the large build (32-line buffer) on its own at the slow corner before placement, 30% of the period on every port | 0 ps or more | +23.7 ps (from the `rx.sop_pos` input into the containment unit), no failing endpoint, +405.0 ps in `odr_tx` and +178.7 ps in `odr_wcb`, 355,389 cells, 64,378.8 um2 | `make synth` (`SYNTH_BUILDS=large`) |
| Whole large build at the slow corner before placement, each port timed as its model | 0 ps or more | +20.6 ps at the top (from the `rx_sop_pos` input of port 0 into that port), no failing endpoint, 3,066,664 cells and 545,009.1 um2, of which 8 × 355,389 cells and 8 × 64,378.8 um2 are ports | `make synth` (`SYNTH_BUILDS=large`) |
| Gate level, small build netlist | every control output known after reset from X, one top-level test | 34 control flags known in the 32 cycles after reset, and `test_single_writes` passes with 24 writes checked against the model, on the netlist of the small build's row above (2fc2128) | `make gate` |
| Message model, states and time on one core | under 5 minutes | 7.9 million states, 161 s | `make model` |
| Buffer pipeline model, states and time on one core | under 5 minutes | 1.76 million states, 158 s | `make model` |

Cells, area and worst setup slack per unit of the small build, from `make
synth` (`SYNTH_BUILDS=small`) on 2fc2128, whose RTL is that of this README,
with both ports' units added together:

| Unit | Cells | Area (um2) | Worst slack (ps) |
|---|---|---|---|
| `odr_rx` | 258,579 | 46,051.3 | 405.2 |
| `odr_cpl` | 240,117 | 42,448.3 | 374.2 |
| `odr_wcb` | 102,682 | 14,256.1 | 440.9 |
| `odr_tx` | 66,013 | 9,064.8 | 372.6 |
| `odr_mmio` | 46,970 | 6,411.1 | 689.3 |
| `odr_rdret` | 17,849 | 2,323.5 | 627.3 |
| `odr_regs` | 16,045 | 2,261.8 | 860.3 |
| `odr_contain` | 2,264 | 501.4 | 116.0 |
| `odr_irq` | 280 | 61.9 | 1,007.3 |
| `odr_tick` | 203 | 26.8 | no endpoint among the 100,000 worst |
| top level | 25 | 1.8 | 810.2 |

Layouts from `make pnr`, each unit or sub-module on its own at the small
build's sizes, from one config (`syn/pnr.mk`) and SDC (`syn/pnr.sdc`). Every
input carries half the period as input delay and every output half the
period as output delay, so that a path from a flop in one unit to a flop in
the next is held to one period across the two layouts. A path from an input
straight to an output is given half the period of its own. The transmit
unit's stream, flow control and `link_up` ports are the block's own `tx_*`,
`fc_*` and `link_up` ports, so they carry the block's 30% of the period
instead (`ODR_BLOCK_PORTS` in `syn/pnr.mk`), and the budgets at those
boundaries add up to the period as well. Port paths are
launched and captured at the clock pin of one of the unit's own flops, hold
is timed with a minimum input delay of 25 ps and a minimum output delay of 0,
every input is driven by a `BUFx2_ASAP7_75t_R` and every output carries
2 fF. Units with RAM macros take a 10 um halo, 25% utilization and a hold repair margin of 60 ps, the
transmit unit 25% utilization and a placement density of 0.45,
`odr_cpl_tags`, whose 4,020 ports need a longer die edge than 40% gives, 25%
utilization, and `odr_cpl_lookup` 15%. The receive, completion,
write-combining and MMIO units are past 40,000 cells, so they are laid out as
their sub-modules, and apart from a few gates no parent keeps logic of its
own. The last column gives the commit whose RTL was laid out.

| Unit | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Unrouted nets | Result | RTL commit |
|---|---|---|---|---|---|---|---|---|
| `odr_tx` | 32,530 | 4,738.0 | 17.6 / 433.8 | 44.7 / 29.8 | 0 | 0 | pass | 7da4970 |
| `odr_wcb_data_large` | 28,062 | 9,931.0 | 32.4 / 455.0 | 110.4 / 59.4 | 0 | 0 | pass | 6716692 |
| `odr_cpl_rdout` | 28,819 | 9,500.0 | 128.2 / 466.0 | 90.1 / 27.3 | 0 | 0 | pass | c47513b |
| `odr_rx_rd_place` | 18,919 | 8,201.0 | 202.0 / 539.1 | 93.9 / 48.8 | 0 | 0 | pass | e4476a8 |
| `odr_rx_screen` | 1,023 | 108.0 | 96.8 / 533.8 | 31.6 / 28.1 | 0 | 0 | pass | e4476a8 |
| `odr_rx_parse` | 7,418 | 1,014.0 | 25.1 / 494.7 | 40.7 / 32.3 | 0 | 0 | pass | c47513b |
| `odr_rx_dma` | 12,487 | 1,729.0 | 19.1 / 459.5 | 66.8 / 42.1 | 0 | 0 | pass | 6224998 |
| `odr_rx_cplin` | 10,827 | 1,560.0 | 185.2 / 557.9 | 31.6 / 28.1 | 0 | 0 | pass | 6a01625 |
| `odr_rx_msi` | 3,091 | 461.0 | 294.3 / 633.2 | 50.0 / 36.3 | 0 | 0 | pass | e4476a8 |
| `odr_rx_rd_queue` | 26,974 | 3,929.0 | 84.6 / 508.7 | 81.2 / 49.6 | 0 | 0 | pass | e4476a8 |
| `odr_rx_rd_plan` | 7,546 | 1,081.0 | 124.7 / 556.1 | 65.7 / 40.6 | 0 | 0 | pass | c47513b |
| `odr_rx_cpld_walk` | 25,417 | 3,671.0 | 65.5 / 539.6 | 54.3 / 41.5 | 0 | 0 | pass | e4476a8 |
| `odr_rx_cpld_fetch` | 11,453 | 1,615.0 | 221.4 / 603.2 | 50.9 / 34.8 | 0 | 0 | pass | c0a414b |
| `odr_rx_cpld_form` | 7,205 | 974.0 | 180.0 / 564.8 | 72.0 / 45.7 | 0 | 0 | pass | e542924 |
| `odr_cpl_check` | 17,719 | 2,626.0 | 50.6 / 471.3 | 31.6 / 28.1 | 0 | 0 | pass | 4844dd2 |
| `odr_cpl_scan` | 9,317 | 1,345.0 | 23.5 / 504.9 | 17.1 / 19.9 | 0 | 0 | pass | 6a01625 |
| `odr_cpl_tags` | 20,949 | 3,080.0 | 125.1 / 542.9 | 91.9 / 40.1 | 0 | 0 | pass | 6a01625 |
| `odr_cpl_lists` | 12,438 | 1,444.0 | 144.3 / 575.4 | 84.1 / 48.4 | 0 | 0 | pass | 6a01625 |
| `odr_cpl_intake` | 7,166 | 918.0 | 23.9 / 502.0 | 48.8 / 36.5 | 0 | 0 | pass | 4844dd2 |
| `odr_cpl_lookup` | 6,704 | 570.0 | 240.2 / 576.6 | 165.6 / 86.4 | 0 | 0 | pass | e542924 |
| `odr_cpl_fence` | 13,171 | 1,932.0 | 126.8 / 567.8 | 81.7 / 49.9 | 0 | 0 | pass | 6d51f35 |
| `odr_cpl_select` | 7,927 | 723.0 | 197.0 / 504.0 | 81.6 / 52.3 | 0 | 0 | pass | e542924 |
| `odr_cpl_wdone` | 2,238 | 193.0 | 512.7 / 746.6 | 52.8 / 38.8 | 0 | 0 | pass | e4476a8 |
| `odr_cpl_report` | 501 | 84.0 | 764.8 / 860.6 | 15.4 / 22.4 | 0 | 0 | pass | e4476a8 |
| `odr_cpl_hold` | 6,458 | 853.0 | 166.9 / 587.8 | 18.1 / 21.4 | 0 | 0 | pass | 4844dd2 |
| `odr_wcb_beat` | 3,609 | 546.0 | 113.4 / 535.9 | 47.5 / 36.4 | 0 | 0 | pass | e4476a8 |
| `odr_wcb_doorbell` | 3,701 | 500.0 | 114.2 / 552.9 | 94.2 / 51.0 | 0 | 0 | pass | e4476a8 |
| `odr_wcb_supersede` | 2,424 | 219.0 | 74.5 / 542.9 | 59.6 / 41.8 | 0 | 0 | pass | e4476a8 |
| `odr_wcb_commit` | 1,739 | 205.0 | 4.4 / 501.8 | 46.7 / 34.7 | 0 | 0 | pass | e4476a8 |
| `odr_wcb_data` | 28,477 | 4,553.0 | 115.3 / 503.6 | 70.6 / 44.5 | 0 | 0 | pass | e4476a8 |
| `odr_wcb_barrier` | 616 | 91.0 | 381.3 / 686.7 | 43.0 / 34.1 | 0 | 0 | pass | e4476a8 |
| `odr_wcb_lines` | 7,963 | 1,232.0 | 105.2 / 562.6 | 39.8 / 25.7 | 0 | 0 | pass | c47513b |
| `odr_wcb_desc` | 4,011 | 423.0 | 332.1 / 658.5 | 62.8 / 44.6 | 0 | 0 | pass | e4476a8 |
| `odr_mmio_decode` | 6,804 | 1,006.0 | 333.5 / 647.8 | 33.8 / 27.7 | 0 | 0 | pass | 4844dd2 |
| `odr_mmio_wpath` | 19,834 | 2,893.0 | 203.5 / 575.3 | 50.4 / 34.7 | 0 | 0 | pass | e4476a8 |
| `odr_mmio_bresp` | 8,272 | 1,116.0 | 233.3 / 607.8 | 40.2 / 32.2 | 0 | 0 | pass | c47513b |
| `odr_mmio_rdec` | 5,851 | 825.0 | 86.5 / 536.4 | 41.2 / 31.9 | 0 | 0 | pass | e4476a8 |
| `odr_mmio_rseg` | 7,880 | 1,101.0 | 84.3 / 543.6 | 48.6 / 38.1 | 0 | 0 | pass | c47513b |
| `odr_contain` | 2,069 | 333.0 | 282.2 / 640.8 | 10.4 / 14.4 | 0 | 0 | pass | e4476a8 |
| `odr_irq` | 561 | 84.0 | 434.8 / 696.0 | 56.3 / 40.5 | 0 | 0 | pass | e4476a8 |
| `odr_rdret` | 18,048 | 2,441.0 | 48.1 / 521.1 | 74.1 / 46.1 | 0 | 0 | pass | e4476a8 |
| `odr_regs` | 16,491 | 2,402.0 | 72.3 / 484.4 | 37.2 / 26.9 | 0 | 0 | pass | e4476a8 |
| `odr_tick` | 210 | 28.0 | 436.6 / 712.1 | 60.1 / 42.1 | 0 | 0 | pass | e4476a8 |

`make pnr` passes on every one of these 43 units under the current
constraints. Units with RAM macros repair hold with a margin of 60 ps
(`HOLD_SLACK_MARGIN` in `syn/pnr.mk`), because the flow repairs hold at the
slow corner only. At the fast corner the clock-to-output time of a flop that
drives a RAM data pin halves (51 ps against 105 ps), while the RAM keeps its
50 ps hold and its clock pin arrives 22 ps after the flop's. Every row was
laid out on RTL whose logic for that unit is that of this README.

The detailed router took 13.1 GB with 3 threads for `odr_cpl_rdout`, 11.9 GB
with 6 threads for `odr_mmio_wpath`, 11.2 GB for `odr_wcb_data`, 10.8 GB for
`odr_rx_rd_queue` and 9.4 GB for `odr_rx_cpld_walk` with 6 threads each, 9.0 GB
with 4 threads for `odr_rx_rd_place`, 6.6 GB with 4 threads for `odr_regs` and
5.3 GB with 4 threads for `odr_cpl_fence`, 14.4 GB with 6 threads in 31 minutes for `odr_tx`, and 15.2 GB with 4 threads
in 46 minutes for the large build's line data path (`wcb_data_large`). Routes
of more than 4 GB are run one at a time.

The sub-modules that the splits added hold the following.

| Sub-module | Contains |
|---|---|
| `odr_rx_rd_queue` | receive NP queue and credit release |
| `odr_rx_rd_plan` | request splitter, AR register and read tracking |
| `odr_rx_rd_place` | read data placement, completion buffer (two fakeram macros) and done queue |
| `odr_rx_cpld_walk` | request queue, completion boundary and completion walk |
| `odr_rx_cpld_fetch` | completion buffer reads and word queue |
| `odr_rx_cpld_form` | CplD header, payload rotation and output register |
| `odr_cpl_intake` | release register, tag allocation, free list with three write ports, held tags and the sweep of those whose rest has ended, forwarding queue to the transmit unit with the stamps' reached flags, count of tags in use |
| `odr_cpl_lookup` | table lookups of the completion checks and the receive screen (no register) |
| `odr_cpl_hold` | counts per tag of completions not yet judged, those received by the timeout cycle and all of them, timeout decision held for them for one scan at most |
| `odr_cpl_fence` | queue of ended requests waiting for their upstream writes and MSI-X writes |
| `odr_cpl_select` | list heads shown to the read return, selection, lookup of the segment being loaded (no register) |
| `odr_cpl_wdone` | configuration write responses |
| `odr_cpl_report` | error register, repeat flag and drain status |
| `odr_wcb_lines` | line state, staging, cycle count and deadline flags |
| `odr_wcb_desc` | descriptor pointer and queue |

## Known issues

Each line gives the failing case, missed target or missing feature and its
reason. A test that fails on one of these cases stays in the suite, marked as
an expected failure with the same reason, so that CI passes while it remains
visible. A test named in a row without a known-issue mark passes and shows
the behaviour that the row describes.

| Item | Reason |
|---|---|
| 8-line coalescing is 1.22 against 4 at seed 20240607, and 1.20 and 1.21 at seeds 11 and 12 (`test_doorbell[test_coalescing_benchmark-seed20240607]`, `-seed11` and `-seed12`) | The buffer takes the offered rate, but it holds about 5 uncommitted lines, about 12 cycles of this traffic, while a queue rings every 20 cycles on average, so only 2,887 of 16,044 writes find their doorbell's earlier value uncommitted. Lines are committed by ring pressure 7,853 times, as dead lines 576 times and by flushes 91 times. The target is met on the 32-line buffer. An ideal 8-line ring with no pipeline, replaying the same host trace under the specification's ordering rules, reaches only 2.44 writes per TLP (6,579 TLPs) against 12.37 for an ideal 32-line ring, so 8 lines cannot meet the target under these rules. The known-issue mark expects only the ratio check, so the order, tail value, counter, flush read, ideal ring and rate checks of the same runs fail CI. |
| All 64 tags out on 256-byte segments are answered 520 cycles after the trigger, against 64 (`test_contain[test_read_answer_latency_full]`) | The 512 owed R beats leave one per cycle on the R channel. At every load measured the last answer comes 8 cycles plus one cycle per owed beat after the trigger, so 64 cycles hold up to 56 owed beats (`test_read_answer_latency_load`). |
| One port sends at most one MSI-X message every three cycles | A message leaves its port queue only in the cycle after `msi_ready` took it, so that read data never passes an MSI-X write that is not yet delivered. |
| The receive NP queue is 4,576 bits of flops | It takes two requests in one cycle, which a single-port RAM cannot do. Only a beat that starts a TLP while another is open without `rx_eop`, which the stream rules do not allow, pushes two, so the two-request path is not reached by a legal stream (`c_rx_np_room` never fires). It is held in two banks. |
| A received MWr whose DW count differs from its header | Its bytes that were received in range are written before the mismatch is seen, as the specification states. |
| Whole-block timing before placement only | `make synth` meets the period on both builds before placement, with ideal clocks and the reset left out. The large build is timed by port, with a port model made at the slow corner only, so only setup is checked there. |
| Chains through the input-to-output paths of units are held to more than one period after placement | `make through` lists the paths from an input straight to an output of every unit. 34 of the 43 units have them, on 136 output buses, each within its own half period (the worst is 678.8 ps, into `alloc_end` of `odr_cpl_intake`). Each layout gives such a path half the period, so a chain through k of them is held to k + 2 half periods across its layouts. Chains pass through up to 4 such paths, for example from the tag table through the completion lookup, checks, receive completion input and screen, and from the checks through the lookup, timeout hold and error report into containment. The project has no target that counts the chains. Flops in the parents `odr_rx` and `odr_wcb` are in no layout. All these chains are held to one period only before placement, by `make synth`. Registering outputs on the longest chains would close it. |
| Paths between units fail setup after placement, and not every unit is timed there | `make synth` times the whole block before placement only, with ideal clocks, and `make pnr` times each unit on its own against the budgets above. `make blocksta` times the small build across the unit layouts. Its last run, before the transmit unit was changed and laid out again, read the layouts of 34 of the 42 modules it needs (all but `odr_rx_dma`, `odr_rx_cpld_form`, `odr_cpl_check`, `odr_cpl_intake`, `odr_cpl_lookup`, `odr_cpl_select`, `odr_cpl_hold` and `odr_mmio_decode`, whose layouts in the table were not kept), with the transmit unit's earlier failing layout, so it fails. It has not been run on the layouts of the table above, whose results were not all kept. At the slow corner 38 endpoints fail setup, all on paths across the write-combining buffer's stages: from `odr_mmio_wpath` into `odr_wcb_supersede` (-482.1 ps on port 0, -383.2 ps on port 1) and into `odr_wcb_commit` (-346.3 ps and -247.4 ps), and from the containment unit into `odr_wcb_lines` (-164.9 ps). The report's path details were not kept. Read from the RTL, these paths are chains through the input-to-output paths of the stages: from the write path's queue through the merge compare and accept of `odr_wcb_beat` and the next commit pointer of `odr_wcb_commit` into the floor of `odr_wcb_supersede` (two such paths, so the layouts hold it to two periods), the same into the commit registers (one), and from the containment flop through the placement enables of `odr_wcb_beat` into the line registers of `odr_wcb_lines` (one). The parent `odr_wcb`, which is in no layout and is timed as mapped without placement or buffer repair, adds no gate to them, only its nets' fan-out. No setup path fails at the fast corner (worst +734.9 ps). Wires outside the units carry no parasitics, and the top has no clock tree, so the block's ports and the flops of the parents are timed on the ideal clock against each unit's own tree, which is 150 to 290 ps deep. Hold fails on 4,924 endpoints at the slow corner and 6,700 at the fast one, and the ten worst pairs of each corner are from the block's ports into unit flops (worst -159.0 ps, from `fc_p_data` into `odr_tx`, then -136.8 ps from `s_axi_wdata` into `odr_mmio_wpath` and -135.6 ps from `m_axi_rdata` into `odr_rx_rd_place`). The report lists the ten worst pairs only, so hold between units is not known from it. A register stage on the write inputs of `odr_wcb_beat` and a registered containment flag for its placement would end these chains at flops, at a cycle of write latency. |
| The reset tree fails hold into the units | `rst_n` reaches every flop unregistered. Each layout times its own part of the tree, from its port with half the period as input delay. `make blocksta` times the tree from the block's pin, with a minimum input delay of 0 and no clock tree above the units. With the layouts of 20 modules, hold from `rst_n` fails into `odr_cpl_rdout` (-74.8 ps at the slow corner, -76.6 ps at the fast one) and `odr_cpl_tags` (-37.4 ps at the fast one), because each unit's clock tree delays the capture. With 34 modules the reset is not among the ten worst hold pairs that the report lists. A reset register per unit would close it. |
| Released reads return below one R beat per cycle while completions are written (`test_review_cases[test_single_beats_beside_cplds]`, `[test_segments_beside_short_cplds]` and `[test_segments_beside_32_byte_cplds]` on both builds) | 16 one-beat reads on 16 IDs take 27 cycles beside 256-byte CplDs at line rate, against 16, and the 64 beats of eight 256-byte segments take 87 cycles beside the 32-byte CplDs of 48 4-byte reads and 83 beside those of 40 32-byte reads, with runs of up to 4 empty cycles at segment boundaries and none inside a segment. A one-beat segment needs a read of the port's single-port reassembly RAM of its own, and reads get every other slot while completion words wait (design review rows R60 to R62). The specification gives the bound that holds, 4w - 1 empty cycles before a segment of w 64-byte words while CplD data of the port is written. |
| A completion that comes long after its request has stopped waiting | An index whose request timed out rests for one timeout period, so a completion sent within that period is unexpected (`test_tag_rest`). After the rest, and for a request that a completion ended, such a completion is told apart by the 2-bit generation from the next three requests on its index only, and is applied to the fourth if that one waits and the checks pass, as the specification states. A request that containment fails does not rest, because the specification makes it a condition of use that the device sends nothing for it after the release. |
| A byte written again with its old value near its line's deadline | The reference model accepts it either merged or sent a second time, and while the second copy is possible it counts the byte as delivered. A test that drains by the model's pending bytes alone can therefore stop before the repeat's own line is sent, and the model's merge count accepts 0 or 1 there. `test_equal_byte_alone_at_deadline` waits out the hold to see both outcomes. |
| The split of `odr_cpl` and the line table of `odr_wcb` | Both moved logic into new sub-modules without a change of behaviour, which rests on the unit and top-level tests and the formal tasks of those units. Equivalence checks of the old and new parents did not finish. The commit unit's change was proved equivalent by induction. |
| Gate-level test | It runs under Icarus, because Verilator ran out of memory compiling the netlist. The wrapper drives the harness inputs low before the environment starts, because Icarus reads undriven inputs as X at time 0. |
| Line and branch coverage measure little of the control logic | Most decisions are continuous assignments, which carry no line or branch point, and expression coverage is not collected. 5 of the 290 checker cover properties never fire in the suite, so their assertions pass without being tested in those cases (listed in `doc/verification.rst`). `make coverage` reads that list and fails on any other cover that never fires. |
| Mutants m09 and m18 are waived | Both are argued equivalent at the outputs and not proved. eqy did not finish partitioning the flattened small build in 11 minutes. The reasons are in `dv/mutants/mutants.tsv`. |
