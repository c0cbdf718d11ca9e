Hoverfly-BSI interface specification
====================================

Hoverfly-BSI measures the spectral index of fast-radio-burst candidates. Spectra of 32 beams arrive on a stream and are written to one ring per beam in external DRAM. Candidates from a dedispersion search wait in a priority queue until the rows they need are in the ring. A job then computes the dispersion delay of every channel, reads the dispersed track from the ring, integrates on-pulse and off-pulse sums per channel, masks bad channels, forms subband fluences and variances, takes their logarithms and fits a power law or a running power law. Every candidate that reaches the block ends in exactly one record on the output stream, a result or a drop.

This document specifies what is seen at the ports and registers. The unit boundaries inside the block are described in the microarchitecture document, and the numerical derivations in the design review.

::

   s_axis_spec --> ingest ===== AXI write =====+
                     | ring pointers           |  external DRAM
   s_axis_cand --> cand --> delay --> fetch == AXI read
                     | drops            | beats in issue order
                     v                  v
   m_axis_rec <-- out <-- fit <-- log <-- mask <-- integ
   irq        <--+
   APB        --> cfg (registers, two table banks, epochs)

Build parameters
----------------

The block is built for maximum sizes set by four macros. The active sizes are per-bank registers within these maximums.

.. list-table::
   :header-rows: 1

   * - macro
     - default
     - range
   * - ``HVF_CHANNELS``
     - 4096
     - 1024 to 8192, a multiple of 32
   * - ``HVF_SUBBANDS``
     - 16
     - 4 to 64
   * - ``HVF_MAX_WINDOW``
     - 1024
     - 32 to 1024
   * - ``HVF_AXI_ADDR_WIDTH``
     - 40
     - 34 to 48

Three builds are shipped and tested: the default, a narrow build (1,024 channels, 32 subbands, window 32) and a wide build (8,192 channels, 8 subbands, window 1,024). There are always 32 beams and 64 queue entries. Channels per subband are set per bank from 32 to 1,024 in multiples of 32.

Clock and reset
---------------

The block has one clock, ``clk`` (425 MHz target), and one active-low asynchronous reset, ``rst_n``. APB, both streams and the AXI port run on ``clk``. The assertion of ``rst_n`` takes effect at once. Its release is synchronized inside the block by two flops, so the block leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.

While the block is in reset every port is idle: ``s_axis_spec_tready``, ``s_axis_cand_tready``, ``pready`` and ``pslverr`` are low, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready`` and ``m_axis_rec_tvalid`` are low, and ``irq`` is low. No transfer is accepted on any port. In the first cycle after reset ends, ``s_axis_spec_tready``, ``m_axi_bready`` and ``m_axi_rready`` are high, and an APB access that is in its access phase completes normally. A beat or access presented in that cycle is accepted. ``s_axis_cand_tready`` is registered and is still low in that cycle. It is high in the second cycle after reset ends, and a candidate beat presented in the first cycle is accepted in the second.

Reset clears every register to the reset value given in the register map, marks both table banks unwritten, makes neither bank active, empties the queue, the ring pointers and the invalid-range table, and sets every generation to zero. The channel tables (delay constants, log-frequencies, gains and static masks) keep their contents. A reset that falls during a table write can leave a wrong value in the part of the table that the write addresses (the aligned group of four delay constants or of eight log-frequencies that holds the written entry, both gains of the written register, or the 32 written mask bits), and every other entry of both banks keeps its value. The bank parameters, window entries, edge margins, tails, REF_DELAY and SCALE entries read 0. After reset the host must load a bank, switch to it and enable the block.

A reset in mid-traffic abandons every job without a record, discards the partial spectrum packet and candidate in flight, and forgets the ring, so DRAM contents written before the reset are never used. The reset of this block must also reset the AXI interconnect and memory port attached to ``m_axi``, discarding open bursts, W beats not yet sent and pending responses. A system that resets only this block while its memory port holds an open write burst will see that burst completed with the first W beats of the next row. The testbench resets its memory model together with the block.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_spec_tvalid``, ``_tready``, ``_tdata``, ``_tlast``
     - in, out, in, in
     - 1, 1, 32, 1
     - spectrum packets
   * - ``s_axis_cand_tvalid``, ``_tready``, ``_tdata``
     - in, out, in
     - 1, 1, 128
     - candidates, one per beat
   * - ``m_axi_aw*``
     - out/in
     - ``awid`` 2, ``awaddr`` A, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awlock`` 1, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4, ``awvalid``, ``awready``
     - write address
   * - ``m_axi_w*``
     - out/in
     - ``wdata`` 256, ``wstrb`` 32, ``wlast``, ``wvalid``, ``wready``
     - write data
   * - ``m_axi_b*``
     - in/out
     - ``bid`` 2, ``bresp`` 2, ``bvalid``, ``bready``
     - write response
   * - ``m_axi_ar*``
     - out/in
     - as ``aw*`` with prefix ``ar``
     - read address
   * - ``m_axi_r*``
     - in/out
     - ``rid`` 2, ``rdata`` 256, ``rresp`` 2, ``rlast``, ``rvalid``, ``rready``
     - read data
   * - ``m_axis_rec_tvalid``, ``_tready``, ``_tdata``, ``_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - records
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 18, 32, 4, 3
     - APB4 request
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

A is ``HVF_AXI_ADDR_WIDTH``. Both AXI directions use ``awsize``/``arsize`` 5 (32 bytes), INCR bursts, ``*lock`` 0, ``*cache`` 0011, ``*prot`` 000 and ``*qos`` 0. Writes use ID 0 with ``wstrb`` all ones. Reads use IDs 0 to 3.

``s_axis_spec_tready`` is high in every cycle outside reset. ``m_axi_bready`` and ``m_axi_rready`` are high in every cycle outside reset. ``s_axis_cand_tready`` may be low (see Candidates). Every AXI burst is aligned to and contained in one 256-byte block, so no burst crosses a 4 KiB boundary.

Spectrum packets
----------------

A packet is two header beats followed by sample beats, with ``tlast`` on its last beat.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - [31:28]
     - type, 0xA for a spectrum
   * - 0
     - [5:0]
     - beam, 0 to 31
   * - 0
     - [27:6]
     - ignored
   * - 1
     - [31:0]
     - sequence number
   * - 2 + i
     - [8n+7:8n]
     - sample of channel 4i + n, unsigned 8 bits

A spectrum packet carries exactly C/4 sample beats, C being the ring's channel count (the active bank's channel count when the current ring layout was set). The packet is discarded and counted (``PKT_DISCARD``) when ingest is disabled, when no ring layout has been set since reset, when the type is not 0xA, when the beam is 32 or more, or when ``tlast`` falls on a header beat. A discarded packet changes no ring pointer.

Sequence numbers are 32 bits and wrap. Every comparison of two sequence numbers is made on their difference modulo 2^32 read as a signed number, so ``a`` is older than ``b`` when ``a - b`` is negative.

The ring
--------

Layout
~~~~~~

Each beam owns a ring of ``RING_DEPTH`` rows in DRAM. A row is one spectrum of C bytes, one per channel. The ring is laid out subband-major: subband j of the ring's layout (``S`` subbands of ``B`` channels, ``B`` = ``SB_CHANNELS``) owns a region of ``RING_DEPTH`` x ``B`` bytes in which consecutive slots are consecutive. Byte o of subband j of slot t of beam b is at

::

   RING_BASE + b * BEAM_STRIDE + j * (RING_DEPTH * B) + t * B + o

Row r of a beam is held in slot ``(r - gen_start) mod RING_DEPTH``, gen_start being the first row of the beam's current generation. ``RING_DEPTH`` is a multiple of 8 from 8 to 32,768, so every region is a whole number of 256-byte blocks. ``RING_BASE`` and ``BEAM_STRIDE`` must be multiples of 256, and the host must choose ``BEAM_STRIDE`` of at least ``RING_DEPTH`` x C so that beams do not overlap.

Writing rows
~~~~~~~~~~~~

A row is written when its packet ends with ``tlast`` on exactly its C/4-th sample beat. It is written as one piece per subband, each piece split at every 256-byte boundary into bursts of at most 8 beats. Up to 64 write bursts are outstanding. Rows are written in the order their packets arrived. The first burst of a row r of a beam's current generation is presented only once the beam's committed pointer is greater than r - ``RING_DEPTH``, so two writes to one ring slot are never outstanding together. After a generation bump or a restart of a beam, no row of the new generation is written until every burst that the beam presented under an older generation has its response. The row buffer holds four rows, and a row's place is reserved when its sequence beat arrives.

Pointers
~~~~~~~~

The block keeps five sequence numbers per beam.

.. list-table::
   :header-rows: 1

   * - pointer
     - meaning
   * - expected
     - next sequence the beam should deliver
   * - issued
     - one past the newest row of the current generation that has been accepted, written or recorded invalid; for a written row it advances at least one cycle before the first AW of the row is presented
   * - committed
     - one past the newest row of the current generation such that it and every older row of the generation is either written with OKAY responses or recorded invalid
   * - oldest valid
     - the oldest row that may still be read; never older than ``issued - RING_DEPTH`` or than gen_start
   * - gen_start
     - first row of the beam's current generation

Each beam also has an 8-bit generation number. A beam that has received no packet since reset is not started. The first packet of a beam that is not started sets expected, issued, committed, oldest valid and gen_start to its sequence number, and is then handled normally.

The beam counts as started for admission once the ring pointer unit has taken the row of that first packet. A candidate accepted on ``s_axis_cand`` at the second clock edge after the edge at which the packet's ``tlast`` is accepted, or later, finds the beam started. Rows and write responses waiting in the ring pointer unit can delay this by as much as they delay an invalid range (see Invalid ranges). A candidate accepted before the third edge after the packet's sequence beat finds the beam not started, unless it waited before its checks because the queue or the drop record buffer was full, or because it was accepted in the first cycle of the hold after a generation bump.

A row r of a beam is readable when ``oldest valid <= r < committed`` and r lies in no invalid range of the beam.

Sequence rules
~~~~~~~~~~~~~~

Let s be the sequence of an arriving packet and E the beam's expected sequence, and let d = s - E.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - d = 0
     - the row is taken, E becomes s + 1
   * - 0 < d < ``RING_DEPTH``
     - rows E to s - 1 are recorded as one invalid range, the row is taken and E becomes s + 1
   * - d < 0 or d >= ``RING_DEPTH``, and s is not the remembered restart point
     - the packet is dropped and counted (``PKT_SEQ``), and s + 1 becomes the beam's restart point
   * - same, and s equals the remembered restart point
     - the beam restarts at s (see below) and the row is taken
   * - a packet that is taken
     - the restart point is cleared

A restart increments the beam's generation, sets expected to s + 1 and issued, committed, oldest valid and gen_start to s, retires the beam's invalid ranges and is counted (``RESTART``). The ranges are retired in the following cycles, after the new generation is announced, and until then a row of the new generation that falls in an old range is treated as invalid (this can only flag rows, never pass an invalid one). The same holds for the ranges retired at a generation bump. Every job of the beam under the old generation is then dropped with reason GENERATION wherever it is found. A single corrupt sequence number therefore costs one row, and a spectrometer that restarts its counter loses two rows.

A row whose packet is short (``tlast`` before its C/4-th sample beat) or long (no ``tlast`` on it) is recorded invalid, and a long packet is discarded up to its ``tlast``. A packet whose sequence beat finds no free place in the row buffer is discarded and its row recorded invalid. Its length is not checked, so it is counted only as refused, never as short or long. A written row frees its place when its last word is read from the row buffer, and a packet whose sequence beat is accepted at edge n finds the place free if that read is at edge n + 1 or earlier. A short or long row frees its place before the next sequence beat. Up to four W beats wait between the row buffer and ``m_axi``, and the last is accepted at the second edge after its read or later. At the ports the place is therefore surely free when the row's last W beat is accepted at edge n + 3 or earlier, and surely held when the W beat four places before it is accepted at edge n + 1 or later. Between these bounds, which W backpressure can stretch without limit, either outcome is correct. A row with an error response on any of its write bursts is recorded invalid when its last response arrives. In each of these cases E becomes s + 1, and the row counts toward committed once it and every older row are done.

Invalid ranges
~~~~~~~~~~~~~~

Invalid rows are kept as ranges (beam, first, last) in a table of 32 entries shared by all beams. A range is added for each gap and for each row recorded invalid, and a gap directly followed by a row recorded invalid at its packet (short, long or refused) is one range. A row recorded invalid by an error response takes a range of its own, added with its last response, even when a gap came directly before it. When the table is full and a range must be added, an entry that no longer matters (wholly older than its beam's oldest valid, or of an earlier generation) is retired first. Only when there is none is the oldest entry retired, and its beam's oldest valid then moves to one past its last row if that is newer. The retirement and the move of oldest valid are one event, seen by every part of the block in the same cycle. An entry whose last row has become older than its beam's oldest valid is retired without moving anything.

A range enters the table with the event that records it. The range of a gap enters with the row of the packet that reveals it. Every check that uses invalid ranges sees the range from the clock edge given below, counted from the edge at which the event is accepted at the ports.

.. list-table::
   :header-rows: 1

   * - row
     - counted from
     - seen from
   * - taken, with ``tlast`` on or before its C/4-th sample beat
     - the ``tlast`` beat
     - the 6th edge
   * - taken, long
     - its C/4-th sample beat
     - the 6th edge
   * - refused for lack of row buffer space
     - the sequence beat
     - the 7th edge
   * - with an error response
     - the row's last write response
     - the 4th edge

These times hold when nothing waits in the ring pointer unit. Earlier rows and write responses waiting there, or a generation bump, can delay a range by up to 64 cycles.

Generation
~~~~~~~~~~

The ring layout (``RING_BASE``, ``BEAM_STRIDE``, ``RING_DEPTH``, and the channel count, subband count and channels per subband of the active bank) is latched at a generation bump. A bump happens at the first switch after reset, at a switch to a bank whose channel count, subband count or channels per subband differ from the latched layout, and when ingest is enabled after a ring geometry register was written. At a bump every beam, in the same cycle, increments its generation and sets gen_start, issued, committed and oldest valid to its expected sequence, and every invalid range is retired. A beam that is not started stays not started, and a started beam stays started. At a bump started by a switch, a packet whose sequence beat is accepted at the second edge before the edge at which the switch takes effect, or earlier, belongs to the old generation and its layout, and one whose sequence beat is accepted at the edge before that edge, or later, belongs to the new generation. At the first switch after reset, a packet whose sequence beat is accepted at the edge at which the switch takes effect, or earlier, is discarded because no ring layout is set. A write of ``CTRL`` takes effect, like a switch, one edge before the edge at which ``pready`` is seen high. At a bump started by an ingest enable, a packet whose sequence beat is accepted at the edge at which that write takes effect, or later, belongs to the new generation, and an earlier one is discarded because ingest is disabled. An ingest enable that takes effect during the hold of an earlier bump starts its bump only when that hold ends, and packets accepted until then belong to the old generation and its layout. A remembered restart point is kept across the bump. Rows accepted before the bump are still written, in the layout they were accepted under, and are never readable afterwards. Admissions are held from the bump until every beam's new pointers are visible to the whole block, and the invalid ranges are retired in one event at the end of that hold. The hold lasts at least 35 cycles and, under any input, at most 80, because rows decided during it wait in the ring pointer unit for one cycle each.

Candidates
----------

Candidate beat
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [31:0]
     - sequence number of the burst's arrival at the top of the band
   * - [47:32]
     - DM code, unsigned
   * - [51:48]
     - width code, selecting one of 16 window entries
   * - [57:52]
     - beam
   * - [63:58]
     - reserved, ignored
   * - [79:64]
     - S/N, unsigned figure of merit, larger is better
   * - [95:80]
     - host tag, returned in the record
   * - [127:96]
     - reserved, ignored

``s_axis_cand_tready`` is driven from a register and follows its conditions one cycle late. It is low in the cycle after each cycle in which the drop record buffer is full or admissions are held after a generation bump (see Generation), in the three cycles after each cycle in which a candidate is accepted, and while an accepted candidate waits to begin its checks. It is high in every other cycle outside reset. A candidate accepted in the first cycle of the hold waits until the hold ends before its checks, and one accepted in the first cycle in which the drop record buffer is full is checked without waiting. Otherwise a candidate waits to begin its checks only behind earlier candidates that the queue or the drop record buffer holds.

Window and row range
~~~~~~~~~~~~~~~~~~~~

The width code selects a window entry of the active bank with five lengths: ``on``, ``pre``, ``post``, ``guard`` and ``tail``. The entry is valid when ``1 <= on <= HVF_MAX_WINDOW``, ``on + tail <= HVF_MAX_WINDOW``, ``pre <= HVF_MAX_WINDOW``, ``post <= HVF_MAX_WINDOW``, ``pre + post >= 2`` and ``guard <= 1023``. N denotes ``pre + post``.

The tail lengthens the on-pulse window of each subband after the pulse, by a number of rows that follows the bank's SCALE table. Subband j of a job has the tail and the on-pulse width

::

   X_j = (tail * SCALE_j + 2^16 - 1) >> 16
   W_j = on + X_j

so ``0 <= X_j <= tail`` and ``W_j <= HVF_MAX_WINDOW``. With ``SCALE_max`` the largest SCALE of the bank's subbands 0 to SUBBANDS - 1, the job's longest tail is ``X_max = (tail * SCALE_max + 2^16 - 1) >> 16``. A tail of 0, or a SCALE table of zeros, gives ``X_j = 0`` and ``W_j = on`` in every subband, and the block then behaves exactly as without tails.

For a candidate at sequence s with DM code m, the largest delay D depends on the delay mode of the active bank (see Delays). In nearest mode ``D = (m * C_MAX + 2^19) >> 20``, and in linear mode ``D = D8 >> 8`` with ``D8 = (m * C_MAX + 2^11) >> 12``. With L = 0 in nearest mode and L = 1 in linear mode, the job needs rows ``first = s - pre - guard`` to ``last = s + D + on + X_max + L + guard + post - 1``. Every check below and in the queue uses this ``last``.

Admission
~~~~~~~~~

At intake the block latches the active bank and its epoch and, in the same cycle, takes a reference on that bank. The candidate is checked in the order below against the active bank and the beam's ring pointers; the first failing check drops it with that reason. The reason is kept while the drop record waits for room in the drop record buffer, even if the beam's pointers or generation change meanwhile. The drop record carries the epoch of the latched bank.

.. list-table::
   :header-rows: 1

   * - order
     - reason (code)
     - condition
   * - 1
     - DISABLED (1)
     - ``CTRL.ENABLE`` is 0 or no bank is active
   * - 2
     - BAD_PARAM (2)
     - beam >= 32, or the window entry is not valid
   * - 3
     - BAD_DM (3)
     - D >= ``RING_DEPTH`` or D >= 65,536
   * - 4
     - TOO_LONG (4)
     - ``last - first + 1 > RING_DEPTH - MARGIN``
   * - 5
     - GENERATION (7)
     - the beam is not started, or ``first`` is older than gen_start
   * - 6
     - EXPIRED (5)
     - ``first`` is older than ``oldest valid + MARGIN``
   * - 7
     - FUTURE (6)
     - ``last - committed >= RING_DEPTH``
   * - 8
     - QUEUE_FULL (8)
     - the queue is full and no entry has a priority lower than the candidate's S/N

A candidate that passes is admitted into the queue with the beam's current generation. When the queue is full, the entry with the lowest priority (the newest of equal ones) is dropped with EVICTED (9) to make room, provided its priority is lower than the candidate's S/N.

Queue
~~~~~

An entry's priority is ``min(65535, S/N + age)``. Its age starts at zero and increments, saturating at 65,535, on every tick of a counter that divides ``clk`` by ``AGE_TICK`` (no aging when ``AGE_TICK`` is 0). An entry is ready when ``last`` is older than committed. It is dropped with GENERATION when its generation differs from its beam's or its ``first`` is older than gen_start, with EXPIRED when ``first`` is older than ``oldest valid + MARGIN``, and with TIMEOUT (10) when it has waited ``TIMEOUT`` cycles or more since it entered the queue. When several apply, the reason is the first of GENERATION, EXPIRED and TIMEOUT. A queue drop is decided within 80 cycles of its condition arising (a MARGIN write is applied to queued entries within the same time), and its record then waits for the output like any other. A candidate that finds the queue full while an entry is leaving it, by dispatch or by a drop, takes that entry's place without an eviction.

A queued entry cannot miss a change of its beam's generation through the wrap of the 8-bit generation. A restart needs two agreeing packets of at least three beats on a stream that carries one beat per cycle, so one beam restarts at most once every 6 cycles. A bump starts only after the hold of the bump before it, which lasts at least 35 cycles. 256 changes of one beam therefore take more than 1,300 cycles, while the entry is dropped within 80 cycles of the first of them.

Dispatch takes the ready entry with the highest priority, the oldest of equal ones, when the job path can take a job. It repeats the generation and expiry checks against the current pointers, dropping the entry with that reason instead of dispatching it. No dispatch starts while admissions are held after a generation bump, and entries that wait through the hold are checked against the new generation when it ends. A job carries the epoch and bank latched at intake and its generation. Jobs are processed one after another in dispatch order.

Processing a job
----------------

Delays
~~~~~~

Each bank has a delay mode, ``DELAY_MODE``: 0 places every channel at its delay rounded to the nearest row, and 1 places it at its delay to 1/256 of a row by linear interpolation between adjacent rows. A job takes the mode of its bank with its other tables. A change of mode happens only at a switch and does not bump the ring generation.

For channel k with delay constant ``c_k`` (unsigned, 20 fractional bits), every channel has a whole-row delay ``i_k`` and a fraction ``f_k`` from 0 to 255.

.. list-table::
   :header-rows: 1

   * - mode
     - delay
     - TABLE when
   * - nearest (0)
     - ``i_k = min(D, (m * c_k + 2^19) >> 20)``, ``f_k = 0``
     - ``(m * c_k + 2^19) >> 20`` exceeds D
   * - linear (1)
     - ``d8_k = min(D8, (m * c_k + 2^11) >> 12)``, ``i_k = d8_k >> 8``, ``f_k = d8_k mod 256``
     - ``(m * c_k + 2^11) >> 12`` exceeds D8

A channel that meets the TABLE condition flags its subband TABLE. Nearest mode gives the delays of the first release of the block.

Subband spans
~~~~~~~~~~~~~

Subband j of the job's bank holds channels ``j*B`` to ``j*B + B - 1``. With ``dmin`` and ``dmax`` the least and greatest ``i_k`` of the subband, the subband reads rows ``s + dmin - pre - guard`` to ``s + dmax + W_j + L + guard + post - 1`` of its region, so a span has one more row in linear mode and ``X_j`` more rows with a tail. Every span lies within the job's rows ``first`` to ``last``.

Reading the ring
~~~~~~~~~~~~~~~~

Subbands are read in order, and rows in ascending order within a subband. Reads are bursts of at most 8 beats within one 256-byte block, wrapping from the end of the subband's region to its start. Up to 32 read bursts are outstanding, their IDs assigned round robin over 0 to 3. Data may return in any order between IDs and interleaved at beat level, and in order within an ID.

The following checks decide the subband flags. A subband with a flag is excluded from the fit, but its rows still pass through the block.

.. list-table::
   :header-rows: 1

   * - when
     - condition
     - outcome
   * - before the subband's first burst
     - a row of the span is older than oldest valid, not older than committed, or in an invalid range of the beam
     - GAP; the subband is not read
   * - before the subband's first burst and at each burst issue
     - the beam's generation differs from the job's
     - the job is dropped with GENERATION, no further burst of the job is issued
   * - at each burst issue
     - a row of the burst is older than oldest valid or not older than committed
     - GAP; the burst is not issued
   * - at the last beat of each burst
     - an error response on any beat
     - RDERR
   * - at the last beat of each burst
     - the beam's generation differs from the job's
     - the job is dropped with GENERATION
   * - at the last beat of each burst
     - for the oldest row r of the burst, ``issued - r > RING_DEPTH`` or r is older than oldest valid
     - RACE

A job dispatched under generation g is dropped with GENERATION if its beam's generation changes at any time between the generation check at dispatch and the job's last generation check above (the return check of its last burst, for a job that reads the ring), even when 256 changes have brought it back to g. The block marks the job at every change of its beam's generation in that time and applies the mark at each generation check above. A dispatched job can wait for as long as the record sink stalls, so its checks alone could be more than 256 changes apart. A change after the last return check does not affect the job, because its rows have all been read. A bump marks every dispatched job at once, ahead of the announcement of the beams. A burst that is presented on AR up to 4 cycles after the edge at which the switch takes effect can still be issued, and its job is then dropped at its return.

The checks at burst return use the pointers as they are in the cycle the last beat is accepted or later, which can only turn a clean burst into RACE. The ring geometry used to read a job is the one latched at the job's generation, so geometry registers written later (with ingest disabled) do not move the reads of jobs already admitted. A job dropped after dispatch produces a drop record with reason GENERATION in place of its result. The rest of a subband that was being read when the drop was found passes with zero data, and the later subbands of the job pass as tokens.

Integration
~~~~~~~~~~~

In this section and in the sections that follow up to Records, W stands for the on-pulse width ``W_j`` of the channel's subband. For channel k, row r and ``p = (r - s) - i_k``, a sample is on-pulse when ``0 <= p < W + L``, off-pulse in the pre-flank when ``-(guard + pre) <= p < -guard``, and off-pulse in the post-flank when ``W + L + guard <= p < W + L + guard + post``. The pre-flank does not depend on the tail. Each on-pulse sample x is weighted by ``a_k(p)``:

.. list-table::
   :header-rows: 1

   * - mode
     - ``p = 0``
     - ``0 < p < W``
     - ``p = W``
   * - nearest
     - 256
     - 256
     - not on-pulse
   * - linear
     - ``256 - f_k``
     - 256
     - ``f_k``

With ``W = 1`` in linear mode the two edge weights are the only ones. Per channel the block forms the exact sums ``S_on`` of ``a_k(p) * x`` over on-pulse samples, which has 8 fractional bits in both modes, ``S_1`` of off-pulse samples and ``S_2`` of their squares, and the edge term ``h_k = f_k * (256 - f_k)`` (0 in nearest mode, at most 2^14). Rows of the span outside a channel's window are ignored.

Each channel also forms the centred moment ``M_k``, the exact signed sum of ``t_k(p) * x`` over its on-pulse samples, with

::

   t_k(p) = a_k(p) * (2p - W + 1) - 2 * f_k * [p >= 1]

which is ``256 * (2p - W + 1)`` in nearest mode. ``M_k`` has 8 fractional bits like ``S_on``, and ``|t_k(p)| <= 256 * (W - 1)``. Written over the interpolated samples ``y(q)`` of linear mode, where sample q covers the rows ``[d_k + q, d_k + q + 1)`` after s, it is ``M_k = sum over q of 256 * (2q - W + 1) * y(q)``. The weights ``t_k(p)`` of a channel sum to zero, so a constant background adds nothing to ``M_k``, and so does the sum of ``a_k(p) * t_k(p)``. With ``W = 1`` every weight is 0.

What the delay modes measure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Linear mode is a first-order fractional-delay filter. Each channel's row series is shifted by its delay ``i_k + f_k / 256`` with linear interpolation between adjacent rows, and ``S_on / 256`` is the sum of W interpolated samples. The weights are each row's overlap with the window that starts ``i_k + f_k / 256`` rows after s and lasts W rows, so the window and the flanks follow the dispersion curve in steps of 1/256 row instead of whole rows. Its use is alignment finer than a row.

Linear mode does not make the captured fluence independent of where a pulse falls within a row, because every row is already integrated over its sample time. Over a sweep of the fractional phase the captured fluence spreads as much as in nearest mode: a Gaussian pulse with a FWHM of 2 rows in a window of 3 keeps 0.871 to 0.923 of its fluence in both modes, with a mean of 0.889 in linear mode and 0.906 in nearest mode. A box pulse exactly as wide as the window and placed exactly at the table's delay, with phase ``phi`` the fractional part of ``m * c_k / 2^20``, keeps ``W - h_k / 2^15`` rows of its signal in linear mode and ``W - min(phi, 1 - phi)`` in nearest mode. The on-pulse noise in linear mode is that of ``W - h_k / 2^15`` rows, which the weight takes into account through P. Window entries wider than the pulse are the intended use of either mode.

The fraction ``f_k`` is within 2^-9 row of the table's delay ``m * c_k / 2^20``. The table itself limits the resolution: a constant with 20 fractional bits is within 2^-21 row per DM code of the true one, so at DM code m the table's delay is within ``m * 2^-21`` rows of the true delay (1/512 row at m = 4,096 and 0.0076 row at m = 16,000).

Masking
~~~~~~~

For each channel of a subband the variance numerator is ``V_k = N * S_2 - S_1^2`` and the fluence numerator is ``X_k = N * S_on - 256 * W * S_1``.

Channels set in the bank's static mask are excluded first. The remaining n0 channels are sorted into 64 bins by V. With ``e = floor(log2 V)`` and h the bit of V below its leading one (0 when e is 0), the bin is ``min(63, max(0, 2e + h - 12))`` for V >= 1 and 0 for V = 0. The median bin is the lowest bin m whose cumulative count reaches ``ceil(n0 / 2)``. Its value is ``M = (2 + b mod 2) * 2^(floor(b / 2) - 1)`` with ``b = m + 12``. A channel is masked when ``256 * V_k > MASK_MULT * M``. The unmasked count is n. A subband with n = 0 is flagged MASKED and has x = 0. A subband that was not read (a token) has F = Q = P = 0, n = 0 and x = 0, keeps its read flags and is not flagged MASKED. A token keeps TABLE.

With ``g_k`` the bank's gain of channel k's 64-channel gain group for the job's beam, the subband results are the exact integers

::

   F = sum over unmasked k of g_k * X_k
   Q = sum over unmasked k of g_k^2 * V_k
   P = sum over unmasked k of g_k^2 * V_k * h_k

F is signed with 8 fractional bits, and Q and P are unsigned integers. P is 0 in nearest mode. The variance of F is ``2 * U / (N - 1)`` with

::

   U = 2^15 * W * (N + W) * Q - N * P

which is positive whenever Q is. In nearest mode this is ``2^16 * W * (N + W) / (N - 1) * Q``. The arrival sum of the subband is the exact signed integer

::

   T = N * sum over unmasked k of g_k * M_k

with 8 fractional bits, formed with the same masks and gains as F. A token subband and a subband with n = 0 have T = 0. The subband's log-frequency ``x`` is the mean of the channels' log-frequency table values over the n unmasked channels, ``floor((2 * L + n) / (2 * n))`` for their sum L, in the table's format (signed, 14 fractional bits). 

Logarithms
~~~~~~~~~~

log2 takes an unsigned integer of up to 128 bits and returns a signed value with 16 fractional bits, within 2^-15 of the exact logarithm for every input from 1 upward. The logarithms that form y are taken from the same cores with 20 fractional bits, each within 2^-19. exp2 takes a signed value with 16 fractional bits and returns an 18-bit mantissa m in [2^17, 2^18) and a signed exponent e, meaning ``m * 2^(e - 17)``, within a relative error of 2^-16.

A subband with F <= 0 or Q = 0 that has no other flag is flagged NEG. For the subbands without a flag other than ARRIVAL

::

   y = log2 F - 8 - log2 N - log2 n
   w = (F ln 2)^2 * (N - 1) / (2 U)

so y is the log2 of the mean fluence per unmasked channel in sample units, with 20 fractional bits, and w is the inverse variance of y. U is formed exactly, and the weight as ``exp2(2 log2 F - log2 U - 1 + log2 (N - 1) + 2 log2 ln 2)``.

Arrival
~~~~~~~

A subband is measured when it has F > 0, Q > 0 and none of the flags GAP, RACE, RDERR, MASKED and TABLE, which are exactly the subbands that the fit can use. Its arrival, in rows after the centre of its channels' on-pulse windows, is

::

   tau = T / (2F)

With U as above and ``U_T = 2^15 * W * Q - 3 * P``, which is positive for W >= 2 whenever Q is, the variance of the arrival for noise-dominated rows, its weight and its error are

::

   A       = N * (W^2 - 1) * U_T / 6
   B       = 2 * tau^2 * U
   w_tau   = (N - 1) * F^2 / (A + B)
   err_tau = 1 / sqrt(w_tau)

The block forms ``U_T`` exactly, and ``w_tau`` as ``exp2(log2 (N - 1) + 2 log2 F - log2 (A + B))`` with ``log2 (A + B) = max(lA, lB) + log2(1 + 2^-|lA - lB|)`` for ``lA = log2 A`` and ``lB = log2 B`` (B = 0 when T = 0). ``w_tau`` has the format of the spectral weight, an 18-bit mantissa m and a signed 8-bit exponent e meaning ``m * 2^(e - 17)``, with its logarithm held to the exponent's range. A subband without an arrival weight has m = 0 and e = 0.

For a measured subband with W >= 2, tau, ``w_tau`` and ``err_tau`` are reported. tau is within ``2^-18 * |T / (2F)| + 2^-16`` rows of ``T / (2F)``, ``w_tau`` is within a relative 2^-12 of its value computed in float64 from the exact T, F, Q, P, N and W, and ``err_tau`` is within a relative 2^-12 plus 2^-16 rows of the same. For W = 1 and for a subband that is not measured, tau, ``w_tau`` and ``err_tau`` are 0.

A measured subband is flagged ARRIVAL when W = 1, when W <= 2 in linear mode, or when

::

   256 * |T| > (256 * W - 2 * E) * F

where E is the edge margin of the job's window entry in its bank (rows with 8 fractional bits, taken as the integer of the register). The compare is exact on the integers. A centroid within E rows of either edge of the window marks a pulse that the window cuts. ARRIVAL leaves a subband out of the DM fit only. A subband that is not measured is never flagged ARRIVAL, so NEG and ARRIVAL never meet.

Fit
~~~

The fit uses the subbands without a flag other than ARRIVAL, with abscissa x and ordinate y. In power-law mode (bank ``FIT_MODE`` 0) it fits ``y = a + b x``, and in running-power-law mode (``FIT_MODE`` 1) ``y = a + b x + c x^2``, by weighted least squares with weights w. The moments are accumulated about the weighted means of x and y, and the result is moved back to x = 0, which is the reference frequency (the frequency at which the log-frequency table is zero).

.. list-table::
   :header-rows: 1

   * - output
     - definition
   * - index
     - b, the slope at x = 0
   * - index error
     - the square root of the variance of b from the inverse of the weighted normal matrix
   * - curvature
     - c (0 in power-law mode)
   * - amplitude
     - a, the fitted y at x = 0
   * - chi-square
     - sum of w (y - a - b x - c x^2)^2
   * - subband count
     - number of subbands used

The fit is SINGULAR, and nothing is divided, when fewer than 2 (power law) or 3 (running power law) subbands are used, or when the normalized determinant is below ``DET_THRESH`` / 2^32 or not positive. ``FIT_MODE`` and ``DET_THRESH`` are those of the job's bank. A subband whose weight is below 2^-31 of the job's largest weight adds nothing to the sums but is counted. With weighted central moments ``m_k = sum w (x - mean)^k / sum w``, the normalized determinant is ``m_2`` in power-law mode and ``m_2 m_4 - m_3^2 - m_2^3`` in running-power-law mode. A SINGULAR result reports zeros in index, error, curvature, amplitude and chi-square.

Against a float64 weighted least-squares fit of the same subbands, using y and w computed from the exact F, Q, P, N, W and n and the block's x, the index is within 0.005, the index error within 2% (or half a unit of its last place, whichever is larger), the amplitude within 0.005, the curvature within 0.01 plus 1%, and the chi-square within 2% plus 0.01 while every weight is below 2^20.

DM fit
~~~~~~

In linear mode the fit also fits the arrivals against each subband's delay constant. Each subband's arrival is first moved to the middle of the window without its tail, ``tau'_j = tau_j + X_j / 2``, so that every subband's arrival is measured from ``d_k + on / 2``. With ``r_j = REF_DELAY_j / 2^20``, in rows per DM code, the fit fits ``tau'_j = a + b * r_j`` by weighted least squares with weights ``w_tau``, over the subbands that have no flag at all. Without tails ``tau'_j = tau_j``. As in the spectral fit, the moments are taken about the weighted mean of r, and a subband whose arrival weight is below 2^-31 of the job's largest arrival weight among these subbands adds nothing to the sums but is counted.

.. list-table::
   :header-rows: 1

   * - output
     - definition
   * - DM offset
     - b, in DM codes, so that the refined DM is the DM code plus b
   * - DM offset error
     - ``sqrt(1 / S_rr)`` with ``S_rr = sum w_tau (r - m_r)^2`` and ``m_r`` the weighted mean of r
   * - arrival offset
     - ``on / 2 + a``, the arrival in rows after the candidate sequence s at the frequency where the delay constant is zero
   * - arrival offset error
     - ``sqrt(1 / S_w + m_r^2 / S_rr)`` with ``S_w = sum w_tau``
   * - DM chi-square
     - ``sum w_tau (tau' - a - b r)^2``
   * - DM subband count
     - number of subbands used

The DM fit is DM_SINGULAR, and nothing is divided, when fewer than 2 subbands are used or when the normalized determinant ``S_rr / S_w`` is below ``DET_THRESH`` / 2^32 or not positive. A DM_SINGULAR result reports zeros in DM offset, its error, arrival offset, its error and DM chi-square, and still reports the DM subband count. The DM fit is independent of the spectral fit, so either can be singular alone.

In nearest mode there is no DM fit. The DM fields and the DM subband count are 0 and DM_SINGULAR is clear. A window in nearest mode starts at the channel's rounded delay, so a subband's arrival carries the fluence-weighted mean of its channels' rounding residuals, which grows with the delay constant and would bias the DM offset by up to the rounding of the delays (at DM code 1 with every delay below half a row, the offset would read 1 too large). The per-subband arrivals are still reported in nearest mode, with that bias.

Against a float64 weighted fit of the same subbands, with tau and ``w_tau`` computed from the exact T, F, Q, P, N and W and ``tau'`` from tau and ``X_j``, the DM offset and the arrival offset are within 2% of their float64 errors, both errors within 2%, each of the four or within half a unit of its last place, whichever is larger, and the DM chi-square within 2% plus 0.01 while every arrival weight is below 2^17.

What the arrival and the DM offset measure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tau is the fluence-weighted centroid of the subband's interpolated on-pulse series, relative to the middle of its window. In linear mode the edge rows of the window carry the weights ``256 - f_k`` and ``f_k``, so the centroid is exact only for signal inside ``[d_k + 1 - phi, d_k + W - phi)`` rows after s, which is ``W - 1`` rows, with ``phi`` the fraction of the delay. In nearest mode the whole window counts. A pulse partly outside this region pulls the centroid toward the middle, which the edge margin E catches for a pulse cut by at least E rows. The host sets E to about half the boxcar width, plus one row in linear mode. The arrival needs a window wider than the pulse, because a pulse that fills the window reaches its edges, and with such a margin every measured subband of a window no wider than the boxcar is flagged.

A DM offset b moves subband j's pulse by ``b * r_j`` rows. The measurable offset is therefore limited to a shift of about ``(W - 2 - width) / 2`` rows at the subband with the largest delay constant in linear mode, and ``(W - width) / 2`` in nearest mode, for a pulse of the given width, W being that subband's on-pulse width. The regressor is the table's constant ``REF_DELAY``, which the host sets to the mean of the subband's channel constants, not the fluence-weighted mean of the unmasked channels, and the difference scales the offset by under 1% for channels of equal weight within a subband. The variance ignores the burst's own noise, as the spectral weight does. The arrival and its weight are measured in every subband, but the offset is fitted only in linear mode, where each window is placed to 2^-9 row.

What the tail measures
~~~~~~~~~~~~~~~~~~~~~~

Scattering in the interstellar medium gives a burst a one-sided exponential tail whose time scale grows toward low frequencies, about as ``f^-4``. The tail lengthens each subband's on-pulse window after the pulse so that the window keeps the tail's fluence, and the host sets the SCALE table to its scattering law, ``SCALE_j = (f_low / f_j)^alpha`` with ``f_low`` the frequency of the lowest subband, and the tail of a window entry to about three scattering times at the lowest subband (a window of three time scales keeps 95% of an exponential tail). The block knows no law and no frequency, and it fits no scattering time.

A tail longer than ``X_j`` still leaks into the post-flank and raises the subband's off-pulse baseline, which lowers F. A longer window admits more noise, which the weight takes into account through W. The arrival tau of a scattered burst lies late by up to its scattering time at the subband's frequency. That delay grows as ``f^-4`` while the DM regressor grows as ``f^-2``, so in linear mode the DM offset of a scattered burst absorbs part of the scattering: with scattering time ``tau_s(f) = tau_ref * (f_low / f)^4`` the fit sees an extra arrival ``tau_s(f_j)`` per subband, and its DM offset moves by the weighted regression slope of ``tau_s(f_j)`` on ``r_j``, ``sum w_tau (tau_s(f_j) - m_s) (r_j - m_r) / S_rr`` with ``m_s`` the weighted mean of ``tau_s``, which is positive. Its arrival offset moves with it. Jobs with tails read more rows and wait longer for their last row.

Records
-------

Records leave on ``m_axis_rec`` as 64-bit words with ``tlast`` on the last word of each record. A record carries no table value. The host reads it with the tables of its epoch, which it keeps for every epoch with records still to come: the window entries (on, N, E and the tail) and the SCALE table give W and ``X_j`` of each subband. There are three kinds: a result (7 words), a drop (2 words) and a fluence vector (1 + 7 x subbands words), which follows its result at once when ``CTRL.VECTOR_EN`` is set when the job's solve ends. Words 0 and 1 have one format for all kinds.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [63:60]
     - type: 1 result, 2 drop, 3 fluence vector
   * - 0
     - [59:52]
     - epoch of the job's bank
   * - 0
     - [51:48]
     - width code
   * - 0
     - [47:32]
     - host tag
   * - 0
     - [31:0]
     - candidate sequence number
   * - 1
     - [63:48]
     - DM code
   * - 1
     - [47:42]
     - beam as received
   * - 1
     - [41:38]
     - drop reason (0 in a result)
   * - 1
     - [37:30]
     - flags
   * - 1
     - [29:23]
     - subband count used by the fit
   * - 1
     - [22]
     - delay mode of the job's bank in a result, 0 in a drop
   * - 1
     - [21]
     - DM_SINGULAR in a result, 0 in a drop
   * - 1
     - [20:16]
     - reserved, 0
   * - 1
     - [15:0]
     - S/N

A vector record has word 0 only, followed by seven words per subband of the job's bank in subband order.

.. list-table::
   :header-rows: 1

   * - word of result
     - bits
     - field
   * - 2
     - [63:32]
     - index, signed, 16 fractional bits
   * - 2
     - [31:0]
     - index error, unsigned, 16 fractional bits
   * - 3
     - [63:32]
     - curvature, signed, 16 fractional bits
   * - 3
     - [31:0]
     - amplitude (log2), signed, 16 fractional bits
   * - 4
     - [63:32]
     - chi-square, unsigned, 8 fractional bits, saturating
   * - 4
     - [31:24]
     - DM subband count
   * - 4
     - [23:0]
     - DM chi-square, unsigned, 8 fractional bits, saturating
   * - 5
     - [63:32]
     - DM offset, signed, 16 fractional bits, DM codes
   * - 5
     - [31:0]
     - DM offset error, unsigned, 16 fractional bits
   * - 6
     - [63:32]
     - arrival offset, signed, 16 fractional bits, rows
   * - 6
     - [31:0]
     - arrival offset error, unsigned, 16 fractional bits

.. list-table::
   :header-rows: 1

   * - word of subband
     - bits
     - field
   * - 0
     - [63:0]
     - F, signed, 8 fractional bits
   * - 1
     - [63:0]
     - Q bits 63 to 0
   * - 2
     - [63:48]
     - Q bits 79 to 64
   * - 2
     - [47:40]
     - subband flags
   * - 2
     - [26:16]
     - unmasked count n
   * - 2
     - [15:0]
     - x, signed, 14 fractional bits
   * - 3
     - [63:0]
     - P bits 63 to 0
   * - 4
     - [63:48]
     - T bits 79 to 64
   * - 4
     - [29:0]
     - P bits 93 to 64
   * - 5
     - [63:0]
     - T bits 63 to 0, T signed with 8 fractional bits
   * - 6
     - [63:32]
     - tau, signed, 16 fractional bits, rows
   * - 6
     - [31:0]
     - arrival error ``err_tau``, unsigned, 16 fractional bits, rows

Bits not listed are 0, and F, Q, P and T of a narrower build are extended to these fields (T by its sign).

Flags are one bit each: GAP (0), RACE (1), RDERR (2), MASKED (3), NEG (4), TABLE (5), SINGULAR (6), ARRIVAL (7). The flags of a result are the OR of its subbands' flags and SINGULAR, and DM_SINGULAR is in bit 21 of word 1. A drop record, including that of a job dropped after dispatch, has flags 0, DM_SINGULAR 0 and subband count 0. Index, error, curvature, amplitude, DM offset, arrival offset and their errors saturate at the limits of their format, and both chi-squares at their largest value. tau saturates at plus or minus 2^31 - 1 of its units and ``err_tau`` at 2^32 - 1.

Records are emitted in job completion order with drop records interleaved. Their order relative to candidate arrival is free. A drop record made at intake or in the queue and a result compete at record boundaries and are served alternately when both wait. A vector is never separated from its result.

Registers
---------

All registers are 32 bits wide at word-aligned addresses. Bits outside the listed fields read 0 and are ignored on writes. Writes must have ``pstrb`` all ones. A write with any other ``pstrb``, an access to an undefined address, a write to a read-only register, and the other cases listed below complete with ``pslverr`` high and change nothing. Every access completes in at most 4 cycles after its setup phase. An access whose setup phase falls in reset completes in at most 5 cycles after reset ends.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x48564601
     -
   * - 0x004
     - BUILD
     - RO
     - build
     - [15:0] channels, [23:16] subbands, [31:24] AXI address width
   * - 0x008
     - BUILD2
     - RO
     - build
     - [15:0] maximum window
   * - 0x010
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] INGEST_EN, [2] VECTOR_EN
   * - 0x014
     - STATUS
     - RO
     - 0x2
     - [0] ACTIVE_VALID, [1] ACTIVE_BANK, [2] DRAINING (the other bank still has references), [3] BUMP_BUSY, [15:8] active epoch, [16] bank 0 written, [17] bank 1 written
   * - 0x018
     - SWITCH
     - WO
     -
     - [0] write 1 to request a switch
   * - 0x01C
     - BANK_REFS
     - RO
     - 0
     - [15:0] references on bank 0, [31:16] on bank 1
   * - 0x020
     - RING_BASE_LO
     - RW
     - 0
     - bits 31 to 0; bits 7 to 0 read 0
   * - 0x024
     - RING_BASE_HI
     - RW
     - 0
     - bits A-1 to 32
   * - 0x028
     - BEAM_STRIDE_LO
     - RW
     - 0
     - bits 31 to 0; bits 7 to 0 read 0
   * - 0x02C
     - BEAM_STRIDE_HI
     - RW
     - 0
     - bits A-1 to 32
   * - 0x030
     - RING_DEPTH
     - RW
     - 32768
     - [15:0] rows, a multiple of 8 from 8 to 32,768
   * - 0x034
     - MARGIN
     - RW
     - 16
     - [15:0] retention margin in rows
   * - 0x038
     - AGE_TICK
     - RW
     - 0
     - cycles per age step, 0 for no aging
   * - 0x03C
     - TIMEOUT
     - RW
     - 0xFFFFFFFF
     - queue time limit in cycles
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - [0] RECORDS, [1] ERROR, [2] SWITCH_DONE
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - same bits
   * - 0x048
     - IRQ_COUNT
     - RW
     - 1
     - [15:0] record count threshold
   * - 0x04C
     - IRQ_TIME
     - RW
     - 0
     - coalescing timeout in cycles, 0 for none
   * - 0x080
     - COUNTER_CLEAR
     - WO
     -
     - [0] write 1 to clear every counter
   * - 0x100 + 4i
     - COUNTER[i]
     - RO
     - 0
     - event counter i, 32 bits, wrapping

A write to RING_BASE_LO/HI, BEAM_STRIDE_LO/HI or RING_DEPTH while ``CTRL.INGEST_EN`` is 1, or of a RING_DEPTH whose 32-bit value is not a multiple of 8 from 8 to 32,768, is refused with ``pslverr``.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - i
     - counts
   * - 0
     - rows whose write bursts all had OKAY responses
   * - 1
     - invalid ranges recorded
   * - 2, 3
     - short packets, long packets
   * - 4
     - packets refused for lack of row buffer space
   * - 5
     - packets dropped by the sequence rules (``PKT_SEQ``)
   * - 6
     - beam restarts
   * - 7
     - write bursts with an error response
   * - 8
     - packets discarded (``PKT_DISCARD``)
   * - 9, 10, 11
     - candidates received, admitted, dispatched
   * - 12, 13
     - result records, drop records
   * - 14
     - read bursts with an error response
   * - 15, 16, 17
     - APB accesses refused, switch requests refused, switches completed
   * - 18, 19
     - subbands flagged RACE, subbands flagged GAP
   * - 20
     - generation bumps
   * - 20 + r
     - drop records with reason r, for r from 1 to 10

Two events that hit one counter in the same cycle both count. Result and drop records are counted when they retire, so a result followed by a fluence vector is counted when the last word of the vector is accepted.

Tables and banks
----------------

Each of the two banks holds its own tables and parameters in a 64 KiB window, bank 0 at 0x20000 and bank 1 at 0x30000.

.. list-table::
   :header-rows: 1

   * - offset in bank
     - content
   * - 0x0000 + 4k
     - delay constant of channel k, [23:0], unsigned, 20 fractional bits
   * - 0x8000 + 4i
     - log-frequency of channels 2i ([15:0]) and 2i + 1 ([31:16]), signed, 14 fractional bits, log2 of the channel frequency over the reference frequency
   * - 0xC000 + 4i
     - gains 2i ([15:0]) and 2i + 1 ([31:16]), unsigned integers; gain e applies to beam ``e / G`` and channels ``64 (e mod G)`` to ``64 (e mod G) + 63``, with G = ``HVF_CHANNELS / 64``
   * - 0xE000 + 4i
     - static mask of channels 32i to 32i + 31, bit n for channel 32i + n, 1 = masked
   * - 0xF000
     - CHANNELS, [15:0], active channel count
   * - 0xF004
     - SUBBANDS, [7:0], subband count
   * - 0xF008
     - SB_CHANNELS, [15:0], channels per subband
   * - 0xF00C
     - C_MAX, [23:0], declared largest delay constant
   * - 0xF010
     - FIT_MODE, [0], 0 power law, 1 running power law
   * - 0xF014
     - MASK_MULT, [15:0], mask threshold multiple, 8 fractional bits
   * - 0xF018
     - DET_THRESH, [31:0], normalized determinant threshold, 32 fractional bits
   * - 0xF01C
     - DELAY_MODE, [0], 0 nearest row, 1 linear interpolation
   * - 0xF080 + 8w
     - window entry w: [15:0] on, [31:16] pre
   * - 0xF084 + 8w
     - window entry w: [15:0] post, [31:16] guard
   * - 0xF100 + 4w
     - EDGE of window entry w, [15:0], edge margin E in rows, unsigned, 8 fractional bits
   * - 0xF180 + 4w
     - TAIL of window entry w, [15:0], tail in whole rows
   * - 0xF200 + 4j
     - REF_DELAY of subband j, [23:0], delay constant of the subband (the host writes the mean of its channels' constants), unsigned, 20 fractional bits
   * - 0xF300 + 4j
     - SCALE of subband j, [16:0], tail scale, unsigned, 16 fractional bits, from 0 to 0x10000 (1.0)

Table and parameter entries beyond the build's channel count, and REF_DELAY and SCALE entries from ``HVF_SUBBANDS`` up, are undefined addresses. A write of SCALE whose 32-bit value is above 0x10000 is refused with ``pslverr`` and counted like any refused access, so no job meets a scale above 1.0. The block forms each bank's ``SCALE_max`` over its subbands 0 to SUBBANDS - 1 from the bank's SUBBANDS and SCALE entries, and the value is complete before a switch to the bank can be accepted. A bank is consistent when SUBBANDS x SB_CHANNELS equals CHANNELS, CHANNELS is at most ``HVF_CHANNELS``, SUBBANDS is from 4 to ``HVF_SUBBANDS`` and SB_CHANNELS is a multiple of 32 from 32 to 1,024.

An access, read or write, to a bank's window is accepted only while that bank is not active and holds no reference. Any other access to a bank window is refused with ``pslverr`` and counted. A bank is marked written by its first accepted write after reset.

Epochs and switching
~~~~~~~~~~~~~~~~~~~~

One bank is active, and new admissions reference it. Each bank holds a reference count of the candidates that latched it and have not yet retired their record, and the 8-bit epoch it was activated with. A write of 1 to ``SWITCH`` requests a switch to the inactive bank. The switch is accepted when that bank is written, consistent and holds no reference, and no generation bump is in progress. It then makes that bank active at once with the next epoch number (1 after reset, wrapping from 255 to 1) and, when the ring layout changes, starts a generation bump. Otherwise the request is refused with no state change, counted, and raises the ERROR interrupt cause. The APB write itself completes without ``pslverr`` in both cases. The first switch after reset activates bank 0.

The previously active bank keeps serving the jobs that reference it. SWITCH_DONE is raised within 8 cycles of the later of the switch and the retirement of the last record referencing the old bank, and immediately after a switch that finds the old bank without references. The first switch after reset raises SWITCH_DONE too.

Every record retires its reference at the clock edge after the edge at which the sink accepts its last word. A candidate dropped at intake with DISABLED because no bank is active takes no reference, and its record has epoch 0.

Interrupt
~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS AND IRQ_ENABLE`` is set. RECORDS is set when the number of records retired since RECORDS was last cleared reaches ``IRQ_COUNT`` (1 when written 0), or when at least one record has been retired and ``IRQ_TIME`` cycles (when not 0) have passed since the first of them. ERROR is set by a write or read error response, a refused APB access or a refused switch. A read error response raises it when the last beat of its burst is accepted, as the read-error counter counts the burst then, so a burst whose beats are spread out raises it late. SWITCH_DONE is set as described above. Writing 1 to a bit clears it and, for RECORDS, restarts the count and the timer.

Same-cycle rules
----------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - a switch and a candidate intake in the same cycle
     - a switch takes effect at the clock edge that ends the first cycle of its APB access phase, one edge before the edge at which ``pready`` is seen high; a candidate accepted on ``s_axis_cand`` at that edge or earlier latches the bank that was active before the switch and its reference is counted on that bank, and a candidate accepted later latches the new bank
   * - a switch that starts a generation bump and a candidate accepted at its edge
     - the candidate latches the bank that was active before the switch, as above; its checks may see its beam's pointers from before or after the bump, so a candidate that needs rows of the old generation is dropped with GENERATION either at intake or from the queue when the hold ends
   * - an APB read of a counter and a counter event
     - the value read includes every event of the counter that occurred 5 or more cycles before the edge at which ``pready`` is seen high; a later event may or may not be included
   * - a switch and a record retirement in the same cycle
     - the retirement is applied first, so a switch that takes effect at the edge at which its target's last reference retires is accepted; that edge is the one after the acceptance of the record's last word, so a switch that takes effect at the acceptance edge itself is refused
   * - an APB table write and a candidate intake in the same cycle
     - the intake cannot reference the written bank, because a bank is written only while inactive and without references
   * - a switch and a SUBBANDS or SCALE write of the bank it would activate
     - a switch that takes effect at the second edge after the edge that accepts the write is refused and counted as a refused switch, and raises the ERROR cause, because the bank's ``SCALE_max`` is not yet complete; at the third edge or later it is accepted. A master that keeps to APB4 cannot reach the refusal, because the SWITCH access needs its own setup cycle after the last access cycle of the write and so takes effect at the third edge at the earliest
   * - a pointer change and a burst issue or return in the same cycle
     - the check uses the pointers before the change; this is safe because a write to a slot starts at least one cycle after its issued pointer is visible, and a move of oldest valid or a retirement leaves the DRAM contents unchanged
   * - a generation bump and a burst in flight
     - the burst's job is dropped with GENERATION at its return, and no burst of the job is presented later than 4 cycles after the switch edge
   * - a drop record and a result ready in the same cycle
     - served alternately at record boundaries
   * - two counter events in one cycle
     - both are counted
   * - an APB write of ``COUNTER_CLEAR`` and a counter event in the same cycle
     - the counter is cleared and the event is lost
   * - a W1C write of ``IRQ_STATUS`` and a new cause in the same cycle
     - the bit stays set
