Ordering models
===============

Two Murphi models check the ordering rules of one port with rumur. The
message model (``model/odr_order.m``) treats the buffer, the three transmit
sources and the device as agents that exchange TLPs over a link. The pipeline
model (``model/odr_wcb_pipe.m``) follows the buffer update pipeline cycle by
cycle, because the supersede hazards only appear when beats overlap in the
pipeline.

Running the models
------------------

You run both models with ``make model``, or directly with
``bash model/run_models.sh BUILD_DIR``. The script generates the C verifier
into the build folder (``build/model`` under the repository when no folder is
given), compiles it and runs it. It prints the result and the number of
states of each model, and it exits non-zero when a model reports an error or
does not finish within ``MODEL_TIMEOUT`` seconds (600 by default). The
verifier uses every core unless ``MODEL_THREADS`` is set. Rumur comes from the
Debian package ``rumur``.

With ``--findings`` the script also reruns every finding below on its variant
of the model. The variant is the model with one or more constants changed,
and it must fail with the message given in the finding. A variant that passes
means the check that caught the finding has gone, so this also fails the run.

Message model
-------------

The host issues writes and reads to two 64-byte line addresses. Line ``a``
contains doorbell ``a`` and one other byte, so that a write is plain (the
other byte only), full-cover (the doorbell only) or partial (the doorbell and
the other byte). A barrier is a plain write that is not combinable. Every
write carries a number that increases in host order, and that number is the
data, so every check can tell which write a byte came from.

The buffer is a ring with merge, supersede, the floor and the doorbell table
as the specification describes them, applied atomically per write. A bufferable
write gets its B when it is placed. A barrier gets its B when the sent
pointer reaches its stamp. A read commits every line and takes a stamp. A
hold expiry can commit any uncommitted line and every older one at any time.

The transmit unit has three sources. Posted lines go in ring order and need
only a posted credit. A read request needs its stamp to be satisfied, a free
tag and a non-posted credit. A completion of a device DMA read is stamped when
it reaches the head of its queue and needs its stamp and a completion credit.
The sources are picked in any order, so a completion can pass a read request
and neither can hold a posted line. The link is a FIFO in each direction. The
device applies writes, answers reads from its memory, returns credits through
flow-control updates and issues a DMA read that is bounded by the port's
receive NP credit. A TLP that a receiver does not expect (a completion for a
tag that is not in use, a second DMA completion) stops the model with an
error.

========================================  =====================================
Check                                     How it is checked
========================================  =====================================
Tag ownership                             Exactly one MRd or CplD in flight per
                                          tag in use, none for a free tag
Credits                                   Credits held, in flight and being
                                          returned add up to the limit
Posted order                              Every write in a received line is
                                          younger than every write received
                                          before it
NP and completions behind posted lines    The youngest write committed at the
                                          stamp has reached the device when
                                          the MRd or CplD arrives
Read data                                 Every byte of the completion is at
                                          least as young as the last write to
                                          it whose B came before the AR
Final data                                At the end of a run the device
                                          memory equals the host's last writes
No lost write                             A write not received has had every
                                          byte merged over or superseded
Stamps                                    A satisfied stamp never reads as
                                          unsent again
Deadlock                                  Rumur's deadlock detection, below
========================================  =====================================

A run ends when the host has used its operations and every queue, tag, link
and credit is back at rest. The model then checks the final data and returns
to reset. Every rule of the model either moves a run forward or ends it, so
the only way for a state not to reach the end of its run is to get stuck, and
rumur reports every such state as a deadlock.

Pipeline model
--------------

One rule firing is one clock cycle. In each cycle the environment can offer a
write beat, expire the hold of the oldest line or commit every line (a read),
and let the transmit unit take the head line. A beat passes four stages.

=====  ============  ==========================================================
Stage  Name          Work
=====  ============  ==========================================================
1      table read    reads the doorbell table entry of the beat's doorbell
2      clear         checks the entry and clears the doorbell enables of the
                     superseded write
3      merge         merges the beat into the open line or opens a new line,
                     writes the table entry and raises the floor
4      commit        commits through the beat's line for a non-combinable write
=====  ============  ==========================================================

The only stall is a beat in stage 3 that needs a new line while the ring is
full. The oldest line is then committed, and stages 1 to 3 hold until the
transmit unit frees a line. A table entry is used only if its line is
uncommitted, at or above the floor and holds the doorbell's address. The
line sequence counter wraps, and the counters and table carry over from one
run of writes to the next, so stale entries and wrapped sequence numbers are
reached.

The model keeps, in host order, the latest full-cover write of each doorbell
that no partial write has passed. That write is the only one a supersede may
cancel. Every supersede is checked against it in both directions.

- A clear removes only that write's bytes and only from an uncommitted line.
- A hit that clears nothing is an error, because it counts a supersede and
  passes a deadline on without cancelling anything.
- When that write is still live in an uncommitted line above the floor, the
  supersede must happen.
- A merge never lands in a committed line.
- Lines reach the device in write order, and at the end of a run the device
  holds the last write of every byte.

Sizes and results
-----------------

The sizes are the smallest at which the requests collide.

=====================  =============================  =========================
Item                   Message model                  Pipeline model
=====================  =============================  =========================
Lines                  2                              2
Sequence values        4                              4
Line addresses         2, one doorbell each           2, one doorbell each
Bytes per line         2 (doorbell, other)            2 (doorbell, other)
Host operations        4 per run                      4 writes per run
Tags                   1                              none
Credits                1 each of P, NP and Cpl        none
Link depth             2 down, 1 up                   none
Device DMA reads       1 per run                      none
States                 7,921,465                      1,757,156
Time, 1 thread         161 s                          158 s
Result                 no error                       no error
=====================  =============================  =========================

With one tag, two reads are enough to exhaust the tags while posted writes
keep flowing. Four sequence values make the counter wrap after four lines, so
a stamp or table entry goes stale after a few writes.

What the models leave out
-------------------------

- Multi-beat writes, AXI IDs and the per-ID order of B responses. A
  bufferable write's B never waits for a barrier's B.
- Configuration accesses, which order like reads, and the R data path.
- TLP formation and splitting, inbound posted writes and the BRESP fence,
  MSI-X, containment, link down, completion timeout and tag generations.
- Doorbells that share a line, and writes of several doorbells. A partial
  write covers the whole doorbell and one other byte, which raises the floor
  in the same way as any other doorbell-touching write.
- The hold limit in cycles. A hold expiry can happen in any cycle.
- In the message model, a completion queue deeper than one entry.

Findings
--------

Each finding is a case that fails on a variant of a model and passes on the
model as committed. The variant is given as the constants that are changed.
Doorbell ``d`` is at line address ``d``. Writes are numbered W1, W2 and so on
in host order, and "not combinable" means a barrier or a window with
``COMBINE`` clear.

Back-to-back rings of one doorbell
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Variant ``FORWARD_TABLE=false`` fails with "supersede missed the write ahead
of it".

- Stimulus: W1 is a full-cover write of doorbell 0 and W2, in the next cycle,
  a full-cover write of doorbell 0 that is not combinable.
- Expected: W2 cancels W1, opens a new line and is the only value sent.
- Failure: W2 reads the table before W1 has written its entry, so it misses
  W1, and both values are sent.

Clear and merge in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Variant ``CLEAR_WINS=false`` fails with "supersede hit cancels nothing". The
stimulus and expected outcome are those of the previous case.

- Failure: W2 clears the doorbell enables of the line that W1 is merged into
  in the same cycle. The merge sets them again, so W1 is sent.

Partial write between two rings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Variants ``FORWARD_FLOOR=false`` and ``FLOOR_PAST_LINE=false`` both fail with
"supersede clears a byte of a write it may not cancel".

- Stimulus: W1 is a full-cover write of doorbell 0, W2 a partial write of
  doorbell 0 that merges into W1's line and W3 a full-cover write of
  doorbell 0 that is not combinable, in three consecutive cycles.
- Expected: nothing is cancelled. The device receives the line with W2's
  doorbell bytes, then W3.
- Failure: W3 clears the doorbell enables of the shared line, which now
  belong to W2, so the partial write is lost. With ``FORWARD_FLOOR=false`` W3
  checks the floor before W2 has raised it. With ``FLOOR_PAST_LINE=false`` the
  floor is set to W2's own line, which still passes the check.

Floor left behind the commit pointer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Variant ``FLOOR_FOLLOWS_COMMIT=false`` fails with "supersede missed the write
ahead of it".

- Stimulus: W1 is a plain write to line 0 that is not combinable, W2 a
  full-cover write of doorbell 0 and W3 a full-cover write of doorbell 0 that
  is not combinable.
- Expected: W3 cancels W2.
- Failure: W1 commits its line and the commit pointer passes the floor. The
  floor is compared as a distance from the commit pointer, so a floor behind
  it reads as ahead of every line, and no supersede happens until a partial
  write moves the floor or the sequence wraps.

Write after a barrier
~~~~~~~~~~~~~~~~~~~~~

Variant ``FORWARD_COMMIT=false`` fails with "write merged into a committed
line", or with "supersede clears a byte of a committed line" when a
full-cover write behind the barrier finds its doorbell's last value in a line
that the barrier committed.

- Stimulus: W1 is a plain write to line 0 that is not combinable and W2, in
  the next cycle, a plain combinable write to line 0.
- Expected: W1 commits its own line, and W2 opens a new line.
- Failure: the commit pointer is written in stage 4, one cycle after W1 is
  placed, so W2 in stage 3 still sees W1's line as open and merges into it.

Stale entry on the doorbell's own address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Variant ``INVALIDATE=false`` fails with "supersede hit cancels nothing".

- Stimulus: W1 is a full-cover write of doorbell 0 that is not combinable,
  followed by three plain writes to line 0 that are not combinable. All four
  lines are sent, and the sequence wraps. W5 is a plain combinable write to
  line 0, which opens a line with W1's old sequence number, and W6 a
  full-cover write of doorbell 0 that is not combinable.
- Expected: no supersede, because doorbell 0 has no value waiting.
- Failure: doorbell 0's entry still holds the old sequence number, and that
  line is uncommitted, above the floor and at the doorbell's address. The
  supersede is counted and W5's line passes its deadline on, though nothing
  is cancelled.

Stale entry on another address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the data-loss case of the design review. Variant
``INVALIDATE=false CHECK_ADDR=false CHECK_EMPTY_HIT=false`` fails with
"supersede clears a byte of a write it may not cancel".

- Stimulus: W1 is a full-cover write of doorbell 1, W2 a full-cover write of
  doorbell 0 that is not combinable, then W3 and W4 plain writes to line 0
  that are not combinable. All four lines are sent, and the sequence wraps.
  W5 is a full-cover write of doorbell 0, which opens a line with W1's old
  sequence number, and W6 a full-cover write of doorbell 1 that is not
  combinable.
- Expected: W5 and W6 both reach the device.
- Failure: doorbell 1's entry still points at the reused sequence number. That
  line now holds line address 0, whose doorbell sits at the same offset, so
  W6 clears W5's bytes and W5 is never sent.

Variant ``CHECK_ADDR=false`` alone passes with the same number of states as
the committed model. Invalidating entries when their line is freed is
enough, and the address check never changes a decision. The address check
alone is not enough, as the previous case shows.

Half-range stamp compare
~~~~~~~~~~~~~~~~~~~~~~~~

Variant ``STAMP=2 CHECK_STICKY=false`` of the message model reports a
deadlock.

- Stimulus: the host reads line 0, and the read waits (for a tag or an NP
  credit). Plain writes to lines 0 and 1 follow. The device issues a DMA
  read, whose completion is stamped. A second host read commits both lines,
  and both lines are sent.
- Expected: the first read's MRd and the DMA completion are sent.
- Failure: the sent pointer is now half the sequence range past both stamps,
  which the compare reads as not yet sent. Nothing else is left to move the
  pointer, so the port stops. In the real counter this happens once
  ``2^(SEQ_W-1)`` lines (16 on the small build) pass a waiting request,
  which tag exhaustion with posted writes flowing can easily cause.

Range test against the commit pointer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Variant ``STAMP=1`` of the message model fails with "a satisfied stamp reads
as unsent again".

- Stimulus: plain writes to lines 0 and 1, then a DMA read whose completion
  is stamped while no line is committed, so it may go at once. A hold expiry
  commits both lines, line 0 is sent, a plain write opens line 2, line 1 is
  sent, and a barrier write opens line 3 and commits every line.
- Expected: the completion stays free to go.
- Failure: after the wrap the old stamp lies between the sent and commit
  pointers, so the completion is held again until the ring drains. No
  deadlock follows in the model, but the completion can wait as long as
  posted writes keep being committed.

Decisions for the specification
-------------------------------

The specification left the following rules open. The models pass with them.

- A doorbell table entry is written when its full-cover write is placed in a
  line. That write is forwarded to the next beat of the same doorbell, so
  back-to-back rings supersede.
- When a supersede clears the doorbell of the line that the write ahead of it
  is merged into in the same cycle, the clear takes precedence over the
  merge.
- A doorbell-touching write that is not full-cover raises the floor to the
  sequence number of the next line to be opened, so its own line is below the
  floor. The raise applies to the very next beat.
- A full-cover write placed in a line below the floor is never superseded.
- The floor is never behind the commit pointer. When the commit pointer
  passes it, the floor moves with it.
- A non-combinable write commits its lines for every later beat as soon as
  it is placed. No later beat merges into those lines or supersedes in them.
- A doorbell table entry is invalidated when its line is freed at the head of
  the ring.
- An NP request, a completion and a barrier's B response each latch a flag
  when the sent pointer equals their stamp, and they are eligible from then
  on. A stamp is never compared by magnitude.
- A hold expiry commits the expiring line and every older line, and it can
  fall in the same cycle as a merge into that line. Both orders are correct.
