Protocol models
===============

Two Murphi models check the protocols that hvf_ingest, hvf_fetch, hvf_cand
and hvf_cfg share, at the smallest size at which their requests collide.
``dv/protocol/hvf_ring.m`` models the ring write and read protocol of one beam
as messages. ``dv/protocol/hvf_bank.m`` models the bank protocol cycle by
cycle. Both are run by ``make model``, which is not part of CI. Each model is
translated by rumur and its C output is compiled with ``cc -O2 -mcx16``. By
hand::

   rumur --output hvf_ring.c dv/protocol/hvf_ring.m
   cc -O2 -mcx16 -o hvf_ring hvf_ring.c
   ./hvf_ring

A run passes only when the checker prints ``No error found`` and exits with 0.
Every cover point in a model must be hit, and a cover point that is not hit is
reported as an error. Fields that a state does not use are undefined, so they
do not multiply the state count.

Ring model
----------

The ring model holds one beam with a ring depth of 2 rows, sequence numbers 0
to 5 and at most one generation change per run. When the sequence numbers are
used up and the beam is idle, the model returns to its reset state, so every
reachable state has a successor and deadlock detection stays meaningful.

.. list-table::
   :header-rows: 1

   * - part
     - contents
   * - ingest
     - expected, issued, committed and oldest valid sequence numbers,
       generation and generation start, a pending restart sequence, a
       one-row buffer and two rows with writes outstanding
   * - packets
     - in sequence, short, one row ahead (a gap of one row), and the two
       packets of a restart (back to sequence 0, or a depth ahead)
   * - generation bump
     - at any time, setting the generation start to ``expected``
   * - invalid ranges
     - one table entry for the beam, and another beam that may take the entry
       at any time, which retires it and moves oldest valid past it
   * - memory
     - two ring slots, writes that land in any order, write responses in
       order (OKAY or SLVERR), and reads that sample the slot at any time
       between AR and the last beat
   * - fetch
     - one job of two rows in one subband, admitted under the current
       generation, two reorder-buffer slots on two ARIDs, one row per burst

The checks of the fetch are those of the design. A job leaves the queue on a
generation mismatch, a first row before the generation start or before oldest
valid. It is dispatched once its last row is committed. The span is checked
against the generation, oldest valid and the invalid-range entry. Each burst is
checked at issue against the generation, oldest valid and committed, and at its
last beat against the generation, ``issued <= row + depth`` and oldest valid.

Properties checked:

* data: a row released to the integrator of a subband that ends with no GAP,
  RACE or GENERATION flag is the requested row of the job's generation;
* order: bursts are released in issue order, and an unflagged subband
  receives every one of its rows;
* messages: read data for a reorder-buffer slot that is not waiting is an
  error, so a drop may never free a slot that still has a burst outstanding;
* pointer order: committed is never ahead of issued, and issued never ahead
  of expected;
* deadlock: no reachable state is stuck, and from every state the job can
  finish and the writes can drain (liveness).

The model leaves out the other 31 beams (they appear only as users of the
invalid-range entry), more than one subband, bursts of several rows and their
beat interleaving, guard rows, the 4-bit wrap of the generation, the
modulo-2^32 comparison of sequence numbers, the intake drops, which never touch
the ring, row-buffer overflow (it behaves as a short row), and the latency of
the pointer broadcast, which the fetch is assumed to see in the cycle it
changes. Restarts jump only to sequence 0 or one depth ahead.

Bank model
----------

The bank model steps one clock cycle per transition. Each cycle chooses an
intake, one APB access (a table write to either bank or a switch request), the
retirement of one record, and for each job whether it advances or stalls.

.. list-table::
   :header-rows: 1

   * - part
     - contents
   * - hvf_cfg
     - active bank and its valid bit, the written bit, reference count and
       epoch (modulo 4) of each bank, and the pending switch
   * - jobs
     - three job slots, each in intake, decide, queued, downstream or record,
       with the bank it latched, its epoch and whether it holds a reference
   * - table reads
     - in intake (window entry), in decide (largest delay constant) and in
       every cycle downstream (delays, gains, masks, log-frequencies)

Properties checked:

* no table write is accepted to a bank that a job has latched, and no switch
  activates a bank that a job has latched;
* every table read and every retiring record sees the epoch that its job
  latched;
* each reference count equals the number of jobs that hold a reference on
  its bank;
* from every state a pending switch can complete, and every job can retire.

The model leaves out the table contents, the two-cycle APB access (an access
per cycle allows more interleavings than the bus can produce), the block
enable, the generation bump at a switch (the ring model covers it) and the 8-bit
epoch width.

Decisions forced by the models
------------------------------

The following rules were decided while the models were written. The first two
were forced by counterexamples of the ring model.

#. The write of row ``r`` of a beam is not started before that beam's
   committed pointer is greater than ``r - depth``, so two writes to one ring
   slot are never outstanding together.
#. After a generation change of a beam (generation bump or restart), no row
   of the new generation starts its write until every write of that beam
   started under an older generation has its response.
#. A packet whose sequence is behind ``expected``, or a depth or more ahead of
   it, is discarded and its sequence is remembered. If the next packet of the
   beam carries the remembered sequence plus one, the beam restarts, and any
   other packet forgets it.
#. A restart bumps the beam's generation and sets its expected, issued,
   committed and oldest-valid pointers and its generation start to the
   sequence of the second packet, which becomes the first row of the new
   generation. The beam's invalid ranges are freed, and its writes already
   started complete without moving its pointers.
#. A span that fails the invalid-range or oldest-valid test at span issue is
   not read and is flagged GAP. A burst that fails the oldest-valid or
   committed test at issue is not issued and its subband is flagged (GAP in
   the block, where the rest of the subband passes with zero data; the model
   does not tell GAP from RACE, since both exclude the subband). A burst that fails the ``issued`` or oldest-valid test at its last
   beat is used but its subband is flagged RACE. A generation mismatch at any
   of these points drops the job with GENERATION.
#. A burst keeps its reorder-buffer slot until it is released, also when its
   job has been dropped.
#. Within one cycle, an intake latches the bank that was active at the start
   of the cycle, and its reference increment is applied at the end of the
   cycle together with the switch. A table write and switch-done use the
   reference counts registered at the start of the cycle. A switch in the
   same cycle as an intake therefore makes the other bank active for the next
   intake only.
#. After reset no bank is active and both banks accept table writes. The
   first switch activates bank 0 with the first epoch number if it has been
   written. A
   candidate taken while no bank is active is dropped with DISABLED and holds
   no reference.
#. Switch-done is raised in the cycle after the old bank's registered count is
   zero. A switch request in that cycle may already make the old bank active
   again.

Two other orderings were checked and are also safe, so rule 7 is a choice
rather than a constraint. The checker found no error when an intake in the
cycle of a switch latched the new bank, nor when a switch counted the
retirement of the same cycle. The block uses the second of these: a switch
counts a retirement of its own cycle.

Results
-------

The runs below used eight hardware threads.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - ``hvf_ring.m``
     - 2,603,215
     - 9,629,799
     - 42 s to 51 s (about 14 s of search, the rest liveness)
     - no error, every cover point hit
   * - ``hvf_bank.m``
     - 14,340
     - 1,141,248
     - 4 s to 5 s
     - no error, every cover point hit

The ring model was cut down to stay within five minutes. The first version
had a depth of 2, sequence numbers 0 to 7, two generation changes, jobs of one
or two rows and any restart target. It was still growing past 250 million
states after ten minutes. The memory now keeps only whether it read the
requested row, and jobs always have two rows, restarts have two targets and one
generation change is allowed per run.

Each fault below was placed in a scratch copy of a model, one at a time. The
checker found every one of them.

.. list-table::
   :header-rows: 1

   * - fault
     - model
     - found as
   * - no oldest-valid test at span issue, burst issue or last beat
       (design review R2)
     - ring
     - wrong row used unflagged, after 19,527 states
   * - generation start and oldest valid set at the beam's next packet
       instead of at the bump (design review R4)
     - ring
     - wrong row used unflagged, after 90,869 states
   * - no wait for the response of the row a depth earlier
     - ring
     - wrong row used unflagged, after 22,086 states
   * - no wait for the older generation's writes
     - ring
     - wrong row used unflagged, after 103,122 states
   * - a job that never ends
     - ring
     - deadlock, after 8,919 states
   * - reference taken one cycle after the bank is latched
       (design review R3)
     - bank
     - table write reaches a referenced bank, after 290 states
   * - a dropped candidate loses its reference
     - bank
     - reference count invariant, after 370 states
   * - a table write checked only against the active bank
     - bank
     - table write reaches a referenced bank, after 379 states

The design review's R2 and R4 describe the ring, and its R3 describes the
banks, so each was placed only in the model that contains its protocol.

Tests from the counterexamples
------------------------------

Each counterexample is a top-level test. The sequence numbers are those of the
trace at a depth of 2 and are scaled to the depth of the test.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected outcome
   * - slot reuse
     - Minimum depth and narrow subbands, so more rows have writes
       outstanding than the depth. Rows 0 (short), 2 and 4 arrive, and the
       memory holds row 2's write response and applies row 4's write before
       row 2's. A candidate needs rows 4 and 5.
     - Row 4's write waits for row 2's response, and the result matches the
       reference model with no flag.
   * - write fence at restart
     - Rows 0, 2, 4 and 5 arrive, then packets 0 and 1 restart the beam while
       the write of row 5 (same slot as the new row 1) is outstanding, and the
       memory applies row 1 before row 5. A candidate needs rows 1 and 2.
     - Row 1's write waits for row 5's response, and the result matches the
       reference model with no flag.
   * - range retired under a job (R2)
     - Rows 0, 1 and 3 arrive (row 2 missing). A candidate needing rows 2 and
       3 is dispatched, and invalid rows of other beams overflow the
       invalid-range table before the subband's span is issued.
     - One record with GAP on that subband.
   * - stale rows after a layout change (R4)
     - Rows 1 and 2 arrive, then a switch changes the channel count, and a
       candidate needing rows 1 and 2 arrives at once.
     - One drop record with GENERATION, and ingest loses nothing.
   * - switch around intake (R3)
     - Load bank 0 and switch. Candidate X arrives, the next cycle a switch to
       the loaded bank 1 is requested, and the cycle after that a table write
       to bank 0.
     - The table write is refused with PSLVERR, X's record carries bank 0's epoch,
       and switch-done follows the retirement of X's record.
   * - dropped candidate holds its bank
     - With bank 0 active, a candidate is dropped at intake (for example
       BAD_PARAM), and a switch to bank 1 follows.
     - Switch-done is raised only after the drop record retires, and a table
       write to bank 0 before then is refused.
   * - switch in the cycle of an intake
     - Both banks loaded and bank 0 active. Candidate X arrives in the cycle of
       a switch to bank 1, and a table write to bank 0 follows the next cycle.
     - X carries bank 0's epoch, the table write is refused with PSLVERR, and
       switch-done follows X's record.
