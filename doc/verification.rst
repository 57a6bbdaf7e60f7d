Verification
============

The block is verified at the top level against one transaction-level
reference model, and the three hardest units, the write-combining buffer,
the transmit unit and the completion tracker, also have testbenches of their
own. The receive path and the containment unit have small directed
testbenches for a link down in mid-TLP, the NP queue and its releases, the
upstream fences and the order of the error report. The fence queue of the
completion tracker has a small testbench that checks its release in every
cycle against a model. The reference model,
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
                         path, and the ideal ring of the coalescing bound
``dv/tb/odr_device.py``  link partner on each transmit stream, with credit
                         accounting and byte-enable legality checks, which
                         answers MRd, CfgRd0 and CfgWr0 with completions
=======================  ======================================================

Tests run on fixed seeds from random initial state
(``+verilator+rand+reset+2``), with random backpressure on every stream, and
each has a cycle watchdog. Every random test and every reset test runs at
three seeds (20240607, 11 and 12), each named in the test list. To sweep more seeds outside CI you set
``ODR_SEEDS`` (for example ``ODR_SEEDS=1-20`` or ``ODR_SEEDS=5,7,30-32``),
which replaces the three seeds in the case names of every random and reset
test for that run and leaves the CI list unchanged. A seed that fails in a
sweep is added to the CI list of its test, as a known issue of that seed while
it fails and as an extra seed of the test once it passes (``*_SWEEP_SEEDS`` in
the runner).

The 18 top-level random and reset tests of that time were run once at seeds
1 to 20 with ``ODR_SEEDS=1-20`` (the unit testbenches keep their own three
seeds), so each has run at 21 seeds counting 20240607. The nineteenth,
``test_order_random_mix``, was added later and was swept at seeds 1 to 10, as
its section says. Of the 360 runs, 333 passed. The
8-line coalescing benchmark missed its target at every seed, as it does at the
CI seeds. ``test_long_random`` failed at seeds 1, 5 and 17, where a held line
started 17 to 22 idle cycles after its commit bound or credit return against
the 16 that the specification allows. ``test_system_random`` on the small build
failed at seeds 8, 12, 14 and 19 on its stall check, which measured from the
last posted TLP even when the posted source had no work waiting after it. The
check now measures from the first write that left work waiting, and the four
seeds pass. Every failing seed is in the CI list of its test.

At each failing seed of ``test_long_random`` a write of 7 to 9 lines waited
for free lines in the 8-line ring, and its later lines entered, and counted
their deadlines, only as older lines left. The model started the hold of such
a write once its first line had room, and it now waits until the write's last
line has room, after which the three seeds pass. Measured from the real commit
cycles, seed 17 also showed a wait that the model's bound hides. The planner
held a TLP open for lines still on their way, and a first line started up to
18 idle cycles after its commit. The planner now stops chaining after 8 held
cycles with the stream idle. ``test_chained_line_start`` streams full lines at
MPS 4096 with a hold limit of 0 to show it, and the earlier planner started a
line there 22 idle cycles after its commit bound.

``test_long_random`` was then run once at seeds 1 to 40 with
``ODR_SEEDS=1-40``, and 38 passed. Seed 26 failed because the model started
a queued write's hold at the start of the TLP that freed its ring rather than
at its end, and it passes since that was changed. Seed 37 failed in the same
way on the design before these changes. A line reached its deadline as a
write of an equal byte value arrived, so the buffer sent that byte in two
lines, as the specification allows, and the model matched the first copy to
the later write and found nothing owed for the second. The model now takes a
repeated copy as the later write and the first copy as the older one, as long
as a deadline split between the two writes is still possible. After that
change ``test_long_random`` passed at all 40 seeds (``ODR_SEEDS=1-40``), and
seed 37 is kept in its CI list. ``test_equal_byte_at_deadline`` recreates the
case by sweeping the second write across the deadline, and it failed on the
model before the change.

The same sweep with the repeated byte alone in its beat
(``test_equal_byte_alone_at_deadline``) first reported such a write as neither
merged nor sent when its W beat came 24 to 31 cycles after the beat that
opened the line, with a hold limit of 24. The write opens a line of its own,
and that line is sent as a 1-DW MWr with First BE 1000 once its own hold has
run out, but the sweep had counted the copies before then. Because the model
takes the equal byte as delivered by the first line, nothing was pending and
the drain ended after 16 quiet cycles. Each round now waits for the entry
latency, the hold, the commit latency and the start latency of the model
(56 quiet cycles at a hold of 24), and the sweep finds the second copy at
every delay from 24 to 31.

The Murphi models of the ordering protocol are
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
``odr_mmio_host_checker``  8           every B and last R beat answers the oldest open
                                       transaction of its ID, a configuration write's B
                                       after its completion or with the error response
                                       once containment fails it, at most 8 reads per ID
``odr_wcb_checker``        39          handshakes, ring occupancy, commit between sent
                                       and tail, data behind descriptors, hold bound
                                       also past the range of the deadline compare,
                                       barrier done after transmission, supersede only
                                       in an uncommitted line at or above the floor,
                                       flush of the open line, nothing offered while
                                       contained
``odr_wcb_store_checker``  4           every line read back as last written, against a
                                       copy in the checker, only written slots read and
                                       never the slot being written, a read and a write
                                       of one cycle in different RAM banks
``odr_tx_checker``         23          stream format, stability except ``tx_eop`` and
                                       ``tx_nullify`` in containment, credit test of
                                       every type at every TLP start, refunds within
                                       the credits taken in the link period, no NP or
                                       completion grant before its stamp, no start
                                       while blocked
``odr_cpl_checker``        32          each tag owned once, generation advance on
                                       failure, reassembly address inside its slot,
                                       a timeout held until the completions of its
                                       timeout cycle are judged or for one scan, no
                                       completion applied after its timeout cycle,
                                       every data beat formed from a word already
                                       read, no word read into a full word queue,
                                       no RAM read of a word that is still being
                                       written
``odr_cpl_lists_checker``  1           the copy of each list head's link, against the
                                       link itself, whenever the list holds two or
                                       more segments
``odr_rdret_checker``      7           R handshakes and per-ID return order
``odr_rx_checker``         47          receive handshakes except across a fall of
                                       ``link_up``, DMA handshakes, W beats per AW,
                                       outstanding writes and reads, NP queue, completion
                                       buffer within 16 KiB, AR after its fence, one
                                       release per NP request, zero strobes in
                                       containment, no write opened while the one
                                       before it owes beats
``odr_contain_checker``    27          entry, hold and release of containment,
                                       ``tx_block`` timing, drained and armed status, log
                                       and counts, the transmit rule while blocked, no
                                       TLP start from the fourth cycle after each trigger
                                       type, zero W strobes from the first
``odr_regs_checker``       24          APB access phases, read value and write effect of
                                       every register, interrupt line, arbiter fairness
                                       and stability
``odr_lib_checkers``       15          FIFO push and pop, the stamp FIFO's head stamp
                                       and reached flag, skid hold, credit test
                                       against the PCIe formula, arbiter one-hot and
                                       fairness, rotator lanes
``odr_wcb_order_checker``  10          the buffer's supersede, order, line progress and
                                       sent lag properties of the formal proofs, on every
                                       write
``odr_cpl_tag_checker``    13          the tracker's tag ownership properties of the
                                       formal proof, on every tag
=========================  ==========  ==================================================

A failing assertion stops the simulation, so the test that ran it fails.

The tests in ``dv/tests/test_checker_cases.py`` drive two cases that the
specification allows and the checkers must accept, and they check the outcome
at the ports. You run them with ``-k checker_cases``. The link-down case also
runs on the large build.

=========================================  =========================================
Test                                       Stimulus and checks
=========================================  =========================================
``test_link_down_withdraws_waiting_beat``  16 MWrs of 64 DWs with AWREADY and WREADY
                                           low until a beat waits at ``rx_ready``
                                           low, the beat withdrawn in the first
                                           cycle with ``link_up`` low, containment
                                           with the link-down bit, only bytes of
                                           MWrs received before the fall in host
                                           memory, every issued DMA write finished,
                                           DRAINED, release, and 4 later MWrs
                                           written whole
``test_trigger_after_config_write_beat``   a configuration write that the device
                                           does not answer, its W beat released
                                           from 4 cycles before to 4 cycles after
                                           the start of a TRIGGER write, in SLVERR
                                           and in all-ones mode, one B per write
                                           with the error response, and in each
                                           mode a round with the W beat in the
                                           cycle before the access phase
=========================================  =========================================

Corner cases and meeting points
-------------------------------

Most tests in ``dv/tests/test_corner.py`` place two events a set number of
cycles apart and sweep that distance, so that the cycle in which they meet
is among the cases. These tests log the distances that they reached and fail
if the meeting cycle was missed. The others drive one corner case directly.
You run them on the small build with ``-k test_corner``. Expected values come
from the reference models, the device model and the ``Tlp`` encoder of
cocotbext-pcie.

====================================  ======================================================
Test                                  Stimulus and checks
====================================  ======================================================
``test_partial_strobe_doorbell``      doorbell writes whose strobes leave out doorbell
                                      bytes or add a pad byte, between two full-cover
                                      rings, are never superseded and supersede nothing,
                                      and a later line can supersede again
``test_link_down_combined_line``      ``link_up`` falls in mid-MWr while the MWr carries a
                                      line merged from eight writes, or four such lines
                                      and a barrier, the waiting beat ends with
                                      ``tx_eop`` and ``tx_nullify``, the barrier gets the
                                      error response, CREDIT_P_USED is zero after the
                                      retrain, and later writes stay within the
                                      partner's finite credits
``test_completion_at_timeout``        one read without completion on each tag index,
                                      timed out within the reporting window and with the
                                      tags examined in index order, then the first beat of
                                      the final completion, or of the first of three,
                                      aimed from 6 cycles before to 4 cycles after its
                                      request's timeout cycle and reaching every cycle
                                      from 4 before to 2 after, applied in or before that
                                      cycle and unexpected after it, with the R response,
                                      one answer, both counts against the error model and
                                      the cycle in which the timeout is taken, and a final
                                      completion 1 to 3 cycles after the timeout cycle
                                      judged by the checks while the tag still waits and
                                      refused at its header after that
``test_poison_second_checked``        the second of three completions poisoned, the
                                      request still holds its tag, ERR_LOG holds the
                                      poisoned header, and a third completion with a wrong
                                      byte count is reported as unexpected
``test_tag_exhaustion_posted_pass``   all 64 tags held with reads queued behind them
                                      while writes, barriers and doorbell rings on both
                                      ports are answered and sent, and reads issued after
                                      their B observe them
``test_doorbell_read_same_cycle``     a ring and a read of its line from two cycles ahead
                                      to twelve cycles behind, the read returning the old
                                      value or the ring and a ring that the read saw never
                                      being superseded
``test_supersede_at_deadline``        a second ring swept across the first ring's deadline,
                                      then a doorbell rung every one to four cycles, with
                                      every value or a later one started within
                                      ``WCB_HOLD`` + 32 cycles of its W beat
``test_completion_shares_beat``       an inbound MWr or MSI-X write that ends in the beat
                                      where a host read's completion starts, the R data
                                      waiting for the BRESP or for ``msi_ready``
``test_completion_at_trigger``        ``link_up`` falls from 3 cycles before to 14 cycles
                                      after the completion's last beat, with one answer,
                                      OKAY only on beats before the trigger and no
                                      unexpected completion
``test_credit_update_at_nullify``     a posted credit update from 2 cycles before to 2
                                      cycles after a nullified end, CREDIT_P_USED and
                                      CREDIT_P_LIMIT matching the device model
``test_error_at_register_clear``      a link-down error from 4 cycles before to 4 cycles
                                      after the access phase of an ERR_STATUS W1C, an
                                      ERR_LOG clear or an ERR_COUNT14 write, which keeps
                                      an error of its own cycle or later and removes an
                                      earlier one
``test_errors_in_one_cycle``          an ERR_COR message whose last beat falls from 3
                                      cycles before to 3 cycles after a link-down
                                      trigger, the log holding the lower code in the
                                      shared cycle and the first error otherwise
``test_write_at_trigger``             a host write whose AW handshake falls from 14
                                      cycles before to 7 cycles after a link-down
                                      trigger, answered with the error response from the
                                      third cycle on and never reaching the device
====================================  ======================================================

Some bounds allow for latencies that the specification leaves open. A write
beat can take 8 cycles to reach the buffer, so a second ring within 8 cycles
of the first ring's deadline may or may not supersede it.

A line that a multi-beat write holds can pass its deadline by more than the
2^16 cycles that the sign of the 17-bit cycle difference can show. The unit
test ``test_deadline_past_range`` in ``dv/unit/wcb`` holds the last beat of a
two-beat write until 16 cycles past that range, with a hold limit of 256. It
checks that the line is committed within 8 cycles of the last beat, that a new
write to the line opens a line of its own, and that a second ring of a
doorbell in the held line leaves both values to be sent. It runs on both unit
builds at the production width, where the testbench lets the simulator run the
stall without a callback per cycle, and on an 8-line build with a 10-bit cycle
count (``short_time``), where the stall is 784 cycles. On the design before
the reached flags were made to hold, every one of these checks failed and
``a_wcb_hold_late`` stopped the ``short_time`` run soon after the last beat.

``test_completion_at_timeout`` takes each request's timeout cycle from an
earlier read on the same tag index that got no completion. Every MRd of the
test is sent at a multiple of 256 cycles by holding ``tx_ready``, so the tag
examinations and the microsecond ticks stand in the same phase for both reads.
The timeout cycle of that earlier read is the cycle before its error cycle,
and the testbench sees ``err_irq`` rise 4 cycles after an error cycle, which
the test confirms on a repeated completion whose error cycle is its first
beat. Where
no completion holds the timeout back, the test checks that it is taken in the
predicted cycle. A non-final completion that holds it back must see it taken a
multiple of 64 cycles later, and one that the checks can have judged by the
timeout cycle may also see it taken on time.

Leftover completions
--------------------

The tests in ``dv/tests/test_leftover_completion.py`` answer a 32-byte read
with its final CplD twice while 63 reads hold every other tag, so that the
freed index goes to the next read at once. The copy is the original ``Tlp``
with the old read's tag, and every other read is answered with the tag that
the device saw on the transmit stream, so the tests hold for any generation
that the new read is given. The device changes the old read's bytes once it
has taken them, so stale data is seen at the same address too. The new read
is at the same address, at another address with the same bits 6:0 (the copy
passes its checks), or at another address with other bits 6:0 (the copy
fails them). You run them on the small build with ``-k leftover``.

=========================================  ==============================================
Test                                       Stimulus and checks
=========================================  ==============================================
``test_leftover_completion``               the copy 0, 1, 2, 4 and 8 idle cycles after
                                           the original, with both reads OKAY with their
                                           own data in one R beat each, the counts,
                                           status and log against the error model (one
                                           unexpected completion logged with the copy's
                                           header, no timeout), the new read on the old
                                           read's index with TAG_STATUS at 64, and
                                           TAG_STATUS 0 at the end
``test_leftover_completion_at_timeout``    the same with the first beat of the new
                                           read's CplD in its timeout cycle, so that only
                                           the hold keeps the read alive
``test_leftover_completion_before_send``   the copy received after the new MRd is offered
                                           and before it is sent, the MRd held by
                                           ``tx_ready``, with the new read's CplD early or
                                           in its timeout cycle
=========================================  ==============================================

The timeout cases run with ``TICK_PRESCALE`` 1 and ``CPL_TIMEOUT`` 1200, so
the timeout cycle follows from the send cycle and the examination phase of the
tag index alone. The phase is taken from one read without completion, and a
second one, sent so that its timeout cycle falls 32 cycles after the
(``CPL_TIMEOUT`` + 1)th tick, must time out in the predicted cycle. Every new
read of these cases is sent the same way, so the prediction has a margin of
32 cycles on either side. A case of the first two tests is run again, up to
three times, until the copy has the idle cycles asked for and the CplD has its
first beat in the timeout cycle.

Tag rests
---------

The tests in ``dv/tests/test_tag_rest.py`` time out a read whose CplD the
device holds back and follow its tag index through the rest that the
specification gives it. They reuse the leftover bench with ``TICK_PRESCALE``
1 and ``CPL_TIMEOUT`` 1504, so the examination phase and the ``err_irq`` lag
come from the same calibration, and the rest ends at the examination 1536
cycles after the timeout cycle. The rest is long enough for the stream of
reads and the hold of every other index in
``test_late_completion_after_timeout`` to fit in it. Every read is 32 bytes
at the same bits 6:0, so a CplD of one read passes the checks of any other,
and the expected data is what the device returned for the read's own MRd.
You run them on the small build with ``-k tag_rest``.

========================================  ==============================================
Test                                      Stimulus and checks
========================================  ==============================================
``test_late_completion_after_timeout``    264 reads at the host's full rate after the
                                          timeout, the 256th held back 96 cycles while
                                          the timed-out read's CplD is sent, every read
                                          OKAY with its own data in one R beat, one
                                          unexpected completion logged with the late
                                          CplD's header, no MRd on the index before the
                                          third cycle after the rest ends, and a read
                                          waiting behind 63 reads held from within the
                                          rest sent on it within 16 cycles of that
``test_rest_keeps_tag_status_and_drain``  TAG_STATUS 0 with the resting index freed and
                                          63 with every other index held, a read waiting
                                          instead of taking the index, DRAINED within 64
                                          cycles of a trigger with only the resting index
                                          left, and index order from 0 after the release
``test_rest_ends_in_containment``         four reads queued behind 63 held ones, given
                                          every tag in containment with RREADY low
                                          (TAG_STATUS 64), all answered with the error
                                          response
``test_no_rest_after_containment``        four reads failed by containment, index order
                                          from 0 after the release with the next
                                          generation on each failed index, and a CplD of
                                          a failed read sent after the release counted
                                          unexpected with no read taking its data
``test_rest_ends_before_free``            a 256-byte read timed out with RREADY low
                                          until after its rest, TAG_STATUS 1 in the rest
                                          and after it, and the index given 64th in a
                                          burst of 64 reads once its error beats are taken
========================================  ==============================================

The 16-cycle allowance from the join to the MRd is the testbench's, because
the specification does not give the latency from a tag to its request on the
transmit stream.

Shared beats at containment
---------------------------

The tests in ``dv/tests/test_contain_overlap.py`` send two TLPs of 32
payload DWs on port 0. The first starts at DW0 and ends at DW2 of its fifth
beat, and the second starts at DW4 of that shared beat. A CplD answers a host
read whose MRd the test takes from the transmit stream, and in the CplD pair
(Case A) the two completions answer one 256-byte read with byte counts 256
and 128. The test drives the receive stream, ``link_up`` and the APB write of
``CONTAIN_CTRL.TRIGGER`` itself, so that the trigger cycle (the first cycle
with ``link_up`` sampled low, or the access phase of the write) falls a set
number of cycles after the cycle in which the shared beat is taken. No beat is
offered once ``link_up`` is low, while after a software trigger the rest of
the second TLP follows. You run them with ``-k contain_overlap``.

Every round checks the following:

- the beats up to the trigger are taken in the planned cycles with
  ``rx_ready`` high (later beats may wait);
- DRAINED is read within 64 cycles of the trigger, or of the end of the
  pause, and TAG_STATUS is 0 then;
- every AW on the DMA master matches the inbound model's write for one of the
  MWrs (containment may leave a write out), gets exactly AWLEN + 1 W beats
  with WLAST on the last, and every W beat offered up to the trigger cycle
  carries the model's strobes and bytes, while every later one has zero
  strobes;
- the DMA memory around both MWrs holds only the bytes of those strobed beats;
- the host read gets its beats once, each with the error response (SLVERR, or
  OKAY with all-ones data), except that beats of a read whose CplD ended
  before containment may return its data ahead of every error beat, at most
  two of them after the trigger cycle;
- ARM then RELEASE releases the port, and a host read checked by the read
  model and a DMA write checked by the inbound model then complete with
  ERR_STATUS 0 and the port not contained.

A round whose port cannot be released resets the block, so that the rounds
after it still run. Note that the cocotbext-axi ``AxiRam`` checks WLAST
itself, so a burst whose WLAST is missing ends the test in that round.

====================================  ==============================================
Test                                  Stimulus
====================================  ==============================================
``test_case_a_link_down``             two CplDs of one read, ``link_up`` low in the
                                      cycle after the shared beat
``test_case_a_software_trigger``      the same with the TRIGGER write
``test_case_b_link_down``             two 32-DW MWrs, ``link_up`` low in the cycle
                                      after the shared beat
``test_case_b_software_trigger``      the same with the TRIGGER write
``test_sweep_cpld_cpld``              20 rounds, both triggers at offsets -1 to +3
                                      from the shared beat, with and without the
                                      DMA W channel and the host R channel paused
                                      until 40 cycles after the trigger, every
                                      second round with ``ERR_ALL_ONES`` set
``test_sweep_mwr_mwr``                the same for two MWrs
``test_sweep_mwr_cpld``               the same for an MWr and a CplD
``test_sweep_cpld_mwr``               the same for a CplD and an MWr
====================================  ==============================================

The four Case tests also run on the large build.

Zero-length reads
-----------------

The tests in ``dv/tests/test_zero_length_read.py`` send eight 64-DW MRds and
then a zero-length MRd (Length 1, First BE and Last BE 0000), one round for
each DW lane of its 32-byte block. The completions of the long reads are
checked against the inbound model. The zero-length CplD is compared whole
with the TLP that cocotbext-pcie's ``Tlp`` encodes for one DW of zero data,
byte count 1 and the lower address of the DW, whose bits 1:0 are 00.
``test_zero_length_upper_half`` covers lanes 4 to 7 and
``test_zero_length_lower_half`` lanes 0 to 3, on both builds.

Short completions
-----------------

The tests in ``dv/tests/test_short_cpld.py`` run with ``ERR_TRIGGER`` at
0x6032, so a malformed TLP does not contain the port. Each case issues a
256-byte host read, which goes out as one MRd, and the bench answers it by
hand. One of its CplDs keeps its header but has ``rx_eop`` after 5, 13, 21,
... payload DWs, up to 61 and below its Length. It starts at DW0 or DW4 and
is followed at once by a 32-DW MWr and then by the full, correct copy of the
same CplD. CplDs after the cut one are sent 200 cycles later. You run the
tests on both builds with ``-k short_cpld``.

==============================  ===============================================
Test                            CplDs of the read (DWs), the cut one in bold
==============================  ===============================================
``test_short_final_cpld``       **64**
``test_short_first_of_two``     **48**, 16
``test_short_middle_of_three``  16, **32**, 16
==============================  ===============================================

A case passes with either of the two outcomes below, and every case of a
test whose cut CplD runs past its first beat must show the same one. A cut
CplD that ends in its first beat must be dropped, because its DW count is
checked in that beat.

=====================================  ==========================================
Outcome                                Checks
=====================================  ==========================================
cut CplD dropped unapplied             8 R beats, OKAY, with the device's bytes,
                                       after the last CplD was sent, and no
                                       unexpected completion
request failed                         8 R beats of SLVERR with zero data, and
                                       one unexpected completion (the copy). When
                                       the error beats come before the CplDs after
                                       the cut, each of those counts as well.
=====================================  ==========================================

In both outcomes ``ERR_STATUS`` holds only the malformed bit and the
unexpected-completion bit where one is expected, ``ERR_COUNT0`` is 1 and
every other counter but ``ERR_COUNT7`` is 0. ``ERR_LOG`` holds code 0 with
HAS_HEADER and the cut CplD's header in HDR0 to HDR2. The port is not
contained, ``TAG_STATUS`` is 0 and the MWr is written in full on the DMA
master. The timeout runs at 250 ticks of 8 cycles, so a read that nothing
ends fails its case by timeout rather than hanging the test.

Long completions
----------------

The tests in ``dv/tests/test_long_cpld.py`` issue two 64-byte host reads on
port 0 for each case, the first at offset 0xC0 of its 256-byte range, and the
bench answers both by hand. The first read's only CplD (Length 16, byte count
64) has ``rx_eop`` after 2 or 9 random DWs that follow its payload. It starts at
DW0 or DW4 and is followed at once by a 32-DW MWr and then by the other read's
whole CplD, so the MWr starts in the long CplD's last beat in two of the four
shapes and in the next beat in the other two. You run the tests on both builds
with ``-k long_cpld``.

===================================  ===============  ========================================
Test                                 ``ERR_TRIGGER``  Cases
===================================  ===============  ========================================
``test_long_cpld_masked``            0x6032           2 and 9 extra DWs, each at DW0 and DW4
``test_long_cpld_contains``          0x6033           the same four
``test_long_cpld_end_held``          0x6033           9 extra DWs at DW0, with the last beat
                                                      and everything after it held back until
                                                      the first read is answered
``test_long_cpld_nine_past_at_dw0``  0x6032           9 extra DWs at DW0, on the large build
                                                      only
===================================  ===============  ========================================

The outcome of the long CplD comes from ``completion_outcome`` in
``dv/model/odr_inbound_model.py``, the error counters, status and log from
``ErrorModel`` with the malformed error at the long CplD's last beat, and the
MWr's bytes from ``InboundModel``. With the malformed error masked, both
reads must return the device's bytes with OKAY, the MWr must be written in
full, ``ERR_COUNT0`` must be 1 and every other counter 0, ``ERR_LOG`` must
hold code 0 with the long CplD's header, and the port must end uncontained
with ``TAG_STATUS`` 0. With the reset mask the port is contained from the
cycle after that last beat. Both reads must then get SLVERR, the MWr must
leave the DMA memory unchanged and the counters and log must be the same, and
the port is released before the next case. A read answered before the last
beat must return the device's bytes with OKAY, and ``test_long_cpld_end_held``
requires its read to be answered so.

Read return stream
------------------

``test_read_stream_random`` in ``dv/tests/test_read_stream.py`` holds
``s_axi_rready`` high and sends 480 host reads of 2 to 8 beats of 32 bytes,
each inside one 256-byte segment, on 16 IDs and both ports, in batches of 48.
The devices answer after 0 to 60 cycles, out of order and split at the RCB,
with no idle cycles on the receive streams, so R beats leave while CplDs of
other segments arrive. Every R beat is checked against the device's data and
the per-ID order by the read model. The test fails when a read leaves a cycle
empty between two of its beats, because the first beat shows that its segment
was released. It also fails if ``s_axi_rready`` falls or if no R beat after
the first of its read met a receive beat. The test runs once per fixed seed
on both builds (``-k read_stream``).

Design review cases
-------------------

The tests in ``dv/tests/test_review_cases.py`` turn rows R54, R55, R60 to R62
and R65 of ``doc/design_review.rst`` into top-level cases on port 0, and you
run them on both builds with ``-k review_cases``. Except in
``test_read_at_release``, the bench answers every MRd by hand, so each CplD,
cut or whole, is built from the request with cocotbext-pcie's ``Tlp``. A cut
CplD keeps its header and ends after 5 payload DWs, starting at DW4 so that
it runs into a second beat. A fence is made by holding the B channel of the
port's DMA master and sending an 8-DW MWr ahead of the completions. Every
read's R beats are compared with the device's bytes or the error response.

======================================  =====  =============================================
Test                                    Row    Stimulus and expected outcome
======================================  =====  =============================================
``test_cut_copy_after_end``             R54    a 64-byte read ended by its whole CplD waits
                                               for its fence, and a cut copy arrives 64
                                               cycles later. OKAY with the device's bytes,
                                               ``ERR_COUNT0`` and ``ERR_COUNT7`` at 1
``test_cut_copy_in_shared_beat``        R54    the same, with the copy starting at DW4 of
                                               the whole CplD's last beat, 2 cycles after
                                               its first beat
``test_cut_cpld_fails_check``           R54    the first CplD of a 128-byte read is cut and
                                               has byte count 124, then both CplDs come
                                               whole. OKAY with the device's bytes, both
                                               counters at 1
``test_trigger_set_at_cut_end``         R55    ``ERR_TRIGGER`` written from 0x6032 to 0x6033
                                               with its access phase 2 and 1 cycles before,
                                               in and 1 cycle after the last beat of a cut
                                               final CplD. The error response, never OKAY,
                                               and ``ERR_COUNT0`` at 1
``test_trigger_cleared_at_cut_end``     R55    the same from 0x6033 to 0x6032
``test_single_beats_beside_cplds``      R60    16 one-beat reads on 16 IDs released by the
                                               fence while the CplDs of eight 256-byte reads
                                               arrive at line rate. One R beat per cycle
``test_segments_beside_short_cplds``    R61    eight 256-byte segments released while the
                                               32-byte CplDs of 48 4-byte reads arrive at
                                               line rate. One R beat per cycle
``test_segments_beside_32_byte_cplds``  R62    eight 256-byte segments released while 40
                                               32-byte CplDs arrive at line rate. One R beat
                                               per cycle
``test_read_at_release``                R65    a 64-byte read of ID 3 whose AR is accepted
                                               3, 2, 1 and 0 cycles before a release takes
                                               effect. One answer, the error response at 3
                                               and the device's bytes at 0, and later reads
                                               of ID 3 on both ports answered
======================================  =====  =============================================

The R54 cases also check that the port stays uncontained and that
``TAG_STATUS`` returns to 0, and the two cut-copy cases check that the read
is not answered while the fence waits. The R55 and R65 cases aim the register write or the AR from the offset that the
previous attempt reached and fail if any offset is not reached in 6
attempts. They log at each offset whether the port was contained or the
request failed, or whether the read was forwarded. A contained port is
released before the next attempt.

The R rate cases release the fence in the cycle in which the other CplDs
start, and they count the empty R cycles from the first to the last beat of
the released reads, telling those inside a read from those between reads.
They also fail if ``s_axi_rready`` falls, if no receive beat was taken in
that span or if an error is counted. A missed figure is raised last, as
``TargetMissed``. The figures are the same on both builds.

===================================  ===========  ==============================
Case                                 Target       Measured
===================================  ===========  ==============================
16 one-beat reads beside 256-byte    16 cycles    27 cycles, 11 empty cycles
CplDs                                             between reads
64 beats of 256-byte segments        64 cycles    87 cycles, 23 empty cycles at
beside CplDs of 4-byte reads                      6 of 7 segment boundaries
64 beats of 256-byte segments        64 cycles    83 cycles, 19 empty cycles at
beside 32-byte CplDs                              5 of 7 segment boundaries
===================================  ===========  ==============================

Read return chains
------------------

The tests in ``dv/tests/test_read_chain.py`` check how the read return
chains the segments of one ID and shares the R channel among IDs. Every case
runs at seeds 20240607, 11 and 12 on the small build and at seed 20240607 on
the large build (``-k read_chain``). Every R
beat is checked against the device's data and the per-ID order by the read
model. ``ReadReturnWatch`` in ``dv/model/odr_model.py`` also fails a test in
any cycle in which ``s_axi_rready`` is high, no R beat is taken, and the next
segment of some ID had its final completion taken 64 or more cycles earlier.
The specification gives no time from the receive stream to the release of a
segment, so the 64 cycles are a margin of the testbench.
``test_chain_backlog`` and ``test_chain_head_last`` wait 100 cycles after the
last completion of a group before they expect its beats without a gap.

=============================  ==============================================  ================================
Test                           Stimulus                                        Checks and coverage
=============================  ==============================================  ================================
``test_chain_backlog``         24 rounds with ``s_axi_rready`` low, each of    the first R beat in the first
                               2 to 8 reads of one ID (4 IDs of 2 to 7 reads   cycle of ``s_axi_rready`` high,
                               in every fourth round), all answered before     then one beat per cycle to the
                               ``s_axi_rready`` rises. The reads are of one    last. At least 24 segments of
                               beat, two beats in one segment, or two beats    one ID taken in the cycle after
                               on each side of a 256-byte boundary.            the previous one, for each shape
``test_chain_head_last``       24 rounds of 3 to 8 reads of one ID with        no beat ahead of the held read,
                               ``s_axi_rready`` high. The head, and in half    then no gap from it to the next
                               the rounds one later read, is held while the    held read, except before its
                               others are answered newest first or shuffled.   own segments. At least 20 held
                               Each held read is answered in turn.             reads returned with later reads
                                                                               released before them
``test_chain_join_at_head``    40 bursts of 2 to 8 reads of one ID, 0 to 8     every one of the 27 meeting
                               cycles apart, then groups aimed so that a new   bins seen at least 3 times
                               AR comes 0 to 8 cycles before the last beat of
                               a segment with 1, 2, or 3 or more segments of
                               its ID ahead of it
``test_chain_all_ids``         2,000 reads of up to 192 bytes (8 beats below   all 16 IDs used, at least 200
                               a size of 32 bytes) on all 16 IDs and           reads across a segment boundary,
                               every port, ``s_axi_rready`` low in about a     and ``s_axi_rready`` low in
                               fifth of the cycles, completions out of order   some cycles
                               and split at the RCB
=============================  ==============================================  ================================

The cycle in which a new segment joins its ID's list and the cycle in which
the head leaves it are inside the block. ``test_chain_join_at_head``
therefore counts meetings at the ports. A meeting is an AR that comes 0 to 8
cycles before the last R beat of a segment of the same ID, and it is binned
by that offset and by the number of the ID's segments ahead of the new read
at that beat, the ending one included. Because every offset from 0 to 8 is
reached at every depth, a join in the cycle of a leave is reached for any
latency of up to 8 cycles from the AR handshake to the join plus from the
leave to the last R beat. A depth of one
needs the new AR about one read latency after the previous AR of its ID, so
the aimed groups take the latency of the previous group's head as their aim.

When the watch finds a gap, the log gives every ID that was waiting with its
release cycle, the next R beat, and the last 12 cycles of the R channel with
the IDs of the R and AR handshakes.

Reassembly writes
-----------------

The tests in ``dv/tests/test_reassembly_write.py`` place CplDs on the receive
stream back to back, so that writes into the reassembly buffer follow each
other in consecutive cycles, while ``s_axi_rready`` is held high. In every
test but ``test_reads_in_flight`` the bench takes each MRd from the device and
builds its CplDs with cocotbext-pcie's ``Tlp``, with the byte count still to
be returned and the lower address of the first byte, and queues them with no
idle cycle between them. The read model checks the data and response of every
R beat against the device's memory, and a test fails if ``s_axi_rready``
falls. The runner lists each test at the seeds 20240607, 11 and 12 on the small
build and at seed 20240607 on the large build, and you run them with
``-k reassembly_write``.

================================  ==============================================
Test                              Stimulus and checks
================================  ==============================================
``test_split_at_every_boundary``  reads from every DW of the first RCB block to
                                  the end of the segment, and from seven odd
                                  bytes to a random beat of 1, 4 or 32 bytes,
                                  each answered once for every non-empty subset
                                  of its RCB boundaries, at an RCB of 64 and of
                                  128 bytes, four reads to a batch
``test_final_cpld_read_out``      96 reads whose last DW is each DW of its
                                  32-byte block, as a 1-DW read of byte beats,
                                  the block alone, two blocks, or a final CplD
                                  after an RCB split, with the final CplD at
                                  DW0, DW4 or in a shared beat, sent right
                                  after a non-final CplD of a second read and
                                  right before a CplD of a third
``test_reads_in_flight``          1,000 reads of 1 to 256 bytes, a tenth of them
                                  whole segments, on 16 IDs and both ports with
                                  32 in flight, answered by the devices out of
                                  order and split at random RCB boundaries, with
                                  0 to 3 idle cycles before every TLP start and
                                  MWr, MRd, ERR_COR and vendor messages mixed in
``test_short_cpld_before_good``   a 256-byte read answered in CplDs of 256,
                                  128 + 128 or 64 + 128 + 64 bytes, one of them
                                  cut at DW0 or DW4 just past its first beat,
                                  at two random DWs and one DW short of its
                                  Length, followed at once by a CplD of another
                                  read for the same offsets of its segment
================================  ==============================================

``test_final_cpld_read_out`` logs the cycles from the end beat of each final
CplD to the first R beat of its read. ``test_reads_in_flight`` runs at an RCB
of 128 bytes at odd seeds. It also checks every MWr on the DMA master, the
data of the CplDs that answer the MRds, ``ERR_STATUS`` against the message
bits alone and ``TAG_STATUS`` at 0, and it fails if no CplD of 1 DW or of
64 DWs was sent. ``test_short_cpld_before_good`` runs with ``ERR_TRIGGER`` at
0x6032. Every beat of the cut read must be SLVERR with zero data, the other
read must be exact, ``ERR_STATUS`` must hold the malformed bit alone after
each case, and the port must stay open.

Error counting and logging
--------------------------

The tests in ``dv/tests/test_error_counts.py`` compare ``ERR_STATUS``, every
``ERR_COUNT``, ``ERR_LOG`` and ``CONTAINED`` with the error model in
``dv/model/odr_error_model.py``. Each test reports an error to the model with
the cycle that the specification names (the last receive beat, the handshake
of the error response, the access phase of the TRIGGER write), and the model
applies the rules of the "Errors" and "Containment" sections. You run them on
the small build with ``-k test_error_counts``.

=================================================  =========================================
Test                                               Stimulus and checks
=================================================  =========================================
``test_shared_beat_same_code``                     two TLPs of one beat with the same error
                                                   code (malformed, ERR_COR, unexpected
                                                   completion, poisoned MWr, unsupported
                                                   request), counted twice, the older logged
``test_axi_errors_one_cycle``                      a BRESP and an RRESP error on the DMA
                                                   master in one cycle, counted twice
``test_completion_error_before_software_trigger``  each of the five completion errors ending
                                                   1 to 5 cycles before a TRIGGER write,
                                                   counted and logged
``test_completion_error_before_fatal_message``     the same before an ERR_FATAL message
``test_check_error_before_software_trigger``       a completion that only the checks can
                                                   fail (byte count 4 too high, a duplicate
                                                   after the final completion, a first beat
                                                   in the cycle in which the read's timeout
                                                   is taken) with a TRIGGER
                                                   write 1 to 4 cycles after its first beat,
                                                   counted and flagged, with the check and
                                                   timeout cycles taken from ``err_irq``
``test_check_error_log_order``                     a CplD with its byte count 4 too high and
                                                   a malformed MWr ending 2 to 8 cycles after
                                                   its first beat, the log against the model
``test_check_error_report_delay``                  the same CplD containing the port amid
                                                   256-byte MWrs, with no W beat strobed
                                                   after the check cycle that ``err_irq``
                                                   implies
``test_split_completion_at_software_trigger``      a read answered by two 64-byte CplDs,
                                                   with a TRIGGER write 4 cycles before to
                                                   4 cycles after the second one's first
                                                   beat, counted against the model
``test_release_after_trigger_on_long_completion``  a 9-beat CplD with ARM and RELEASE
                                                   written right after a TRIGGER 0 to 4
                                                   cycles after its first beat, never
                                                   judged against the released tags
``test_drained_after_long_completion_judged``      the same CplD and TRIGGER with DRAINED
                                                   polled, never set before the checks can
                                                   have judged the CplD
``test_link_down_mid_completion``                  a CplD and an MWr cut by a link down, then
                                                   one MWr after a release and one while
                                                   contained, with no error for either
``test_software_trigger_visibility``               status, count and CONTAINED at the next
                                                   APB access, the log from the second
``test_triggers_while_contained``                  a second TRIGGER write and a link down
                                                   while contained, counted, and logged
                                                   once the log is cleared
``test_tlp_errors_while_contained``                an ERR_FATAL message and a malformed MWr
                                                   received while contained, counted
``test_link_down_counting``                        no error for a link low out of reset, and
                                                   one for every later fall
``test_class_changes_nothing``                     containment by ERR_TRIGGER alone with
                                                   ERR_CLASS inverted
``test_stall_limit_zero``                          no stall error with STALL_TIMEOUT 0, and
                                                   one for the same stall with a limit
``test_completion_timeout_zero``                   CPL_TIMEOUT 0 fails each read at the first
                                                   tick after its MRd
``test_error_backlog``                             16 malformed or 16 poisoned MWrs in
                                                   consecutive shared beats, each counted
``test_error_backlog_alternating``                 the same with DW-count and header faults
                                                   in turn
``test_poisoned_completion_and_write``             a poisoned CplD ending 1 or 2 cycles
                                                   before a poisoned MWr, both counted, the
                                                   CplD logged
=================================================  =========================================

The release sequence has its own tests in ``dv/tests/test_release.py``.
``test_release_register_rules`` checks that ARM is taken only while the port
is contained, that a write with ARM and RELEASE is judged on ARMED before it,
that every RELEASE clears ARMED, that a RELEASE with the link down or with a
DMA read owed is ignored, and that a TRIGGER in the RELEASE write keeps the
port contained. ``test_trigger_around_release`` sweeps an ERR_FATAL message
from 3 cycles before to 4 cycles after the RELEASE write and expects the port
to stay contained from the cycle of the write on.
``test_tag_order_after_release`` checks that MRd tags run in index order after
reset and again from index 0 after a release, and that only the indices that
containment failed have a new generation. ``test_link_down_around_release``
drops ``link_up`` 1 to 4 cycles after the RELEASE write and expects the port
contained in every case. The same file holds the tests of short link drops on
a busy transmit stream, which are described under "Link drops on a busy
stream".

Inbound edge cases are in ``dv/tests/test_inbound_edges.py``, with expected
completions from ``dma_completions`` of the inbound model.

=====================================  ==========================================
Test                                   Stimulus and checks
=====================================  ==========================================
``test_np_pairs_in_shared_beats``      8 MRds with 4-DW headers and digests in
                                       consecutive shared beats, one
                                       ``rx_np_release`` and the right CplDs each
``test_msix_pairs_in_shared_beats``    8 MSI-X writes with digests in shared
                                       beats, offered in order with their
                                       addresses and data
``test_rresp_error_completion``        an RRESP error on the first, a middle or
                                       a later AXI read of an MRd, normal CplDs
                                       below the failing beat and one CA Cpl
                                       with the remaining byte count
``test_np_release_across_link_down``   no ``rx_np_release`` for MRds queued
                                       when ``link_up`` fell, one for each MRd
                                       after the release
``test_beat_outside_tlp``              two beats without ``rx_sop`` outside any
                                       TLP are ignored
``test_dma_writes_outstanding``        16 DMA writes issued with the BRESPs held,
                                       and a DMA read and an MSI-X write behind
                                       them wait for the last BRESP
``test_dma_reads_outstanding``         64 DMA reads issued with R held, then 70
                                       MRds answered in order
=====================================  ==========================================

``dv/tests/test_host_edges.py`` checks that a doorbell rung again after its
line has left supersedes nothing (``test_ring_after_line_left``), that writes
beyond a full ring wait while the posted credits are withheld and all arrive
in order afterwards (``test_ring_fill_with_credits_withheld``), and that AWs
of several IDs accepted back to back with W held are all answered
(``test_aw_burst_with_w_held``), each against the downstream model.

``test_completion_error_start_bound`` in ``dv/tests/test_contain.py`` selects
each completion error in ``ERR_TRIGGER``, answers a host read with it while
posted writes stream, and logs the latest TLP start after the completion's
beat, which must be below 4 cycles. ``test_completion_error_dma_strobes``
does the same with inbound writes on the DMA master and checks that every W
beat first offered from the cycle after the completion's beat has zero
strobes.

Inbound order
-------------

The tests in ``dv/tests/test_inbound_order.py`` place a posted TLP and a
later TLP on the receive stream of port 0 a set number of beats apart and
check the order that the inbound rules require on the DMA master and at the
interrupt output. You run them with
``python3 -m pytest -n 2 dv/tests/test_runner_inbound_order.py``. The
receive driver of ``dv/tb/odr_order_watch.py`` can queue idle cycles between
beats, so that the second TLP starts in the beat where the first ends (DW4
of a shared beat), in the next beat or two beats later, at DW0 or DW4. The
order is taken at the first offer of the waiting transfer (``m_axi_arvalid``,
``msi_valid`` or ``s_axi_rvalid``), because a stalled ready would hide an
early offer at the handshake. An offer in the cycle of the BRESP handshake
or of the ``msi_ready`` handshake is accepted.

Every offset case runs once without stalls and once with each of these DMA
stall windows, counted from the cycle in which the case queues its TLPs. The
B window holds ``m_axi_bvalid`` low, because the block drives
``m_axi_bready``. When an MSI-X write leads the case, ``msi_ready`` is held
low from the start to the end of the B window.

=======  =====================================================
Profile  Cycles held low
=======  =====================================================
aw       AWREADY 0 to 47
w        WREADY 0 to 47
b        BVALID 0 to 63
ar       ARREADY 0 to 47
all      AWREADY 0 to 11, WREADY 4 to 27, BVALID 12 to 63,
         ARREADY 0 to 79
=======  =====================================================

=================================================  ==============================================
Test                                               Stimulus and checks
=================================================  ==============================================
``test_write_then_read_offsets``                   an MWr and an MRd of its bytes at every offset
                                                   and start, the AR offered no earlier than the
                                                   BRESP, the CplD carrying the written data, one
                                                   ``rx_np_release``
``test_write_then_msix_offsets``                   the same with an MSI-X write, offered no
                                                   earlier than the BRESP with its address and
                                                   data
``test_write_then_completion_offsets``             the same with the CplD of a host read, its R
                                                   data offered no earlier than the BRESP
``test_msix_then_read_offsets``                    an MSI-X write and an MRd, the AR offered no
                                                   earlier than the MSI-X acceptance
``test_msix_then_completion_offsets``              an MSI-X write and a host read's CplD, the R
                                                   data offered no earlier than the acceptance
``test_order_random_mix``                          30 bursts of MWr, MSI-X, MRd and CplD with
                                                   random starts, gaps and stall profiles, every
                                                   AR and R run checked at its offer against the
                                                   BRESPs and acceptances that it must follow
``test_entry_pairs_in_shared_beats``               every ordered pair of MWr, MSI-X, MRd, CfgWr0
                                                   and CplD in one shared beat, with and without
                                                   the B window, every fence checked at the offer
                                                   and one pulse per NP request
``test_np_queue_at_limit``                         ``RX_NP_DEPTH`` MRds and CfgRd0s taken with
                                                   ARREADY low, 24 MWrs written past the full
                                                   queue, 8 more MRds held by the link partner
                                                   for credits, then one completion run per
                                                   request in arrival order and one pulse each
``test_np_burst_within_credits``                   ``RX_NP_DEPTH`` MRds back to back with ARREADY
                                                   low, one per beat and then in 31 shared beats,
                                                   all taken with ``rx_ready`` high
``test_malformed_trigger_around_request``          a malformed TLP ending 3 cycles before to 4
                                                   cycles after an MRd that waits behind an MWr
                                                   with its BRESP held, the TLP being an MWr or
                                                   an MRd with a non-zero Last BE or an MRd of 9
                                                   DWs whose count shows at its second beat
``test_software_trigger_around_request``           a TRIGGER write landing 4 cycles before to 8
                                                   cycles after that MRd's last beat
``test_software_trigger_around_answered_request``  a TRIGGER write landing 4 cycles before to 30
                                                   cycles after the last beat of an MRd whose
                                                   BRESP is not held, so that the request is
                                                   dropped, read or answered, with no AR first
                                                   offered after the trigger cycle and no whole
                                                   CplD starting from the fourth cycle after it
``test_link_down_around_request``                  ``link_up`` sampled low 0 to 6 cycles after
                                                   that MRd's last beat
``test_short_link_down_around_request``            the same with ``link_up`` low for 1 or 2 cycles
                                                   only, so that the link is up again when the
                                                   pulses are counted
``test_short_link_down_behind_stalled_writes``     an MRd, or a malformed MRd, taken behind a
                                                   128-byte MWr with WREADY low, then ``link_up``
                                                   low for 1 or 2 cycles 1 to 3 cycles after its
                                                   last beat, with no pulse after the fall
``test_release_with_full_queue``                   ``RX_NP_DEPTH`` MRds queued behind a held AR,
                                                   a TRIGGER write, and ARM and RELEASE at the
                                                   first read that shows DRAINED, with one pulse
                                                   per queued request and the link partner's
                                                   credits whole after the release
``test_link_down_with_requests_offered``           ten one-beat MRds, malformed MRds and CfgRd0s
                                                   behind an MWr with its BRESP held, offered
                                                   through a ``link_up`` low of 1, 2 or 4 cycles
                                                   and, with W held, of 8, 14 or 20 cycles, as
                                                   many pulses after the fall as requests whose
                                                   first beat was taken after the rise, none
                                                   while ``link_up`` was low
``test_held_bresp_random``                         80 rounds of an MWr and then 8 to 24 MWr,
                                                   MSI-X, MRd and host read CplD in random order
                                                   with every BRESP held, each AR, MSI-X and R
                                                   run checked at its offer against the BRESPs
                                                   it must follow and bounded in time
=================================================  ==============================================

``test_held_bresp_random`` runs on both builds at the three fixed seeds and at
seeds 1, 2 and 3, on port ``seed % NUM_PORTS``. The DMA slave holds the B of
every write for its own random 0 to 200 cycles from the write's last W beat
and keeps the responses in order. Every AR, MSI-X offer and R run must be
offered within 64 cycles of the last event that it waits for, which is the
last beat of its own TLP, the BRESP of the last DMA write received before it,
the acceptance of the last MSI-X write received before it or the offer of the
item of its kind ahead of it. Every DMA write must leave within 64 cycles of
its MWr, the write ahead of it, the BRESP of the write 16 places ahead and the
acceptance of the last MSI-X write ahead of it. The last of these is needed
because the receive path keeps its order, and 1 to 3 writes of most runs left
66 to 185 cycles after the other events, behind MSI-X writes that waited for
their own fence. A round that does not end within the sum of these bounds
fails as a hang. In every run the first R beat of a host read whose CplD had
waited for a BRESP came 10 to 13 cycles after that BRESP on the small build
and 10 to 12 cycles after it on the large build. The MSI-X offers came 3 or
4 cycles and the ARs 2 to 21 cycles after their BRESP.

The containment tests run with the MRd sharing the write's last beat and in
a beat of its own. With the BRESP held they expect the port contained with
its ``ERR_STATUS`` bit, no AR for the MRd, no completion for it, no W beat
with strobes first offered after the trigger cycle, and every written byte
either old or new. After a trigger every NP request taken must give exactly one
pulse. After a fall no pulse may follow the fall cycle. A pulse in the first
cycle in which ``link_up`` is sampled low counts as given before the fall,
because the block drove it before it could see the fall. After each release
a fresh MWr and MRd must pass with one pulse.

A request beyond the advertised non-posted credits breaks a condition of
use, and the specification gives no outcome for it, so the link partner
model holds such a request until a pulse returns a credit. The logs show two
of the 32 queued requests leaving the queue, with a pulse each, while ARREADY
is low. The MRd behind a held BRESP gives its pulse 3 cycles after its last
beat on the main design and 4 cycles after it with the parser's hand-over
register, which also delays some AR offers and MSI-X acceptances by a cycle.

The tests were run on the main design and on the parser changes, which push
the NP, MSI-X and completion entries from a hand-over register, keep the port
from draining until containment has discarded the NP queue, and give no
pulse for requests that the receive register holds at a fall of ``link_up``.

===================  ======  ======  ============  =========================
Design               Passed  Failed  Known issues  Simulated cycles per test
===================  ======  ======  ============  =========================
main, before         15      1       2             603 to 31,266
parser changes       16      0       2             603 to 31,266
both fixes below     18      0       0             603 to 31,266
link state per beat  19      0       0             734 to 31,266
===================  ======  ======  ============  =========================

On the design before the parser changes ``test_release_with_full_queue``
fails in its first round. With 32 MRds queued behind a held AR, a TRIGGER
write and a release at the first DRAINED (the second status read), only 13
``rx_np_release`` pulses are given for the 32 requests, so the link partner
loses 19 credits. The parser changes pass it with 32 pulses.

The random mix counts once per seed (20240607, 11 and 12), and with the
hand-over register it also passed at seeds 1 to 10 (``ODR_SEEDS=1-10``).

Two tests failed on both of the first two designs and passed once their
faults were fixed. In ``test_software_trigger_around_answered_request`` a
TRIGGER write lands 5 cycles after the MRd's last beat, and the MRd's AR was
first offered in the cycle after the trigger cycle, so host memory was read
for a contained port. The read engine now drops an AR that was loaded in the
trigger cycle before it is offered, and ``a_rx_ar_contained`` checks that no
AR is first offered while the port is contained. In
``test_short_link_down_behind_stalled_writes`` a 128-byte MWr and a
malformed MRd (1 DW, Last BE 1111) are taken with WREADY low, and
``link_up`` is sampled low for one cycle 1 cycle after the MRd's last beat.
The dropped MRd gave an ``rx_np_release`` pulse when WREADY rose 40 cycles
later, because the parser took it in the low cycle and its drop pulse came
when ``link_up`` was high again. The parser now gives no drop pulse for a
beat taken while ``link_up`` is low, and the unit test
``test_np_malformed_taken_in_link_blip`` covers the same case.

``test_link_down_with_requests_offered`` breaks the condition of use that
no beat is presented while ``link_up`` is low, and counts the pulses that the
specification allows for the requests received after the rise. On the design
before the receive register carried the link state of each beat, it failed in
its first round on ``a_rx_np_release``. A malformed MRd taken in the one low
cycle was taken by the parser after the rise and gave a pulse, for which the
checker had counted no request. With the link state carried, it passes, and
its rounds take requests in the first low cycle, in later low cycles, in the
last low cycle and after the rise.

Long waits
----------

The tests in ``dv/tests/test_long_waits.py`` keep a request or a message of
port 0 waiting while a count that decides its release runs far past the value
it was compared with. You run them with
``python3 -m pytest -n 2 dv/tests/test_runner_long_waits.py``. The fence tests
send 33,000 one-DW MWrs (2^15 plus 232), each answered with its BRESP, after
the waiting item has passed its upstream fence, and then lift the hold. The
transmit tests withhold one credit type after a first TLP has spent its only
header credit, so that an MRd or a CplD waits after its earlier posted lines
have been sent, and 136 posted lines are sent past it before the credit
returns. Expected data comes from the device model, from
``dma_completions`` of the inbound model and from the bytes that the test
wrote. The specification gives no latency for a message after ``msi_ready``
rises or for a request after its credit returns, so those bounds are set by
the testbench.

==========================================  ===================================================
Test                                        Stimulus and checks
==========================================  ===================================================
``test_msix_after_fence_wrap``              an MSI-X write offered with ``msi_ready`` low
                                            through the later writes, ``msi_valid`` held until
                                            ``msi_ready`` and the write accepted within 4 cycles
``test_read_data_after_fence_wrap``         a host read's CplD received behind an MSI-X write
                                            held at ``msi_ready`` through the later writes, the
                                            R data no earlier than the acceptance and within 64
                                            cycles of it, with the device's data
``test_dma_read_after_fence_wrap``          a 4 KB MRd with AR ready held after 4 of its 16 AXI
                                            reads, all 16 issued within 256 cycles of AR ready
                                            returning and every CplD within 2,000 cycles
``test_msix_queue_after_fence_wrap``        a DMA write and three MSI-X writes behind it with
                                            ``msi_ready`` low, all three accepted in order with
                                            their addresses and data, the first within 4 cycles
                                            of ``msi_ready`` and each later one within 4 cycles
                                            of the one before
``test_queued_reads_after_fence_wrap``      a 512-byte MRd (two AXI reads) and a 256-byte MRd
                                            behind it with AR ready low from the start, all
                                            three AXI reads issued within 256 cycles of AR ready
                                            returning and the 12 CplDs in request order with the
                                            host memory's data within 2,000 cycles
``test_np_request_after_posted_wrap``       two lines written and then read by the host while
                                            the NP credits are withheld, 136 later lines sent
                                            past the waiting MRd, the MRd at the device within
                                            64 cycles of the credit return and after its two
                                            lines, and the read returning their bytes
``test_np_queue_full_after_posted_wrap``    eight 32-byte reads of four written lines behind
                                            a first read that spent the only NP header
                                            credit, more than the transmit NP queue holds,
                                            136 later lines sent past them with no MRd, and
                                            every read OKAY with its bytes within 3,000
                                            cycles of the credit return
``test_completion_after_posted_wrap``       two lines written ahead of a 256-byte MRd whose
                                            CplDs wait for completion credits, 136 later lines
                                            sent past them, the first CplD at the device within
                                            64 cycles of the credit return and after the two
                                            lines, and all four with the host memory's data
``test_line_held_past_deadline``            a doorbell line held by a 2-beat write whose second
                                            beat comes 70,000 cycles after the first, the line
                                            started within 32 cycles of that beat, its five DWs
                                            in write order and no supersede of the due value
``test_config_write_beside_read_stream``    a CfgWr0 completion received while 500 four-beat
                                            reads on both ports keep R busy, and its B given
                                            before the stream ends
``test_config_writes_in_completion_order``  two CfgWr0s whose completions return in the
                                            opposite order of their tags, and the B of the one
                                            completed first given first
==========================================  ===================================================

A read or a completion is sent only after every line that was in the buffer
when it committed the buffer, while posted TLPs never wait for the other
sources. The transmit tests therefore expect the 136 later lines ahead of the
waiting MRd or CplD and its two earlier lines before it. The host read's
lines had their B before its AR, so the read must return their bytes.

Every test was run on the design before the fence, drain and deadline fixes
(3a94dba) and on the design with them. The cycles are those that the runner
printed. ``test_np_queue_full_after_posted_wrap`` was added after these runs
and is not in the table.

==========================================  ==================  ==================
Test                                        With the fixes      Before the fixes
==========================================  ==================  ==================
``test_msix_after_fence_wrap``              passed, 37,508      passed, 37,508
``test_read_data_after_fence_wrap``         passed, 37,557      failed, 37,916
``test_dma_read_after_fence_wrap``          passed, 38,121      failed, 39,729
``test_msix_queue_after_fence_wrap``        passed, 37,519      failed, 37,818
``test_queued_reads_after_fence_wrap``      passed, 37,618      failed, 39,671
``test_np_request_after_posted_wrap``       passed, 1,018       failed, 1,341
``test_completion_after_posted_wrap``       passed, 1,158       failed, 3,101
``test_line_held_past_deadline``            passed, 70,621      failed, 70,560
``test_config_write_beside_read_stream``    passed, 2,154       passed, 2,154
``test_config_writes_in_completion_order``  passed, 433         passed, 433
==========================================  ==================  ==================

With the fixes the three queued MSI-X writes were accepted 2, 3 and 3 cycles
apart, the three AXI reads were issued within 5 cycles of AR ready returning,
and the MRd and the first CplD reached the device 5 cycles after their credit
returned. Before the fixes only the first MSI-X write was accepted within 400
cycles of ``msi_ready`` rising, only one of the three AXI reads was issued within 256
cycles of AR ready returning, and neither the MRd nor any CplD was sent after
the credit returned, so the host read was still waiting 400 cycles later and
no CplD arrived within 2,000 cycles.

``test_line_held_past_deadline`` was a listed known issue until the reached
flag was made to hold until its line opens again. Before that change its line
started 430 cycles after the second beat against a bound of 32, and the ring
after the deadline superseded the due value (``CNT_SUPERSEDE`` 1). It passes
on the current design.

Transmit credits
----------------

The tests in ``dv/tests/test_tx_credits.py`` keep port 0 at two points where
its credit state is easy to get wrong: non-posted requests held for NP
credits while many posted lines pass them, and a fall of ``link_up`` while a
TLP is on the transmit stream. You run them with
``python3 -m pytest -n 2 dv/tests/test_runner_tx_credits.py``. The request
tests run on both builds, because the number of lines that pass them is a
multiple of ``2 * WCB_LINES``. The link tests run on the small build.

In the request tests a first read spends the NP header credits, and the
device withholds their return. The host then writes a line and issues a
request behind it twelve times (eight MRds of that line, three CfgRd0 and one
CfgWr0), so that twelve requests wait, eleven of them past their AR
handshake. The CfgWr0 is the second request, because its W beat could
otherwise wait for room in the slave's request queue and hold every later
write behind it. The host then writes the passing lines, which must all reach
the device while the requests wait, and the credits return. Every request
must reach the device within 6,000 cycles of the return and in the order in
which it was issued, every MRd must return the bytes of its line, and the
read model of ``dv/model/odr_model.py`` checks that no request arrives ahead
of a write whose B preceded its AR and that every read is answered once.
ERR_STATUS must stay zero, no port may be contained, and a credit ledger
(below) checks the NP credits on the stream.

============================  =================================================
Credit pattern                Return of the NP credits
============================  =================================================
chain (``_lines_x1`` to       one credit withheld, returned after the passing
``_lines_x8``)                lines, and every later one returned as its
                              request ends
burst                         eight credits spent first, all eight returned at
                              once
trickle                       one credit returned for every ``2 * WCB_LINES``
                              passing lines while the lines flow
overlap                       one credit for every ``WCB_LINES`` passing lines,
                              eight more requests issued between the passing
                              lines, and posted data credits limited to 64 and
                              returned 48 cycles late, so that requests become
                              eligible while their earlier lines still wait
============================  =================================================

The chain tests pass 1, 2, 3, 4, 5 and 8 times ``2 * WCB_LINES`` lines, and
the other patterns pass 5 times. Odd multiples are included because a sweep
of the small build with 8 to 48 passing lines failed at 12 to 24 and at 48
lines and passed at 8, 28 and 32, so that the counts of 32, 64 and 128 lines
hide the fault.

In the link tests four 256-byte MWrs first consume posted credits, and a TLP
is then held at ``tx_ready`` by a gate on the stream. The partner drops
``link_up`` for 32 cycles or for one sampled cycle, keeps ``tx_ready`` low
until ``link_up`` is high again, and advertises new limits after the rise.
The data link layer then takes the nullified end, the port is released, and
more TLPs are offered than the new limits allow while the partner withholds
every return.

====================================  ===============================================
Test                                  Held TLP and drop
====================================  ===============================================
``test_link_down_posted_mid_tlp``     256-byte MWr after 3 of its 9 beats, 32 cycles
``test_link_down_posted_waiting``     256-byte MWr at its first beat, 32 cycles
``test_link_down_nonposted_waiting``  MRd, 32 cycles
``test_link_blip_posted_mid_tlp``     256-byte MWr after 3 of its 9 beats, one cycle
``test_link_blip_nonposted_waiting``  MRd, one cycle
====================================  ===============================================

=============  ===============================  ===============================
Credit type    Before the fall                  After the rise
=============  ===============================  ===============================
posted         16 headers, 256 data             3 headers, 40 data
non-posted     4 headers, infinite data         2 headers, infinite data
completion     infinite                         6 headers, 64 data
=============  ===============================  ===============================

Each link test expects the waiting beat to carry ``tx_eop`` and
``tx_nullify`` after the fall, exactly one nullified end after the rise,
CREDIT_*_USED at zero for every type while the link is down, after the rise
and after the nullified end, CREDIT_*_LIMIT at the new limits with INIT set,
at least one TLP of the held type within the new limits, and every write or
read after the release delivered once the credits return. The credit ledger
in the test counts credits as the partner does, from the ``fc_*`` inputs,
``link_up`` and the transmit stream, and fails the test on every TLP that
starts beyond the limits. It clears its counts when ``link_up`` falls and
takes back the credits of a nullified TLP only in the up period in which that
TLP started, because the partner never counted a TLP of an earlier period.
CREDIT_*_USED must equal the ledger's counts after the release. The
specification does not say what happens to the credits of a TLP that was
counted before the fall and nullified after it, and the tests take the
clearing at the fall to cover it. The device model returns such credits into
its own new count, so ``check_credit_state`` of ``test_contain.py`` would
accept the faulty count, and the link tests compare with the ledger instead.

The random test ``test_contain_credits_random`` keeps the partner's limits
small under traffic of every credit type and contains port 0 eight times in
random order, three times by a software trigger and once by each fall of
``link_up`` of 1, 2, 3, 4 and 5 sampled cycles. It runs on both builds at the
three seeds. Four host lanes issue bufferable writes of 1 to 256 bytes,
full-cover writes to doorbells that the buffer combines and supersedes,
barriers, host reads of up to 512 bytes and configuration reads and writes,
and the device sends MRds of up to 512 bytes, which the block answers with
CplDs. MPS is 128 or 256 bytes, and every up period starts with new limits.

=============  ==============  ==================================================
Credit type    Header limit    Data limit
=============  ==============  ==================================================
posted         1, 2, 3, 5, 8   ``m``, ``m + 4``, ``2m`` or ``3m``, where ``m`` is
                               MPS / 16
non-posted     1 to 4          1, 2 or 4
completion     1 to 4          as posted
=============  ==============  ==================================================

Each field is infinite with a probability of 0.1, and non-posted data with
0.4. The partner returns the credits of a TLP 0 to 100 cycles after it has
arrived whole. After a fall it gives the first update of each type one cycle
after the rise, or with a probability of 0.5 holds it back for 100 to 1,500
cycles, so that the port is often released while a type still has no
credits. ``tx_ready`` is high with a probability of 0.5 to 1 in each cycle,
and each low draw holds it low for 1 to 20 cycles. Each trigger is aimed at a
TLP in progress, at a beat that waits for ``tx_ready`` or at any cycle.
Before a fall of ``link_up`` the test stops the receive stream, because the
data link layer presents no beat while ``link_up`` is low. After the trigger
it waits for DRAINED, writes ARM and then RELEASE, and sends a write, a
doorbell, a barrier, a host read, a configuration read and a device read.
Each must complete with OKAY, and a TLP of every credit type must reach the
partner, before the random traffic resumes.

A partner ledger judges every TLP start on the stream against the limits that
the partner gave in the current up period and the credits of the TLPs that it
has received whole in that period. A TLP that starts beyond a limit, or
before the first update of its type in the period, fails the test once it
arrives whole. A nullified TLP, or a TLP that does not lie wholly inside one
up period, is discarded as a data link layer discards it, and the partner
returns the credits of exactly the TLPs that the ledger counts. After each
trigger, after each release and at the end, once nothing is in flight,
CREDIT_*_USED must equal the ledger's counts and CREDIT_*_LIMIT the limits
last given, with INIT clear for a type that has had no update since the rise,
and ERR_STATUS must hold the bit of the trigger alone. The write and read
models, the completion check of ``test_system.py`` and the containment start
bound of ``test_contain.py`` run throughout, and the models must report no
error at any of those points.

The tests were run with ``python3 -m pytest -n 2
dv/tests/test_runner_tx_credits.py`` on the design before and after the
transmit fixes (6736eab). ``test_contain_credits_random`` was added later and
was run on the current design only.

==============================================  =====  ==============  ================
Test                                            Build  With the fixes  Before the fixes
==============================================  =====  ==============  ================
``test_np_wait_lines_x1``                       small  passed, 1,099   failed, 6,952
``test_np_wait_lines_x1``                       large  passed, 1,231   failed, 7,060
``test_np_wait_lines_x2``                       small  passed, 1,139   passed, 1,139
``test_np_wait_lines_x2``                       large  passed, 1,391   passed, 1,391
``test_np_wait_lines_x3``                       small  passed, 1,179   failed, 7,032
``test_np_wait_lines_x3``                       large  passed, 1,551   failed, 7,380
``test_np_wait_lines_x4``                       small  passed, 1,219   passed, 1,219
``test_np_wait_lines_x4``                       large  passed, 1,711   passed, 1,711
``test_np_wait_lines_x5``                       small  passed, 1,259   failed, 7,112
``test_np_wait_lines_x5``                       large  passed, 1,871   failed, 7,700
``test_np_wait_lines_x8``                       small  passed, 1,379   passed, 1,379
``test_np_wait_lines_x8``                       large  passed, 2,351   passed, 2,351
``test_np_wait_burst_return``                   small  passed, 1,277   failed, 7,142
``test_np_wait_burst_return``                   large  passed, 1,889   failed, 7,730
``test_np_wait_trickle_return``                 small  passed, 1,006   passed, 1,006
``test_np_wait_trickle_return``                 large  passed, 1,855   failed, 7,704
``test_np_wait_overlap``                        small  passed, 1,801   passed, 1,801
``test_np_wait_overlap``                        large  passed, 2,480   passed, 2,480
``test_link_down_posted_mid_tlp``               small  passed, 1,381   failed, 1,372
``test_link_down_posted_waiting``               small  passed, 1,374   failed, 1,366
``test_link_down_nonposted_waiting``            small  passed, 1,344   failed, 1,340
``test_link_blip_posted_mid_tlp``               small  passed, 1,347   failed, 1,338
``test_link_blip_nonposted_waiting``            small  passed, 1,310   failed, 1,307
``test_contain_credits_random-seed20240607``    small  passed, 36,045  not run
``test_contain_credits_random-seed20240607``    large  passed, 32,140  not run
``test_contain_credits_random-seed11``          small  passed, 35,132  not run
``test_contain_credits_random-seed11``          large  passed, 32,848  not run
``test_contain_credits_random-seed12``          small  passed, 30,829  not run
``test_contain_credits_random-seed12``          large  passed, 30,821  not run
==============================================  =====  ==============  ================

In the six runs of ``test_contain_credits_random`` 1,763 to 2,741 TLPs
reached the partner whole, 51 to 403 TLPs of each type took the last credit
of a limit, and CREDIT_*_USED matched the ledger at all 17 quiet points of
each run. The ledger discarded up to nine TLPs a run, all in the cycles that
the specification leaves to a trigger. They were nullified ends, TLPs that
ended whole while ``link_up`` was low, and, on the large build at seed 11, a
one-beat MWr that waited at ``tx_ready`` through a fall and left with
``tx_nullify`` before the first posted update. A sweep of the small build at
seeds 1 to 8 passed as well.

Before the fixes the failing request tests sent five requests within 21
cycles of the credit return and never sent the sixth, a CfgRd0, although
CREDIT_NP_LIMIT was 7 headers against 6 used. The large trickle test left
three requests unsent in the same way. In every link test CREDIT_P_USED read
255 headers and 4,080 data after the nullified MWr end, or CREDIT_NP_USED 255
headers after the nullified MRd, so that the port sent three MWrs or three
MRds after the release where the new limits allowed two, and the ledger
reported the overrun.

Link drops on a busy stream
---------------------------

The tests ``test_link_blip_sweep_posted``, ``test_link_blip_sweep_nonposted``
and ``test_link_blip_random`` in ``dv/tests/test_release.py`` drop
``link_up`` for one to three cycles while the host keeps the transmit stream
busy, and then check the release and the next link period. They run on both
builds, on the last port in the sweeps and on a port drawn from the seed in the
random test. You run them with ``python3 -m pytest -n 2
dv/tests/test_runner_release.py -k link_blip``.

Before each drop the host keeps three 256-byte writes and three 32-byte reads
outstanding on the port and two 128-byte writes on the next port. The link
partner holds ``tx_ready`` low for 0 to 6 cycles at every TLP start and returns
the credits of each TLP 8 cycles after its end. The test picks the next start
of one kind, sets how long that start is held, and drops ``link_up`` so that it
is first sampled low a set number of cycles after the start was first offered.
With a Max Payload Size of 256 bytes an MWr takes up to 9 beats, so offsets of
0 to 10 cycles cover every beat of the chosen TLP and the start after it.

==================================  ==============================================
Test                                Drops
==================================  ==============================================
``test_link_blip_sweep_posted``     an MWr start, every offset from 0 to 10
                                    cycles with 1, 2 and 3 cycles of ``link_up``
                                    low, 33 drops
``test_link_blip_sweep_nonposted``  the same from an MRd start
``test_link_blip_random``           10 drops with the kind, offset, length, hold,
                                    limits and sequence shapes drawn from the
                                    seed, at seeds 20240607, 11 and 12
==================================  ==============================================

In the sweeps the chosen start is held for no cycle, until ``link_up`` rises
(at most 6 cycles) or for 6 cycles, in turn, so that every offset meets each
hold once over the three lengths. A hold longer than the offset leaves the
start waiting at ``tx_ready`` in the cycle of the fall.

A drop at offset 0 comes in the cycle in which the start is first offered,
which the test learns only in that cycle. For such a drop the host issues only
the chosen kind, the partner withholds non-posted returns when the chosen kind
is posted, and every earlier start is held for 6 cycles so that the next TLP is
ready behind it. The fall is aimed at the end of a TLP of the chosen kind plus
the gap to the next start of that kind seen most often so far, and the drop is
met only when a start of that kind is first offered in the aimed cycle. A
missed drop still runs its whole round and is tried again, up to 8 times.

After each rise the partner advertises small limits, taken in turn by round.
The random test draws 2 to 4 posted headers with 32 to 48 data credits, 2 to 4
non-posted headers with 1 to 4 data credits and 1 to 8 completion headers with
8 to 64 data credits, so that two TLPs of a kind can always go out back to
back.

=============  ===================  ===================  ===================
Credit type    First period         Even rounds          Odd rounds
=============  ===================  ===================  ===================
posted         8 headers, 128 data  3 headers, 40 data   2 headers, 36 data
non-posted     4 headers, 4 data    2 headers, 3 data    3 headers, 2 data
completion     8 headers, 64 data   4 headers, 32 data   6 headers, 48 data
=============  ===================  ===================  ===================

Each round then checks the port in these steps:

#. While the port is contained with the link up again, ERR_STATUS, every
   ERR_COUNT and ERR_LOG of the port and of the next port must match the error
   model of ``dv/model/odr_error_model.py``, which gives the link-down bit, one
   count of code 14 and a log of code 14 without a header on the port and
   nothing on the next port. CREDIT_*_USED and CREDIT_*_LIMIT must match the
   credit ledger.
#. The port must report DRAINED and be released by ARM and RELEASE.
#. With every credit return withheld, the host issues 16 reads of 64 bytes from
   device memory that the test has filled, waits for their AR handshakes and
   then issues 64 writes of 128 bytes. After 600 cycles exactly as many MRds
   must have gone out as NP header credits were left at the release, the
   posted credits left must be below one header or 16 data credits, and the
   credit registers must match the ledger.
#. Once the returns flow, every read must return its own bytes with OKAY and
   every write must be answered with OKAY and reach the device. No TLP may be
   nullified, every start must pass the credit test of the new period, and the
   credit and error registers must match again.

The reads go first, because a read whose AR follows a write's B waits for that
write and would not show a lost NP credit. Throughout the test the containment
start bound, the answer to every host access and the device memory at the end
are checked as in ``test_contain.py``, except that two R beats already in the
slave's output stage at the trigger may still return OKAY.

The credit ledger is the one of ``test_tx_credits.py`` with one change. A beat
first offered in a cycle was granted in an earlier cycle, so the ledger places
a TLP offered no later than the cycle in which ``link_up`` rose in the period
before the drop. Such a TLP may end while the link is down or be nullified
after the rise, and it fails the test when it reaches the partner whole after
the rise. The partner counts it against the credits of the new period, which
the block never charged.

The tests were run on the current design.

==================================  ========  =====  ======  ======
Test                                Seed      Build  Result  Cycles
==================================  ========  =====  ======  ======
``test_link_blip_sweep_posted``     20240607  small  passed  60,622
``test_link_blip_sweep_posted``     20240607  large  passed  52,427
``test_link_blip_sweep_nonposted``  20240607  small  passed  54,478
``test_link_blip_sweep_nonposted``  20240607  large  passed  52,660
``test_link_blip_random``           20240607  small  passed  16,742
``test_link_blip_random``           20240607  large  passed  16,404
``test_link_blip_random``           11        small  passed  16,572
``test_link_blip_random``           11        large  passed  16,243
``test_link_blip_random``           12        small  passed  16,822
``test_link_blip_random``           12        large  passed  16,542
==================================  ========  =====  ======  ======

Before the transmit stage ended such TLPs with ``tx_nullify``, 6 of these 10
runs failed, every failure on a drop of one cycle. The beat taken in the cycle
in which ``link_up`` was high again carried no ``tx_nullify``, so an MRd held
at ``tx_ready`` across the fall, for example one first offered 3 cycles before
the fall, held for 4 cycles and taken in the cycle of the rise, reached the
partner whole, and so did an MWr begun before the fall whose last beat was
taken in that cycle. No credit count, limit or error register differed from
the ledger or the error model in any run.

Coalescing bound
----------------

``test_coalescing_benchmark`` records the accesses of port 0 as the host
slave takes them. Every write to the memory window is recorded at its last W
handshake with its address, data and strobes, and every read at its AR
handshake, so the trace holds whatever waits the build imposed on the host.
After the run the test replays the trace through the ideal ring of
``dv/model/odr_ideal_ring.py`` at 8 and at 32 lines. The ideal ring applies
the merge, supersede, floor and commit rules of the specification with no
pipeline. A line is sent in the cycle it is committed, no line is kept free
in reserve, and a dead line leaves the ring at once from any position, after
which the two lines beside it are joined when they have the same address. A
write that must open a line in a full ring commits the oldest line, a read or
a non-combinable write commits every line, and a line's hold deadline of 256
cycles commits that line and every older one. Each run of contiguous live
bytes in a committed line counts as one TLP, which the TLP rules allow. At the
8-byte doorbell stride every doorbell value sent is therefore one TLP, as it
is on the block.

The model leaves out the entry and flush latencies, the free lines that the
block keeps for beats on their way, the descriptor queue, the transmit side
and its credits. It never lets two lines share a TLP, which this trace cannot
offer because no doorbell reaches the end of a line. A write and a read in
the same cycle are taken write first, because the specification leaves their
order free.

The replay fails the test when a write is sent ahead of an older one, when a
value is sent after the hold limit of the oldest value that it superseded,
when a byte does not end with its last written value, or when a queue's last
tail value is not the last one delivered. The test also fails unless the
ideal 8-line ring stays below the target of 4 and the ideal 32-line ring
exceeds it, so the 8-line miss is checked to be a limit of the ring's size.

Every check of the benchmark fails the run on both builds, apart from the
ratio of the 8-line buffer. The test first checks the per-queue order and
last tail value at the device, ``CNT_DB_WRITE`` and ``CNT_DB_TLP``, the
answers of the flush reads, the ideal rings and the offered rate. Only then
does it compare the ratio with the target of 4, and a shortfall is raised as
``TargetMissed``. The runner reports a run whose only failure is of that
class as a target miss, and the known-issue mark of the small build
(``known_target_miss`` in ``dv/tests/test_runner.py``) expects that exception
alone, so any other failure of the small build's run fails CI.

The figures below are doorbell writes per doorbell TLP at seed 20240607,
from ``make test`` (``test_doorbell[test_coalescing_benchmark-seed20240607]``
and ``test_doorbell_large[test_coalescing_benchmark-seed20240607]``). Even
with one TLP per committed line, the ideal 8-line ring would give only 3.60
on the small build's trace (4,455 lines for 16,044 writes).

===========  ========  =================  ==================
Trace        Measured  Ideal, 8 lines     Ideal, 32 lines
===========  ========  =================  ==================
small build  1.22      2.44 (6,579 TLPs)  12.37 (1,297 TLPs)
large build  12.12     2.51 (6,382 TLPs)  12.30 (1,304 TLPs)
===========  ========  =================  ==================

System test
-----------

``dv/tests/test_system.py`` runs every kind of traffic at once on every port of
a build, and injects errors on some ports while the other ports keep running.
Its expected values come from the reference models in ``dv/model`` and from the
``Tlp`` class of cocotbext-pcie, never from the design. It runs as
``test_system_random`` at the three fixed seeds on both builds, and on the
small build also at seeds 8, 14 and 19 from the sweep above, with 26,000
cycles of traffic on the small build and 6,000 on the large build, plus the
drain at the end. One seed takes about 1 to 2 minutes on either build. You
select it with ``-k test_system``.

=====================  =======================================================
Traffic                Stimulus
=====================  =======================================================
host MMIO writes       writes of every size and strobe pattern, full-cover
                       rings of four hot doorbells, partial and multi-doorbell
                       writes sent as barriers, barriers, decode misses
host reads             memory reads of every size, configuration reads and
                       writes, device numbers other than 0
inbound                DMA writes with random byte enables, DMA reads
                       including zero-length reads, MSI-X writes
backpressure           ``tx_ready`` stalls, starvation of one credit type at a
                       time, held completions that use up the tags, B and R
                       stalls on the host slave, stalls on every DMA channel,
                       ``msi_ready``
errors                 every error code in turn on port 1 (small build) or
                       ports 1, 4 and 6 (large build), each containing error
                       followed by a drain and the ARM and RELEASE sequence
=====================  =======================================================

The timers run on a tick of 8 cycles, with ``CPL_TIMEOUT`` at 200 µs and
``STALL_TIMEOUT`` at 250 µs. Starvation and held completions stay well inside
both limits on the ports without injected errors, so any error status there is
a failure. Host write data never repeats one of the last 8 values written to
the same byte, so that the model can tell which write a byte came from.

The model does not see the commits that reads and DMA completions cause, so it
can keep a line open that the block has committed. A write that raises the
supersede floor would then place later rings in its line in the model and in a
new line in the block, and the model would forbid a supersede that is allowed.
For this reason partial and multi-doorbell writes are sent as barriers, which
commit their line in both, and plain writes keep off the doorbells. The
supersede rules for combinable partial writes are covered by the doorbell
tests.

=============================  =================================================
Check                          Source
=============================  =================================================
posted order, supersede and    ``OdrModel``, on every byte of every port
final value of every byte
read data and responses        ``ReadModel``, all-ones or SLVERR as
                               ``ERR_ALL_ONES`` selects
inbound writes, reads and      ``InboundModel``, compared on the DMA master, the
completions                    link partner and the interrupt output
answered exactly once          one B per AW and one R burst per AR, by ID, and
                               a configuration write's B only after the block
                               took the last beat of its CfgWr0 completion, or
                               the error response if none was sent
upstream order                 a DMA AR, an MSI-X write and the R data of a
                               completion after the BRESP of every earlier
                               inbound write, and after every earlier MSI-X
                               write was accepted
containment                    no TLP start from the fourth cycle after the
                               trigger, no W strobes from the first cycle after
                               it, the error response for every request from
                               the third cycle after it, status, count, log and
                               interrupt of each error, DRAINED, ARMED and
                               release
end of test                    ``CREDIT_*_USED`` against the link partner,
                               ``TAG_STATUS`` zero, the port counters
=============================  =================================================

Because the model keeps such lines open, its merge, supersede and doorbell-TLP
counts are upper bounds. On the ports without injected errors ``CNT_MWR_TLP``
and ``CNT_NP_REQ`` must equal what the link partner received and
``CNT_DB_WRITE`` must equal the model, while ``CNT_MERGE``, ``CNT_SUPERSEDE``
and ``CNT_DB_TLP`` must not exceed the model's upper bound. Where the trigger cycle cannot be seen (a transmit stall), the
checks on the port are relaxed from two ticks before the stall limit until
``CONTAINED`` is read as set.

The module also holds directed tests that run once on the small build.

=======================================  =======================================
Test                                     Checks
=======================================  =======================================
``test_contain_during_merge``            software trigger while single-DW writes
                                         merge into the open line, release and a
                                         fresh write of the line
``test_flush_during_merge``              host reads and DMA reads that commit
                                         lines while writes merge, with a hold
                                         limit of 16 cycles
``test_full_ring_merge``                 writes that open lines and writes that
                                         merge into the latest one, into a full
                                         ring with the posted credits withheld
``test_strobes_after_axi_error``         no W strobes on a beat first offered
                                         from the cycle after an inbound AXI
                                         error
``test_strobes_after_fatal_message``     the same after a received ERR_FATAL
                                         message
``test_strobes_after_software_trigger``  the same after a software trigger
``test_reads_after_axi_error_release``   a host read and a DMA read answered
                                         after the release from an inbound AXI
                                         error, with MSI-X writes waiting at the
                                         trigger
``test_reads_after_software_release``    the same after a software trigger
``test_stall_after_release``             three posted stalls in a row, each
                                         raised the stall limit after the last
                                         posted grant
``test_reads_around_timeout``            reads of other IDs sent across the
                                         completion timeout of a dropped read
                                         are answered and free their tags
=======================================  =======================================

Cover points
~~~~~~~~~~~~

The cover points are held by cocotb-coverage. Each run writes its hits to
``coverage.json`` in its run folder, and the runner prints the merged bins at
the end of the session.

=================================  ===============================================
Cover point                        Bins
=================================  ===============================================
``system.contain.traffic``         traffic in flight on the port at a trigger:
                                   host write, doorbell write, host read,
                                   configuration access, DMA write, DMA read,
                                   MSI-X, a TLP in progress on the stream
``system.error.type``              every error code, sampled once its status bit
                                   is set
``system.starve.type``             posted, non-posted and completion credits used
                                   up while withheld
``system.supersede.backpressure``  a supersede with ``tx_ready`` stalls, with the
                                   posted credits withheld, or with neither
``system.tags.in_use``             ``TAG_STATUS`` with completions held: 0-15,
                                   16-47, 48-63, 64
``system.host.kind``               every host operation of the table above
``system.inbound.kind``            DMA write, DMA read, zero-length read, MSI-X,
                                   and a TLP received in containment
=================================  ===============================================

Coverage
--------

Every simulator that ``make test`` builds, for the top level and for the
unit testbenches, counts lines, branches and cover properties (Verilator
``--coverage-line`` and ``--coverage-user``). Each run writes
``coverage.dat`` to its run folder beside its results, so one run of the
suite, with assertions on, gives both the test results and the coverage.
``make test`` deletes the results and data of earlier runs before it
starts. You then run
``make coverage``, which merges the data with ``verilator_coverage`` into
``build/coverage/merged.dat``, writes an annotated copy of every source with
a missed point to ``build/coverage/annotated``, lists the lines and branches
never reached in ``build/coverage/<unit>.txt`` and prints the figures.

``make coverage`` fails when a unit is below 90% of its lines or of its
branches, and on the cover points and cover properties as their section
below gives. It also fails when a run folder holds results but no coverage
data, when the data is older than its simulator or than any RTL, checker or
harness source, and when the data holds no RTL point, no checker cover
property or no testbench cover point. You can build without counting by
setting ``ODR_COVERAGE=0``, for example for mutation runs, and
``make coverage`` then fails for want of data.

Only the RTL under ``rtl/`` is counted. The configuration file
``dv/coverage.vlt`` turns line and branch counting off in the harness, the
unit testbenches and the checkers, and it leaves the checkers' cover
properties counted. A line is a source line that carries at least one of
Verilator's line or branch points, and it is covered when one of them was
reached in any run of any build. A branch is one of Verilator's branch
points, which are the taken and the not-taken arm of an ``if``, whether or
not it has an ``else``, and the two arms of a ``?:``. Verilator counts the
arms of an ``if`` with an ``else if`` and the items of a ``case`` as lines. Points of every instance and every build are added together, and
the runs of known issues count like the others. Code in a generate branch
that no simulated build selects carries no points and is not counted, such
as the ASAP7 macro columns of ``odr_spram``, which exist only when
``ODR_ASAP7`` is defined.

Note that most decisions in this RTL are continuous assignments of boolean
expressions, which carry no line or branch point, so the figures say little
about them. The checker cover properties below are the better measure there.

=========  =========================================
Unit       Folders under ``rtl/``
=========  =========================================
mmio       ``mmio``
wcb        ``wcb``
tx         ``tx``
cpl        ``cpl`` (tracker and read return)
rx         ``rx``
contain    ``contain``
regs       ``regs``
lib        ``lib``, ``pkg`` and ``if``
top        ``top``
=========  =========================================

One rule excludes points, and it is held in ``EXCLUSIONS`` in
``dv/coverage_report.py``, which prints every exclusion with its reason and
the lines that it removed.

===================================  ==============================================
Excluded                             Reason
===================================  ==============================================
bodies of functions that return      Verilator 5.052 does not count a case item or
from more than one place             ``if`` arm that ends in a ``return`` inside a
(``first_byte`` and ``last_byte``    function. In a small example such items read
in ``odr_cpl_intake``, ``next_ptr``  zero in every cycle in which they ran. A
in ``odr_fifo`` and                  function written with one result variable and
``odr_stamp_fifo``, ``low_byte``     one ``return`` is counted normally.
and ``high_end`` in
``odr_rx_rd_plan``)
===================================  ==============================================

The top unit (``odr_top`` and ``odr_port``) holds only instances and plain
assignments, so it has no line or branch point, and ``make coverage`` reports
it as such instead of as a figure. Any other unit without points fails.

Results
~~~~~~~

These figures come from the ``make test`` and ``make coverage`` steps of one
run of ``.ci/run``, with 622 tests passed and 10 known issues.

=========  ==================  ==================
Unit       Lines               Branches
=========  ==================  ==================
mmio       518 of 520, 99.6%   118 of 118, 100%
wcb        360 of 360, 100%    96 of 96, 100%
tx         611 of 611, 100%    218 of 218, 100%
cpl        645 of 645, 100%    244 of 244, 100%
rx         738 of 739, 99.9%   280 of 280, 100%
contain    88 of 88, 100%      22 of 22, 100%
regs       199 of 199, 100%    38 of 38, 100%
lib        125 of 125, 100%    68 of 68, 100%
top        no points           no points
=========  ==================  ==================

The lines that were never reached are these.

================================  =============================================
Location                          Behaviour
================================  =============================================
``odr_mmio_window``, stride       a ``DB_CTRL.STRIDE_LOG2`` above 12, which the
clamp                             register can hold and for which the
                                  specification gives no outcome
``odr_rx_pkg``, ``rx_classify``   a header of kind ``RX_KIND_BAD`` that is not
default arm                       malformed, which ``odr_rx_hdr`` never
                                  produces
================================  =============================================

Cover points and cover properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` also merges the testbench cover points that each run
writes to ``coverage.json``. The table below is the test plan's list of
cover groups, and ``dv/coverage_report.py`` reads it from this file. The
report fails when a bin of any group was never hit, when a group of the table
was never sampled, and when a group in the data is missing from the table or
has another number of bins. In the run above every bin of every group was
hit.

=================================  ====  =====================================
Group                              Bins  Sampled in
=================================  ====  =====================================
``doorbell.write.kind``            4     doorbell tests, each doorbell write
``doorbell.write.combinable``      2
``inbound.header_dws``             2     inbound tests, each received request
``inbound.start_dw``               2
``inbound.alignment``              8
``inbound.length``                 7
``inbound.be_class``               4
``inbound.digest``                 2
``inbound.poisoned``               2
``inbound.outcome``                9     inbound tests, each outcome
``irq.event``                      4     error interrupt tests
``irq.log_capture``                4
``mmio.write.size``                6     MMIO write tests, each host write
``mmio.write.alignment``           3
``mmio.write.strobes``             4
``mmio.write.beats``               4
``mmio.write.combinable``          2
``mmio.write.barrier``             2
``mmio.write.target``              3
``mmio.tlp.header_dws``            2     MMIO write tests, each MWr sent
``mmio.tlp.mps``                   6
``mmio.tlp.length``                4
``system.contain.traffic``         8     system test, see its table above
``system.error.type``              16
``system.starve.type``             3
``system.supersede.backpressure``  3
``system.tags.in_use``             4
``system.host.kind``               9
``system.inbound.kind``            5
=================================  ====  =====================================

The checkers' cover properties are read from the same coverage data. An
assertion whose cover never fires may have passed without ever being tested,
so ``make coverage`` fails on every cover property that was never reached,
except those in the table of covers that never fire below. The report reads
that table from this file as well. It fails when the table is missing or
cannot be parsed, when a cover of the table was reached and when a cover of
the table is not in the data, so the table names exactly the covers that
never fire. In the run above 285 of 290 were reached. The assertions of the
five are still evaluated on every cycle in which their antecedent holds.

Several covers are reached only by the directed tests of
``dv/tests/test_covers.py`` and of the tracker testbench, or cover a case
narrower than their assertion.

===============================  ===============================================
Cover property                   What it covers
===============================  ===============================================
``c_contain_count``              reached by
                                 ``test_poisoned_write_and_completion_one_beat``
``c_rx_detect_merge``            reached by the same test
``c_contain_start_cpl``          reached by
                                 ``test_checked_completion_meets_waiting_beat``
``c_cpl_return_once``            any tag return. A read's tag return and a
                                 configuration write's end never share a
                                 cycle, which the ``cpl_apart`` task below
                                 proves and ``a_cpl_return_apart`` asserts in
                                 every simulation, with ``c_cpl_return_apart``
                                 for the two in adjacent cycles. In the sweep
                                 of ``test_cfg_write_meets_read_return`` the
                                 write response moves one cycle later where
                                 the two would meet.
``c_mmio_aw_slice``              2 AWs between handshake and decode, reached by
                                 ``test_writes_ahead_of_decode``. The AW skid
                                 takes no AW while its second entry is full,
                                 and ``a_mmio_aw_slice`` asserts that bound.
``c_wcb_table_live``             an entry that names the only line of the
                                 ring
===============================  ===============================================

Cover properties that never fire
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

===============================  ===============================================
Cover property                   Reason
===============================  ===============================================
``c_mmio_rdord_stable``          An order entry can only wait while the read
                                 return holds 8 reads of an ID (the limit of
                                 ``a_rdret_order_limit``), and the slave takes
                                 no AR for any ID while an ID has 8 reads, so
                                 no entry is formed then.
                                 ``test_local_reads_backlog`` holds 113 reads,
                                 the most that this rule allows.
``c_rx_b_hold``                  Unreachable. ``bvalid`` comes from the slave,
                                 which raises it only for a write whose AW and
                                 last W it has taken, and the DMA master keeps
                                 ``bready`` high while a write is outstanding.
                                 The assertion is kept, because it would catch
                                 a change that lets ``bready`` fall while a
                                 response is owed.
``c_rx_b_stable``                Unreachable for the reason of ``c_rx_b_hold``,
                                 and its assertion is kept for the same
                                 reason.
``c_rx_np_room``                 A beat ends at most one TLP, and in
                                 ``test_np_shapes_in_shared_beats`` 25 beats
                                 that each end one non-posted request in DW0 to
                                 DW3 and start the next at DW4 never pushed two.
                                 A second push from one beat would need a second
                                 TLP end in it, which ``rx_eop`` and
                                 ``rx_eop_dw`` cannot signal. The parser also
                                 ends an open TLP at the next start without
                                 ``rx_eop``, a framing that the stream rules
                                 do not allow, and only that framing can push
                                 two.
``c_wcb_slot_reuse``             Not reached at the top level.
                                 ``test_ring_last_slot`` opens lines back to
                                 back from an empty ring, with and without
                                 posted credits. The ``wcb_reuse`` task below
                                 reaches it in the 4-line harness only with the
                                 beats of one non-combinable write placed in
                                 alternating lines, which a host INCR burst
                                 cannot produce.
===============================  ===============================================

You run the top-level tests on the small build with ``-k test_covers``.

===============================================  ===========================================
Test                                             Stimulus and checks
===============================================  ===========================================
``test_poisoned_write_and_completion_one_beat``  a poisoned MWr that ends in DW0 and a
                                                 poisoned CplD of a held host read that
                                                 starts at DW4 of the same beat, both
                                                 counted in one cycle with the MWr logged,
                                                 the read answered SLVERR and no DMA write
``test_checked_completion_meets_waiting_beat``   a CplD whose byte count fails the MRd
                                                 check, with unexpected completions selected
                                                 in ``ERR_TRIGGER`` and a posted beat
                                                 waiting for ``tx_ready``, which leaves once
                                                 as a nullified end, with status, count, log
                                                 and ``CONTAINED`` against the error model
``test_local_reads_backlog``                     decode-miss reads on 16 IDs with ``RREADY``
                                                 low, all 64 of four per ID taken and 113 of
                                                 eight per ID, each answered DECERR
``test_writes_ahead_of_decode``                  40 single-DW writes whose W beats are held
                                                 back, once with posted credits withheld,
                                                 against the reference model
``test_ring_last_slot``                          single-beat writes that each open a line,
                                                 back to back from an empty ring, against
                                                 the reference model
``test_np_shapes_in_shared_beats``               chains of MRds and AtomicOps of 5 to 8 DWs
                                                 in shared beats, each answered in its place
                                                 with data or UR, one ``rx_np_release`` per
                                                 request and the unsupported requests
                                                 counted
===============================================  ===========================================

Transmit unit credit refunds
----------------------------

The tests in ``dv/unit/tx/test_odr_tx_refund.py`` use the bench of
``test_odr_tx_sources.py`` and compare the consumed counts of ``credit_p``,
``credit_np`` and ``credit_cpl`` with a ledger kept from the transmit stream.
For each type the ledger holds the header and data credits of every TLP that
left the stream without ``tx_nullify`` in the current link period, taken from
its Length field and counted modulo 2^8 and 2^12. A cycle with ``link_up`` low
clears it, and after such a cycle it counts only the TLPs that start after the
first update of their type. You run the tests with ``-k test_refund`` on
``dv/unit/tx/test_runner_tx.py``, and each runs at stimulus seeds 1, 2 and 3.

A round queues work that waits for credit, opens it with an update, and then
contains the port, drops ``link_up`` or does both at set cycles after the
update. The bench drains its inputs, waits until the unit is idle and checks
every count against the ledger while the port is contained and again after
the release. After a fall of ``link_up`` it first gives each type a limit of
one TLP and checks that every count is zero. After the release it sends one
TLP of each type, which must bring every count to exactly the credits of that
TLP. The test also checks these rules in every cycle:

- No consumed count reads below the ledger modulo its range, which is how a
  refund larger than the credits taken shows.
- Every consumed count is zero from a cycle with ``link_up`` low until the
  cycle after the next update of its type.
- Every consumed count equals the ledger once ``tx_idle`` has been high with
  the stream empty for 8 cycles.

The containment sweeps place the containment cycle 0 to 24 cycles after the
update, with the source alone and with all three sources active. ``tx_ready``
is either random, high in half the cycles, or held low from before the update
until 1 to 6 cycles after the containment cycle. The grant cycle is read from
the step of the consumed count. A sweep fails unless containment came 1 to 12
cycles after the first grant of its source in both ``tx_ready`` modes, 0 to 12
cycles after its first start with random ``tx_ready``, in the cycle in which
the source alone is granted in the other rounds, and while the first beat of
the source waited for ``tx_ready`` at each of those grant offsets. A start
offset that random ``tx_ready`` missed gets up to 40 further rounds aimed at
it.

=======================================  ============================================
Test                                     Stimulus and checks
=======================================  ============================================
``test_refund_contain_posted``           MWrs from one to three full or partial
                                         lines at an MPS of 128 bytes, swept as above
``test_refund_contain_nonposted``        one to three MRd, CfgRd0 or CfgWr0 requests,
                                         swept as above
``test_refund_contain_completion``       one to three completions of 0 to 64 DWs,
                                         swept as above
``test_refund_link_after_contain``       ``link_up`` low for 1, 2 or 3 cycles from 0
                                         to 4 cycles after the containment cycle,
                                         each source alone and all three, 2 to 8
                                         cycles after the update
``test_refund_contain_after_link``       containment 0 to 4 cycles after a
                                         ``link_up`` fall of 2 or 3 cycles and 0 or
                                         1 cycle after a fall of one cycle, 1 to 8
                                         cycles after the update
``test_refund_contain_late_after_blip``  containment 2 to 4 cycles after a one-cycle
                                         ``link_up`` fall 1 to 4 cycles after the
                                         update of an NP request or a completion
``test_refund_blip_at_nullified_end``    one TLP of each type held at its first beat,
                                         and an MWr and a completion held at their
                                         second beat, contained, the nullified end
                                         taken 5 to 11 cycles later and a one-cycle
                                         ``link_up`` fall from 2 cycles before to 4
                                         after the cycle of that end
=======================================  ============================================

The tests were run on the current design, and on the design before the
refund terms were registered (5e2faa1), which returned a refund to the
counters one cycle earlier and gave the same results.

=======================================  ========================  =========  ===============
Test                                     Cycles at seeds 1, 2, 3   Current    Before 5e2faa1
=======================================  ========================  =========  ===============
``test_refund_contain_posted``           9,835, 9,848, 9,548       passed     passed
``test_refund_contain_nonposted``        9,735, 9,782, 9,898       passed     passed
``test_refund_contain_completion``       9,706, 10,042, 9,860      passed     passed
``test_refund_link_after_contain``       3,604, 3,614, 3,649       passed     passed
``test_refund_contain_after_link``       2,944, 2,901, 2,899       passed     passed
``test_refund_contain_late_after_blip``  2,859, 2,864, 2,868       passed     failed
``test_refund_blip_at_nullified_end``    4,569, 4,548, 4,556       passed     passed
=======================================  ========================  =========  ===============

Before the credit test gave no credit in a cycle with ``link_up`` low,
``test_refund_contain_late_after_blip`` failed in its first round at every
seed. The NP update was given in cycle 74, ``link_up`` was low in cycle 75
alone and containment started in cycle 77. The request queue registered its
grant request from the credit test of cycle 75, when the type still had its
limit, so the request was granted in cycle 76 with no limit in the new period
and ``a_credit_consume_ok`` stopped the run. The block itself raises
``contained`` in the cycle after every fall of ``link_up``, which stops every
grant, so only this testbench reaches the case.

Completion tracker timeout
--------------------------

The tracker testbench in ``dv/unit/cpl`` drives the microsecond tick itself,
one tick every 16 cycles, and releases the tracker before each timeout trial,
so every trial starts in the same phase of the tick and the scan. The error
output of the tracker is in the error cycle, as the containment unit takes it.

=============================  ===================================================
Test                           Stimulus and checks
=============================  ===================================================
``test_timeout``               a read with no completion, its timeout within
                               ``CPL_TIMEOUT`` + 1 microseconds and 80 cycles, its
                               late completion unexpected, and the next
                               generation on the next use of its index
``test_timeout_sweep``         a read answered by two CplDs at 48 delays across a
                               2-microsecond timeout, either completed with no
                               error or failed with one timeout
``test_timeout_cycle_sweep``   the timeout cycle of each trial predicted from the
                               send, the ticks and the examination cycle of its
                               index, then a final CplD and the first of two with
                               the first beat 16 cycles before it and from 4
                               before to 2 after it, applied in or before it and
                               unexpected after it, a held timeout reported 64
                               cycles late, a second CplD after a held timeout
                               unexpected, and a completion taken by the screen in
                               the timeout cycle that never reaches the checks,
                               whose timeout is taken 64 cycles late
=============================  ===================================================

Completions that end short
--------------------------

The tracker testbench gives each completion beat the lane enables that the
receive path would give it. A cut CplD keeps the beats of its Length, and its
lanes past the cut are disabled and carry random bytes.

=====================  ===========================================================
Test                   Stimulus and checks
=====================  ===========================================================
``test_cut_final``     17 reads of 256 or 240 bytes starting on lane 0 or lane 4,
                       each answered by its one CplD cut after 5 to 61 DWs in
                       steps of 8 or one DW short, then by the whole CplD, every
                       read answered with SLVERR and every whole CplD unexpected
``test_cut_nonfinal``  9 such reads split into two CplDs at 128 bytes, the first
                       cut the same way and then sent whole, the read unanswered
                       and its tag held for 60 cycles, then answered with SLVERR
                       after the second CplD, and the whole copy unexpected
``test_cut_one_beat``  reads whose first CplD takes one beat at the tracker (8 DWs
                       cut after 3 or 7, 4 DWs on lane 4 cut after 1 or 3, and the
                       first 8 DWs of a 224-byte read cut after 5), the same checks
``test_exact_lanes``   reads split at RCB multiples whose CplDs enable exactly
                       their payload lanes, completed with their data and no error
=====================  ===========================================================

Receive path and containment units
----------------------------------

``dv/unit/rx`` drives ``odr_rx`` with its own model of the containment unit,
which contains the port from the cycle after a fall of ``link_up``, and a DMA
slave that writes every W beat into a byte memory. TLPs are built with the
``Tlp`` class, and an MWr is checked byte for byte against its payload. The
cut and shared-beat tests cut a TLP with a link down or a trigger, release the
port once ``rx_idle`` is high, and send the next TLP. The NP tests count the
``rx_np_release`` pulses.

========================================================  ===================================
Test                                                      Stimulus and checks
========================================================  ===================================
``test_cut_write_then_start``                             a 64-DW MWr cut after 3 beats with
                                                          the receive register empty, an MWr
                                                          sent in containment and one after
                                                          the release, no malformed TLP
                                                          detected or reported, the first
                                                          dropped and the second written
``test_cut_write_behind_held_beats``                      the same with W held, so that the
                                                          cut reaches the parser on the
                                                          first beat after the fall
``test_cut_at_dw4_start``                                 an MWr that starts at DW4 and is
                                                          cut in its second beat, then an
                                                          MWr at DW4, no error
``test_cut_completion_judged_with_zero_data``             a 16-DW CplD cut after its first
                                                          beat reaches the tracker as 2
                                                          beats with no DW enabled, and the
                                                          next CplD is delivered whole
``test_shared_beat_cpld_then_cpld``                       a 32-DW CplD ending at DW2 of its
                                                          fifth beat and one starting at DW4
                                                          of it, with a link down or a
                                                          software trigger timed so that
                                                          the shared beat meets the first
                                                          contained cycle, or with the first
                                                          CplD's path held there. The port
                                                          drains within 32 cycles, every
                                                          CplD reaches the tracker whole,
                                                          and after the release the next
                                                          MWr and CplD are delivered
``test_shared_beat_mwr_then_mwr``                         the same with two MWrs, every
                                                          burst with AWLEN + 1 beats and
                                                          WLAST on the last
``test_shared_beat_mwr_then_cpld``                        the same with an MWr then a CplD
``test_shared_beat_cpld_then_mwr``                        the same with a CplD then an MWr
``test_short_cpld_lanes``                                 a 64-DW CplD at DW0 and at DW4
                                                          ending after 5 to 61 payload DWs
                                                          in steps of 8 or after 63, then at
                                                          once a 32-DW MWr and the whole
                                                          CplD, one malformed report each
                                                          and the MWr written, a CplD that
                                                          ends in its start beat not handed
                                                          on, any other handed on in the
                                                          beats of its Length with only its
                                                          received lanes enabled and its
                                                          payload on them, and the whole
                                                          CplD delivered whole
``test_np_full_same_beat_dw0_write``                      the NP queue filled to one short of
                                                          full behind a held AR, then an MWr
                                                          at DW0, an MRd at DW4 of its last
                                                          beat that takes the last entry and
                                                          a further MRd that holds the
                                                          stream, no MWr behind them written
                                                          while they wait, the reads behind
                                                          the MWr issued after its BRESP and
                                                          in request order, one pulse per
                                                          request and no error
``test_np_full_same_beat_dw4_write``                      the same with the MWr at DW4
``test_np_full_next_beat_dw0``                            the same with the MRd at DW0 of the
                                                          beat after the MWr
``test_np_full_next_beat_dw4``                            the same with the MWr at DW4 and
                                                          the MRd at DW4 of the beat after it
``test_np_held_over_link_blip``                           an MRd held in the parser by a full
                                                          NP queue through a ``link_up`` low
                                                          of one cycle, no pulse for it or
                                                          for the discarded queue, and one
                                                          pulse for a request after the
                                                          release
``test_np_release_waits_for_discard``                     a full NP queue behind a held AR,
                                                          contained with AR then taken and
                                                          released once ``rx_idle`` rises,
                                                          the queue empty by then and one
                                                          pulse for every queued request
``test_np_in_receive_register_over_link_blip``            a full NP queue, one MRd waiting in
                                                          the parser and two in the receive
                                                          register through a ``link_up`` low
                                                          of one cycle, with no pulse for any
                                                          of them
``test_np_in_receive_register_over_two_cycle_link_down``  the same through a low of two
                                                          cycles
``test_np_malformed_in_receive_register_over_link_blip``  the same through one cycle with the
                                                          last MRd malformed, which is
                                                          dropped and reported once
``test_np_malformed_taken_in_link_blip``                  a one-cycle ``link_up`` low 1 to 4
                                                          cycles after a malformed MRd is
                                                          sent, one round taking it in the
                                                          low cycle, and no pulse after the
                                                          fall
``test_np_offered_while_link_down``                       one-beat MRds, malformed MRds and
                                                          CfgRd0s offered back to back
                                                          through a ``link_up`` low of 1 to
                                                          5 cycles, with and without
                                                          containment before the fall, as
                                                          many pulses after the fall as
                                                          requests taken after the rise
``test_np_held_at_ready_over_link_down``                  the same requests held at
                                                          ``rx_ready`` low by a full NP
                                                          queue through a ``link_up`` low of
                                                          1 to 30 cycles, taken before or
                                                          after the rise
``test_zero_length_read_after_long_reads``                eight 64-DW MRds, then a
                                                          zero-length MRd at DW lane 4 to 7
                                                          of its 32-byte block, with no AXI
                                                          read for it and one CplD of one
                                                          DW of zero data, byte count 1 and
                                                          lower address bits 1:0 of 00
========================================================  ===================================

The last two NP tests failed on the design before the receive register
carried the link state of each beat. In every round of ``test_np_offered_while_link_down``
and in the 3, 5 and 8-cycle rounds of ``test_np_held_at_ready_over_link_down``
the request taken in the last low cycle reached the parser after the rise and
gave one pulse more than the requests received after the rise.

A second bench, ``tb_rx_fence``, drives the MSI-X queue and the read engine
alone, with the BRESP and MSI-X counts set by the test. In the stays-passed
tests every item is through its fences while its output is held, and the
count then runs on by 0x9000, more than half of its 16-bit range, before the
output is opened.

=======================================  ===========================================
Test                                     Stimulus and checks
=======================================  ===========================================
``test_msi_fence_stays_passed``          three MSI-X writes held by ``msi_ready``
                                         low while the BRESP count runs on, then
                                         accepted in order with their addresses and
                                         data
``test_msi_fence_after_flush``           two writes through their fences discarded
                                         by containment, then a write whose fence is
                                         still ahead, accepted only once the count
                                         reaches it and after the write that was
                                         already offered
``test_read_write_fence_stays_passed``   an MRd split into two AXI reads and a
                                         second MRd held by ARREADY low while the
                                         BRESP count runs on, then issued in order
``test_read_msi_fence_stays_passed``     the same while the MSI-X count runs on
``test_read_fence_after_flush``          two MRds through their fences discarded by
                                         containment, then an MRd whose fences are
                                         still ahead, issued only once both counts
                                         reach them and after the read that was
                                         already offered
=======================================  ===========================================

``dv/unit/contain`` drives ``odr_contain`` with the reports of its units at
the cycles in which those units give them. A malformed TLP triggers in its
error cycle and is reported 2 cycles later, and the completion checks report
an unexpected CplD in the cycle in which they judge it.

=============================================  ===================================
Test                                           Stimulus and checks
=============================================  ===================================
``test_check_error_after_trigger``             trigger at 100 and judgement at
                                               101, the MWr logged with its
                                               header, counts at 102 and 103
``test_check_error_order_sweep``               judgement from 3 cycles before to
                                               3 after the trigger, the log taken
                                               by the earlier error cycle and on
                                               a tie by the lower code, the count
                                               2 cycles after the judgement
``test_check_error_at_status_clear``           a W1C of bit 7 in the cycle of the
                                               judgement leaves the bit set
``test_check_error_at_log_clear``              a log clear in the cycle of the
                                               judgement logs the CplD
=============================================  ===================================

Formal proofs
-------------

SymbiYosys proofs cover what simulation reaches least easily. They run
with ``make formal``, which is part of CI, and the target fails when a proof
fails, errors or ends undecided, when a bounded task does not pass to its
stated depth, or when a cover property is not reached. The tasks run in
parallel (``FORMAL_JOBS``, one per core by default). Each harness under ``dv/formal``
instantiates the unit with its interfaces, drives every input from a free
value and states the interface protocol as assumptions. Two writes, one tag
or one line slot are chosen freely and followed through the unit, so that a
pass holds for every choice.

=======================  ==========================  ===================  ==================================
Task                     Unit                        Result               Properties
=======================  ==========================  ===================  ==================================
``odr_wcb_prove``        ``odr_wcb``, 4 lines        proved, k-induction  surviving writes leave in write
                                                     of length 8          order, a cancel follows the
                                                                          doorbell supersede rule, a
                                                                          cancelled byte never leaves, a
                                                                          surviving byte leaves once with
                                                                          its line, and a committed live
                                                                          line is sent within 5 cycles
                                                                          while both readies are high
``odr_wcb_cover``        ``odr_wcb``, 4 lines        every cover reached  includes a cancel after a full
                                                     within 22 cycles     wrap of the 4-bit line sequence
                                                                          (step 20)
``odr_wcb_lag``          ``odr_wcb``, 4 lines        bounded, 20 cycles   the sent pointer stays within half
                                                                          the sequence range of the tail
``odr_wcb_store_prove``  ``odr_wcb_store``, RAM,     proved, k-induction  a read returns the line last
                         4 lines of 2 bits           of length 5          written to its slot, and a read
                                                                          and a write of one cycle use
                                                                          different banks
``odr_wcb_store_cover``  ``odr_wcb_store``, RAM,     every cover reached  includes a line read back after
                         4 lines of 2 bits           within 12 cycles     its slot moved to the other bank
``odr_cpl_prove``        ``odr_cpl``, 8 tags         proved, k-induction  no tag issued while outstanding,
                                                     of length 2, 296 s   only a waiting tag of the
                                                                          matching generation retired,
                                                                          anything else reported as
                                                                          unexpected without a state
                                                                          change, one end and one return
                                                                          per issue, every tag fresh, free,
                                                                          held or outstanding exactly
                                                                          once and never twice on the free
                                                                          list, also across a release, no
                                                                          index given out while it rests,
                                                                          a rest after every timeout that
                                                                          only an examination of the index
                                                                          or containment ends, and a
                                                                          completion judged in
                                                                          containment matches only a tag
                                                                          still waiting at the end of the
                                                                          trigger cycle
``odr_cpl_cover``        ``odr_cpl``, 8 tags         every cover reached  includes a reissue after every
                                                     within 32 cycles,    fresh index is used and a held
                                                     36 s                 index outside containment
``odr_tx_out_prove``     ``odr_tx_out``, beat data   proved, k-induction  for each source, the credits
                         tied to zero                of length 2, 15 s    consumed in the link period equal
                                                                          those of the TLPs that started and
                                                                          were not nullified, those held,
                                                                          the two refund stages and the
                                                                          refunds given, the refunds given
                                                                          and due equal the credits of the
                                                                          dropped and nullified TLPs, a
                                                                          refund reaches the counters two
                                                                          cycles after its cause, none in
                                                                          the cycle after ``link_up`` low,
                                                                          and TLPs start in grant order
``odr_tx_out_cover``     ``odr_tx_out``, beat data   every cover reached  a refund of a granted TLP dropped
                         tied to zero                within 16 cycles     in containment, of a TLP ended by
                                                     (step 2 and 5), 1 s  an empty nullified beat and of a
                                                                          kept first beat, and a nullified
                                                                          TLP of an ended link period
=======================  ==========================  ===================  ==================================

The times of the tracker and transmit tasks, here and under Reach tasks below,
are the wall-clock seconds of one run of each task with ``sby -f`` as
``make formal`` runs it, with at most two solver processes at a time while
place-and-route jobs loaded the machine.

The buffer proof checks the rules of the "Doorbell supersede" and "Outcome at
the device" sections of the specification. It tracks one byte of each of two
beats, the younger taken in a later cycle, from the write port to the
descriptor handshake on the line port. A byte survives until a later write
merges over it or a supersede clears it. The older byte, when it survives,
must be handed over no later than the younger one. A clear is legal only when
the cleared byte belongs to a full-cover write, the clearing beat is a later
full-cover write of the same doorbell, the line is still uncommitted, no write
since has raised the floor and no full-cover write of that doorbell was
placed in between.

The tracker proof follows one tag through issue, completion, timeout,
containment and return, and keeps a model of it (outstanding, waiting, at its
fence, generation). A completion must retire only the watched tag while it
waits with the generation that the completion carries, and any other
completion must be reported as unexpected without being applied. Every tag
must be exactly once among the never-used indices, the free list, the held
and the outstanding tags, and the free list never holds an index twice. A
held tag is held for unjudged completions, for its rest or for both, and the
tag count adds the held tags that wait for their rest alone, because
``tags_used`` leaves them out. The model starts a rest in the cycle after a
timeout of the watched tag and requires the resting flag from the next
cycle on, unless containment comes in between. The flag may fall only after
an examination of the index by the scan or after a contained cycle, and the
index must never be given out while the flag is up.
The tracker is built with ``TAGS`` set to 8, and the tag
field keeps its 8-bit layout. Completions may arrive in any cycle around a
release, because the proof no longer assumes the receive side's flush.

The store proof runs the large build's line store, two single-port banks
behind ``odr_spram``, and follows one freely chosen slot. Every read of that
slot must return the line last written to it, and a read and a write in the
same cycle must use different banks. The data side is assumed never to read
the slot that it writes, because it waits while the data pointer is at the
open line.

The transmit proof runs ``odr_tx_out`` on its own, driven as ``odr_tx``
drives it: ``consume`` is the unit's own three take outputs and
``consume_data`` the credit field of each source's beat. A model follows every
TLP from its take to its last beat on the stream. It keeps the TLPs that are
granted and have not started (at most two, in grant order) and the TLP on the
stream, each with its source, its data credits and a mark when it was granted
up to a cycle with ``link_up`` low. Such a TLP belongs to the link period that
ends, and its credits count nowhere in the next one. Containment drops the
granted TLPs but for a first beat that waits on the stream, and a TLP ends
nullified when ``tx_nullify`` is high with its last beat. For each source, the
model counts the header and the data credits below from the first cycle of
the link period.

===============  ===========================================================
Count            Credits
===============  ===========================================================
consumed         of every take
live             of the TLPs of the period that started on the stream and
                 were not nullified
held             of the TLPs of the period that are granted and have not
                 started
first stage      due from a contained cycle or a nullified end of the cycle
                 before
second stage     due in this cycle
given            on ``refund_hdr`` and ``refund_data`` in the earlier cycles
                 of the period
cut              of the TLPs of the period that containment dropped before
                 they started or that ended nullified
===============  ===========================================================

The proof shows that in every cycle, for each source and for header and data
credits alike:

- consumed equals live plus held plus both stages plus given
  (``a_tx_out_balance_hdr``, ``a_tx_out_balance_data``), so the unit never
  returns more credits than it took;
- cut equals both stages plus given (``a_tx_out_cut_hdr``,
  ``a_tx_out_cut_data``). A TLP that leaves whole is never refunded, and every
  credit of one that does not is returned;
- the unit's summed refund terms (``return_hdr``, ``return_data``) equal the
  first stage and its refund outputs equal the second (``a_tx_out_terms_hdr``,
  ``a_tx_out_terms_data``, ``a_tx_out_refund_hdr``, ``a_tx_out_refund_data``).
  A refund therefore reaches the counters exactly two cycles after its cause;
- nothing is refunded in the cycle after a cycle with ``link_up`` low
  (``a_tx_out_link_refund``);
- at most one source takes in a cycle, a grant always finds room, a TLP
  starts only when one is granted and never inside another, a last beat
  belongs to a started TLP, and a first beat that waits in containment is a
  granted one (``a_tx_out_one_grant``, ``a_tx_out_grant_room``,
  ``a_tx_out_start_granted``, ``a_tx_out_start_framed``,
  ``a_tx_out_finish_started``, ``a_tx_out_keep_granted``).

A refund whose link period ends before it reaches the counters is dropped
by both stages, as the counters drop the consumed credits of that period.
The harness assumes only what ``odr_tx`` guarantees: the first cycle is in
reset, a posted or completion beat that is not taken stays with the same
fields unless the cycle is contained (containment flushes both sources), no
first beat comes inside a TLP of its source, and a non-posted request is one
beat. ``contained``, ``link_up``, ``tx_ready``, ``p_ok``, ``np_valid``,
``cpl_req``, the reset after the first cycle and every credit amount are free,
so the proof also covers requests that ``odr_tx`` holds back while
``link_up`` is low.

Induction closes because the invariants below are asserted and proved in the
same task, never assumed:

- ring pointers in order (data, descriptor, commit, tail), occupancy plus the
  opens on their way at most 4, the floor between commit and tail, the
  open line not passed by the data pointer, and the commit unit's copy of
  the data pointer equal to the pointer in the data path;
- every valid doorbell table entry names a line in the ring, and unused
  entries stay invalid;
- each line's live flag equals its byte enables, and a predicted merge
  merges unless a ring clear came between;
- each tracked byte is at exactly one stage with that stage's fields, keeps
  its order with the other tracked byte, and a protected doorbell byte stays
  below the floor;
- FIFO read pointers below their depth and counts matching the pointers;
- for the line store, the tracked line held in the bank that its flag names;
- for the transmit output stage, the model's held credits equal ``held_hdr``
  and ``held_data`` plus the grant of the cycle before (the unit counts a
  grant a cycle late), the granted TLPs match the first beats in the output
  register and the overflow slot, the TLP on the stream matches ``tlp_src``,
  ``tlp_need`` and ``tlp_old``, and the lock, the TLP state of each source and
  the first and last beat flags of the two registers agree;
- for the tracker, the per-tag free list, tag state, list positions,
  read-out stages and fence ends, a rest only on a tag that has stopped
  waiting and never on a listed or never-used index, a rest start only on a
  ready tag, a swept tag that neither rests nor has a completion to judge or
  settle, every tag free in the table while the tracker reports itself
  drained, and for its fence queue the marks of each scan between the head
  and the scan pointer.

The prove tasks cut a few nets to free inputs, which can only make a pass
harder: the deadline scan outputs, the reached flags of the line table and
the barrier counts of the buffer, and the timeout age and the two fence
distances of the tracker. The timeout age register also ages the rests, so
the proof lets a rest end at any examination. The cover and lag
tasks run on the uncut design, and a cut net that is not found by name fails
its task. The lag check is bounded, because its induction did not close
within 15 minutes. Twenty cycles reach a full wrap of the 4-bit line sequence
from reset (16 line opens behind a 3-cycle pipeline), and the same property
runs in every simulation as ``a_wcb_sent_lag``.

The harnesses reduce widths where the rule does not depend on them, and you
should keep this in mind when you read a pass.

- The buffer sees two 64-byte lines, whole-DW strobes in the lowest two DWs
  of each beat, zero data, two doorbells at fixed free places, hold limits of
  0 to 3 cycles, and target decode that matches the address (a full-cover
  write is one beat enabling its doorbell's DW alone).
- The line store holds 4 lines of 2 bits, because the bank choice depends
  on neither the line width nor the ring size.
- The tracker sees two AXI IDs, segments of one or two R beats, requests of
  at most 7 DWs, a timeout of 0 or 1 microsecond with a free tick, fences
  that a free input opens, and a requester ID that either matches or differs.
  Completions arrive whole with one beat per 32-byte block of payload (at
  most 256 bytes).
- The transmit output stage sees beats whose data, line count, tag and event
  fields are zero, because no credit term reads them. The credit fields keep
  their widths of 8 and 12 bits.

Every formal property of the buffer, the line store and the tracker is also
written as a concurrent assertion with a cover property, in
``odr_wcb_order_checker``, ``odr_wcb_store_checker`` and
``odr_cpl_tag_checker``, which follow every write, every stored line and every
tag in each simulation.

Reach tasks
~~~~~~~~~~~

The file ``dv/formal/odr_reach.sby`` holds six more tasks on the same
harnesses, which settle cover properties that simulation reaches rarely or
never. They run in ``make formal`` with the others. The ``cpl_turn`` task
narrows the tracker harness with ``odr_cpl_turn_env`` to clean configuration
writes on tag 0, without sends, ticks, screen marks or containment, because
the free harness did not get through the steps below the turn in reasonable
time. A trace of the narrowed harness is also a trace of the free one, and no
assertion is proved in this task. The ``cpl_rest`` task narrows it in the same
way with ``odr_cpl_rest_env`` to clean configuration writes on tag 0 with a
timeout of 0 and every send naming index 0, so that a tick and one scan round
end a rest. Containment may come in this task, but no release. The
``cpl_rest_rule`` task proves the rest rule of the specification by induction
on the free harness. It leaves out the tracker invariants, because each of
its assertions follows from the registers of the scan within two cycles. A
bounded check would not do here, because the first rest of the free harness
comes at step 13.

=================  ============  ==============================  ========================================
Task               Mode          Result                          What it shows
=================  ============  ==============================  ========================================
``cpl_apart``      prove, 2      proved, k-induction of length   ``rd_free_valid`` and ``wd_go`` of
                                 2, 279 s                        ``odr_cpl`` are never high together, with
                                                                 the invariants and cut nets of
                                                                 ``odr_cpl_prove``
``cpl_return``     cover, 32     every cover reached             a configuration write's end and a read's
                                 (step 3 and 7), 14 s            tag return, each on its own
``cpl_turn``       cover, 32     reached at step 28, 55 s        a full turn of a tag's 2-bit generation,
                                                                 then a completion that ends the fifth
                                                                 request on the index (``c_cpl_turn``)
``cpl_rest``       cover, 32     every cover reached             a rest that ends while its index is held
                                 (steps 14 to 19), 51 s          for an unjudged completion
                                                                 (``c_cpl_rest_end_held``), or in the
                                                                 cycle in which that completion settles
                                                                 (``c_cpl_rest_settle``), containment
                                                                 that ends the rest of a held index
                                                                 (``c_cpl_rest_contain``), and the sweep
                                                                 that lists the index
                                                                 (``c_cpl_rest_sweep``)
``cpl_rest_rule``  prove, 2      proved, k-induction of length   an index rests only after its timeout,
                                 2, 9 s                          none rests from the second contained
                                                                 cycle on, and none rests at a release
``wcb_reuse``      cover, 24     every cover reached             a line opened with 1, 2 or 3 lines of the
                                 (steps 4 to 6)                  4-line ring not yet described, the last
                                                                 only with one write's beats placed in
                                                                 alternating lines
=================  ============  ==============================  ========================================

Review cases
------------

Every row of the plan reviews is listed in ``doc/design_review.rst`` with the
test or run that covers it.

Mutation runs
-------------

A mutation run checks that the tests find real faults. The table
``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults, half in
control logic (state, handshakes, counters and the compares that steer them)
and half in the datapath. The lines were drawn once with ``shuf`` from the
logic lines of the mmio, wcb, tx, cpl, rx, contain and regs units, which
``dv/mutants/logic_lines.sh`` lists for the files you give it. It leaves out
comments, declarations, port lists, instance connections, reset conditions
and assignments of a bare constant. A line with no natural one-line fault (the
first line of a multi-line statement, a plain register load) or of the other
kind was passed over for the next one drawn. Each row gives the file, a line
number, the kind, the old and the new text of the line, the test that must
catch the fault (a pytest ``-k`` selection), the build it runs on and, for a
waived row, the reason.

CI runs ``make mutants`` beside ``make formal``, after its other targets. You
can start it yourself with::

    ODR_BUILD_JOBS=1 make mutants MUTANTS_ARGS="--jobs 6"

For every row, ``dv/mutants/run.py`` copies ``rtl/`` into its own folder under
``$(BUILD)/mutants`` and replaces the row's line with the new text, keeping
its indentation, and reads the copy back to make sure that the fault is in
place. It then builds the copy through ``ODR_FILELIST`` and ``ODR_BUILD_DIR``,
without coverage counts unless ``ODR_COVERAGE`` is set, and runs the row's
test on the row's build with known-issue marks ignored. When the old text is
no longer on the row's line but on exactly one other line of the file, the
row is run on that line and listed as stale at the end, so that you can
correct its line number. When the old text is gone, or is on several lines,
the row ends in error and must be redrawn on the same unit. Each finished
row prints its result and its first failure, and the run ends with a summary
of wall and processor time. You pass options through ``MUTANTS_ARGS``:

=====================  =====================================================
Option                 Effect
=====================  =====================================================
``--jobs N``           rows run at a time, every core by default, with the
                       cores shared among the builds unless
                       ``ODR_BUILD_JOBS`` is set
``--only m04 m22``     runs only the rows named
``--keep``             keeps each copy's simulator build, which a later run
                       reuses while the copy holds the same design
``--timeout S``        wall-clock limit of one row, 3600 s by default
``--clean``            runs every row's test on one unmutated copy instead
=====================  =====================================================

==========  ============================================================
Result      Meaning
==========  ============================================================
killed      the test failed on a check, an assertion or the cycle
            watchdog
survived    the test passed
waived      the test passed on a row that is waived
error       the copy did not build, the test did not run, the
            simulator crashed or the row ran past its wall-clock limit,
            none of which is a kill
==========  ============================================================

``make mutants`` fails unless every row is killed or waived, and at most two
rows may be waived. A survivor must get a test that kills it, or be shown
equivalent and waived with its reason. The tests written for survivors are
kept in ``dv/tests/test_mutant_kills.py`` and run with the other tests. You
should run ``--clean`` after you change a row's test, because a test that
fails on the design itself would count as a kill.

Tests written for survivors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================================  ====  ==========================================
Test                                    Row   What it checks
======================================  ====  ==========================================
test_bresp_holds_read_data              m04   read data waits for the BRESP of an older
                                              DMA write
test_host_r_backpressure                m05   multi-segment reads on both ports under
                                              RREADY backpressure
test_dma_writes_aw_stall                m25   DMA writes behind long AW stalls
test_read_waits_for_posted_credit       none  a read behind committed lines that wait for
                                              posted credit (it no longer kills m30)
test_read_waits_for_sent_lines          m30   an MRd leaves only after every older line
                                              has been sent, with posted credit returned
                                              one TLP at a time
test_config_write_responses_both_ports  m22   configuration writes on port 1 and on both
                                              ports at once, each B after its completion,
                                              with its status, in completion order and in
                                              AXI order per ID
test_type_check_failure_logged          m08   a CfgRd0 completion with a wrong byte count
                                              is dropped and logged with its header
======================================  ====  ==========================================

Results
~~~~~~~

The table was run in full with ``--jobs 6`` and ``ODR_BUILD_JOBS=1``
on the design in which the buffer was split into its beat, commit and
supersede stages. Rows m01 and m09 were run again after the CplD request queue
of ``odr_rx_cpld`` was put into two column banks, which moved the line of m01,
and ``make mutants`` in CI runs every row on the current design. The run took 843 s of wall time and 4,306 s of processor
time on a shared 8-core machine, most of it in building the 30 copies. A
``--clean`` run on the same design passed every row's test, and no row was
stale. Rows m01 and m20 were run again, and killed, after the read engine and
CplD formation were split into sub-modules, which moved them into
``odr_rx_cpld_form`` and ``odr_rx_rd_plan``.

In the ``make mutants`` step of the ``.ci/run`` check run on the current
design, held to 4 cores, the rows ran 4 at a time and took 743 s of wall time
and 2,342 s of processor time, with 28 killed and 2 waived.

==========================  ====
Result                      Rows
==========================  ====
killed                      28
survived                    0
waived                      2 (m09, m18)
error or timeout            0
==========================  ====

Rows m12 and m15 are killed by the simulated-time limit of their test, which
counts as the testbench's cycle watchdog. Every other kill is a failed check
or a concurrent assertion.

Three rows were drawn again with ``shuf`` on the same unit and kind, because
their old text had left the design. Row m08 (data, contain) had faulted the
counter backlog of ``odr_contain``, which was removed, and now faults the
header-valid flags of the error log. Row m03 (control, contain) had removed
``units_idle`` from ``drained``, a line that now also takes ``host_busy``, and
now drops ``rx_idle`` from ``units_idle``. Row m23 (data, wcb) had faulted
``beat_upper`` in ``odr_wcb.sv``, which moved into the new beat stage, and now
faults the doorbell flag that a merging beat adds to its line. The rows whose
text moved (m04, m05, m08, m09, m13, m18, m21, m22, m25, m28 and m30) were
given their new line numbers. Row m22 is now caught by
``test_config_write_responses_both_ports`` and m30 by
``test_read_waits_for_sent_lines``. Both had survived their earlier tests,
because the test of m22 wrote the configuration space of port 0 alone and the
test of m30 let posted credit flow freely once the read was queued.

Row m09 is waived as argued equivalent, not proved. The fault turns the
completion tracker's UR event into a second CA event. Since the receive
screen reports UR, CA, CRS and poisoned completions from the header, the
tracker marks every such event of its own as a repeat (``cpl_repeat``), and
``odr_contain`` drops it, while UR and CA fail the request alike, so the fault
cannot reach a port output. An eqy run on the flattened small build, with the
tracker's event register and ``cpl_repeat`` left unmatched so that one
partition holds both, was stopped after 11 minutes while eqy was still
partitioning, so no proof exists.

Row m18 is waived and stays argued equivalent, not proved. The parser gives
every completion First BE and Last BE 1111, so the lane enables of a
completion beat are 0000 or 1111, and their OR and AND agree. No eqy or mcy
proof was made, because the argument needs the parser's rule carried through
the beat queue into the DMA unit, and with the unit's inputs free a
completion beat with a partial First BE tells the two apart. A check added to
a copy of the design stopped the simulation on any partial lane in a
completion beat, and it never fired in 24 cases with host reads (14 of
``test_reads``, three of ``test_system`` and the seven of
``test_mutant_kills``).
