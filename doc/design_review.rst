Design review
=============

The architecture was reviewed before design work started. The reviewers had
the requirements and the plan only, worked concrete cases through it, and
reported the faults they could show with a failing case. Each row below gives
that case, its severity, the change made (or the reason for none) and the test
or run that covers it. A row whose test has not been written yet says so.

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
     - Not yet covered. The MSI-X path and MMIO reads are not built yet.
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
     - Not yet covered. Configuration accesses are not built yet.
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
     - Not yet covered. The DMA read engine is not built yet. The receive
       driver returns NP credits only on ``rx_np_release``.
   * - 6
     - Software contains a port with the link up. Release clears consumed
       credits, so the next update is read as free credits and the device
       overruns. After a link-down containment the new initial credits are
       also lost.
     - hang or overflow
     - Credit state is cleared only when ``link_up`` falls, never on release.
     - Not yet covered. Containment is not built yet.
   * - 7
     - Tag 7 is outstanding when a fatal error contains the port. Software
       releases, tag 7 is reused, and the old completion arrives and passes
       every check, so the CPU gets the wrong data.
     - data corruption
     - The tag carries a 2-bit generation that advances whenever a request
       fails by timeout or containment, and tags are allocated round robin.
     - Not yet covered. The completion tracker is not built yet.
   * - 8
     - A drive stops returning posted credits with the link up. Doorbells
       fill its ring, the next write waits on WREADY, and MMIO writes to every
       other port stall behind it. Nothing contains the port.
     - hang across ports
     - A transmit-stall error (work waiting and no TLP granted for a
       programmable time) is fatal and contains by default. AR stalls for
       every port while one port's tags are exhausted, until the completion
       timeout frees them, and the specification states that limit.
     - Not yet covered. Containment is not built yet.
   * - 9
     - With all 64 tags out on 256-byte segments, 512 R beats are owed, so
       the last answer after a trigger leaves about 515 cycles later. Even 64
       one-beat reads exceed 64 cycles.
     - target miss at high load
     - No change to the target. Failed reads need no buffer read and leave at
       one beat per cycle. The benchmark has 16 single-beat reads outstanding,
       one per ID, and also reports the all-tags figure.
     - Not yet covered. Containment is not built yet.
   * - 10
     - With the NVMe layout, 8 lines turn over every 19 cycles, about 38% of
       doorbell values are still sent, and the small build reaches about
       2.6x.
     - target miss on the small build
     - No change to the line counts, which are required. The target is met on
       the 32-line buffer, and the small build's figure is reported and listed
       as a known miss if it falls short.
     - ``test_doorbell``: ``test_coalescing_benchmark`` on both builds. The
       large build's figure is held to the target and the small build's is
       reported (see the README).
   * - 11
     - One-DW non-combinable writes at one per cycle each need a RAM write at
       close and a RAM read to transmit, so the large build's single-port
       line store caps the port at half a write per cycle.
     - throughput
     - A line committed as it closes, with no older line waiting, goes from
       the staging register straight to the transmit unit. Only waiting lines
       are written to the RAM.
     - ``test_mmio_write`` on the large build: one-DW non-combinable writes at
       one per cycle. The test reaches 0.5 MWr per cycle and is a known
       issue, because the bypass is lost once the data pointer falls behind
       the open line (see the README).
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
     - ordering (challenged)
     - No change. An early B promises order only to later accesses through
       the slave, the required flush triggers do not include completions, and
       a barrier gives the stronger order. The specification states the rule.
     - ``make model``: the message model checks that a completion follows
       every committed write. The RTL test is not written yet because the DMA
       read engine is not built.
