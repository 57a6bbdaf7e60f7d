Verification
============

The block is verified at the top level against one transaction-level
reference model, and the three hardest units, the write-combining buffer,
the transmit unit and the completion tracker, also have testbenches of their
own. The reference model,
the device and data link layer models and the top-level tests are written
from ``doc/interface.rst`` and ``sw/odr_regs.h`` alone. Where a test and the
design disagree, the specification decides which one is changed, and a
decision of that kind is written into the specification. How to run the tests
is described in ``dv/README.rst``.

Testbench
---------

The testbench is cocotb 2.1 under Verilator, run by pytest. These parts are
used as the independent side of every check.

=======================  ======================================================
Part                     Role
=======================  ======================================================
cocotbext-axi            ``AxiMaster`` drives the host MMIO slave, ``AxiRam``
                         serves host memory on the DMA master of every port
cocotbext-pcie           its ``Tlp`` class builds every received TLP and parses
                         every transmitted one
cocotbext-apb            ``ApbMaster`` drives the register port
cocotb-coverage          holds the cover points, whose summary is printed at
                         the end of each pytest session
``dv/model``             reference model of the downstream posted path, of host
                         reads and configuration accesses, and of the inbound
                         path
``dv/tb/odr_device.py``  link partner on each transmit stream, with credit
                         accounting and byte-enable legality checks, which
                         answers MRd, CfgRd0 and CfgWr0 with completions
=======================  ======================================================

Tests run on fixed seeds from random initial state
(``+verilator+rand+reset+2``), with random backpressure on every stream, and
each has a cycle watchdog. Every random test and every reset test runs at
three seeds (20240607, 11 and 12), each named in the test list. The Murphi models of the ordering protocol are
described in ``doc/models.rst`` and run with ``make model``, outside CI.

Checkers
--------

Concurrent assertions sit in checker modules under ``dv/checkers`` that are
bound to the units, and never in the RTL. They follow the method of
"SystemVerilog 断言与 SVA:从立即断言到协议检查" (SystemVerilog assertions and
SVA, from immediate assertions to protocol checks): every assertion is
labelled ``a_<unit>_<clause>`` and reports through ``$error`` (section 1.7),
the checkers are attached with ``bind`` (section 1.8), every assertion is
paired with a cover property ``c_<unit>_<clause>`` so that a vacuous pass
shows up (sections 1.9 and 2.9), and every property is disabled during reset
with ``disable iff`` (section 1.3).

=========================  ==========  ==================================================
Checker                    Assertions  Main clauses
=========================  ==========  ==================================================
``odr_mmio_checker``       26          host handshakes and input slices, one B per AW, B
                                       order per ID, per-port beat queues, segment
                                       boundaries and byte enables, read order entries,
                                       local answers, configuration requests
``odr_wcb_checker``        36          handshakes, ring occupancy, commit between sent
                                       and tail, data behind descriptors, hold bound,
                                       barrier done after transmission, supersede only
                                       in an uncommitted line at or above the floor,
                                       flush of the open line, nothing offered while
                                       contained
``odr_tx_checker``         21          stream format, stability except ``tx_eop`` and
                                       ``tx_nullify`` in containment, credit test of
                                       every type at every TLP start, no NP or
                                       completion grant before its stamp, no start
                                       while blocked
``odr_cpl_checker``        13          each tag owned once, generation advance on
                                       failure, reassembly address inside its slot
``odr_rdret_checker``      5           R handshakes and per-ID return order
``odr_rx_checker``         31          receive and DMA handshakes, W beats per AW,
                                       outstanding writes and reads, NP queue, completion
                                       buffer within 16 KiB, AR after its fence, one
                                       release per NP request, zero strobes in
                                       containment
``odr_contain_checker``    17          entry, hold and release of containment,
                                       ``tx_block`` timing, drained and armed status, log
                                       and counts, the transmit rule while blocked
``odr_regs_checker``       24          APB access phases, read value and write effect of
                                       every register, interrupt line, arbiter fairness
                                       and stability
``odr_lib_checkers``       13          FIFO push and pop, skid hold, credit test
                                       against the PCIe formula, arbiter one-hot and
                                       fairness, rotator lanes
=========================  ==========  ==================================================

A failing assertion stops the simulation, so the test that ran it fails.

Review cases
------------

Every row of the plan reviews is listed in ``doc/design_review.rst`` with the
test or run that covers it.
