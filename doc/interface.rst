Odemira-RC interface specification
==================================

Odemira-RC is the transaction layer of a PCIe root complex with ``NUM_PORTS``
Gen5 x4 root ports. Each port has its own transmit and receive TLP streams,
its own AXI4 master for inbound DMA and its own error containment. The host
MMIO AXI4 slave, the APB register port, the interrupt-message output and the
error interrupt are shared by all ports. This document describes what you see
at the ports and registers, and it is the reference against which the block
is verified.

Builds and parameters
---------------------

Both builds come from one source and differ only in two top-level parameters.

===================================  ===========  ===========
Parameter                            Small build  Large build
===================================  ===========  ===========
``NUM_PORTS``                        2            8
``WCB_LINES`` (64-byte lines)        8            32
Non-posted tags per port             64           64
Doorbells per port (``DB_MAX``)      64           64
Inbound NP queue (``RX_NP_DEPTH``)   32           32
===================================  ===========  ===========

Clock and reset
---------------

The block has one clock, ``clk``, with a target of 533 MHz, and one
synchronous active-low reset, ``rst_n``. Every output is defined in the first
cycle after ``rst_n`` is sampled low, and no input is sampled while ``rst_n``
is low. Hold ``rst_n`` low for at least 4 cycles. All valid/ready handshakes
follow the AXI rule: a transfer happens in a cycle in which both valid and
ready are high, a source must not withdraw valid or change its payload until
the transfer, and a source never waits for ready before asserting valid.

Ports
-----

Per-port signals are packed arrays indexed by port number, so that
``rx_data[p]`` is the 256-bit receive data of port ``p``. ``PORT_W`` is
``$clog2(NUM_PORTS)``.

Host MMIO slave
~~~~~~~~~~~~~~~

=====================  =====  =====  ===========================================
Signal                 Dir    Width  Meaning
=====================  =====  =====  ===========================================
``s_axi_awid``         in     4      write ID
``s_axi_awaddr``       in     64     write address
``s_axi_awlen``        in     8      beats minus one
``s_axi_awsize``       in     3      bytes per beat, log2, at most 5
``s_axi_awburst``      in     2      only INCR is forwarded
``s_axi_awcache``      in     4      bit 0 clear marks a barrier
``s_axi_awvalid``      in     1
``s_axi_awready``      out    1
``s_axi_wdata``        in     256
``s_axi_wstrb``        in     32
``s_axi_wlast``        in     1
``s_axi_wvalid``       in     1
``s_axi_wready``       out    1
``s_axi_bid``          out    4
``s_axi_bresp``        out    2
``s_axi_bvalid``       out    1
``s_axi_bready``       in     1
``s_axi_arid``         in     4      read ID
``s_axi_araddr``       in     64
``s_axi_arlen``        in     8
``s_axi_arsize``       in     3
``s_axi_arburst``      in     2
``s_axi_arcache``      in     4      ignored
``s_axi_arvalid``      in     1
``s_axi_arready``      out    1
``s_axi_rid``          out    4
``s_axi_rdata``        out    256
``s_axi_rresp``        out    2
``s_axi_rlast``        out    1
``s_axi_rvalid``       out    1
``s_axi_rready``       in     1
=====================  =====  =====  ===========================================

Registers
~~~~~~~~~

The register port is an APB4 slave with no wait states.

==================  =====  =====  ==========================================
Signal              Dir    Width  Meaning
==================  =====  =====  ==========================================
``apb_paddr``       in     16     byte address, bits 1:0 ignored
``apb_psel``        in     1
``apb_penable``     in     1
``apb_pwrite``      in     1
``apb_pwdata``      in     32
``apb_pstrb``       in     4      bytes written
``apb_pprot``       in     3      ignored
``apb_prdata``      out    32
``apb_pready``      out    1      always high
``apb_pslverr``     out    1      unmapped address
==================  =====  =====  ==========================================

Interrupts
~~~~~~~~~~

==================  =====  ===========  ======================================
Signal              Dir    Width        Meaning
==================  =====  ===========  ======================================
``msi_valid``       out    1            an inbound MSI-X write is offered
``msi_ready``       in     1
``msi_port``        out    ``PORT_W``   port that received it
``msi_addr``        out    64           its address
``msi_data``        out    32           its data DW
``err_irq``         out    1            level, any enabled error status set
==================  =====  ===========  ======================================

Per port
~~~~~~~~

====================  =====  =============  ====================================
Signal                Dir    Width          Meaning
====================  =====  =============  ====================================
``rx_valid[p]``       in     1              receive beat valid
``rx_ready[p]``       out    1
``rx_data[p]``        in     256            DW ``k`` in bits ``32k+31:32k``
``rx_sop[p]``         in     1              a TLP starts in this beat
``rx_sop_pos[p]``     in     1              start at DW0 (0) or DW4 (1)
``rx_eop[p]``         in     1              a TLP ends in this beat
``rx_eop_dw[p]``      in     3              index of the last DW of that TLP
``rx_np_release[p]``  out    1              pulse per accepted NP request
                                            (see DMA reads)
``tx_valid[p]``       out    1              transmit beat valid
``tx_ready[p]``       in     1
``tx_data[p]``        out    256
``tx_sop[p]``         out    1              a TLP starts at DW0
``tx_eop[p]``         out    1              the TLP ends in this beat
``tx_eop_dw[p]``      out    3              index of its last DW
``tx_nullify[p]``     out    1              with ``tx_eop``, discard this TLP
``fc_p_valid[p]``     in     1              posted credit limit update
``fc_p_hdr[p]``       in     8              header credit limit
``fc_p_data[p]``      in     12             data credit limit
``fc_np_valid[p]``    in     1              non-posted, same layout
``fc_np_hdr[p]``      in     8
``fc_np_data[p]``     in     12
``fc_cpl_valid[p]``   in     1              completion, same layout
``fc_cpl_hdr[p]``     in     8
``fc_cpl_data[p]``    in     12
``link_up[p]``        in     1              data link layer is up
``m_axi_*[p]``        out    see below      DMA master
====================  =====  =============  ====================================

The DMA master of port ``p`` carries the five AXI4 channels with these
signals: ``m_axi_awid`` (4), ``m_axi_awaddr`` (64), ``m_axi_awlen`` (8),
``m_axi_awsize`` (3), ``m_axi_awburst`` (2), ``m_axi_awvalid``,
``m_axi_awready``, ``m_axi_wdata`` (256), ``m_axi_wstrb`` (32),
``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_bid`` (4),
``m_axi_bresp`` (2), ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_arid`` (4),
``m_axi_araddr`` (64), ``m_axi_arlen`` (8), ``m_axi_arsize`` (3),
``m_axi_arburst`` (2), ``m_axi_arvalid``, ``m_axi_arready``, ``m_axi_rid``
(4), ``m_axi_rdata`` (256), ``m_axi_rresp`` (2), ``m_axi_rlast``,
``m_axi_rvalid`` and ``m_axi_rready``.

TLP streams
-----------

Both streams carry TLPs in the PCIe base layout. A TLP's first header DW is
in bits 31:0 of its first beat (or bits 159:128 when it starts at DW4), and
the DWs that follow fill the next higher DW positions and then the next beat,
with the payload following the header without a gap. Header DWs are written
as in the PCIe figures, with header byte ``4n`` in bits 31:24 of DW ``n``, so
that the format and type are in bits 31:24 of DW0. Payload bytes are in
address order, with payload byte ``4n + i`` in bits ``8i+7:8i`` of payload
DW ``n``. Payload byte 0 is the byte at the DW-aligned address of the
request, whether or not it is enabled.

On receive a TLP starts at DW0 or DW4, as ``rx_sop_pos`` says. At most one
TLP starts and one TLP ends in a beat, so a beat can carry the end of one TLP
in DW0 to DW3 and the start of the next at DW4. When ``rx_sop``,
``rx_sop_pos`` and ``rx_eop`` are all set, ``rx_eop_dw`` below 4 ends the
previous TLP and ``rx_eop_dw`` of 4 or more ends the TLP that starts in this
beat. DWs of a beat outside any TLP are ignored. A TLP with TD set carries a
digest as its last DW, which is accepted and discarded. ``rx_ready`` falls
only while the unit that takes the current beat cannot take it.

On transmit every TLP starts at DW0 of a beat, and no beat carries more than
one TLP. ``tx_eop_dw`` gives the last DW of the TLP, and DWs above it are
zero. No digest is generated. A TLP whose last beat has ``tx_nullify`` set
must be discarded by the data link layer, and its credits are returned to
the block's own counters (see containment), unless it was granted before a
fall of ``link_up`` (see flow control). In containment ``tx_eop`` and
``tx_nullify`` can rise on a beat that is already waiting for ``tx_ready``,
and ``tx_nullify`` can rise on a waiting last beat in the cycle after one
with ``link_up`` low, so the data link layer must sample both at the
handshake. Every other transmit signal keeps the valid/ready rule.

Transmitted requests carry traffic class 0, attributes 0, no TLP hints and
address type 0. Memory requests use a 3-DW header when address bits 63:32 are
zero and a 4-DW header otherwise.

Flow control
------------

Each port keeps a credit counter for posted, non-posted and completion TLPs,
each with a header and a data field. A data credit is 16 bytes, so a TLP with
``n`` payload DWs takes ``ceil(n / 4)`` data credits and one header credit.

An update (``fc_*_valid``) gives the link partner's credit limit for that
type, modulo 2^8 for headers and 2^12 for data. The first update of a type
after reset or after ``link_up`` rises initializes that type, and a zero field in that first
update means infinite credits for that field until ``link_up`` falls. Later
updates replace the limit, and their value is ignored in a field that is
infinite. A type that has had no update since ``link_up`` rose has no
credits. A TLP of a type is sent only if, for each field, the limit minus the
consumed count plus the TLP's need, taken modulo the field's range, is at
most half that range (the PCIe test). Consumed counts are cleared when
``link_up`` falls, and never by containment or its release, because the link
partner keeps its counters while the link stays up. A TLP that is sent with
``tx_nullify`` has its credits subtracted from the consumed count again. The
counts are held at zero in every cycle in which ``link_up`` is sampled low,
even for a drop of one cycle. A TLP granted in or before such a cycle
therefore returns no credits to the next link period, whether it is later
nullified or dropped before it starts. Such a TLP never leaves whole after
that cycle, because a beat that ends it later carries ``tx_nullify``, also
in the cycles before containment has cut the stream.

The credits that the block advertises as a receiver are outside this block.
As conditions of use, the data link layer must advertise ``RX_NP_DEPTH``
non-posted header credits and return one each time ``rx_np_release`` pulses,
and must advertise infinite completion credits. Posted receive flow control
is by ``rx_ready``.

Host MMIO slave
---------------

Windows and decode
~~~~~~~~~~~~~~~~~~

Each port has three windows, set by its registers and disabled at reset.

===============  ==============================================================
Window           Rule
===============  ==============================================================
memory           ``2^MEM_CTRL.SIZE_LOG2`` bytes at ``MEM_AXI_BASE``, with
                 ``SIZE_LOG2`` from 12 to 47. An address in it maps to
                 ``MEM_PCIE_BASE`` plus its offset in the window. Both bases
                 must be aligned to the size, and their low bits are ignored.
configuration    1 MB at ``CFG_AXI_BASE`` in ECAM layout for the port's
                 secondary bus: offset bits 19:15 are the device, 14:12 the
                 function and 11:2 the register.
doorbell         ``DB_CTRL.COUNT`` doorbells, doorbell ``i`` being the 4 bytes
                 at ``DB_BASE + i * 2^DB_CTRL.STRIDE_LOG2``. ``DB_BASE`` is
                 4 KB aligned and must lie in the memory window of the same
                 port. ``STRIDE_LOG2`` runs from 2 to 12 and ``COUNT`` from 0
                 to 64.
===============  ==============================================================

A request decodes once, by its first address, against every enabled memory
and configuration window of every port. Windows must not overlap. If they do,
the lowest-numbered port wins, and a memory window wins over a configuration
window. A request that hits no window gets DECERR, whatever its burst type
and size. A request that hits a window and whose burst type
is FIXED or WRAP, or whose size is larger than 32 bytes, gets the error
response (below) and is not forwarded. A burst that leaves its window past
the first address is not checked again, so software must not issue one
(AXI bursts never cross 4 KB, and windows are 4 KB aligned).

The error response depends on ``ODR_CTRL.ERR_ALL_ONES``. When it is clear, a
failed read returns SLVERR on every beat and a failed write returns SLVERR.
When it is set, a failed read returns all-ones data with OKAY on every beat
and a failed write returns OKAY and is discarded. DECERR for a decode miss
does not depend on the mode.

Writes
~~~~~~

The slave accepts one W beat per cycle. W beats belong to AW transfers in
order, as AXI4 requires, and the slave may accept a write's beats only after
its AW. Every write beat of a memory window enters the target port's
write-combining buffer with its byte strobes limited to the lanes that the
beat's address and size allow. A write with ``AWCACHE[0]`` clear is a
barrier.

==========================  =====================================================
Write                       B response
==========================  =====================================================
memory window, bufferable   OKAY, once its last beat is in the buffer
memory window, barrier      OKAY, once the barrier and every older write of its
                            port have left on the transmit stream
configuration window        after its CfgWr0 completion returns, or once its
                            request fails (below)
decode miss                 DECERR after the last beat
FIXED, WRAP or oversize     error response after the last beat
==========================  =====================================================

B responses keep AXI order per ID across every port. A response for one ID
can pass a response for another ID. At most 4 writes of one ID are accepted
(AW handshake) and not yet answered (B handshake) at any time, and a further
AW of that ID waits. ``s_axi_awready`` is decided a cycle ahead from
registered state, so in the cycle after an AW handshake, or after a cycle with
``s_axi_awvalid`` low, it is low while any ID has 4 writes unanswered, and an
AW of another ID then waits one cycle. ``s_axi_wready`` is high only while an
accepted AW still owes W beats.

A write is forwarded or answered locally according to its decode, which takes
place 2 cycles after its AW handshake or, while 4 decoded writes of the slave
still owe W beats, 2 cycles after the W handshake of the last beat of the
oldest of them, whichever is later. A write decoded while its port is
contained is answered with the error response and never reaches the buffer. A
forwarded write is answered with the error response when its port is contained
in the cycle in which its last beat enters the buffer. A barrier that
containment discards from the buffer is answered with the error response. A
configuration write whose W beat arrives while its port is contained is
answered with the error response and is not sent.

Reads and configuration accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read of a memory window is split into segments that never cross a 256-byte
boundary. Each segment becomes one MRd with one tag. A configuration access
must be one beat whose strobes (for a write) or address and size (for a read)
lie within one DW. It becomes CfgRd0 or CfgWr0 with the secondary bus number,
the device and function of the ECAM offset and the register of bits 11:2,
and byte enables from the strobes or from the address and size. An access to
a device number other than 0 is not forwarded and gets the error response,
as for a UR completion. Any other shape of configuration access gets the
error response.

The bytes of a read run from ``ARADDR`` to the end of its last beat. A
segment's MRd covers exactly the DWs of its bytes, with First BE and Last BE
from its first and last byte, and a 1-DW segment has Last BE 0000. A
configuration read is forwarded only if ``ARLEN`` is 0, the burst is INCR and
the bytes of the beat lie in one DW, and a larger ``ARSIZE`` is accepted when
the address keeps every byte in one DW. A configuration write is forwarded
only if it is one INCR beat of at most 32 bytes whose strobes lie in one DW.
Its register is the DW that the strobes enable, and a write without strobes
is sent with First BE 0000 to the DW of its address. The B of a configuration
write is OKAY after a successful completion and the error response
otherwise.

Every read and configuration access first commits every line of the port's
buffer, and it is sent only after every line older than that point has been
sent. Once those lines have been sent and it has credit, it takes its turn on
the stream however many later lines have been sent while it waited. R data of
one read is returned in address order, and the R beats of one segment are
consecutive. Reads of different IDs can interleave at segment boundaries,
shared evenly among IDs whose next segment is ready, and reads of one ID
return in AR order across all ports. With ``s_axi_rready`` high, released
segments of a port, whether they belong to one ID or to several, follow each
other with at most w - 1 empty R cycles before a segment whose bytes lie in w
64-byte words. From the cycle in which a CplD beat of the port is taken on its
receive stream until 27 cycles after the last such beat, the bound is 4w - 1
cycles, because completion data written into the port's reassembly buffer
takes the buffer's read slots. A TLP received among those CplDs that waits in
the receive path (for the DMA master, ``msi_ready`` or the NP queue) moves the
end of that window later by as long as it waits. A failed segment returns the
error response on each of its beats, with zero data for SLVERR. The DW of a
configuration read is returned on every DW lane of its R beat.

=====================================  ======================================
Resource                               Limit
=====================================  ======================================
request queue per port in the slave    4 segments or configuration accesses
reads per ID, from AR to last R beat   8, local answers included
tags per port                          64
=====================================  ======================================

A port that has all 64 tags in use, held or resting (below) holds further requests in
its queue in the slave, and while the queue of the port that the AR pipeline serves next
is full, AR is not accepted for any port. While an ID has 8 reads
outstanding, AR is not accepted for any ID.

Tags are used in index order after reset or release, and afterwards the tag
freed longest ago is used first. The tag sent is the 6-bit index with a
2-bit generation in bits 7:6. Every generation is 0 after reset, and a
release keeps them. A TLP carries the generation that its index had when the
tag was given.

A tag waits for a completion from the cycle after it is given, so a
completion can match its request before the request has left on the transmit
stream. Only the completion timeout counts from the end beat of the request
(below). A request given a tag outside containment stops waiting when a
completion ends it, when it fails by completion timeout, or when containment
fails it, and the generation of its index advances once, in the cycle in
which it stops waiting. This holds also for a request that has not left when
containment comes, or that leaves in the cycles after the trigger or with
``tx_nullify``. A request given a tag in containment fails at once, never
waits and leaves the generation alone. A completion matches a request on all
8 bits.

A tag is freed in the cycle after the tracker hands the last beat of its
segment to the read return, or the response of its configuration write to the
slave. Both happen only after the request has stopped waiting, and never later
than that R beat or that B on the AXI slave, which can wait in the slave's
output stages. The last beat of a read segment and the response of a
configuration write are never handed over in one cycle, because the response
then waits a cycle.

A tag is held instead when the completion checks have not judged, before the
cycle of that hand-over, every completion that the receive screen took for it
while its request waited. A held index is not allocated, it counts as in use in
``TAG_STATUS``, and it is freed in the second cycle after the cycle in which
the checks judge the last such completion. That completion finds the request
ended and is unexpected, or is reported with its poisoned, UR, CA or CRS code
only. A held index that is freed in the same cycle as another tag counts as
freed first. While the receive stream stops inside such a completion its index
stays held, until the stream goes on, or until containment (a fall of
``link_up`` among its triggers) ends the completion with zero data and the
checks judge it.

A completion that the screen took for a request is therefore never applied to
a later request on the index and never holds or changes its timeout. A
completion whose first beat comes after its request stopped waiting is not
taken.

A request that fails by completion timeout may still be answered by its
completer. Its index rests for one timeout period, counted as the completion
timeout is counted (below) from the cycle S in which the request stopped
waiting, which is the cycle after the error cycle of its timeout: the rest
ends at the first examination of the index that comes after the cycle of the
(``CPL_TIMEOUT`` + 1)th tick following S. A resting index is not allocated. It
counts in ``TAG_STATUS`` and keeps the port from draining only while its
request is in use or held as above, because no request and no completion of
the design waits on the rest itself. An index whose rest has not ended when
the tracker frees it (or when the checks judge the last completion that held
it) stays off the free list and joins it in the third cycle after the
examination that ends the rest. The rest ends in the cycle of that
examination, so the checks that judge the last such completion in that cycle
or later free the index as they free any held index. Indices that are due to
join in the same cycle join one per cycle, lowest index first, after any index
that the tracker or the checks free in that cycle. No index rests after reset.
Containment ends every rest in the cycle after the trigger, so a resting
index then joins the list as above and serves the requests that containment
fails, which never wait, and a release leaves no index resting.

A completion whose first beat comes while its index rests finds no request
waiting and is unexpected, and a completion that comes after the rest is told
apart by its generation from the next three requests on the index. A late
completion of a request that timed out is therefore applied to a later
request only if it comes more than one timeout period after S, while the
fourth request after it on the index waits, and if it passes that request's
checks. While ``CPL_TIMEOUT`` is not changed and the port is not contained, a
completion whose first beat comes no more than ``CPL_TIMEOUT`` microseconds
after S is never applied to another request. A request that containment
fails does not rest, and containment ends the rests of the others, because
software must see to it, before the release, that the device sends no
completion for any of them (see the conditions of use).

A request that a completion ends does not rest. A further completion for it
(a copy, or a later part of a split answer that a UR or CA completion cut
short) whose first beat comes after the request stopped waiting is told apart
by its generation from the next three requests on the index only. It is
applied to the fourth if it arrives while that one waits and passes its
checks, however soon after its own request that is.

The ordering guarantee to software is stated at the AXI handshakes. A read or
configuration access observes every write to its port whose B was issued
before the read's AR handshake. For a write whose B had not been issued at
that point, the order between the two is free. Reads and writes of the same
ID are not ordered against each other beyond this rule.

Completions of host requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completion is unexpected, and is dropped and reported with its header, when
its tag is not waiting for a completion (free, already ended, or of another
generation) when its first beat is received or when it is checked, its first
beat is received after the timeout cycle of its request (below), its requester
ID differs from ``PORT_CFG.REQUESTER_ID``, its status is reserved, or a
successful completion fails the check of its request type below. Completer ID
and BCM are not checked. A poisoned, UR, CA or CRS completion whose tag was
waiting when its first beat was received, with the right requester ID, is
reported with that code only. It is reported so even if it fails the check of
its request type or its tag ends or times out before it is checked, and it is
then dropped. A tag stops waiting in the cycle after the one in which its
request ends or its timeout is taken. The generation of its tag advances in
that same cycle, and until then a completion is matched on the generation of
the request, so a poisoned
CplD of that generation with its first beat in the cycle in which the timeout
is taken is reported as poisoned. The completions of a port are checked in the
order in which they were received.

=======================  ====================================================
Request                  Successful completion must have
=======================  ====================================================
MRd                      data, the byte count still expected, bits 6:0 of the
                         next expected address as lower address, and an end
                         at the last DW of the request or on an RCB boundary
                         (64 bytes, or 128 with ``RCB128``)
zero-length MRd          byte count 1
CfgRd0                   data, byte count 4, lower address 0, length 1
CfgWr0                   no data, byte count 4, lower address 0
=======================  ====================================================

UR, CA and CRS completions are checked for tag and requester ID only, and
they end the request and fail it in the cycle in which the checks judge them.
A poisoned completion is checked as a successful one. If it passes, it
advances the byte count and address that its request expects, it ends the
request when it is the final one (and for a configuration access always), and
the request fails. If it fails the check, it is dropped and leaves its request
as it was. Later completions of a request that has not ended are still
checked. A failed request is answered with the error response on every beat
once it has stopped waiting, so a read failed by a poisoned CplD that is not
its final one is answered only after its final CplD, its timeout or
containment. A CRS completion to a CfgRd0 is not retried.

The completion timeout counts from the end beat of the request on the transmit
stream, so a request that is never sent never times out. It is measured in
microsecond ticks. The tick is asserted for one cycle in every cycle n ·
``TICK_PRESCALE`` (n = 1, 2, ...), counted from cycle 0, the first cycle in
which ``rst_n`` is high, and a prescaler of 0 counts as 1. The tick runs on
through containment and release. A write of ``TICK_PRESCALE`` does not restart
the count, so the next tick comes in the first cycle in which the cycles since
the last tick reach or pass the new value.

The tracker examines one tag index per cycle, in index order. Index ``i`` is
examined in the cycles 64 k + ``i`` + 1 counted from cycle 0, and after a
release in the cycles 64 k + ``i`` + 2 counted from the cycle in which the
release takes effect. The timeout cycle T of a request is the first
examination of its tag index that comes after the cycle of the
(``CPL_TIMEOUT`` + 1)th tick following the end beat, and 3 or more cycles
after the end beat. A value of 0 therefore times a request out at the first
examination after the first tick that follows its send. The timeout is taken
in T + 1, which is the error cycle of the completion timeout error and the
cycle in which the request fails. A non-final completion does not restart the
timeout.

A completion whose first beat is received (the handshake of ``rx_valid`` and
``rx_ready`` with ``rx_sop``) in or before T, while its tag waits, is judged
as though the request had not timed out. If the completion checks have not
judged it by the end of T, it holds the timeout back. A final completion that
passes its checks then completes the request, and no timeout is reported. A
completion judged by the end of T holds nothing, because its outcome is known
by then. A held timeout is taken at the next examination of the tag (T + 64),
with its error cycle in T + 65, unless the request has ended by the end of
that cycle. A completion that held the timeout and is judged later finds its
tag ended. The checks judge a completion when its header reaches them with the
aligned 32-byte block that holds its first payload byte, 5 or more cycles
after its first beat, and later when that block or earlier TLPs are still on
their way through the receive path. The hold is bounded by the next
examination for that reason, so a stream that stops inside a completion cannot
keep a request from failing.

A completion whose first beat is received after T is not applied. It is
unexpected, except that a poisoned, UR, CA or CRS completion whose tag was
still waiting at its first beat is reported with that code, as above. Because
the tag still waits in T + 1, a completion with its first beat in that cycle
passes the header checks of the receive screen and is found unexpected by the
completion checks. A completion that the checks judge after a containment
trigger follows the same rule. A request that is outstanding at a containment
trigger takes no timeout whose error cycle comes after the trigger cycle,
because containment fails it. A timeout taken in the trigger cycle itself is
reported, and the request then fails once and advances its generation once.

Read data is released once the final completion is in the reassembly buffer
and every inbound posted write and MSI-X write received before that
completion has its BRESP or has been accepted at the interrupt output.

Write combining and the posted stream
-------------------------------------

Each port's buffer is a ring of ``WCB_LINES`` lines of 64 bytes, kept in the
order in which they were opened. Each line has its 64-byte PCIe address, a
byte-enable bit per byte, and data. Only the youngest line is open.

Merge and open
~~~~~~~~~~~~~~

A write beat merges into the open line when the beat's 64-byte line is the
open line's and either the beat is a later beat of the same write or the
write is combinable. Merged bytes replace older bytes of the line. Any other
beat opens a new line at the tail, which closes the previous open line. A
write is combinable when its memory window has ``MEM_CTRL.COMBINE`` set, it
is not a barrier, and the port's hold limit is not zero.

Commit
~~~~~~

Commit moves a fence through the ring. Committed lines are closed, can no
longer merge or be superseded, and are sent in ring order. The following
commit lines.

======================================  =========================================
Event                                   Lines committed
======================================  =========================================
last beat of a non-combinable write     every line, including the write's own
read or configuration access            every line, within 3 cycles
a completion at the head of the port's  every line, within 3 cycles
completion queue
a write beat that must open a line      the oldest uncommitted line, one per
finds fewer than 3 lines free           cycle, never the open line (below)
the oldest uncommitted line is dead     that line
and is not the open line
an uncommitted line reaches its         that line and every older line
deadline
======================================  =========================================

Free lines are counted when the buffer takes a beat, less one for every beat
ahead of it that opens a line. While a beat that must open a line is offered
with fewer than 3 lines free, the oldest uncommitted line is committed in each
cycle until the free lines and the committed lines not yet freed number 3
together. No line is committed this way while 2 committed lines wait for room
in the buffer's 2-entry descriptor queue to the transmit side, because a
committed line frees its line only after that, and a line committed early is
lost to merges and supersedes. A
line is freed in the cycle after its data is copied out of the line store,
which is 2 cycles after its commit when the transmit side keeps up. The beat
is taken once a line is free, so most of a full ring stays uncommitted. A
beat that must open a line also waits while the port would hold more than
``2 * WCB_LINES - 1`` lines from the oldest line not yet taken by the transmit
side to the newest, dead lines included. Dead lines are freed behind a line
that waits for credits, and this bound keeps the stamps of reads and
completions comparable with the sent count.

While the port is contained, its buffer takes every write beat as it arrives
and discards it, and it holds no line, so no write waits for a free line.

A beat that merges into the open line needs no free line, so a full ring
keeps merging. Whether a beat merges is decided when the buffer takes it, and
a commit of the open line that meets a merging beat on its way takes effect
after the merge, at most 2 cycles later.

A line's deadline is ``WCB_HOLD`` cycles after the cycle in which the buffer
took the beat that opened it, which is 2 cycles before that beat is placed.
The line takes the value of ``WCB_HOLD`` in the same cycle, so a later change
of the register leaves open lines alone. A line that a multi-beat write is
still filling is not committed by its deadline before that write's last beat
has been placed. The line is committed no later than 8 cycles after the later
of the two, which bounds how long a write is held. From the cycle a line
reaches its deadline, a new write does not merge into it and opens a line of
its own, so that writes arriving back to back cannot hold a line past that
bound. A write that follows one still on its way to open a younger line merges
into the younger line as usual. A write enters the buffer with its last beat,
and a line can therefore be committed less than ``WCB_HOLD`` cycles after the
entry of a multi-beat write that it holds. A committed line starts on the
transmit stream within 16 cycles, not counting cycles in which the stream is
busy or stalled by ``tx_ready``, and each time the port runs short of posted
credits the line can start up to 16 cycles after the credits return. A write
enters its port's buffer within 8 cycles of its W handshake unless it waits
for a free line. It waits while its port's ring is full, and because the W
channel keeps AXI order, a write to another port can wait behind it once that
port's input queue in the slave is full. A write that opens more lines than
are free enters line by line as older lines leave, and each line that it opens
counts its deadline from the cycle in which the buffer takes the beat that
opened it. A superseding write gives its own line the earlier of the two
lines' deadlines, so a doorbell that is rung continuously is still sent within
the hold limit of its first pending value.

Doorbell supersede
~~~~~~~~~~~~~~~~~~

A full-cover doorbell write is a single-beat write whose strobes cover
exactly the four bytes of one doorbell and no other byte. When it is placed
and the line that holds that doorbell's latest full-cover write is still
uncommitted and not below the supersede floor, the four byte enables of the
doorbell are cleared in that line in the same cycle, and the new write is
placed as any other write (merged into the open line or opening a new one).
A full-cover write that opens a line while a read or a completion commits
every line does not supersede, because that commit does not cover the new
line, so both values are sent. Any other write
that touches a doorbell byte (a partial write, a write of several doorbells
or a multi-beat write) raises the supersede floor to the tail, so no older
write can be cancelled afterwards. A partial doorbell write therefore never
supersedes and is never superseded past. A line whose byte enables are all
clear is dead, is never sent and is freed when it reaches the head of the
ring. A dead line counts as sent when it is freed.

The following rules hold however closely the writes follow each other,
including writes on consecutive cycles:

- a full-cover write supersedes the previous full-cover write of the same
  doorbell even when it arrives in the cycle after it;
- a write that raises the floor raises it to the next line to be opened, so
  a full-cover write placed in the same line as that write, or in any older
  line, is never superseded;
- a write that follows a non-combinable write or a barrier never merges into,
  or supersedes in, a line that the earlier write committed;
- a supersede that clears doorbell bytes in the line that another write is
  merging into in the same cycle takes effect after the merge, so the bytes
  of the cancelled write never survive;
- a line that has reached its deadline counts as committed from that cycle
  on, so a doorbell that keeps ringing never cancels a value that is due.

Outcome at the device
~~~~~~~~~~~~~~~~~~~~~

The device receives the port's writes in host write order, less the bytes
that were merged over or superseded. Stated exactly:

- every byte that is enabled in a line when the line is committed is sent
  once, with the line's data;
- lines are sent in ring order, and the bytes of one line in address order;
- a byte is overwritten in a line only by a later write to the same byte;
- no write is reordered past another except that a full-cover doorbell write
  removes an older full-cover write of the same doorbell.

Each line is sent as one or more MWr TLPs, and consecutive lines whose
addresses follow one another can share a TLP. TLP boundaries are chosen by
the block within these rules:

- the payload is at most the port's Max Payload Size and never crosses a
  4 KB boundary of the PCIe address;
- every DW between the first and the last is fully enabled;
- a TLP longer than one DW has a first DW whose enables are 1111, 1110,
  1100 or 1000 (bit ``i`` for byte ``i``) and a last DW whose enables are
  1111, 0111, 0011 or 0001;
- any other partly enabled DW is sent as its own 1-DW MWr;
- a 1-DW MWr has Last BE 0000 and a First BE that is not 0000.

A TLP takes further lines only while its first line can still start within
the bound given under Commit, so lines that are committed one after another
while the stream is idle can go out in TLPs shorter than the Max Payload Size.

MWr TLPs carry the port's requester ID and tag 0.

Inbound path
------------

The receive parser takes one beat per cycle and routes each TLP by its type.

=========================================  ======================================
Received TLP                               Outcome
=========================================  ======================================
MWr, 1 DW, address in the MSI window       MSI-X write on the interrupt output
MWr, other                                 DMA write on the port's AXI master
MRd                                        DMA read, answered with CplD
Cpl, CplD                                  completion of a host read
ERR_COR, ERR_NONFATAL, ERR_FATAL message   error of the named class
other message                              dropped and counted
other non-posted request                   UR completion
malformed TLP                              dropped, error raised
=========================================  ======================================

A TLP is malformed when its DW count differs from its header, length and
digest, when a data TLP's payload exceeds the port's Max Payload Size, when a
memory request crosses a 4 KB boundary, when a request of length 1 DW has a
non-zero Last BE or a longer request has a zero First or Last BE, or when
its format and type are not a TLP of the table above. Every check but the
first is made on the header, so such a TLP is dropped before anything is
forwarded. A TLP that ends in the beat in which it starts has its DW count
checked there too and is dropped the same way. A longer TLP's DW count is
known only at its end, because the receive path forwards a write without
waiting for its last beat. Such an MWr that ends early finishes its AXI
write with zero strobes in every lane that was not received, and DWs past
the header's length are discarded. With TD set, the last DW received is
taken as the digest. The TLP is reported as malformed (code 0), which contains the port by default, and the bytes that
were received in range stay written. A longer CplD that ends early fails the request that it
was applied to, as a poisoned CplD does, so the read is answered with the error response
and never with bytes of the TLPs that followed it. A final CplD ends the request, and a
non-final one leaves it waiting for its other completions. Because the request no longer
expects the bytes of the short CplD, the same CplD sent again whole is an unexpected
completion (code 7). A longer CplD that ends after its Length is judged and applied as a whole
CplD with the DWs past its Length discarded, so its read returns the CplD's bytes with OKAY. It
is still reported as malformed (code 0) at its last beat, and when that error contains the
port, a read not yet answered by then fails with the port's other requests. A
malformed TLP of a non-posted type
still pulses ``rx_np_release``, so the link partner's credit is not lost. The
type is taken from the Type field alone, for a TLP without a prefix: memory reads (Type 00000 or 00001
without data), I/O and configuration requests and the atomic operations
(Type 01100 to 01110) are non-posted whatever their Fmt, memory writes and
messages are posted, and completions are completions.

Byte enables of a received MWr are applied as they are, including
non-contiguous First and Last BE on requests longer than 2 DW. A memory
request with a 4-DW header and an address below 4 GB is accepted and treated
as if it had a 3-DW header.

DMA writes
~~~~~~~~~~

Each MWr becomes one AXI write on the port's master with ``AWID`` 0,
``AWSIZE`` 5 (32 bytes), ``AWBURST`` INCR and ``AWADDR`` the MWr's DW
address. ``AWLEN`` counts the 32-byte beats that the payload spans, and the
payload is placed on its address lanes with ``WSTRB`` set for exactly the
enabled bytes, First BE applying to the first DW and Last BE to the last.
``WVALID`` may be asserted before the write's ``AWVALID``, as AXI allows. An
MWr with First BE 0000 and length 1 (a zero-length write) issues no AXI
write. A poisoned MWr (EP set) is dropped and never written. At least 16
writes can be outstanding, and BRESPs return in order because the ID is
constant.

The count of returned BRESPs is the upstream fence. A DMA read, an MMIO read
completion and an MSI-X write received after a DMA write leave only after
that write's BRESP. Writes that issue no AXI write (MSI-X, zero-length,
poisoned, malformed or dropped in containment) add nothing to the fence, so
no later TLP waits for a BRESP on their account.

DMA reads and completions
~~~~~~~~~~~~~~~~~~~~~~~~~

Each MRd waits in a receive queue of ``RX_NP_DEPTH`` entries.
``rx_np_release`` pulses once for every non-posted TLP taken from the receive
stream: when it leaves the queue, when it is dropped (malformed, or received
in containment), or when it is discarded from the queue by containment. No
pulse is given for requests that were received before ``link_up`` fell,
because the data link layer starts again from its full credit. This holds
for a request that still waits in the receive path at the fall, even when it
is processed or dropped after ``link_up`` has risen again.

A request is received in the cycle in which the first beat of its TLP is
taken on the receive stream. It gets a pulse only if it was received while
``link_up`` was high and ``link_up`` has not fallen since, so that every
pulse returns a credit of the up period in which its request arrived. A
request received while ``link_up`` is low never gets a pulse, whatever its
type, whether it is well formed or malformed and whether or not the port is
contained. A first
beat that is offered while ``link_up`` is low and taken after it has risen
belongs to the new up period and gets its pulse. No pulse is given from the
second cycle in which ``link_up`` is sampled low until it rises. A pulse in
the first such cycle returns a credit of the period that has just ended.

Each MRd is split into AXI reads of at most
256 bytes that never cross a 256-byte boundary (``ARID`` 0, ``ARSIZE`` 5,
INCR), each issued after every earlier inbound posted write has its BRESP, with
up to 64 reads outstanding. An AXI read is also issued only after every MSI-X
write received before its MRd has been accepted at the interrupt output. The data is returned in CplD TLPs with the port's
requester ID as completer ID, split at every multiple of the completion
boundary (``PORT_LINK.CPL_BOUNDARY``, a power of two from the RCB up to the
Max Payload Size) and at the request end. Each CplD carries the byte count
still to be returned and the lower 7 bits of the address of its first byte.
An RRESP error turns the rest of the request, from the 32-byte beat that
returned the error, into one CA completion with the byte count still to be
returned, and completions that end below that beat are sent normally. A
zero-length read is answered after its fence, without an AXI read, with one
CplD of one DW of zero data, byte count 1 and lower address bits 1:0 of 00.
An unsupported non-posted request (MRdLk, I/O, configuration and AtomicOp
requests) gets a Cpl without data with status UR, byte count 4 and lower
address 0, in its place in the queue. Every completion carries the traffic
class and attributes of its request. CplD formation of a request starts once
all of its read data is in the completion buffer, and completions keep the
order in which their requests arrived.

When a completion reaches the head of the port's completion queue, every
line of the port's buffer is committed, and the completion is sent only after
all of those lines have been sent. A completion therefore never passes a host
write that was accepted into the buffer before it, held lines included.

The transmit stream is shared round robin between the posted, non-posted and
completion sources at TLP boundaries, among the sources whose next TLP is
eligible, and a TLP that has started is sent to its end first. Posted TLPs
never wait for the other sources. Completions can pass non-posted requests,
and order is kept within each source.

MSI-X
~~~~~

A 1-DW MWr whose address hits the MSI window (``ODR_CTRL.MSI_EN`` set and
``(address ^ MSI_BASE) & MSI_MASK`` zero) is offered on the interrupt-message
output once every earlier inbound posted write of its port has its BRESP.
Ports are served round robin. MMIO read data whose final completion was
received after an MSI-X write, and DMA reads received after it, wait until
that MSI-X write has been accepted at the interrupt output (``msi_ready``).
A port holds up to 4 MSI-X writes that wait for their BRESPs or for
``msi_ready``. While 4 wait, the next MSI-X write and every TLP behind it wait
in the receive path, so later DMA writes can then wait for those BRESPs too.

Errors and containment
----------------------

Errors
~~~~~~

Each port records errors in ``ERR_STATUS`` by type. ``ERR_CLASS`` marks a
type fatal (1) or non-fatal (0), and ``ERR_TRIGGER`` selects the types that
contain the port. Software trigger and link down always contain.

====  ========================  =========  ========
Code  Error                     Class      Contains
====  ========================  =========  ========
0     malformed TLP             fatal      yes
1     ERR_FATAL message         fatal      yes
2     ERR_NONFATAL message      non-fatal  no
3     ERR_COR message           non-fatal  no
4     inbound AXI error         fatal      yes
5     transmit stall            fatal      yes
6     completion timeout        non-fatal  no
7     unexpected completion     non-fatal  no
8     poisoned TLP received     non-fatal  no
9     UR completion received    non-fatal  no
10    CA completion received    non-fatal  no
11    CRS completion received   non-fatal  no
12    unsupported request       non-fatal  no
13    software trigger          fatal      always
14    link down                 fatal      always
15    other message dropped     non-fatal  no
====  ========================  =========  ========

A transmit stall is raised when one of the port's three transmit sources
(posted, non-posted, completion) has work waiting and has had no TLP granted
for ``STALL_TIMEOUT`` microseconds. Each source has its own timer, restarted
only by a grant to that source, so a port whose non-posted credits stop is
contained even while posted writes flow. The completion timeout of a request
counts from its transmission, so a request that never leaves is caught by the
stall timer of the non-posted source. A stall timer counts microsecond ticks while its source has work waiting, a
grant clears it, and it raises one error when it reaches the limit and
another only after a new grant and a full timeout. A limit of 0 turns the
timers off. The first error logged after the log is cleared captures its type
and, where a TLP caused it, the TLP's four header DWs (HDR3 is undefined for a
3-DW header). When several errors arrive in one cycle the lowest code is
logged, and when two TLPs of one beat raise errors the older TLP's header is
taken. Transmit stall, software trigger and link down carry no header. The
log, ``ERR_STATUS`` and the error counters take an error 2 cycles after its
error cycle, so that errors of one cycle are ordered as they arrived. This
holds for an unexpected completion that only the completion checks find,
whose error cycle is the cycle in which the checks judge it (see the trigger
cycles below), so the log order follows the error cycles. The
software trigger sets its status bit and its count in the cycle of its write,
and ERR_LOG shows it from the second APB access after that write. An
error in the cycle of a W1C of its status bit leaves the bit set, and an error
in the cycle of a log clear is logged. Every error is counted, including
several errors of one code in one cycle, whether from two TLPs of one beat,
from two units, or from a B and an R error response together. ``ERR_CLASS`` is
read by software only and changes no behaviour. ``err_irq`` is high while any port
has a status bit set whose ``ERR_IRQ_EN`` bit is set, and follows a change of
status or enable one cycle later. Link down is a fall of ``link_up`` after
reset, recorded on every fall, and a link that is low out of reset raises no
error.

Containment
~~~~~~~~~~~

On a trigger the port enters containment. From the fourth cycle after the
trigger no TLP starts on the port's transmit stream, and a TLP in progress is
ended by its next beat, which carries ``tx_eop`` and ``tx_nullify``. A beat
that is waiting for ``tx_ready`` at that point has ``tx_eop`` and
``tx_nullify`` raised in place, so no complete TLP leaves after the bound
however long ``tx_ready`` stays low. The
port's buffered writes, its NP queue and its completion buffer are
discarded. Every outstanding tag fails at once and every AXI transaction of
the port is answered exactly once with the error response. New AXI requests
to the port get the error response without being forwarded. Inbound TLPs are
accepted and dropped. DMA writes already issued are finished with zero
strobes, and read data already requested is taken and discarded. With 16
single-beat reads outstanding on the port, one per ID, with ``RREADY`` high
and no read of another port ahead of them on the same ID, every one is
answered within 64 cycles of the trigger. Because the R channel carries one
beat per cycle, the last read is answered 8 cycles plus one cycle per owed R
beat after the trigger, so the 64 cycles hold for up to 56 owed beats.

The trigger cycle is the cycle in which a unit detects the error (the last
receive beat of the TLP at fault, or the handshake of an error response on the
DMA master), the access phase of the ``CONTAIN_CTRL`` write that sets TRIGGER,
or the first cycle in which ``link_up`` is sampled low.
``CONTAIN_STATUS.CONTAINED`` is set from the first cycle after the trigger.
Every W beat first offered on the DMA master from that cycle on has
``m_axi_wstrb`` zero, and a beat already offered keeps its payload until
``m_axi_wready``, as AXI requires. From the same cycle every R beat of the
port's reads is answered with the containment response, including the
remaining beats of a segment in progress, except for the at most two beats
already in the slave's R output stage, which keep their data and response. A
DMA AR already offered completes its handshake, and a CplD already being
formed is finished with zero data and ``tx_nullify``. An MSI-X write already
offered completes its handshake. Of the port's MSI-X writes not yet offered in
the trigger cycle, at most the oldest is still offered, from the first cycle
after the trigger on, and completes its handshake. The others are discarded. A
bufferable host write whose last beat entered the buffer in the trigger cycle
or earlier can still be answered OKAY after it, because a bufferable write is
answered once it is in the buffer. Completions received in containment are
dropped without a report, and every other TLP received in containment is
dropped after its errors are reported. A completion received in containment is
never taken for a tag, so it neither holds an index nor keeps the port from
draining. A further trigger while contained sets its status bit, is counted
and is logged if the log is empty, and changes nothing else.

A completion received before containment, with its first beat in the trigger
cycle or earlier, is reported for every error it has, including one that the
completion checks find after the trigger. The checks judge such a completion
against the requests as they stood at the end of the trigger cycle. For them,
a tag that was still waiting then goes on waiting, with its generation of that
cycle, until a completion that they judge ends its request, and no request
outstanding at the trigger times out after the trigger cycle. The request
itself fails at once. It stops waiting, and its generation advances, in the
second cycle after the trigger cycle, so a completion of it received after the
release does not match the next request on the index. Every such
completion that passes the check of its request type advances the byte count
and address that its request still expects, as it would before the trigger.
For example, a 128-byte MRd answered by two CplDs at the RCB passes both
checks when the trigger comes at the first beat of the second CplD and both
are judged after it. Such a completion is therefore unexpected when it fails
the check of its request type, when its request had ended or its timeout had
been taken by the end of the trigger cycle, when its first beat came after the
timeout cycle of its request, or when an earlier completion has ended its
request since. The error report takes its error at the same delay after the
cycle in which the checks judge it as it takes every other error after its
error cycle. A completion judged in cycle ``n`` is counted and sets its
``ERR_STATUS`` bit in cycle ``n + 2``, and it is logged in that cycle only if
the log is still empty then, as for a further trigger. An error whose error
cycle is ``n - 1`` or earlier is therefore logged ahead of it. Its data is
discarded, and its request stays failed.

The fall of ``link_up`` ends a TLP that is open on the receive stream. The
cut TLP raises no error of its own, because the link down is itself a
containing error. The fall takes effect before any beat taken in the first
cycle in which ``link_up`` is sampled low, so such a beat continues no earlier
TLP, and its DWs outside a TLP that starts in it are ignored. A cut CplD was
received before containment, and the completion checks judge it from its
header as above, with the missing payload taken as zero and discarded, so
completions received after it are never held behind it. A cut MRd or MSI-X
write is discarded, and a cut MWr is finished on the DMA master as any
write is in containment. The next TLP start after the link comes up is an
ordinary start.

A completion error is detected from the completion's header and its tag's
state, so its trigger cycle is the handshake of the completion's first beat on
the receive stream, except where only the completion checks can find it.

=======================  ======================================================
Completion error         Trigger cycle
=======================  ======================================================
poisoned, UR, CA, CRS    the first beat
unexpected, by header    the first beat, when the tag was not waiting then, the
                         requester ID differs or the status is reserved
unexpected, by checks    the cycle in which the completion checks judge it, 5
                         or more cycles after the first beat, when a
                         successful completion fails the check of its request
                         type, its tag has ended since the first beat, or the
                         first beat came after the timeout cycle of its request
                         while the tag still waited
=======================  ======================================================

When nothing of the port is outstanding on either AXI interface, the port
reports drained. A host write counts for its port from its decode to its B
handshake and a host read from its decode to its last R beat, so a write
that still owes W beats keeps the port from draining. The port also waits
until every completion received before containment has been judged by the
completion checks and has left the receive path and the checks, and it never
reports drained in the first cycle of containment. Such a completion needs no
further receive beats to get there, because containment ends it with zero
data, so it delays drained by a few cycles only. A held tag index (see the
reads above) keeps the port from draining until it is freed. Containment discards the NP
queue one request per cycle, and the port reports drained only once the queue
is empty, so every request that was queued gets its ``rx_np_release`` pulse
before a release clears the queue. Beats received in containment do not keep
the port from draining.

Release needs the link up, the port drained, and two register writes in order:
``CONTAIN_CTRL.ARM``, then ``CONTAIN_CTRL.RELEASE``. ARM is accepted only
while the port is contained. Every RELEASE write clears ARMED, and a RELEASE
without ARMED, with the link down or with the port not drained is ignored, so
software must write ARM again. A write with ARM and RELEASE both set is judged
on ARMED before the write. Release takes effect in the second cycle after the
access phase of the RELEASE write, and a trigger in the cycle of the RELEASE
write or the cycle after it keeps the port contained. The port is judged
drained in the access phase of the RELEASE write. A host request of the port
counts from its decode to its answer, so a RELEASE whose access phase comes 2
to 8 cycles after the AR handshake of a one-beat read of the port, or 2 to 6
cycles after the AW handshake of a one-beat write with its W beat, is ignored
when the R beat or B is taken at once. Back-pressure, further beats and
requests ahead in the slave move that window later. Release returns the port's
queues, buffers and tags to their reset state, restarts tag allocation at
index 0, and keeps logs, error status, configuration, credit state and tag
generations. MSI-X writes that containment discarded are never sent, and no
read received after the release waits for them. An MSI-X write that
containment kept is offered until ``msi_ready``, also after the release, and
reads received after it wait for it as usual.

Register map
------------

Registers are 32 bits wide. The global block is at offset 0x0000 and port
``p`` has its block at ``0x1000 + 0x200 * p``. An access to an offset not
listed, or to the block of a port that the build does not have, gets
PSLVERR, and a read of it returns zero. Writes to read-only fields are
ignored. Fields marked W1C are cleared by writing 1, and counters (type WC)
are cleared by any write and are not changed by a read. Reset values with a
0x prefix are hexadecimal and the others decimal. The software header
``sw/odr_regs.h`` gives the same layout as C definitions.

Global block
~~~~~~~~~~~~

======  ================  ====  ==========  ======================================
Offset  Name              Type  Reset       Fields
======  ================  ====  ==========  ======================================
0x000   ODR_ID            RO    0x4F445243  block identifier
0x004   ODR_BUILD         RO    build       7:0 NUM_PORTS, 15:8 WCB_LINES,
                                            23:16 tags per port, 31:24 DB_MAX
0x008   ODR_CTRL          RW    0           0 ERR_ALL_ONES, 1 MSI_EN
0x00C   ODR_IRQ_STATUS    RO    0           bit ``p``: port ``p`` raises err_irq
0x010   MSI_BASE_LO       RW    0           31:2 address bits 31:2
0x014   MSI_BASE_HI       RW    0           31:0 address bits 63:32
0x018   MSI_MASK_LO       RW    0           31:2 mask bits 31:2
0x01C   MSI_MASK_HI       RW    0           31:0 mask bits 63:32
0x020   TICK_PRESCALE     RW    533         15:0 cycles per microsecond
0x024   CPL_TIMEOUT       RW    50000       19:0 completion timeout, µs
0x028   STALL_TIMEOUT     RW    1000        19:0 transmit stall limit, µs
======  ================  ====  ==========  ======================================

Port block
~~~~~~~~~~

======  ================  ====  ==========  ======================================
Offset  Name              Type  Reset       Fields
======  ================  ====  ==========  ======================================
0x000   PORT_CFG          RW    0           15:0 REQUESTER_ID, 23:16 SEC_BUS
0x004   PORT_LINK         RW    0           2:0 MPS, 4 RCB128, 10:8 CPL_BOUNDARY
0x010   MEM_AXI_LO        RW    0           31:12 AXI base bits 31:12
0x014   MEM_AXI_HI        RW    0           31:0 AXI base bits 63:32
0x018   MEM_PCIE_LO       RW    0           31:12 PCIe base bits 31:12
0x01C   MEM_PCIE_HI       RW    0           31:0 PCIe base bits 63:32
0x020   MEM_CTRL          RW    0           0 EN, 1 COMBINE, 13:8 SIZE_LOG2
0x030   CFG_AXI_LO        RW    0           31:20 AXI base bits 31:20
0x034   CFG_AXI_HI        RW    0           31:0 AXI base bits 63:32
0x038   CFG_CTRL          RW    0           0 EN
0x040   DB_BASE_LO        RW    0           31:12 AXI address bits 31:12
0x044   DB_BASE_HI        RW    0           31:0 AXI address bits 63:32
0x048   DB_CTRL           RW    0           0 EN, 11:8 STRIDE_LOG2, 22:16 COUNT
0x050   WCB_HOLD          RW    256         15:0 hold limit in cycles, 0 turns
                                            combining off
0x060   CONTAIN_CTRL      WO    0           0 TRIGGER, 1 ARM, 2 RELEASE
0x064   CONTAIN_STATUS    RO    0           0 CONTAINED, 1 DRAINED, 2 ARMED,
                                            3 LINK_UP
0x070   ERR_STATUS        W1C   0           bit per error code
0x074   ERR_CLASS         RW    0x6033      bit per error code, 1 fatal
0x078   ERR_TRIGGER       RW    0x6033      bit per error code, 1 contains;
                                            bits 13 and 14 read as 1
0x07C   ERR_IRQ_EN        RW    0           bit per error code
0x080   ERR_LOG           RW    0           3:0 code, 8 HAS_HEADER, 31 VALID
                                            (W1C clears the log)
0x084   ERR_LOG_HDR0      RO    0           header DW0 of the logged TLP
0x088   ERR_LOG_HDR1      RO    0           header DW1
0x08C   ERR_LOG_HDR2      RO    0           header DW2
0x090   ERR_LOG_HDR3      RO    0           header DW3
0x0A0   CREDIT_P_LIMIT    RO    0           7:0 header, 19:8 data, 29 HDR_INF,
                                            30 DATA_INF, 31 INIT
0x0A4   CREDIT_P_USED     RO    0           7:0 header, 19:8 data consumed
0x0A8   CREDIT_NP_LIMIT   RO    0           as CREDIT_P_LIMIT
0x0AC   CREDIT_NP_USED    RO    0           as CREDIT_P_USED
0x0B0   CREDIT_CPL_LIMIT  RO    0           as CREDIT_P_LIMIT
0x0B4   CREDIT_CPL_USED   RO    0           as CREDIT_P_USED
0x0B8   TAG_STATUS        RO    0           6:0 tags in use or held, not resting
0x100   ERR_COUNT0..15    WC    0           one 32-bit counter per error code,
                                            at 0x100 + 4 * code
0x140   CNT_DB_WRITE      WC    0           write beats that touch a doorbell
0x144   CNT_SUPERSEDE     WC    0           doorbell supersedes
0x148   CNT_DB_TLP        WC    0           MWr TLPs with bytes of a doorbell line
0x14C   CNT_MWR_TLP       WC    0           MWr TLPs sent
0x150   CNT_MERGE         WC    0           write beats merged into an open line
0x154   CNT_NP_REQ        WC    0           NP requests sent
======  ================  ====  ==========  ======================================

MPS is coded as ``128 << code`` bytes, from 0 (128) to 5 (4096), and
CPL_BOUNDARY as ``64 << code`` bytes, from 0 (64) to 6 (4096). A completion
boundary below the RCB (64 bytes, or 128 with RCB128 set) acts as the RCB, and
one above the Max Payload Size acts as the Max Payload Size. A line is a doorbell line when a write beat that touches a
doorbell byte has been placed in it. Counters wrap at 2^32. CNT_MWR_TLP,
CNT_DB_TLP and CNT_NP_REQ count TLPs that left without ``tx_nullify``.

The effect of every register write is visible to the next APB access. A
value that a register takes in cycle n is seen by an access whose access phase
is in cycle n + 2 or later, because the read data is registered in the setup
phase. The credit registers, TAG_STATUS and the CNT counters lag their units by one
cycle. A counter written in a cycle with a new event reads 1. ``apb_prdata``,
``apb_pslverr`` and ``apb_pready`` are driven from flops.

The interrupt-message output serves ports round robin, and a waiting port is
passed over fewer than ``NUM_PORTS`` times. One port alone sends at most one
message every three cycles, and three or more ports with messages waiting
share one message per cycle.

Where requests meet
-------------------

This table gives the outcome wherever two requests can meet on one address
or resource. Where it says the order is free, either outcome is correct.

==============================================  ================================
Case                                            Outcome
==============================================  ================================
read AR after a write's B, same port            the read observes the write
read AR before a write's B, same port           order free
writes of any IDs to one port                   device sees AXI W order
two full-cover writes to one doorbell           the later value is sent, the
                                                earlier may be cancelled
partial write to a doorbell between two         neither full-cover write is
full-cover writes                               cancelled
write beat to the open line while its deadline  order free between merge and
expires in the same cycle                       commit; the byte is sent once,
                                                either in that line or in a new
                                                one
full-cover write placed no more than 2 cycles   either cancels that value or
after a younger line reached its deadline, or   leaves it to be sent
no more than 3 cycles after the last beat of a
multi-beat write that held that line past its
deadline, with the doorbell's previous value
in an older uncommitted line
B of two ports for one ID                       AW order
DMA completion against a write held for         the write is sent first
combining
first beat of a completion in its request's     the completion is applied,
timeout cycle                                   and a final one completes the
                                                request
first beat of a completion in the cycle in      the completion is not applied
which its request's timeout is taken            and is unexpected (or reported
                                                with its poisoned, UR, CA or
                                                CRS code), and the request
                                                fails by timeout
completion judged in the cycle in which its     the completion is applied
request's held timeout is taken                 first, and a final one
                                                completes the request
completion taken while its request waited and   unexpected (or reported with
judged after the request ended                  its poisoned, UR, CA or CRS
                                                code only), and its index is
                                                held until then, so no later
                                                request on the index meets it
copy of the completion that ends a request,     order free between taken and
with its first beat 6 or more cycles after      held as above, or unexpected
that completion's first beat                    by header and not held, and it
                                                is counted once either way
completion whose first beat comes after its     unexpected while the index
request stopped waiting, the request having     rests, then not applied to the
failed by timeout                               next three requests on the
                                                index, and applied to the
                                                fourth if it arrives while that
                                                one waits and passes its checks
completion whose first beat comes after its     not applied to the next three
request stopped waiting, the request having     requests on the index, and
been ended by a completion or failed by         applied to the fourth if it
containment                                     
                                                arrives while that one waits
                                                and passes its checks
inbound posted write and a later MSI-X or       the MSI-X or read data waits for
MMIO read completion                            the write's BRESP
MSI-X write and a later MMIO read completion    the read data and the DMA read
or DMA read                                     wait until the MSI-X is accepted
containment trigger during a TLP                the TLP ends with tx_nullify by
                                                the fourth cycle
host write or read of a contained port whose    either answered with the error
AW or AR handshake is in one of the 2 cycles    response or forwarded
before the cycle in which release takes
effect, or earlier when requests ahead of it
in the slave delay its decode
==============================================  ================================

Conditions of use
-----------------

- The data link layer returns non-posted receive credits only on
  ``rx_np_release`` and advertises infinite completion credits.
- The data link layer presents no beat while ``link_up`` is low, so a beat
  that waits for ``rx_ready`` when ``link_up`` falls is withdrawn in the cycle
  of the fall, and the valid/ready rule does not hold across the fall. A TLP
  whose first beat is taken while ``link_up`` is low is handled as any TLP received
  in that cycle under the containment rules, and it gives no
  ``rx_np_release`` pulse.
- The fabric behind each DMA master makes writes of one AXI ID visible to
  every observer in the order in which they were issued (the AXI
  Ordered_Write_Observation property), because BRESPs alone do not order the
  visibility of writes to different addresses.
- The data link layer samples ``tx_eop`` and ``tx_nullify`` at the handshake.
- Windows of all ports do not overlap, and every base is aligned as stated.
- Registers of a window are changed only while no request to that window is
  in flight.
- ``s_axi_awsize`` and ``s_axi_arsize`` are at most 5.
- Before it releases a contained port, software makes sure that the device
  below it sends no further completion for any request made before the
  release, among them the requests that containment failed and those that
  timed out before it, for example by a hot reset or a link retrain, as
  downstream port containment does.
