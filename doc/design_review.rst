Design review
=============

The architecture was reviewed before design work started. The reviewers had
the requirements and the plan only, worked concrete cases through it, and
reported the faults they could show with a failing case. Each row below gives
that case, its severity, the change made (or the reason for none) and the test
or run that covers it. A row whose test has not been written yet says so.
Rows R54 to R67, at the end of the last table, review in the same way the
later changes to short CplDs, to the word queue and write stage of the
reassembly read-out and to the read return lists.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The device sends an MWr, then an MSI-X write or a poisoned MWr, then
       the final CplD of an MMIO read. The MSI-X or poisoned write took a
       fence number but never gets a BRESP, so the read, later DMA reads and
       later MSI-X writes wait forever.
     - hang
     - Only writes that issue an AW take a sequence number. MSI-X and dropped
       writes take the current number as their fence.
     - ``test_dma_reads``: ``test_upstream_order`` sends DMA writes with MSI-X
       and poisoned writes between them, then an MMIO read completion, a DMA
       read and another MSI-X write, and checks that all complete in order.
       ``test_msix_fence`` checks the MSI-X fence alone.
   * - 2
     - A doorbell's table entry points at line sequence s. The doorbell stays
       idle while the line sequence wraps, then rings. Line s now holds
       another queue's tail at the same offset, and its bytes are cleared.
     - data loss
     - A table entry is used only if its line is uncommitted, at or above the
       supersede floor and holds the doorbell's 64-byte address. Entries of
       committed lines are invalidated before the sequence can wrap onto
       them.
     - ``test_doorbell``: ``test_sequence_wrap`` leaves one doorbell idle for
       one to four full sequence wraps while another doorbell's value sits at
       the same line offset, then rings it, and ``test_random_doorbell_mix``
       runs a long supersede mix against the reference model. ``make model``:
       the pipeline model checks that a supersede never clears a byte it may
       not cancel, and its finding "Stale entry on another address"
       reproduces this case on a variant.
   * - 3
     - CfgRd0 at ECAM offset 0x10 returns a legal CplD with Lower Address 0
       and Byte Count 4. The tracker expects address 0x10 and drops it as
       unexpected, so enumeration times out. A 2-byte read and any CfgWr0
       fail the same way.
     - hang
     - The request type is kept per tag. Configuration completions are
       checked for Byte Count 4, Lower Address 0 and length, and the address,
       byte-count and RCB checks apply to memory reads only.
     - ``test_reads``: ``test_config_read_0x10`` and ``test_config_accesses``
       (1-, 2- and 4-byte configuration reads, CfgWr0 at a non-zero offset,
       device numbers other than 0).
   * - 4
     - A 1-byte store at line offset 0 and an 8-byte store at offset 4 merge,
       a commit follows, and the run builder sends a 3-DW MWr with First BE
       0001, which is malformed. A strobe hole in the last DW does the same.
     - protocol violation
     - A partly enabled DW starts a run only with enables contiguous up to
       byte 3 and ends one only with enables contiguous from byte 0. Any
       other partly enabled DW is its own 1-DW MWr.
     - The device model checks the byte enables of every received TLP.
       ``test_mmio_write``: the review case and random sparse-strobe writes in
       a combinable window.
   * - 5
     - A device issues 32 MRds of 512 bytes that fill the completion buffer,
       then more. With NP credits returned at the receive handshake, the next
       MRd reaches the head of the stream, ``rx_ready`` falls, and posted
       writes and completions behind it stall.
     - deadlock
     - The port pulses ``rx_np_release`` when an inbound NP request leaves the
       receive queue, and the data link layer returns NP credits only then.
     - ``test_dma_reads``: ``test_completion_buffer_overflow`` sends more MRds
       than the completion buffer holds with posted writes and MMIO
       completions behind them, and ``test_np_release_credits`` runs the link
       partner's NP credits to zero while credits return only on
       ``rx_np_release``.
   * - 6
     - Software contains a port with the link up. Release clears consumed
       credits, so the next update is read as free credits and the device
       overruns. After a link-down containment the new initial credits are
       also lost.
     - hang or overflow
     - Credit state is cleared only when ``link_up`` falls, never on release.
     - ``test_contain``: ``test_release_after_trigger`` (software trigger with
       the link up) and ``test_release_after_retrain`` (link down with
       retraining during containment), each followed by traffic under the
       device model's credit checker.
   * - 7
     - Tag 7 is outstanding when a fatal error contains the port. Software
       releases, tag 7 is reused, and the old completion arrives and passes
       every check, so the CPU gets the wrong data.
     - data corruption
     - The tag carries a 2-bit generation that advances whenever a request
       fails by timeout or containment, and tags are allocated round robin.
     - ``test_reads``: ``test_containment_late_completion`` contains the port
       with tags outstanding, releases, reuses the tags and sends the late
       completion, which must be logged as unexpected while the new read gets
       its own data.
   * - 8
     - A drive stops returning posted credits with the link up. Doorbells
       fill its ring, the next write waits on WREADY, and MMIO writes to every
       other port stall behind it. Nothing contains the port.
     - hang across ports
     - A transmit-stall error (work waiting and no TLP granted for a
       programmable time) is fatal and contains by default. AR stalls for
       every port while one port's tags are exhausted, until the completion
       timeout frees them, and the specification states that limit.
     - ``test_contain``: ``test_posted_stall_doorbells`` freezes one port's
       posted credits while both ports take doorbells. The frozen port is
       contained within the programmed stall time and the other keeps flowing.
   * - 9
     - With all 64 tags out on 256-byte segments, 512 R beats are owed, so
       the last answer after a trigger leaves about 515 cycles later. Even 64
       one-beat reads exceed 64 cycles.
     - target miss at high load
     - No change to the target. Failed reads need no buffer read and leave at
       one beat per cycle. The benchmark has 16 single-beat reads outstanding,
       one per ID, and also reports the all-tags figure.
     - ``test_contain``: ``test_read_answer_latency`` (16 single-beat reads,
       24 cycles against 64) and ``test_read_answer_latency_full`` (64 tags on
       256-byte segments, 520 cycles, reported).
   * - 10
     - With the NVMe layout, 8 lines turn over every 19 cycles, about 38% of
       doorbell values are still sent, and the small build reaches about
       2.6x.
     - target miss on the small build
     - No change to the line counts, which are required. The target is met on
       the 32-line buffer, and the small build's figure is reported and listed
       as a known miss if it falls short.
     - ``test_doorbell``: ``test_coalescing_benchmark`` on both builds, each
       held to the target. The small build measures 1.22, below the estimate,
       because its ring keeps about 5 uncommitted lines, and is a listed known
       miss (see the README).
   * - 11
     - One-DW non-combinable writes at one per cycle each need a RAM write at
       close and a RAM read to transmit, so the large build's single-port
       line store caps the port at half a write per cycle.
     - throughput
     - A line committed as it closes, with no older line waiting, goes from
       the staging register straight to the transmit unit. Only waiting lines
       are written to the RAM.
     - ``test_mmio_write`` on both builds: ``test_one_dw_throughput``, which
       holds each build to one MWr per cycle and measures 1.00 on both. A
       queue of closed lines in flops sits ahead of the line store. The large
       build's store has two single-port banks that each hold every line, and
       a closing line is written into the bank that the read leaves free.
       ``dv/unit/wcb``: ``test_full_ring_throughput`` stalls the transmit side
       until the ring is full and expects a line in every cycle after it.
   * - 12
     - The 94% inbound figure assumes a receive beat every cycle, while a
       Gen5 x4 link gives about 84% of the W channel for 256-byte writes.
     - benchmark definition
     - The benchmark offers a receive beat every cycle on every port, and the
       specification says so. The target is unchanged.
     - ``test_inbound``: inbound throughput benchmark.
   * - 13
     - A DMA read completion is stamped with the commit pointer, so it can
       pass a host write that already has its early B but is still held for
       combining.
     - ordering
     - First kept, then reversed by row S3, which replaces it.
     - See row S3.

Second review
-------------

A second reading of the requirements and the plan found six more cases. The
plan was changed for each, and the rows below give the case, its severity,
the fix and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A drive returns posted credits but no non-posted credits. Reads take
       tags and wait in the NP source while doorbells are still granted, so a
       port-wide "no TLP granted" timer never fires, and unsent reads never
       time out. The tags run out, the request queue fills and AR stalls for
       every port.
     - hang across ports
     - Each transmit source has its own stall timer, restarted only by a grant
       to that source. The completion timeout counts from transmission.
     - ``test_contain``: ``test_nonposted_stall`` withholds NP credits while
       posted credits flow, and ``test_completion_stall`` does the same for
       completion credits. The port is contained within the stall time and
       the other port's reads are still answered.
   * - S2
     - The link layer advertises 32 NP credits. Containment with the link up
       drops 32 MRds without a release pulse, and release clears queued
       requests without pulses, so after release the drive has no NP credits.
     - hang after release
     - ``rx_np_release`` pulses once for every NP TLP accepted, including those
       dropped in containment or discarded from the queue, and never for
       requests received before ``link_up`` fell.
     - ``test_contain``: ``test_nonposted_during_containment`` sends 32 and
       more MRds during containment with the link up, releases, and checks the
       link layer model's NP credit count with further MRds.
   * - S3
     - A CPU writes device register X in a combining window and gets its early
       B, then sets a flag in host memory. The drive reads the flag by DMA,
       and a completion stamped with the commit pointer passes the held write
       of X.
     - ordering violation
     - When a completion reaches the head of the completion source the buffer
       commits every line, and the completion is stamped with the tail.
     - ``test_dma_reads``: ``test_held_write_then_dma_read`` with a long hold
       limit. ``test_reads``: ``test_read_after_held_write`` checks the same for
       an MMIO read.
   * - S4
     - A drive sends an MSI-X write and then the completion of a host read.
       The interrupt output is stalled, but the tag is ready at once, so the
       read data reaches the CPU before the interrupt.
     - ordering violation
     - A tag becomes ready, and a DMA read issues its AR, only when every MSI-X
       write received before it has been accepted at the interrupt output.
     - ``test_dma_reads``: ``test_msix_holds_read_data`` holds ``msi_ready`` low
       and checks that the R data and the DMA read follow the interrupt
       message.
   * - S5
     - The DMA write engine keeps 16 writes outstanding on one AWID. AXI does
       not order the visibility of writes to different addresses before their
       BRESPs, so an NVMe completion entry can be visible before its data.
     - ordering (integration)
     - The specification states as a condition of use that the fabric on each
       DMA master makes writes of one ID visible in issue order.
     - Stated in the specification's conditions of use. No test, because
       AxiRam applies writes in order.
   * - S6
     - A one-beat doorbell MWr waits for ready while the link layer replays.
       Containment triggers, ready rises 20 cycles later, and a complete good
       TLP leaves after the 4-cycle bound.
     - target miss
     - In containment ``tx_eop`` and ``tx_nullify`` can rise on a beat already
       waiting for ready, and the link layer samples both at the handshake.
       The checker's stability assertion exempts these two signals.
     - ``test_contain``: ``test_trigger_tx_ready_low`` holds ``tx_ready`` low at
       the trigger on a one-beat TLP and on the last beat of a longer one.

Commits under ring pressure
---------------------------

The buffer's commit rule was changed so that ring pressure commits only what
the transmit side takes soon, and the new rule was reviewed the same way. The
review worked full rings, flushes, deadlines and containment through the
write-combining section of the interface specification and found five cases.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A full-cover ring opens a line in the cycle in which a read commits
       every line. The ring clears the older value of its doorbell, whose B
       was issued before the read's AR, but the read is stamped with the tail
       before the ring's new line, so the read passes both values.
     - ordering violation
     - The clear is made when the ring is placed, and a ring that opens a line
       while a read or a completion commits every line does not supersede, so
       both values are sent. The buffer had cleared the value in that cycle.
     - ``dv/unit/wcb``: ``test_flush_at_supersede`` sweeps a flush across the
       ring's placement, checks each flush point against the two values, and
       fails without the fix.
   * - C2
     - A 4 KB write is still arriving when the port is contained. If the
       buffer discarded its lines only once, the later beats would refill the
       ring, no line could leave, and the write and the W channel would stop.
     - hang
     - No change to the design, which takes and discards every beat while
       the port is contained and holds no line. The specification now says
       so.
     - ``dv/unit/wcb``: ``test_contained_discard`` offers beats while
       contained and checks that the port never stalls.
   * - C3
     - A second ring that supersedes into a line that already took an earlier
       deadline could move the line's deadline later, past the hold limit of
       the first pending value.
     - bound miss
     - No change to the design, which keeps the earlier of the two deadlines.
       The specification now says so.
     - ``dv/unit/wcb``: ``test_db_deadline_inherit`` checks one inherited
       deadline with and without a merge. No test rings a third time into a
       line that already took a deadline.
   * - C4
     - A dead line is never sent, so a read, a completion or a barrier that
       waits for every older line to be sent would wait for ever under a
       literal reading.
     - ambiguity
     - No change to the design, which counts a dead line as sent when it is
       freed. The specification now says so.
     - ``dv/unit/wcb``: ``test_dead_lines`` and ``test_db_dead_line``.
   * - C5
     - A write of ``WCB_HOLD`` while lines are open could either apply to them
       or not, and the two readings send different TLPs.
     - ambiguity
     - No change to the design, which takes the value of ``WCB_HOLD`` in the
       cycle in which it takes the beat that opens the line. The specification
       now says so.
     - ``test_doorbell``: ``test_random_doorbell_mix`` changes the hold limit
       only between its phases. No test changes it while lines are open.

Completions judged after a trigger
----------------------------------

The rule for completions received before containment and judged after the
trigger, and the line store's bank choice, were reviewed in the same way from
the requirements and the specification alone. Five faults were found, all in
the completion rule, and all five are settled as the table shows. The bank choice held in the cases worked through (a
close and a read of one cycle, a full ring of one-DW writes, slot reuse, a line
sent from staging, supersede of a closed line, discard and release with lines
in the store).

The completion timeout rule that was written to settle R4 was reviewed later
in the same way. It says how a completion meets its request's timeout, and
rows R6 to R15 give the cases worked through it. In them, T is the timeout
cycle of the read, the first examination of its tag that finds the timeout
passed. R6 to R13 were faults, and R14 and R15 record cases that came out
right. Where a row names no test, the case is not yet covered.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An MRd of 128 bytes is answered by two CplDs at the RCB. A trigger
       comes at the first beat of the second, and both are judged after it.
       Judged against the requests as they stood at the trigger, the second
       fails its byte-count check, while a check that advances with the first
       passes it.
     - undefined count
     - No change to the design, which already advances the expected byte
       count and address with every completion that the checks pass in
       containment. The specification now says so.
     - ``test_error_counts``: ``test_split_completion_at_software_trigger``
       puts the trigger from 4 cycles before to 4 cycles after the first beat
       of the second CplD and compares the counts with the error model.
   * - R2
     - A CplD with a wrong byte count has its first beat at cycle 96, and a
       malformed MWr triggers containment at 100. The checks judge the CplD
       at 101 and log it in that cycle, ahead of the trigger's error, which
       is taken at 102 and finds the log full.
     - first-error log order
     - ``odr_contain`` now holds the findings of the checks and their header
       for 2 cycles, so the report takes them 2 cycles after the cycle in
       which the checks judge them, as it takes every other error after its
       error cycle. The CplD of the case is counted at 103 and finds the
       trigger's error logged. The specification now says so.
     - ``dv/unit/contain``: ``test_check_error_after_trigger`` runs the case,
       and ``test_check_error_order_sweep`` moves the judgement from 3 cycles
       before to 3 cycles after the trigger. ``test_check_error_at_status_clear``
       and ``test_check_error_at_log_clear`` judge the CplD in the cycle of a
       W1C or a log clear. All four fail on the earlier design.
       ``test_error_counts``: ``test_check_error_report_delay`` lets the CplD
       contain the port amid DMA writes and checks the W strobes against the
       check cycle, and ``test_check_error_log_order`` ends a malformed MWr 2
       to 8 cycles after the CplD's first beat and compares the log with the
       error model.
   * - R3
     - A 9-beat CplD has its first beat in the trigger cycle, and the host
       writes ARM and RELEASE back to back. Release can take effect before
       the checks judge the completion, which is then judged against the
       released port's tags and can count an error on the released port or
       contain it again.
     - undefined count, second containment
     - ``DRAINED`` now waits until every completion received before the
       trigger has left the receive path and the completion checks, and it is
       never set in the first contained cycle. Beats received in containment
       are not waited for, and containment ends a completion with zero data,
       so the wait does not depend on the link partner.
     - ``dv/unit/cpl``: ``test_idle_waits_for_late_completion``, which fails
       on the earlier design. ``test_error_counts``:
       ``test_release_after_trigger_on_long_completion`` and
       ``test_drained_after_long_completion_judged`` also pass on the earlier
       design, because the read's own error answer keeps the port from
       draining for longer than the checks take.
   * - R4
     - The final CplD of a read has its first beat in the cycle in which the
       read's timeout fires. The meeting table applies the completion, while
       the rule for completions whose tag times out after the first beat can
       be read as making it unexpected.
     - undefined outcome
     - Fixed in the design. ``odr_cpl_hold`` counts the completions that the
       receive screen takes while their tag waits and holds the timeout until
       the checks judge the ones received by the timeout cycle. The tracker
       now reports the timeout in the cycle in which it takes it, so the error
       cycle is T + 1 and the tag stops waiting in T + 2. The specification
       says that a completion with its first beat in or before T is applied.
     - ``test_corner``: ``test_completion_at_timeout`` aims the first beat
       from 6 cycles before to 4 after T. ``dv/unit/cpl``:
       ``test_timeout_cycle_sweep`` predicts T from the send, the ticks and
       the scan, and fails on the design that reported the timeout a cycle
       late.
   * - R5
     - ``link_up`` falls while a CplD is part-way through the receive stream
       and no more of it arrives. No rule says what ends the open TLP, and
       completions are checked in the order in which they were received.
     - undefined outcome
     - The fall of ``link_up`` now ends the open TLP in the receive screen and
       the parser, with no error of its own, and the next start after the
       link comes up is an ordinary start. The parser takes the cut behind
       the beats that the receive register still holds from before the fall.
       A cut CplD is judged from its header with zero data, as before. The
       specification now says so.
     - ``dv/unit/rx``: ``test_cut_write_then_start``,
       ``test_cut_write_behind_held_beats``, ``test_cut_at_dw4_start`` and
       ``test_cut_completion_judged_with_zero_data`` cut a TLP, release the
       port and send the next one. All four fail on the earlier design.
       ``test_error_counts``: ``test_link_down_mid_completion`` cuts a 9-beat
       CplD and a 9-beat MWr and compares the counts, the log and
       ``CONTAINED`` with the error model at every step.
   * - R6
     - The final CplD of a read has its first beat in T + 1, the cycle in
       which the timeout is taken and the request fails, which a testbench
       can take as the cycle in which the timeout fires. The completion
       rule makes the CplD unexpected and fails the read. The meeting table
       says only "completion and its timeout in the same cycle", applies the
       CplD and completes the read.
     - undefined outcome
     - The meeting table now has a row for a first beat in T, which is
       applied, one for a first beat in T + 1, which is not applied and is
       unexpected (or reported with its poisoned, UR, CA or CRS code), and
       one for a completion judged in the cycle in which a held timeout is
       taken. The design took the timeout in T + 1 but reported it a cycle
       later, so a testbench that found T from the error cycle placed it a
       cycle late. The timeout is now reported in T + 1.
     - ``test_corner``: ``test_completion_at_timeout`` sends a final CplD and
       the first of three from T - 4 to T + 2 and compares the R response and
       both counts with the error model. ``dv/unit/cpl``:
       ``test_timeout_cycle_sweep`` covers T - 4 to T + 2.
   * - R7
     - A 128-byte MRd gets its first 64-byte CplD at T - 20, and the checks
       pass it at T - 14. Nothing more arrives. The first beat came before
       the timeout cycle, so read as written the CplD holds the timeout until
       it is judged, and the request then times out at the first later
       examination, T + 64, with its error cycle in T + 65. Read as intended,
       nothing held the timeout and the error cycle is T + 1. The same two
       readings arise for a CplD judged in T itself, and for a holding CplD
       judged in the cycle of a later examination.
     - undefined timeout cycle
     - The specification now says that a completion holds the timeout only
       when its first beat is in or before T and the checks have not judged
       it by the end of T. A held timeout is taken at the next examination,
       T + 64, with its error cycle in T + 65, which is what the design does.
     - ``dv/unit/cpl``: ``test_timeout_cycle_sweep`` sends a non-final CplD
       16 cycles before T, judged before T, and expects the timeout on time,
       and from T - 4 to T, judged after T, and expects it in T + 65. A CplD
       judged in T + 64 is not covered.
   * - R8
     - The final CplD of a read has its first beat in T, and ``rx_valid``
       then stays low with ``link_up`` high, so the rest of the TLP never
       arrives and nothing ends it. If the checks judge it only after its
       last beat, the timeout is held for ever. If they judge it from its
       header, it passes, completes the request and cancels the timeout, and
       its data never reaches the reassembly buffer. Either way the AXI read
       is never answered. A device that keeps sending non-final completions cannot do this,
       because only a completion with its first beat in or before T holds the
       timeout. At one beat per cycle the text still gives only "5 or more
       cycles" for the judgement, so a testbench cannot tell whether a held
       timeout has its error cycle in T + 65 or T + 129.
     - hang with the receive stream stopped inside a CplD, unverifiable
       figure
     - Fixed in the design. The checks judge a completion only when the
       aligned 32-byte block that holds its first payload byte has arrived,
       so the hold did wait for later beats. ``odr_cpl_hold`` now holds a
       timeout for one scan at most. The examination at T + 64 takes it in
       T + 65 unless the request has ended, and a holding completion judged
       later finds its tag ended. The count of unjudged completions starts
       from zero for each new request and takes off only completions of the
       tag's own generation, so one left over from a failed request cannot
       hold the next one. The specification gives the judgement as 5 or more
       cycles after the first beat and states the bound.
     - ``dv/unit/cpl``: ``test_timeout_cycle_sweep`` lets the screen take a
       completion in T that never reaches the checks and expects the timeout
       in T + 65 and the error response. A top-level test with the receive
       stream stopped is not written.
   * - R9
     - A read on tag index 5 with generation 1 times out with nothing held,
       so in T + 1 its timeout is taken, the request fails and the
       generation advances. A poisoned CplD for index 5 and generation 1 has
       its first beat in T + 1. If T + 1 still matches the old generation,
       the tag is waiting and the CplD is reported as poisoned. If it
       matches the new one, the CplD is of another generation and is
       reported as unexpected, by header. A successful CplD in T + 1 is
       unexpected either way, but its trigger cycle is T + 1 or the cycle of
       its judgement.
     - undefined error code and trigger cycle
     - The specification now says that a request failed by timeout or
       containment advances its generation in the cycle in which the tag
       stops waiting, and that a completion is matched on the request's
       generation until then, so the poisoned CplD in T + 1 is reported as
       poisoned. The design already does this.
     - ``dv/unit/cpl``: ``test_timeout_cycle_sweep`` covers a successful CplD
       in T + 1 and T + 2. The poisoned case is not covered.
   * - R10
     - A read has its timeout taken in T + 1, and ``link_up`` is first
       sampled low in T + 1 (a malformed TLP ending in T + 1 does the same).
       The error cycle is not after the trigger, so the timeout is taken,
       and containment fails every outstanding tag in the same cycle. The
       request fails twice, and the text does not say whether its generation
       advances by one or by two, which shows in the tag of the next read on
       that index after release. The clause "a timeout whose error cycle
       would come after a containment trigger is not taken" also names no
       request, so read literally it stops the timeout of every read sent
       after a later release, and a read that the device never answers is
       never answered.
     - undefined tag, hang if read literally
     - Both clauses now name the requests outstanding at the trigger, and
       the specification says that a timeout taken in the trigger cycle is
       reported and advances the generation once. The design fails a tag once
       because a tag that times out has left the waiting state when
       containment fails the rest. With the timeout now reported in the cycle
       in which it is taken, a trigger in T + 1 no longer meets a timeout
       whose error cycle follows it.
     - Not covered.
   * - R11
     - A 128-byte MRd gets its first CplD with the first beat in T, which
       holds the timeout, and the second CplD with the first beat in T + 3.
       A software trigger comes in T + 4, and the checks judge both after
       it. The timeout rule makes the second CplD unexpected, because its
       first beat came after the timeout cycle. The containment rule judges
       both against the request as it stood at the end of T + 4, when it had
       neither ended nor had its timeout taken, and its list of unexpected
       cases leaves out a first beat after the timeout cycle, so the second
       CplD passes and ends the request. ``ERR_COUNT7`` reads 1 or 0.
     - undefined count
     - The containment list now includes a first beat after the timeout
       cycle and says "its timeout had been taken" for a timeout. The design
       already finds the second CplD unexpected, because the held tag closes
       to the checks once the first CplD is judged.
     - Not covered.
   * - R12
     - ``CPL_TIMEOUT`` is 0, and a CfgRd0 ends on the transmit stream 10
       cycles before its tag is examined and 400 cycles before the next
       tick. The timeout cycle is defined as the first examination that
       finds 0 microseconds passed, which gives an error cycle 11 cycles
       after the send, while the next sentence fails the request at the
       first tick, which gives 401 to 464 cycles. For other values the
       window of ``CPL_TIMEOUT`` to ``CPL_TIMEOUT`` + 1 microseconds holds
       only if passing means ``CPL_TIMEOUT`` + 1 ticks, which the text does
       not say. Nor does it give the cycles of the ticks or which tag is
       examined in which cycle, so a model written from it cannot place a
       first beat in T, as the required corner case needs. The 66 cycles
       are right once this is fixed (63 to the examination, 1 to the error
       cycle and 2 to ``ERR_STATUS``), and so is one examination of each of
       the 64 tags every 64 cycles.
     - untestable timing
     - The specification now gives the tick cycles from reset and after a
       ``TICK_PRESCALE`` write, the examination cycles of each index from
       reset and from a release, and T as the first examination after the
       cycle of the (``CPL_TIMEOUT`` + 1)th tick that follows the end beat
       and 3 or more cycles after it. The window sentence is dropped, because
       the definition gives every cycle.
     - ``dv/unit/cpl``: ``test_timeout_cycle_sweep`` predicts T of every
       trial from this rule with ``CPL_TIMEOUT`` 1. ``test_corner``:
       ``test_completion_at_timeout`` checks one read on each tag index.
       Other values and phases are not covered.
   * - R13
     - The reset column of the register tables mixes radixes. ``ERR_CLASS``
       and ``ERR_TRIGGER`` reset to 6033, which must be hex to match the
       fatal and containing codes of the error table, while
       ``TICK_PRESCALE`` resets to 533, which is decimal for 533 MHz.
       ``CPL_TIMEOUT`` resets to 50000, which is 50 ms in decimal and
       327.68 ms in hex, and both fit its 20 bits.
     - ambiguous reset value
     - Fixed on main, where the hexadecimal reset values have a 0x prefix
       (0x4F445243 and 0x6033) and the decimal ones are plain.
     - Not covered. A register test that compares every reset value with the
       table is not written.
   * - R14
     - A CplD with its first beat in T holds the timeout, a trigger comes
       before the checks judge it, and software writes ARM and RELEASE on
       consecutive accesses.
     - none
     - None needed. The held timeout is dropped because its error cycle
       comes after the trigger, and DRAINED stays low until the CplD has
       been judged, so the RELEASE is ignored and release never meets a held
       timeout. ARM is refused outside containment, where a held timeout
       keeps its read outstanding and the port undrained.
     - Not covered.
   * - R15
     - A poisoned, UR, CA or CRS completion, or a CplD with a wrong byte
       count, has its first beat in T.
     - none
     - None needed. Each is judged as though the request had not timed out.
       A UR, CA or CRS completion ends and fails the request, so its own
       code is reported and no timeout. A poisoned or failing CplD does not
       end it, so the request times out at the next examination after the
       judgement (T + 64 at one beat per cycle) with its error cycle in
       T + 65, and the read is answered once with the error response, 64
       cycles later than without the CplD. The bound on the hold keeps this
       figure whatever the judgement's delay.
     - Not covered for these codes. ``dv/unit/cpl``:
       ``test_timeout_cycle_sweep`` covers a non-final CplD in T, which does
       not end the request either.

Tag generations and held indices
--------------------------------

The tag rule that advances an index's generation at the end of every request
and holds an ended index until the completions taken for it are judged was
reviewed in the same way, from the requirements and the specification alone.
In the rows, c is the cycle of the first beat of the first CplD, J the cycle in
which the checks judge it, X a trigger cycle and T a timeout cycle. A tag is
written as the byte sent, so index 5 with generation 1 is 0x45. R16 to R26 are
faults, and R27 to R35 record cases that came out right.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R16
     - A CfgRd0 on index 5 gets a UR Cpl with its first beat in c and an
       identical copy in c + 2, and the screen takes both while the request
       waits. The hold paragraph says that the last such completion "finds
       the request ended and is unexpected", and the new meeting-table row
       says the same. The completion rules say that a poisoned, UR, CA or CRS
       completion whose tag was waiting at its first beat "is reported with
       that code only", even when its tag ends before it is checked. One text
       gives ``ERR_COUNT9`` 2 and ``ERR_COUNT7`` 0, the other 1 and 1. The
       text also does not say whether a UR, CA or CRS completion ends its
       request at its first beat or when the checks judge it. At the first
       beat, the copy would find the tag not waiting, be unexpected by header
       and hold nothing. A poisoned copy of a good final CplD meets the same
       conflict.
     - wrong error answer
     - The specification now says that the last completion of a held index
       finds the request ended and is unexpected, or is reported with its
       poisoned, UR, CA or CRS code only, and the meeting-table row says the
       same. This is what the RTL does: the screen reports the copy's code
       and the checks' unexpected finding is marked as a repeat, so
       ``ERR_COUNT9`` reads 2 and ``ERR_COUNT7`` 0. A UR, CA or CRS
       completion ends and fails its request in the cycle in which the checks
       judge it, as the text now states.
     - ``dv/unit/cpl``: ``test_status_copy_held`` takes a UR Cpl and its copy
       while a CfgRd0 waits, keeps the copy in the receive path for 80
       cycles, and checks that the index is given again with the next
       generation only after the copy is judged and that both findings are
       marked as repeats of the screen's reports. The port's counters are
       not covered.
   * - R17
     - A CfgWr0 on index 5 (tag 0x45) gets a Cpl with EP set while the other
       63 tags are in use. "A poisoned completion fails the request without
       ending it", and the B of a configuration write comes "once its
       request fails", so the B is given while the write still waits for its
       timeout. The new rule frees the tag in the cycle after that B, and the
       generation advances only "in the cycle in which the request stops
       waiting", so the next CfgRd0 is sent as 0x45 while the write still
       waits on that tag. When the write's timeout is taken, the generation
       advances under the CfgRd0, whose own CplD is then of another
       generation and unexpected, and the CfgRd0 fails by timeout. A read
       failed by a poisoned non-final CplD meets the same case, because the
       text does not say when a failed read is answered.
     - tag owned twice, wrong error answer or stale data
     - No RTL change. A read is answered and a configuration write gets its
       B only from the ready state, which a request reaches only after it
       has stopped waiting, so its tag cannot be freed while it waits. A
       poisoned Cpl to a CfgWr0 is final, so it ends the write, and a
       poisoned non-final CplD fails a read that goes on waiting. The text
       now says that a tag is freed only after its request has stopped
       waiting and that a failed request is answered once it has stopped
       waiting.
     - ``dv/unit/cpl``: ``test_poisoned_write_ends`` poisons a CfgWr0's Cpl
       with every other tag in use and checks the SLVERR B and that the
       waiting read takes the index with the next generation.
       ``test_poisoned_read_waits`` poisons the second of three CplDs and
       checks that for 300 cycles no R beat is given and the index is not
       given again, then that the final CplD frees it with the next
       generation. Both pass on the unchanged RTL.
   * - R18
     - A 64-byte MRd gets a poisoned CplD with byte count 64 in c and a clean
       copy in c + 2. Outside containment the text does not say whether a
       poisoned completion advances the byte count and address that its
       request expects, or whether a poisoned final completion ends the
       request. If it advances and ends it, the copy is held and unexpected
       and the read is answered at once with the error response. If it does
       neither, the copy passes and ends the request, and only the poison is
       reported. If it advances without ending, the copy fails its
       byte-count check and the read is answered only when its timeout is
       taken, about ``CPL_TIMEOUT`` later, with ``ERR_COUNT6`` and
       ``ERR_COUNT7`` 1 each. Poison on the second of three split
       completions, a required corner case, has the same three outcomes for
       the third CplD, and the cycle in which the generation advances
       differs with each.
     - ambiguous error answer and answer time
     - The text now says what the RTL does: a poisoned completion is
       checked as a successful one, and when it passes it advances the
       expected byte count and address, ends the request when it is the
       final one (a configuration access always), and fails the request. A
       poisoned completion that fails the check is dropped and leaves its
       request alone. With poison on the second of three split completions,
       the third is checked against the advanced count and, when it passes,
       ends the request, which is answered with the error response.
     - ``test_corner``: ``test_poison_second_checked`` (poison on the second
       of three, the third clean or with a wrong byte count). ``dv/unit/cpl``:
       ``test_poisoned_read_waits`` and ``test_poisoned_write_ends``. A
       poisoned final CplD of an MRd is not covered on its own.
   * - R19
     - A 128-byte MRd on index 7 (tag 0x47) gets its first 64-byte CplD with
       its first beat in the trigger cycle X of a software trigger. The
       checks pass it in X + 6, and it does not end the request. The
       containment text says that the tag "goes on waiting ... until a
       completion that they judge ends its request", and the new rule
       advances the generation "in the cycle in which the request stops
       waiting", so read literally the generation never advances. After the
       release, the eighth request is sent as 0x47. The device's second CplD
       (byte count 64, lower address 0x40) arrives after the release and
       passes the checks of a 64-byte read whose address ends in 0x40, which
       then returns the old data. This is row 7 again.
     - stale data on one reading
     - No RTL change. The table fails a request that waits at the end of
       the trigger cycle in the first contained cycle, so it stops waiting,
       and its generation advances, in the second cycle after the trigger.
       The checks keep their own view of the trigger cycle for completions
       received before containment. The containment text now separates the
       two.
     - ``test_release``: ``test_tag_order_after_release`` checks that three
       reads failed by containment advance their generations once.
       ``dv/unit/cpl``: ``test_contain_release``. A completion judged after
       the trigger for such a request is not covered.
   * - R20
     - A one-beat MRd on index 12 (tag 0x8C) leaves without ``tx_nullify`` in
       X + 2, which the 4-cycle bound allows. Containment failed it in X,
       before it waited, and "A request made in containment is never sent
       and leaves the generation alone" does not cover it, so the text does
       not say whether its generation advances. If it does not, the 13th
       request after the release is also sent as 0x8C. The device's answer to
       the earlier MRd, if it arrives after the release, matches that
       request. The text also leaves open the generation of a request that
       holds a tag at the trigger and never leaves (no NP credits) or leaves
       with ``tx_nullify``, which shows in the tag of the next request on its
       index. It also does not say whether a TLP carries the generation
       that its index had when the tag was given or when the TLP is sent.
     - stale data on one reading, ambiguous tag
     - No RTL change. A request waits from the cycle after it is given its
       tag, whether or not it has left, and advances the generation once as
       it stops waiting, also when containment fails it before it leaves or
       it leaves after the trigger. A request given a tag in containment
       never waits. The forward queue takes the generation with the index,
       so a TLP carries the generation of its allocation. The text now says
       all of this and answers when a tag starts waiting.
     - ``dv/unit/cpl``: ``test_unsent_request_advances`` contains the
       tracker with one request never sent and checks the next generation
       after the release. An MRd leaving after the trigger is not covered.
   * - R21
     - A 128-byte MRd on index 5 gets its first CplD with the first beat in X
       and its second in X + 2, in containment. The tag goes on waiting for
       the first CplD through X + 6, so the second one meets a waiting tag on
       all 8 bits. "Completions received in containment are dropped without a
       report", but the hold counts "a completion that the receive screen
       took for it while its request waited". If the screen counts the
       second CplD, that CplD is never judged. Index 5 then stays held,
       ``DRAINED`` never rises, every RELEASE is ignored, and the port stays
       contained until reset. Only "Beats received in containment do not keep
       the port from draining" points to the other reading.
     - hang on one reading
     - No RTL change. The screen takes a completion for a tag only outside
       containment (``look_start`` is gated with ``contained``), so a
       completion received in containment never counts for a held index.
       The containment text now says so.
     - Not covered.
   * - R22
     - Index 5 is held by a copy whose first beat was taken, and
       ``rx_valid`` stays low inside the copy with ``link_up`` high. Software
       triggers containment. The hold paragraph keeps the index held "until
       the stream goes on or the link goes down, which ends the completion,
       or until a release", so ``DRAINED`` stays low and the port is never
       released while the link stays up. The drain paragraph says that
       containment ends such a completion with zero data, so it is judged,
       the index is freed and ``DRAINED`` rises. "Until a release" cannot
       come first, because a release needs ``DRAINED``, and that needs every
       held index freed.
     - ambiguous drain, hang on one reading
     - No RTL change. Containment closes the open completion in the DMA
       engine, whose remaining beats go to the tracker as a tail with zero
       data, so the checks judge it and free the index whatever the trigger.
       The hold paragraph now says that the index stays held until the
       stream goes on, or until containment (a fall of ``link_up`` among its
       triggers) ends the completion with zero data and the checks judge it.
     - Not covered.
   * - R23
     - A CfgRd0 on index 5 gets two one-beat CplDs with 8 idle cycles
       between them, in c and c + 9. The checks judge the first "5 or more
       cycles after its first beat", and the tag waits until J. If J is
       c + 8 or earlier, the copy is unexpected by header, its error cycle is
       c + 9 and the index is not held. If J is c + 9 or later, the screen
       takes the copy, its error cycle is its own judgement at c + 14 or
       later, and the index is held until then. ``ERR_COUNT7`` is 1 either
       way. The cycle of the ``ERR_STATUS`` bit, the log order against
       another error in those cycles, ``TAG_STATUS``, the cycle in which a
       queued read takes index 5, and with ``ERR_TRIGGER`` bit 7 set the
       trigger cycle, all differ. With 0 to 4 idle cycles (first beats 1 to
       5 apart) the copy is always taken.
     - ambiguous cycle and log order
     - The judgement cycle stays a lower bound, because it depends on what
       is ahead in the receive path. A meeting-table row now makes the
       outcome free for a copy whose first beat comes 6 or more cycles after
       that of the completion that ends the request: taken and held until
       it is judged, or unexpected by header and not held. It is counted
       once either way.
     - ``test_leftover_completion`` sends the copy with 0 to 8 idle cycles
       behind the final CplD and checks the answers, ``TAG_STATUS`` and the
       error counts against the error model. The cycle of the error of a
       copy 6 or more cycles behind is not checked.
   * - R24
     - A 512-byte read is two segments on tags 0 and 1, and "the last R beat
       of its read" frees tag 0 after R beat 8 or after beat 16. A read on tag
       3 returns its last R beat in n and a CfgWr0 on tag 4 has its B in n,
       so both are freed in n + 1. "The tag freed longest ago is used first"
       does not order them, so with every other tag in use the next MRd
       carries index 3 or 4. "The response" can be ``s_axi_bvalid`` or the
       handshake. A copy judged in n + 1, the cycle after the last R beat,
       can count as judged "by then", which frees the index in n + 1, or not,
       which frees it in n + 2.
     - ambiguous tag
     - The text now places the free after the tracker hands the last beat
       of a segment to the read return or a configuration write's response
       to the slave, which is never later than that R beat or B on the AXI
       slave, because both can wait in the slave's output stages. The two
       are never passed in one cycle (the response waits a cycle, which
       ``cpl_apart`` proves), a held index counts as freed first, and a
       completion judged in the cycle of the hand-over still holds the index,
       which is then freed in the second cycle after that judgement.
     - ``odr_reach.sby`` task ``cpl_apart``. The cycle of the free against
       the AXI handshakes is not covered.
   * - R25
     - 63 tags wait on reads that the device does not answer, so every new
       read takes index 5. Software polls one register with 4-byte reads. A
       read sent as 0x05 ends, and the device sends a copy of its CplD after
       the tag has stopped waiting, which the screen does not take. Reads
       0x45, 0x85 and 0xC5 follow, and the copy arrives while the next read,
       again 0x05, waits. It matches on all 8 bits, passes the checks and
       returns the old value. The rule says "A completion of an earlier
       request on an index is therefore never applied to a later request on
       it", which holds only for completions that the screen took.
     - stale data at the generation wrap, stated as impossible
     - No RTL change, because a completion that arrives after its request
       stopped waiting can only be told apart by the 2-bit generation. The
       sentence is now limited to completions that the screen took, the text
       states that a later one is told apart from the next three requests on
       the index only, and the meeting table has the case.
     - Not covered.
   * - R26
     - The text does not give the value of the generations after reset, so
       the first MRd after reset can carry tag 0x00 or another generation.
     - ambiguous tag
     - The text now says that every generation is 0 after reset and that a
       release keeps them, which is the reset of the tag table.
     - ``dv/unit/cpl``: ``test_poisoned_write_ends`` and
       ``test_poisoned_read_waits`` check that the first 64 tags after reset
       are 0x00 to 0x3F, and ``test_contain_release`` checks the generation
       kept across a release.
   * - R27
     - The only CplD of a 4-byte read on index 5 (tag 0x45) has its first
       beat in c, and a copy follows with 0, 1, 2 or 4 idle cycles between
       them. The other 63 tags are in use, and a read waits in the slave
       queue.
     - none
     - None needed. J is c + 5 or later, and the tag waits until J, so the
       screen takes the copy. The copy is judged after J, finds the request
       ended and is unexpected. ``ERR_COUNT7`` reads 1, and the header of the
       copy is logged 2 cycles after its judgement if the log is empty. Index
       5 is freed in the cycle after that judgement, and the queued read takes
       it as 0x85. No completion of the earlier read is left, so the new
       read's own CplD in its T is judged as though the read had not timed
       out and completes it.
     - Not covered.
   * - R28
     - A 128-byte MRd on index 5 has its first CplD judged before T. The
       second has its first beat in T, and ``rx_valid`` then stays low with
       ``link_up`` high before its first payload block.
     - none
     - None needed. The second CplD holds the timeout, which is taken at the
       examination in T + 64 with its error cycle in T + 65. The read is
       answered with the error response, and index 5 stays held while the
       stream stops, so no later read meets the CplD and the port keeps its
       other 63 tags. When the stream goes on, the CplD is unexpected and
       frees the index. A CplD whose first beat comes after the tag stopped
       waiting is unexpected by header, holds nothing, and cannot match the
       next request on the index, which has the next generation.
     - Not covered.
   * - R29
     - The only CplD of a read on index 5 has its first beat in c and a copy
       follows in c + 2. A software trigger comes in c + 3, or in c + 7 after
       the request ended, and software writes ARM and RELEASE back to back.
     - none
     - None needed. Both CplDs were received before containment and are
       judged against the requests as they stood at the trigger. The first
       ends the request, so its generation advances once, and the copy is
       unexpected. The read is answered with the error response unless its last
       R beat left before the trigger. Index 5 is
       freed in the cycle after the copy is judged, and ``DRAINED`` waits for
       that, so a RELEASE before it is ignored and a later one finds every
       tag free. After the release, ``TAG_STATUS`` reads 0 and index 5 is
       used sixth, with the next generation. A trigger in c + 1 puts the copy
       in containment (R21).
     - Not covered.
   * - R30
     - Index 5 is held by a copy whose first beat was taken, and ``link_up``
       falls in X while the copy is open on the receive stream.
     - none
     - None needed. The fall ends the copy, which is judged from its header
       with zero data against the requests as they stood at the end of X,
       finds the read ended and is counted as unexpected beside the link-down
       error. The index is freed in the cycle after, ``DRAINED`` follows, and
       the release waits for ``link_up``.
     - Not covered.
   * - R31
     - A CfgWr0 on index 5 gets a CplD with data and status SC, then its Cpl,
       then a copy of the Cpl taken while the write waited. A CfgRd0 is given
       index 5 afterwards.
     - none
     - None needed. The CplD fails the check of its request type and is
       unexpected without ending the write. The Cpl ends it, and its B is
       OKAY. The copy holds the index until it is judged and is unexpected.
       The CfgRd0 has the next generation, so neither leftover meets it. UR,
       CA, CRS and poisoned copies are rows R16 and R17.
     - Not covered.
   * - R32
     - Index 5 is held and its copy is judged in n - 1, and the read on tag 9
       returns its last R beat in n - 1. Every other tag is in use.
     - none
     - None needed. Both are freed in n, index 5 counts as freed first, and
       the next two requests take index 5 and then index 9. The tie between
       a read and a configuration write is row R24.
     - Not covered.
   * - R33
     - 63 tags wait on a device that does not answer, index 5 is held by a
       copy inside which the receive stream has stopped, and the host keeps
       writing doorbells to the port.
     - none
     - None needed. ``TAG_STATUS`` reads 64, reads wait in the port's queue
       in the slave, and AR stops for every port while that queue is full,
       as with 64 tags in use. Posted writes do not wait for reads, so they
       keep entering the buffer and leaving on the posted source. The held
       index waits only for the receive stream, and the other 63 tags are
       freed by their timeouts as before.
     - Not covered.
   * - R34
     - A read on index 5 sent as 0x05 ends, and the device sends a leftover
       CplD of it after the tag stopped waiting. With 63 tags stuck, three
       more reads take index 5, as 0x45, 0x85 and 0xC5, and the leftover
       arrives while the third of them waits.
     - none
     - None needed. The leftover is of another generation, is unexpected by
       header, is not applied and holds no timeout. The fourth read is
       row R25.
     - Not covered.
   * - R35
     - ``TAG_STATUS`` is read with indices in use and held, across a
       containment and a release.
     - none
     - None needed. Each index is counted once, as in use or held, so the
       count cannot pass 64, and bits 6:0 hold 64. A held index keeps
       ``DRAINED`` low, so no index is held at a release, and ``TAG_STATUS``
       reads 0 after it. A held index counts although no AXI request uses
       it, so the count can exceed the reads that software has outstanding,
       as the field name says.
     - Not covered.

Rests of tag indices
--------------------

The rule that rests a tag index for one timeout period after its request fails
by completion timeout or by containment was reviewed in the same way, from the
requirements and the specification alone. The cases were worked against
allocation order, generations, held indices, the tick and examination rules,
drain, containment and release, ``TAG_STATUS`` and the AR rule when tags run
out. In the rows, S is the cycle in which the failed request stops waiting, E
the examination that ends the rest of its index and R the cycle in which a
release takes effect. X and T are used as in the section above, and a tag is
written as the byte sent. R36 to R49 are faults, and R50 to R53 record cases
that came out right. A fix that begins with "Open" needs a decision in the RTL,
and the specification is left as it was until it is made.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R36
     - Every other tag waits on a device that does not answer, so each new read
       takes index 5. A 4-byte read sent as 0x05 is ended by its CplD, and the
       device sends a copy after the tag has stopped waiting. Reads 0x45, 0x85
       and 0xC5 are answered within a few microseconds, and the copy arrives
       while the next 0x05 waits, passes its checks and returns the old value
       (row R25). The new text says that "a late completion is applied to a
       later request only if it comes more than one timeout period after its
       own request stopped waiting", but a request that a completion ends does
       not rest, so the copy is held to no such bound. The meeting table puts
       both cases in one row, and the bound counts from a cycle that the text
       names only as the one in which the request stopped waiting.
     - stale data stated as impossible
     - The text now limits the bound to requests that failed by timeout or
       containment, names the cycle it counts from (the cycle after the error
       cycle of the timeout, or X + 2), and states it as a guarantee in
       microseconds while ``CPL_TIMEOUT`` is not changed. A new paragraph says
       that a request ended by a completion does not rest and that a later
       completion for it is told apart from the next three requests on the
       index only. The meeting table has a row for each case.
     - Not covered.
   * - R37
     - A read is given index 12 in X, the cycle of a software trigger, or in X
       + 1, and its MRd starts in X + 2 without ``tx_nullify``, which the
       4-cycle bound allows. The text says how a request given a tag "outside
       containment" and one given a tag "in containment" behave, but not on
       which side X lies, and it does not say that a request given a tag in
       containment is never sent. A request that never waits neither rests nor
       advances its generation, so after the release the next request on index
       12 carries the same byte, and the device's answer to the earlier MRd is
       applied to it however soon it comes.
     - stale data on one reading
     - Open. The RTL must say whether a tag given in X counts as given outside
       containment (it waits in X + 1, stops waiting in X + 2 with the others,
       rests and advances), and whether a request given a tag from X + 1 on can
       start on the transmit stream. A request that can start must rest and
       advance as one that waited. The text then states both.
     - Not covered.
   * - R38
     - 64 reads wait on a slow device and 4 segments wait in the port's queue
       in the slave (tag exhaustion, a required corner case). A software
       trigger comes in X. All 64 requests fail while they wait and rest from X
       + 2, and the tracker frees them, but they stay off the free list. The
       text still gives tags in containment ("A request given a tag in
       containment fails at once") and holds further requests while all 64 tags
       are in use, held or resting, so the 4 queued segments are answered only
       when the first rest ends, about ``CPL_TIMEOUT`` + 1 microseconds after X
       + 2 (50 ms at the reset value). That is far past the 64 cycles of the
       containment target in the requirements. ``DRAINED`` stays low until
       then, so the release waits a timeout period although a resting index
       "does not keep the port from draining", and while the queue is full AR
       is not accepted for any port.
     - answers and release delayed by a timeout period, AR stall across ports
     - Open. The RTL must answer a request that reaches tag allocation in
       containment without a tag, or give it a resting index, which is safe
       provided such a request never waits and is never sent (R37). The text
       then says which, and that no request waits for a tag while its port is
       contained.
     - Not covered.
   * - R39
     - 64 reads wait when ``link_up`` falls in X, the port drains and is
       released. Every index rests until about ``CPL_TIMEOUT`` + 1 microseconds
       after X + 2. After the release, allocation passes over all 64 indices in
       64 cycles without giving a tag, and no tag is given until the first rest
       ends. Reads to the port wait in its queue in the slave, the queue is
       full after 4 segments, and AR stops for every port whenever the AR
       pipeline serves this port next, for up to 50 ms at the reset value of
       ``CPL_TIMEOUT`` and about 1.05 s at its largest. Under a device that
       keeps timing out, each index is now out of service for about twice
       ``CPL_TIMEOUT`` per read, so the stall across ports that row 8 accepted
       doubles. ``TAG_STATUS`` leaves rests out and no other field counts them,
       so software cannot tell when the port can take reads again. The held
       reads wait in the slave, not in the non-posted transmit source, so the
       stall timer does not run and the port is not contained again.
     - stall across ports after release, not stated
     - Open. The RTL must decide whether rests are shown to software (for
       example a count of resting indices in ``TAG_STATUS`` bits 14:8) and
       whether a request that never started, or that left only with
       ``tx_nullify``, rests at all, since no completer can answer it. The text
       must then state the stall after a release and under a device that keeps
       timing out.
     - Not covered.
   * - R40
     - A read on index 5 has its timeout taken in T + 1, and ``link_up`` is
       first sampled low in the same cycle, so X is T + 1. The timeout rule
       stops the tag waiting in X + 1, the cycle after the timeout is taken,
       and the containment rule stops every tag still waiting at the end of X
       in X + 2. The text says only that the request "fails once and advances
       its generation once". The rest counts the ticks that follow S, so with a
       tick in X + 2 the two readings end the rest one tick apart
       (``TICK_PRESCALE`` cycles), at different examinations, and the index
       joins the free list in a different cycle. A final CplD judged in X gives
       the same two values of S, and in one reading the request rests although
       its completer has answered.
     - undefined rest and tag order
     - Open. The RTL must give S for a request whose timeout is taken, or that
       a completion ends, in the trigger cycle, and whether such a request
       rests. The text then states it beside the rule for a timeout taken in
       the trigger cycle.
     - Not covered.
   * - R41
     - Index 5 rests from S with ``CPL_TIMEOUT`` at 50000. After the release,
       software sets ``CPL_TIMEOUT`` to 100 before it restarts traffic. If the
       tracker compares the tick count of each index with the register as it
       stands, the rest ends at the first examination after 101 ticks, about
       100 µs after S. If it keeps the value of S, the rest lasts about 50 ms.
       A raised value lengthens the rest or leaves it in the same way. The text
       gives no rule, and none for the timeout of a waiting request either. A
       condition of use cannot cover it, because rests outlast a release and
       software cannot see them. The guarantee of R36 is given in
       ``CPL_TIMEOUT`` microseconds and needs the value.
     - undefined rest length and guarantee
     - Open. The RTL must decide whether a count takes ``CPL_TIMEOUT`` when it
       starts or at each examination, for the timeout and for the rest. The
       text then states it in the timeout paragraph. A write of
       ``TICK_PRESCALE`` is already settled (R50).
     - Not covered.
   * - R42
     - Every tag but 5 and 9 is in use. Index 5 is held by a copy that the
       checks judge in n - 2, and the examination that ends the rest of index 9
       is in n - 2, so both join the free list in n. "A held index that is
       freed in the same cycle as another tag counts as freed first" and "a
       resting index that joins the list in the same cycle as another tag
       counts as freed first" both apply, and the next two reads take 5 and
       then 9, or 9 and then 5. A tag that the tracker frees in n comes last
       under both sentences.
     - contradiction, ambiguous tag
     - Open. The RTL must give the order in which a held index and a resting
       index that join in one cycle are used. The two sentences then give that
       one order.
     - Not covered.
   * - R43
     - A read on index 5 times out and its error answer waits while
       ``s_axi_rready`` is low, so the index is in use and rests from S. Or a
       CplD with its first beat in T + 1 is taken and holds index 5 while it
       rests. The other 63 tags are in use. The register table counts "tags in
       use or held, not resting", and the held paragraph says that a held index
       "counts as in use in ``TAG_STATUS``", so the field reads 63 or 64. The
       reason given for leaving rests out, that "no request and no completion
       of the design waits on it", holds only for an index that is neither in
       use nor held. Drain is settled, because a held index is freed in the
       second cycle after the checks judge its last completion, whether or not
       it then stays off the free list, and a rest alone does not keep the port
       from draining.
     - ambiguous register value
     - Open. The RTL must give the count for an index that rests while it is in
       use or held. The proposal is to count such an index as in use or held
       until it is freed, and to leave an index out only while it rests and is
       neither.
     - Not covered.
   * - R44
     - Index 5 rests, E is the examination that ends its rest, and the tracker
       frees the index in E. "An index whose rest has not ended when the
       tracker frees it ... joins it in the second cycle after the
       examination", so the index joins in E + 2 if the rest still runs in E,
       and is free in E otherwise. The clause that an index "freed by the rest
       and by the checks in one cycle joins once" implies that the rest still
       runs in E, but the text does not say so. In E + 1 an index freed earlier
       is neither resting, in use, held nor free, a state that the rule for
       "all 64 tags in use, held or resting" does not name. The release
       paragraph has a passed index join "when its rest ends", which can be
       read as E, E + 1 or E + 2.
     - ambiguous tag and cycle
     - Open. The RTL must give the last cycle in which an index counts as
       resting (E or E + 1). The free rule, the release paragraph and the AR
       rule then use that one cycle.
     - Not covered.
   * - R45
     - Index 5 rests and a release takes effect in R. Index ``i`` is examined
       in 64 k + ``i`` + 1 from cycle 0 and in 64 k + ``i`` + 2 from R, and the
       text does not say whether an examination under the old count can fall in
       R or R + 1 and end a rest there. After the release, allocation passes
       over a resting index "one index a cycle", but the text does not say
       whether the pass moves only when a request is given a tag or also while
       none waits. If the rest of index 5 ends after R and before the first
       read, one reading has already passed index 5 and puts it on the free
       list, and the other gives it in index order. Nor does the text say that
       a passed index is used only after every index not yet given since the
       release, which "Tags are used in index order after reset or release, and
       afterwards the tag freed longest ago" implies.
     - ambiguous tag after release
     - Open. The RTL must give the examinations in R and R + 1 and when the
       pass moves. The text then states both, and that a passed index is used
       after every index not yet given since the release.
     - Not covered.
   * - R46
     - ``CPL_TIMEOUT`` is 0 and ``TICK_PRESCALE`` is 1, so a tick comes in
       every cycle. Index 5 stops waiting in S and is examined in S + 2. The
       rest is "counted as the completion timeout is counted", and a timeout
       needs its examination "3 or more cycles after the end beat", but the
       definition after the colon has no minimum. One reading ends the rest in
       S + 2, the other in S + 66.
     - undefined cycle at extreme settings
     - Open. The RTL must say whether the rest keeps a minimum distance from S.
       The text then gives it, or drops "counted as the completion timeout is
       counted".
     - Not covered.
   * - R47
     - The text says that every generation is 0 after reset and that a rest is
       kept through a release, but not whether any index rests after reset, so
       a model cannot give the first tags after ``rst_n`` without assuming it.
     - unstated reset state
     - The text now says that no index rests after reset.
     - Not covered as a rest. ``test_tag_order_after_release`` checks index
       order after reset.
   * - R48
     - A CfgWr0 has its AW handshake in X - 3 and its W beat in X + 1, and a
       read segment is decoded in X - 2 while tags are free. Whether either was
       given a tag before X decides whether it waited, and so whether its index
       rests and its generation advances after the release. "A configuration
       write whose W beat arrives while its port is contained is answered with
       the error response and is not sent" leaves open whether the write took a
       tag before its W beat, and the text nowhere gives the cycle in which a
       request is given its tag against its AR, AW or W handshake. With a
       trigger near those handshakes the tags after the release cannot be
       computed.
     - ambiguous tag after release
     - Open. The RTL must give the cycle in which a read segment and a
       configuration access are given a tag, for a configuration write before
       or after its W beat. Failing a fixed cycle, the meeting table must make
       the outcome free within a stated number of cycles of the handshake.
     - Not covered.
   * - R49
     - The verification document says that ``test_tag_order_after_release``
       checks that tags run in index order from index 0 after a release and
       that only the indices that containment failed have a new generation.
       Under the rule those indices rest and are passed over, so the expected
       order holds only if every rest ended before the release. The tracker
       proof requires every tag to be exactly once among the never-used
       indices, the free list and the outstanding tags, which has no place for
       an index that rests after it is freed.
     - checks out of step with the specification
     - Open. The test must expect the passed indices after their rests, or set
       ``CPL_TIMEOUT`` so that every rest ends before the release and say so.
       The proof needs resting indices as a fourth set and a property that a
       resting index is never given.
     - ``test_tag_order_after_release`` and ``odr_cpl_prove``, both still
       written for the rule before rests.
   * - R50
     - Index 5 rests, and software writes ``TICK_PRESCALE`` from 533 to 100
       part-way through the rest.
     - none
     - None needed. The rest counts ticks, and the tick rule places the next
       tick in the first cycle in which the cycles since the last tick reach or
       pass the new value, so E follows from the tick cycles. The rest keeps
       its length in ticks, not in cycles.
     - Not covered.
   * - R51
     - A read on index 5 times out, and ``s_axi_rready`` stays low for longer
       than the rest, so the error answer is still waiting when the rest ends.
       The device answers the read once during the rest and once after it.
     - none
     - None needed. The index is in use while the answer waits and rests beside
       it. Both CplDs find no request waiting, are unexpected by header and
       hold nothing. The rest ends before the index is freed, so nothing waits
       for it, and the index is freed in the cycle after the last beat is
       handed over, as any tag. A free that falls in E is row R44.
     - Not covered.
   * - R52
     - A CfgWr0 sent as 0x05 fails by timeout, and its Cpl arrives while the
       fourth request after it on index 5, a CfgRd0 also sent as 0x05, waits.
       In a second case a 4-byte MRd to an address with bits 6:0 zero fails by
       timeout, and its CplD arrives while a CfgRd0 with the same byte waits.
     - none
     - None needed. The Cpl has no data, fails the check of the CfgRd0 and is
       unexpected, and the CfgRd0 goes on waiting. The CplD has data, byte
       count 4, lower address 0 and length 1, so it passes the check of the
       CfgRd0 and is applied. That is the residual case of the rule, which
       needs the completion to come more than one timeout period late, and the
       check of the request type does not tell such a CplD apart from the
       answer of a configuration read.
     - Not covered.
   * - R53
     - A read is given index 12 long before X and never leaves because the port
       has no non-posted credits, or it leaves in X + 2 with ``tx_nullify``. A
       software trigger fails it.
     - none
     - None needed for the outcome. The request waited from the cycle after its
       tag was given, so containment fails it while it waits, its generation
       advances in X + 2 and index 12 rests, although no completer can answer
       it. The cost of that rest is row R39.
     - Not covered.
   * - R54
     - ``ERR_TRIGGER`` is 0x6032. A 64-byte read on index 5 (tag 0x05) is
       ended by its whole CplD and waits for its fence behind an inbound MWr
       whose BRESP is held. A copy of the CplD that ends after 5 of its 16
       payload DWs then arrives. Its first beat comes after the request
       stopped waiting, so it is unexpected by header and is applied to
       nothing, but its last beat carries index 5 and generation 0, which the
       request waiting for its fence still has, so the plan fails the read.
       The same happens when the copy's first beat comes 2 cycles after that
       of the whole CplD, so the screen takes it and the checks judge it after
       the request ended, and when a cut CplD fails its byte-count check while
       the read waits for its other CplDs. The specification fails only the request that a short
       CplD was applied to, and drops one that fails its checks as it drops a
       poisoned one, so each read must return the device's bytes with OKAY
       and ``ERR_COUNT0`` and ``ERR_COUNT7`` must read 1. The plan answers it
       with SLVERR. Index and generation cannot tell these copies apart,
       because a cut final CplD whose last beat comes after its own judgement
       must still fail its request, which has stopped waiting by then.
     - none in the design (wrong error answer under the plan's wording)
     - None needed. The tracker follows a completion's beats into its slot
       only when the checks applied it at its first beat, and only such a
       completion names its request by its last beat, so a copy that was not
       applied, or one that failed its checks, fails nothing.
     - ``test_review_cases``: ``test_cut_copy_after_end``,
       ``test_cut_copy_in_shared_beat`` and ``test_cut_cpld_fails_check``, on
       both builds, return the device's bytes with OKAY and count one
       unexpected completion and one malformed TLP.
   * - R55
     - ``ERR_TRIGGER`` is written from 0x6032 to 0x6033 with its access
       phase in the cycle before the last beat of a cut final CplD. If the
       tracker fails the request only while bit 0 is clear, and reads the
       register in another cycle than the one in which the containment unit
       judges the malformed error, neither unit fails the read. The port is
       not contained, and the read returns OKAY with the received bytes and,
       in the lanes that never arrived, the bytes that the slot's previous
       read left in the RAM. The specification fails the request whatever
       the mask holds.
     - none in the design (stale data under one reading of the plan)
     - None needed. The tracker fails the request for every short CplD
       applied to it, whatever ``ERR_TRIGGER`` holds, and with bit 0 set the
       malformed error contains the port as well.
     - ``test_review_cases``: ``test_trigger_set_at_cut_end`` and
       ``test_trigger_cleared_at_cut_end`` place the register write at four
       offsets around the cut CplD's last beat on both builds. At each offset
       the port was contained or the request failed, and the read never
       returned OKAY.
   * - R56
     - ``ERR_TRIGGER`` is 0x6032. A 256-byte read gets its only CplD cut
       after 61 DWs. A 128-byte read gets a whole first CplD and a second one
       cut after 5 DWs. Another 128-byte read gets a first CplD cut after 5
       DWs and a whole second one. Each cut CplD is sent again whole at once.
     - none
     - None needed. Each cut CplD passes its checks and is applied. A final
       one ends its request, which waits for its fence and is answered with
       SLVERR on every beat, and its whole copy finds the tag not waiting, or
       held if the screen took it, and is unexpected. The non-final one
       advances the expected byte count to 64 and the address to 0x40 without
       ending the request, so its whole copy fails the check and is
       unexpected, and the read is answered with SLVERR after its second
       CplD. In every case ``ERR_COUNT0`` and ``ERR_COUNT7`` read 1.
     - ``dv/unit/cpl``: ``test_cut_final`` (the only CplD of a read) and
       ``test_cut_nonfinal`` (the first of two) expect SLVERR and one
       unexpected completion. ``test_short_final_cpld``,
       ``test_short_first_of_two`` and ``test_short_middle_of_three`` accept
       the read failed or the cut CplD dropped unapplied. No test cuts the
       last CplD of a split read.
   * - R57
     - A 128-byte read gets its first CplD cut after 5 DWs and no other
       CplD. In a second case the cut CplD has its first beat in T.
     - none
     - None needed. The cut CplD fails the request without ending it, so
       its timeout is taken in T + 1, the read is answered once with SLVERR,
       ``ERR_COUNT0`` and ``ERR_COUNT6`` read 1 and the index rests. A cut CplD
       with its first beat in T is judged after T and holds the timeout,
       which is taken at T + 64 with its error cycle in T + 65, and the read
       is again answered once.
     - Not covered.
   * - R58
     - ``ERR_TRIGGER`` is 0x6032. The only CplD of a 256-byte read has its
       first beat before a software trigger in X and its early end 3 cycles
       after X.
     - none
     - None needed. The CplD was received before containment, so the checks
       judge it against the request as it stood at the end of X, and its
       malformed error is counted and is logged only if the log is still
       empty. Containment fails the request in any case, the read is
       answered once with the error response, and ``DRAINED`` waits until the
       CplD has left the checks. A short mark on it changes nothing.
     - Not covered.
   * - R59
     - ``ERR_TRIGGER`` is 0x6032. The only CplD of a 64-byte read has Length
       16 and ends 2 DWs after its payload. If the receive path hands on the
       DWs of its Length, as it does for an MWr, the tracker sees every lane
       enabled, so under the plan the CplD is applied and the read returns
       OKAY, with ``ERR_COUNT0`` at 1. The
       specification says what a CplD that ends early does, but not one that
       ends late.
     - none in the design (outcome unstated in the specification)
     - None needed in the design. The receive parser forwards only the DWs of
       the Length, and the DMA write engine gives a CplD the beats of its
       Length, so no DW past it reaches the reassembly buffer and the next
       TLP is parsed from its own start beat. The CplD is applied, the read
       returns the device's bytes with OKAY and ``ERR_COUNT0`` reads 1. The
       Inbound path section of the specification gives this outcome and
       that of the reset trigger mask, under which the port is contained at
       the last beat and a read not yet answered fails.
     - ``test_long_cpld``: ``test_long_cpld_masked`` and
       ``test_long_cpld_contains``, with 2 and 9 DWs past the Length at DW0
       and DW4, each followed by an MWr and another read's CplD, and
       ``test_long_cpld_end_held`` on the small build,
       ``test_long_cpld_nine_past_at_dw0`` on the large build.
   * - R60
     - 16 one-beat reads on 16 IDs, each at a 64-byte aligned address, are
       released together when their fence passes, while the CplDs of 8 other
       256-byte reads arrive at line rate. Each one-beat segment needs a RAM
       read of its own, and a word waiting to be written takes every other
       slot, so the 16 R beats take about 30 cycles. A segment that starts in
       the upper half of a word, or ends in the lower half, pays a read for
       one beat in the same way. The specification returns released segments at one R
       beat per cycle, 16 cycles here.
     - R rate below the specification
     - The specification gives the bound that holds while completion data
       is written (4w - 1 empty R cycles before a segment of w words). A RAM
       that serves a read beside every write, for example as two banks with
       each word written into the bank that the read leaves free, as the
       line store of row 11 does, would give one R beat per cycle.
     - ``test_review_cases[test_single_beats_beside_cplds]``, on both
       builds: 27 cycles, with 11 empty R cycles between the reads. Listed in
       the README as a known miss.
   * - R61
     - A CplD stream at line rate asks for 0.40 word writes per cycle with
       aligned 64-byte CplDs (2.5 beats each), 0.44 with 128-byte ones, 0.47
       with 256-byte ones, 0.57 with a 96-byte CplD that starts at byte 32 of
       a word, 0.67 with 32-byte CplDs and 1 with CplDs of up to 5 payload
       DWs, one to a beat. A write every other cycle keeps up only with
       aligned CplDs of 64 bytes or more. Eight released 256-byte segments
       (64 R beats) wait with 5 words in the word queue when 48 4-byte reads
       of the same port are answered back to back. The write queue fills at
       half a word per cycle, turns urgent, and stays urgent while the stream
       lasts, because writes then leave as fast as they arrive. The word
       queue covers 10 beats of the urgent period, and the R channel is idle
       for the rest, about 38 - 2U cycles for an urgent level of U words,
       where the specification gives 64 beats in 64 cycles.
     - R rate below the specification
     - As R60. The specification gives the bound that holds, and a RAM that
       serves a read beside every write would remove both cases.
     - ``test_review_cases[test_segments_beside_short_cplds]``, on both
       builds: 87 cycles, with 23 empty R cycles in runs of up to 4 at the
       segment boundaries and none inside a segment, so R does not stop for
       the whole urgent period. Listed in the README as a known miss.
   * - R62
     - Released 8-beat segments follow one another while a word waits at
       every write slot, as under 32-byte CplDs, and the current segment's
       beats leave in cycles 0 to 7. A segment starts only with its 4 words
       in the word queue, so the next segment's words are read into the one
       spare entry and into the entries that beats 1, 3 and 5 free. Its last
       word is read in cycle 6, or in cycle 7 when the write slots fall on
       the even cycles, and must be in the queue for cycle 8. A word read in
       cycle t is written into the queue at the end of t + 1 and can leave
       in t + 2, so the next segment starts in cycle 8 on one phase of the
       write slots and in cycle 9 on the other. A read path of 3 cycles (a
       registered RAM address) loses a cycle or more between every two
       segments.
     - an empty R cycle between segments
     - As R60, whose bound covers this gap. With 5 entries the rate holds
       only if the RAM output can leave as a beat in the cycle after the
       read, and with 6 entries it holds for a path of up to 3 cycles.
     - ``test_review_cases[test_segments_beside_32_byte_cplds]``, on both
       builds: 83 cycles for 64 beats, with runs of 3 or 4 empty R cycles at
       5 of the 7 segment boundaries. Before the read-out parked fetched
       segments, a copy with an 8-entry word queue gave the same figures as
       the 5-entry queue. Listed in the README as a known miss.
   * - R63
     - A one-word segment has its last word's write-queue handshake in n,
       and the word reaches the RAM in n + 1. If the slot rule is applied at
       the handshake, the write has the slot of n and a read is given
       n + 1, in which the staged word is written, so the single port is
       asked for a read and a write in one cycle. The same meeting comes at
       every change from a write slot to a read slot and in the first cycle
       after the write queue stops being urgent, when a segment selected
       during the urgent period waits for its first read. If the rule is
       applied at the RAM instead, but the segment counts as written from
       the handshake, it can be selected and read in n, a read slot, before
       its word is in the RAM, and its R beat carries the slot's older bytes
       with OKAY.
     - stale data or a lost word
     - Fixed. The slot is still decided at the handshake, and a word taken
       in n is written from the stage register in n + 1, in which a read
       waits, so the port is never asked for two accesses and reads keep
       every other slot. A segment's first read comes at least four cycles
       after its last word leaves the queue (fence push, fence pop,
       ``TAG_READY`` with the selection, and the load), so it never sees a
       word that is not yet written. The assertion ``a_cpl_read_staged``
       holds that no read is made of a word address that is taken or
       staged.
     - ``test_read_behind_last_word`` in ``dv/unit/cpl`` selects the segment
       as early as the tag table allows, with the last word taken from an
       urgent queue in 4 of 12 rounds, and checks its data. Its first read
       came 4 cycles after the last word in 3 rounds.
       ``test_reassembly_write`` reads out final CplDs at every DW lane on
       both builds.
   * - R64
     - The read return takes the head A of the list of ID 3 in n, and a new
       segment B of ID 3 is appended in n. The list then holds B alone and B
       must be the head in n + 1, but the second register that the pop moves
       into the head is empty, and B goes where an append to a list of one
       entry goes, into the second register. The list shows no head, B is
       never returned, every later read of ID 3 waits behind it, and once ID
       3 has 8 reads outstanding AR stops for every ID. With two entries (A
       and B) and C appended, the pop moves B into the head and the second
       register must take C, but a refill from the list storage reads the
       link of B that the append writes only in that cycle, so C is lost or
       a stale link is followed. With three or more entries nothing meets.
     - hang, or a wrong segment returned
     - Fixed as the rule for each count. With no entry an append writes
       the head. With one entry an append writes the second register, or,
       in the cycle of a pop, the head. With two, a pop moves the second
       register into the head and the append, if any, into the second
       register. With more, the pop refills the second register from the
       link of the old second entry, which the append does not write, and
       the append goes to the tail. The assertion ``a_cpl_list_next`` holds
       the register equal to the head's link whenever the list holds two
       entries or more.
     - ``test_list_turns`` in ``dv/unit/cpl`` appends a read 0 to 11 cycles
       after a fence releases 1 to 4 reads of one ID, and requires each case
       to occur: at seed 1 a pop met an append on one entry 4 times, on two
       entries 3 times and on three or more 3 times.
   * - R65
     - The release of a port takes effect in R, and a read of ID 3 to the
       port has its AR handshake in R - 2, which the meeting table allows to
       be answered with the error response or forwarded. It is decoded in
       R - 1, while the port is still contained, so it is answered with the
       error response and its segment is appended to the list of ID 3 in
       R - 1 or R. The flush in R clears it, the read is never answered, and
       the reads of ID 3 on every port wait behind it. A flush at the trigger
       would likewise drop every read listed then, which containment must
       answer.
     - none in the design (a hang under the plan's wording)
     - None needed. A read decoded while its port is contained is answered
       by the read return on its own and is never appended to the port's
       lists, so the flush at the release has nothing of it to clear.
     - ``test_review_cases[test_read_at_release]`` places the AR 0 to 3
       cycles before the release takes effect on both builds. 3 cycles
       before, the read is answered with the error response, and 2 to 0
       cycles before it is forwarded and returns the device's data, once
       each time, and later reads of its ID on both ports are answered. A
       read whose decode is delayed by requests ahead of it in the slave is
       not covered.
   * - R66
     - The list of ID 3 holds A, being returned, and B in the second
       register. B's data is released, or a trigger or a short CplD fails it,
       while it sits in the register. If the register keeps a copy of B's
       ready and failed state from the cycle in which B entered it, the pop
       moves a stale state into the head. B and every later read of ID 3 are
       then never answered, and in containment the port never drains, or B is
       returned with OKAY and the bytes in the RAM.
     - none in the design
     - None needed. The second register holds only the index of the
       segment. Whether the head is ready or failed is read from the tag
       table in every cycle, for whichever segment is the head.
     - ``test_read_rate`` and ``test_read_answer_latency_load`` still pass.
       A short CplD on a second entry is not covered.
   * - R67
     - Eight released one-beat segments of ID 3 return with ``s_axi_rready``
       high.
     - none
     - None needed. The read return takes A in n, the pop puts B into the
       head for n + 1 and refills the second register from the list in the
       same cycle, so B is taken in n + 1, and one beat per cycle holds.
     - ``test_read_rate`` in ``dv/unit/cpl`` (single-beat reads of one ID
       and of two IDs) and ``test_read_chain[test_chain_backlog]`` on both
       builds, which finds no empty R cycle.
