Design review
=============

The plan of the block was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it, recomputed its budgets and reported the faults they could show, each with a failing case. A second review of the plan added six more cases. The table keeps every finding, the change made, and the test or run that covers it. Test names refer to ``make test-<name>`` for unit tests and ``make top-<name>`` for top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A DM 0 candidate with one lost row inside its window had every subband marked GAP and unread. No beat reached the integrator, so the job made no record and held its delay slot and bank reference for good, and a second such job stopped dispatch. A GENERATION drop found at burst return had no way to the output.
     - high
     - Every subband of every job passes the beat path, an unread one as a token beat with its flags, and the last beat of a job frees its delay slot. A job dropped after dispatch carries the reason to the output, which emits a drop record in place of the result.
     - ``top-gap``: a DM 0 candidate with a lost row in its window (all subbands GAP) and one with a single GAP subband, each with exactly one record, and the next job completing
   * - R2
     - A job needed short row 1000 of beam 3. While earlier subbands were read, 32 new invalid rows retired the range that held row 1000 and oldest valid moved past it. The span check then found no range, the return check looked only at issued and the generation, and a stale slot was integrated without a flag.
     - high
     - Spans and bursts are checked against oldest valid at issue and at return, as well as against the invalid-range table. Retiring a range and moving oldest valid are one broadcast event.
     - ``test-tb_hvf_fetch`` (range retirement during a long job); the ring protocol model, which includes range retirement
   * - R3
     - A candidate read bank A's C_MAX and window at intake, a switch in the next cycle freed A, and an APB write to A was accepted before the candidate was admitted. The job then ran under an epoch whose tables had changed.
     - high
     - The candidate latches the active bank and takes its reference in the same cycle, ordered against a switch, and holds it until its record retires, drops included.
     - ``test-tb_hvf_cfg`` (intake, release and switch in one cycle); the bank protocol model
   * - R4
     - A switch changed 16 x 256 channels to 32 x 128. Ten cycles later a candidate on beam 7 was admitted under the new layout, but beam 7 would record its generation start only at its next packet, so the job read old-layout rows at new-layout addresses without a flag.
     - high
     - A bump changes every beam's generation and generation start in the same cycle, and admissions wait until all beams are announced. A generation mismatch in either direction is stale.
     - ``top-layout-switch``: a layout-changing switch followed at once by candidates needing pre-switch rows, expecting GENERATION drops while ingest loses nothing
   * - R5
     - With 1,024 channels in 32 subbands of 32, a row is 32 one-beat write bursts. At 16 outstanding and a 200-cycle response the writer managed 0.08 bursts per cycle against a row every 258 cycles, so the row buffer overflowed at full rate.
     - high
     - Up to 64 write bursts outstanding. The per-row write budget is part of the throughput budget.
     - ``test-tb_hvf_ingest__narrow`` at full rate with a 200-cycle memory, counting no lost row
   * - R6
     - F = N * on - W * off is N times the fluence, and the variance of F is W (N + W) / (N - 1) times Q. With on 16 and pre = post = 32 the index error came out 4.5 times too small and chi-square 20 times too large.
     - medium
     - The weight exponent includes log2 W + log2 (N + W) - log2 (N - 1) per job, and y subtracts log2 N.
     - ``top-widths``: two width codes with different variance factors against the float64 fit
   * - R7
     - The mask credit was taken at AR issue of a subband's last row, so the credit loop contained the memory latency, and 256-channel subbands with 12-row spans used about 60% of the read data cycles.
     - medium
     - The credit is taken when the reorder buffer releases a subband's last row. The mask buffer is a pool of 64 words allocated by words, and its passes overlap across subbands.
     - ``top-throughput``: 200-cycle memory, largest DM and window, and DM 0 with the shortest window, on 256- and 32-channel subbands, measuring read-data use and integrator stalls
   * - R8
     - Four subbands of 1,024 channels at DM 0: the next job's first subband reached the integrator while the delay unit still wrote its fourth subband into the same slot, so a one-port slot lost reads or writes.
     - medium
     - Each delay slot is a 1R1W RAM.
     - ``test-tb_hvf_delay`` (back-to-back short jobs on wide subbands); ``top-back-to-back`` with exact fluences
   * - R9
     - At index -10 over 1.2 to 1.5 GHz the 3 x 3 determinant cancels 31:1 and the index numerator 94:1, so 16-bit mantissas moved the index by 0.08.
     - medium
     - Two passes over the subband store, the moments taken about the weighted means of x and y, and at least 24-bit mantissas in the solve.
     - ``test-tb_hvf_fit`` at index -10 and +10 in both modes against a float64 fit
   * - S1
     - F sums only the unmasked channels, but y did not divide by their count. A flat burst with half of one subband masked read an index of about -0.6 instead of 0, with no flag, and a fit of the block's own fluences had the same bias.
     - high
     - y = log2 F - log2 N - log2 n, with n the unmasked count. The weight is unchanged.
     - ``top-masked-index``: a partly masked subband, compared with the injected index
   * - S2
     - The fit took its square root through the log and exp cores of the log unit, which the fit itself can stall. With the sink stalled, a solved job waiting for the cores and a subband waiting for the fit's input buffer blocked each other for good.
     - high
     - The fit has its own log2 and exp2 instances, so it never waits on the log unit.
     - by construction; ``top-backpressure`` with long sink stalls
   * - S3
     - One sequence number with bit 30 flipped restarted the beam far ahead, and every later good packet was dropped as going backwards for 39 hours.
     - high
     - A jump of a depth or more, or a backward jump, restarts the beam only when the next packet confirms the new sequence. A restart changes the beam's generation, so its old jobs are dropped with GENERATION.
     - ``test-tb_hvf_ingest`` (corrupt sequence, confirmed restart); ``top-bad-input``
   * - S4
     - A candidate on a beam whose feed stopped never became ready and never expired, and its age protected it from eviction. It produced no record and kept its bank referenced, so every later switch was refused.
     - high
     - A queue entry that waits TIMEOUT cycles is dropped with reason TIMEOUT, which releases its reference.
     - ``test-tb_hvf_cand`` (timeout); ``top-dead-beam``
   * - S5
     - A reset during a write burst left the memory port expecting the rest of the burst, so the first beats of the next row completed the old burst at the old address.
     - medium
     - The specification requires the reset of the block to reset the attached interconnect and memory port. The testbench resets its memory model with the block.
     - ``top-reset``: a reset in mid-traffic with a transfer on every port in the first cycle after it
   * - S6
     - In the running power law the centred fit gives the slope at the weighted mean frequency m, and only the intercept was moved back to the reference frequency. With m = 0.17 and c = -2 the reported index was off by 0.68.
     - medium
     - The index is b - 2 c m and its variance var(b) - 4 m cov(b, c) + 4 m^2 var(c).
     - ``test-tb_hvf_fit`` (running power law with the mean away from zero)

Later findings
--------------

The findings below came up while the units, the protocol models and the tests were built. Each was worked through the same way.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - A token subband took no mask credit and the integrator cannot be stalled, so with the record sink stalled the fetch could send tokens of dropped or all-GAP jobs without limit and overflow the mask's subband and job queues.
     - high
     - A token takes one credit, returned when pass two of the subband ends, so the credits bound every subband held in the mask.
     - ``test-tb_hvf_mask`` (token flood under a long output stall); ``top-sink-stall``
   * - L2
     - With a memory that applies a later write to a slot before an earlier one, depth 8 and 32-channel subbands, the write of row r + 8 started while row r's write had no response, and the older data landed last.
     - high
     - A row starts its write only once its beam's committed pointer is past r - depth, and after a generation change new rows wait until every earlier row is written.
     - ``top-slot-reuse``, ``top-restart-fence``; ``test-tb_hvf_ingest`` (held response); the ring protocol model
   * - L3
     - A token subband left the mask with unknown F and Q, so the log unit set NEG from unknown bits and the result records carried X.
     - medium
     - Token subbands leave the mask with F, Q, x and n of zero.
     - ``top-gap``, ``top-bad-input``; ``test-tb_hvf_mask`` now compares with case inequality
   * - L4
     - NEG was set on subbands that already carried MASKED, GAP or RDERR, so a record's flags named a cause that did not apply.
     - low
     - NEG is set only on a subband with no other flag.
     - ``top-masked-index``, ``top-gap``; ``test-tb_hvf_log``
   * - L5
     - The same-cycle rule for a switch and a candidate intake did not say which clock edge a switch takes effect at, so a candidate accepted in the cycle ``pready`` was seen could be expected on either bank.
     - low
     - The specification names the edge: the one that ends the first cycle of the switch write's access phase.
     - ``top-switch-intake``
   * - L6
     - Enabling ingest after a geometry write, with old-generation jobs still reading, would have moved their reads to the new geometry without a flag.
     - medium
     - The fetch latches the ring geometry at each generation bump.
     - ``test-tb_hvf_fetch`` (layout changes with reads in flight)
   * - L7
     - Layout bumps back to back while 3-beat packets arrived on every beat of all 32 beams held admissions for 101 cycles, because every new short row needed a retirement of a dead range before its own range could be added, one event a cycle on the broadcast.
     - low
     - The announcement of the last beam retires every range of the table and of the ring views in one event, and rows waiting at the end of the hold go ahead of write completions.
     - ``test-tb_hvf_ingest`` (short-flood phase, bump hold measured against 80 cycles)
   * - L8
     - A job was stopped part way through its reads, by held read data or by a stalled record sink, while its beam restarted 256 times by jumps of 2^24 back to the job's rows, and the rows were then sent again. The 8-bit generation compared equal at burst return, and the job gave a result from the new rows without a flag.
     - high
     - Every dispatched job carries a mark, set by any change of its beam's generation from the dispatch check until its delay slot takes the next job, and the fetch drops a marked job with GENERATION at its next burst issue or return check. Queued entries need no mark, because 256 changes of one beam take more than 1,300 cycles and a queue drop is decided within 80.
     - ``top-gen-wrap``, ``top-gen-wrap-sink``; ``test-tb_hvf_cand`` (restart swept across a dispatch), ``test-tb_hvf_delay`` and ``test-tb_hvf_fetch`` (256 changes around a job)
   * - L9
     - With y rounded to 16 fraction bits, the log2 error and the rounding could move the index of a running power law referenced at 2 GHz (index -10, curvature +20, L-band subbands) by up to 0.017, against the 0.005 tolerance.
     - medium
     - The logarithms that form y are rounded to 20 fraction bits, and y carries them into the fit. The bound derived in the fixed-point chapter is now 0.0040.
     - ``test-tb_hvf_fit`` (bound case), ``test-tb_hvf_log2`` (20-bit output within 2^-19), ``test-tb_hvf_log``
   * - L10
     - A build whose window needed a fifth 8-bit piece in ``hvf_mask_mul`` failed with unrelated select and replication errors rather than a message naming the cause.
     - low
     - A generate branch instantiates a missing module named for the fault when more than four pieces are needed.
     - ``make lint`` and ``make elab`` on the shipped builds; a trial build with a 65,536-sample window stops on the named module
   * - L11
     - Under full traffic, a switch that changed the layout bumped the generation while a job of beam 11 had two bursts in flight. They returned one and three cycles after the switch took effect, before the bump's announcement reached beam 11, so the job gave a result where the specification asks for a GENERATION drop, and other old jobs issued bursts up to nine cycles after the switch. The data read were still those of the old generation.
     - medium
     - The bump marks every job in the delay slots, and the job waiting to be taken, in the cycle after the switch, so the fetch drops them at their next issue or return check. The specification now states that a burst presented up to 4 cycles after the switch edge can still be issued, its job then dropped at the return.
     - ``top-traffic-reset``, ``top-traffic-long-a``; ``test-tb_hvf_delay`` (bump phase and random bumps)
   * - L12
     - The specification did not say from which cycle a beam that has just received its first packet counts as started for admission. The full-traffic scoreboard accepted either outcome from the sequence beat of that packet to 80 cycles after its ``tlast``.
     - low
     - The specification gives the edge from which a candidate finds the beam started, counted from the packet's ``tlast``, and how long waiting rows and write responses can delay it.
     - ``hvf_ingest_chk`` and ``hvf_cand_chk`` assertions on the started bit and the candidate's pointer sample; the full-traffic scoreboard's limit of 66 cycles
   * - L13
     - The specification did not say how late an invalid range enters the table after the event that records it. The scoreboard allowed 80 cycles and timed a gap from its sequence beat, although its range enters with the packet's row at its end.
     - low
     - The specification gives the edge from which each kind of invalid row is seen, and up to 64 cycles of waiting in the ring pointer unit.
     - ``hvf_ingest_chk`` assertions on the row and error-response ranges; the full-traffic scoreboard's limit of 70 cycles
   * - L14
     - 3-beat packets on every beat, write error responses on 20 rows with the first response held 700 cycles, and a bump 70 cycles after its release filled the 16-entry row queue of the ring pointer unit. Rows pushed into the full queue were lost, so committed passed rows that had never been written and had no invalid range, and stale DRAM data became readable without a flag.
     - high
     - The row queue has 32 entries, and rows go ahead of write completions once 8 wait, which bounds the queue at 21 rows.
     - ``test-tb_hvf_ingest`` (row queue phase, figure ``ingest_row_queue_max``); ``hvf_ingest_chk`` bounds on both queues
   * - L15
     - ``top-traffic-bump`` produced no result and issued no read burst, because its layout changes came faster than a generation could fill enough rows. The GENERATION drops of jobs in flight at a bump, the cut-off of bursts after the switch and exact results after a bump were not checked under traffic.
     - medium
     - The seed's layout changes are 50,000 to 80,000 cycles apart with candidates on readable rows around each switch, and the test fails below 65 results or 9 GENERATION drops of jobs that had issued reads.
     - ``top-traffic-bump`` (figure ``generation_drops_dispatched``)
   * - L16
     - The scoreboard's self-test had no case in which the read bursts of two jobs overlap in time, so the attribution of bursts to jobs in dispatch order was never tested with bursts of two jobs outstanding together.
     - low
     - The self-test's clean run has two jobs with overlapping reads, and a planted fault swaps the first job's last burst with the second job's first.
     - ``top-traffic-scoreboard``
   * - L17
     - A long packet's sequence beat came while four earlier rows still had W beats to send, the last of them two and five cycles later. The scoreboard held a row-buffer place until the row's last W beat was accepted and expected the packet to be refused, but the block had freed the place when the last word left the row buffer and took the packet as long. The specification did not say when a place is free again.
     - low
     - The specification states that a place is free once the row's last word is read from the row buffer, and gives the bounds at the ports within which a packet must be taken, must be refused, or may be either. The RAM's output register holds the last word, so a new packet cannot overwrite data not yet sent.
     - ``hvf_ingest_buf_chk`` assertions on the row buffer's words; ``test-tb_hvf_ingest`` (buffer reuse phase); the full-traffic scoreboard's bounds
   * - L18
     - Each unit was laid out with inputs arriving at 40% of the period and outputs due 40% before the edge. A path from a register in one unit through output logic into the next unit's input logic was allowed 120% of the period plus the wire, and no routed run timed it.
     - medium
     - ``make pnr-whole`` lays out the whole top in one run and times every path at both corners, with the worst path between each two units reported and checked.
     - ``make pnr-whole``
   * - L19
     - Under full traffic in Verilator, the reads of a job waited behind the limit of 32 outstanding bursts while oldest valid moved past its rows. Two subbands met a GAP at the issue of their first burst and sent no burst, yet passed as zero data, so their vector words showed an unmasked count of 32 and a log-frequency where a subband that was not read must show zeros.
     - low
     - A GAP found at the issue of a subband's first burst makes the subband a token, and none of its bursts is issued. A later burst refused at issue still passes as zero data.
     - ``top-traffic-stall`` in ``make coverage`` and with ``TOP_SIM=verilator``; ``test-tb_hvf_fetch``
   * - L20
     - In the same run the memory spread a read burst with error responses over 83 cycles. The block raised ERROR at the burst's last beat, 89 cycles after the first error beat, and the scoreboard, which timed the interrupt from the first error beat, reported it late. The specification did not say when a read error raises ERROR.
     - low
     - The specification states that a read error raises ERROR when the last beat of its burst is accepted, as the read-error counter counts it, and the scoreboard times it from that beat.
     - ``top-traffic-stall`` in ``make coverage``
   * - L21
     - Under full traffic, a switch that changed the layout took effect while a ready DM 0 job of beam 28 was still queued. The dispatch started during the admission hold, its generation check read the ring view of beam 28 before the bump's announcement reached that beam, and the job was handed over unmarked after the bump had marked the slots. It issued two read bursts of the old layout 32 and 33 cycles after the switch, where the specification allows 4.
     - high
     - No dispatch starts while the admission hold is high, and the bump marks a job at every stage of the dispatch pipeline, so a job of the old generation is dropped at dispatch or handed over marked.
     - ``top-traffic-bump``; ``test-tb_hvf_cand`` (bump swept across a dispatch); ``hvf_cand_chk`` assertion on the generation of every unmarked job
   * - L22
     - The whole top laid out in one run missed setup at the slow corner by up to 138 ps on three paths through ports: from ``paddr`` through the address decode of the access phase into the table engine and a window entry of ``hvf_cfg``, and from the victim tree of ``hvf_cand`` through the intake conditions to ``s_axis_cand_tready``. The unit layouts met these paths against the port budgets, which the longer wires of the whole die used up.
     - medium
     - The APB request is decoded in its setup phase into registers, ``s_axis_cand_tready`` is driven from a register with a skid register for a candidate taken as a bump's hold begins, the write address and data leave through register slices and the write response is registered as it arrives. The layout after these changes still missed setup by up to 115 ps on four kinds of port path: a compare of ``pwdata`` in the setup-phase decode, the enables of the read data, spectrum and candidate skid registers driven from a port valid, and the reference count flags of ``hvf_cfg`` after a release from ``m_axis_rec_tready``. The depth range is now checked on the registered write data, those payload registers are taken in every cycle or while empty, and the count flags of each outcome are formed from the registered count. The microarchitecture lists what lies between every port of the top and its register. The specification gives the new tready conditions, the second cycle after reset for the first candidate and one more cycle for an access whose setup phase fell in reset.
     - ``make pnr-whole``; ``make pnr-hvf_cfg``, ``make pnr-hvf_cand``, ``make pnr-hvf_ingest``; ``test-tb_hvf_cfg`` (access set up in reset), ``test-tb_hvf_cand`` (``a_tready_exact``), ``top-switch-intake``, ``top-reset``
   * - L23
     - A pointer snapshot of the intake up to 32 cycles late passed every test and assertion, because no test placed a candidate within a few cycles of its beam's first packet and the checker accepted any sampling edge from the fifth on.
     - low
     - The intake checker models the intake pipeline and its skid register and asserts the edge and the values of the snapshot, and a directed case offers a candidate at every edge within 20 of both bounds of a beam's start, with a one-beat first packet whose two bounds meet.
     - ``hvf_cand_chk`` (``a_snapshot_edge``, ``a_snapshot_pointers``); ``top-beam-start``
   * - L24
     - The ingest checker timed rows and write completions of an older generation against the 64-cycle bound of an invalid range. They add no range, so under bumps back to back with a held window of write responses the assertion fired with no fault.
     - low
     - Only rows and completions that add a range to their beam's current generation are timed, with the generation counted in the checker itself.
     - ``test-tb_hvf_ingest`` (bump-chain phase, completions waiting up to 327 cycles)
   * - L25
     - The full-traffic tables always declared the largest delay constant as ``C_MAX``, so no job was clipped under traffic, and the scoreboard timed a long packet's invalid range from its ``tlast`` and a gap's range from its sequence beat. A job dropped with GENERATION from the queue could take a burst of another job.
     - low
     - Half of the bank loads declare a smaller ``C_MAX``, and the scoreboard checks TABLE and the clipped delays through F exactly. Ranges are timed from the edges the specification gives, and a job dropped from the queue claims bursts only where a generation check could have dropped it after them.
     - ``top-traffic-NAME`` (figures ``clipped_jobs``, ``clipped_subbands``, ``clipped_exact`` per delay mode); ``top-traffic-scoreboard``
   * - L26
     - A record retired its bank reference in the cycle its last word was accepted, so ``m_axis_rec_tready`` reached the reference counts and the switch decision of ``hvf_cfg`` in one cycle, the smallest margin of the whole-top layout (+4.3 ps at WC).
     - low
     - A record retires its reference from a flop of ``hvf_out`` at the edge after its last word is accepted, and the specification and its same-cycle rule say so. The candidate's reference at intake is unchanged, as the bank isolation proof relies on it.
     - ``test-tb_hvf_out``, ``test-tb_hvf_cfg`` (a retirement one cycle after a switch decision leaves the switch refused); the full-traffic scoreboard checks every switch against the references held at its edge; ``make formal``; ``make pnr-whole`` (+71 ps at WC, from ``penable``)
   * - L27
     - The full-traffic scoreboard judged every candidate's admission against the pointers of its acceptance edge, while a candidate that waits behind a held one may begin its checks later, so a gap revealed during the wait gave an admission that the specification allows and the scoreboard would have rejected.
     - low
     - The testbench logs every change of ``s_axis_cand_tready``. A candidate whose tready returns later than the fourth edge is judged against the pointers of every edge up to that return.
     - ``top-intake-wait`` (admitted, where the acceptance edge allows only FUTURE); ``top-traffic-scoreboard`` (a legal late outcome passes, one outside the bounds fails)
   * - L28
     - In the whole-top layout with the tail, the write address slice missed setup at WC by 130 ps from ``m_axi_awready``. The ready drove the enables of every data register of the slice, and hold repair padded each branch of that fan-out against an 817 ps clock tree, so the setup path took three chains of buffers in a row.
     - medium
     - The register slice holds its two words in entries taken in turn. The ready of the port moves only the pointers and valid bits, and the behaviour at the ports is unchanged.
     - ``make pnr-whole``; the slice checker and every test that holds a slice (``test-tb_hvf_ingest``, ``test-tb_hvf_fetch``, ``test-tb_hvf_out``, every top-level case)
   * - L29
     - Bank 0 held its tables and the host wrote a static-mask word of bank 1 at a nonzero index. ``rst_n`` fell in the setup window of the edge at which the write reached the macro. The reset cleared the APB decode registers of the bank, index and write data and the engine state that selects them, and these reached the macro pins ahead of the write enable, which all eight table macros shared. The macro could take the write with bank 0, address 0 and data 0, so channels 0 to 31 of the bank in use became unmasked with no flag. Delay, log-frequency and gain writes had the same exposure. Static timing does not cover it, because ``rst_n`` is a false path, and zero-delay simulation clears the enable in the same instant.
     - high
     - The bank, index and write data registers of a table access and the engine's bank register have no reset, and the engine selects its bank, address and data by a copy of its state without a reset, so a reset lowers only macro enables. Each macro's write enable is raised only on the macro that the engine writes. The specification states that only the addressed part of a table can take a wrong value.
     - ``hvf_cfg_tbl_chk`` (``a_held_at_reset`` of ``hvf_cfg_tbl_hold_chk`` per table and bank, ``a_write_enabled``, ``a_write_after_accept``), which fires on the RTL before the change; ``test-tb_hvf_cfg`` (reset in every cycle of a read and a write of each table of each bank); ``make pnr-hvf_cfg``, ``make pnr-whole``, ``make gate-reset``

Delay interpolation
-------------------

The plan of the linear delay mode was reviewed before its design by a reviewer who had no part in it, with the requirements, the plan and the released specification. The phase figures of I1 were checked by a noise-free calculation.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - I1
     - The plan said that linear mode removes the dependence of the captured fluence on the fractional phase. It does not, because the rows are already integrated. A box pulse as wide as the window (on 1, f 64) keeps 0.625 of its fluence in linear mode against 0.75 in nearest mode, and a Gaussian of FWHM 2 rows in a window of 3 keeps 0.871 to 0.923 in both modes over a phase sweep. At low DM the fitted index moves by about 0.08 from the injected one in both modes, which a comparison with a fit of the block's own fluences cannot see.
     - high
     - The specification states what linear mode measures (a first-order fractional-delay filter with overlap weights, lower noise, the same phase spread and a lower capture for pulses that fill the window) and what it is for. No normalization by a pulse template is made.
     - ``top-phase-sweep`` (32 phases in both modes, every F against the model, the box against the stated formula, captured fluence reported); ``top-accuracy`` and ``top-accuracy-short`` report the fitted index against the injected one in both modes
   * - I2
     - The accuracy claim for an edge weight (within 0.498 of an input step) left out the delay table's resolution. A 24-bit constant with 20 fraction bits is within 2^-21 row per DM code, so at DM code 16,000 the table's delay is 0.0076 row from the true one.
     - medium
     - The claim is made against the table's delay, and the table's own limit of m x 2^-21 rows is stated beside it. The constants stay at 24 bits. The spectrometer model places pulses at the table's delays.
     - The fixed-point chapter (delay interpolation); ``top-phase-sweep`` and ``top-linear-dm``, whose pulses sit at the table's delays
   * - I3
     - P never reached a record, because the fluence vector is built in the fit unit from its subband store, which the plan left unchanged. P needs up to 94 bits and F 64, so three words per subband could not hold them.
     - medium
     - P travels with each subband through the log unit into the fit's store, and the vector carries five words per subband (seven since the arrival fields joined them) with the layout given in the specification.
     - ``top-linear-wrap``, ``top-linear-gap``, ``top-linear-race``, ``top-linear-dm`` and ``top-linear-onebeat-b2b`` with vectors on, every vector word against the model; ``test-tb_hvf_fit``, ``test-tb_hvf_out`` (vector length)

Per-subband arrival
-------------------

The plan of the per-subband arrival and the DM fit was reviewed before its design by a reviewer who had no part in it, with the requirements, the plan and the specification of the linear delay mode. The cases of A1 and A2 were worked out on noise-free box pulses.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - The plan flagged a subband when ``|tau| > W / 2``, which a noise-free pulse can never reach, because the centroid of positive signal inside the window lies within ``(W - 1) / 2`` of its middle. With W 8, a 2-row box half past the window's end gave tau 3.50 (f 0) or 3.25 (f 128) against a true 4.0 and was not flagged, a bias of 3 to 5 sigma at S/N 50, and a pulse wholly outside the window still gave 3.5. A rounded tau in the block and an exact one in the model could also disagree at the bound.
     - high
     - ARRIVAL when ``256 |T| > (256 W - 2 E) F``, decided exactly on the integers, with an edge margin E per window entry in a new per-bank table (about half the boxcar width, plus a row in linear mode).
     - ``top-arrival-cut`` (cut subbands flagged, centred ones not, the spectral count keeping the cut subbands and the DM count leaving them out); ARRIVAL compared exactly with the model in every full-traffic seed; ``test-tb_hvf_mask`` (subbands at the compare's bound and at the nearest reachable values on each side)
   * - A2
     - In linear mode the centroid is exact only over ``W - 1`` rows, because the window's edge rows carry the weights ``256 - f`` and ``f``. With W 2 and f 128, a 1-row box at the window's start gave tau -0.167 against -0.5, and with W 8 and f 128 a 2-row box at the end gave 2.786 against 3.0.
     - medium
     - The specification states the exact region ``[d + 1 - phi, d + W - phi)``, the linear-mode limit of ``(W - 2 - width) / 2`` rows on the offset, and flags every measured subband ARRIVAL for W 2 or less in linear mode. The spectrometer model keeps injected pulses a row clear of the window's edges in the accuracy runs.
     - ``top-arrival-w2`` and ``top-arrival-w1``; ``top-accuracy-linear`` and ``top-accuracy-survey``, with pulses a row clear of the edges
   * - A3
     - A DM fit run after the spectral fit on the same moment tree and divider would roughly double the fit's time per job (100 to 200 cycles). With 32-channel subbands, DM 0 and on 1, jobs reach the fit about every 110 cycles, so the job rate would drop by about 45% against a limit of 2%.
     - high
     - The DM fit has its own accumulators, fed in the same passes over the subband store as the spectral moments, and its own small solve and divider beside the spectral solve.
     - ``top-throughput-short-narrow`` and ``top-throughput-short-narrow-linear`` (the narrow build's shortest jobs in both modes, on 1 and on 3), ``top-throughput-16x32-linear``, and every throughput figure of the README against its value before the change; ``test-tb_hvf_fit`` (cycles per job)
   * - A4
     - In nearest mode a window starts at the channel's rounded delay, so the arrival carries the mean rounding residual, which grows with the delay constant. At DM code 1 with a largest constant of 0.4 every delay rounds to 0 and the offset read m + b. With 16 subbands of 32 channels the float64 pull rms was 1.57 at S/N 100, against 0.98 to 1.02 in linear mode.
     - medium
     - Nearest mode reports the arrivals with the bias stated and makes no DM fit (DM fields zero, DM_SINGULAR clear). The pull criterion applies to linear mode.
     - ``top-arrival-dm-low`` (DM codes 0 and 1 in both modes); the nearest-mode arrival bias is a figure of ``top-arrival-dm-sweep`` and of the accuracy runs
   * - A5
     - A tau bound of 2^-14 relative exceeds 2% of tau's standard deviation once the subband S/N passes about 330, because the standard deviation can be as small as ``|tau|`` over the S/N. At S/N 1,000 the propagated error of the offset was 19% of its error, while the weight format admits S/N up to about 1,500.
     - medium
     - tau within ``2^-18 |tau| + 2^-16`` rows, from a pipelined divider on normalized 24-bit operands with 28 quotient bits.
     - ``test-tb_hvf_log`` (tau and its weight against float64 at the largest S/N); the fixed-point chapter

Asymmetric windows
------------------

The plan of the scattering tail was reviewed before its design by a reviewer who had no part in it, with the requirements, the whole plan and the released specification and microarchitecture. The tail bounds, the widths at the widest build, the per-subband variance formulas, the reference point of the DM fit, the spans within the job's rows and the integrator's forwarding with different tails were worked through and held. No finding was high.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Every tail 0 and SCALE of subband 3 written as 0x10001, a float 1.0 rounded up. The tail of subband 3 is still 0, but the planned TABLE flag for a scale above 1.0 took subband 3 out of both fits, so a bank without tails changed the index, the count and the flags against the release before.
     - medium
     - A SCALE write above 1.0 is refused with ``pslverr`` and counted, so no job meets one, and no subband flag depends on SCALE.
     - ``test-tb_hvf_cfg`` (0x10001 and 0xFFFFFFFF refused and counted, 0x10000 taken); the full-traffic seeds draw scales up to exactly 1.0 and some refused writes
   * - S2
     - Nearest mode, ring depth 1,024, margin 16, on 16, pre 8, post 8, guard 4, tail 100 and every SCALE 0, largest delay 880. No subband reads a tail row, yet a row range built from the tail is 1,020 rows and the candidate is dropped TOO_LONG, where 920 rows would admit it. With a largest SCALE of 0.97 and a tail of 300 every job waited 9 rows longer than it needs.
     - medium
     - The row range takes ``X_max`` from the bank's largest SCALE over its active subbands, which the configuration unit forms before the bank can become active. The claim that a bank without tails gives the records of the release before is made for a tail of 0 or a SCALE table of zeros.
     - ``top-tail-admission`` (TOO_LONG and FUTURE caused by the tail alone), ``top-tail-scale`` (a bank whose scales are all below 1.0); ``test-tb_hvf_cand``, ``test-tb_hvf_cfg`` (SCALE_max over the active subbands only)
   * - S3
     - A run with every tail zero compared against the records of the release before would need the earlier RTL or its saved output as expected values, so the design would check itself.
     - medium
     - Every existing test runs with tails zero against the reference model, whose zero-tail path is the earlier formulas with no other change.
     - The directed cases other than the ``tail-*`` cases, the throughput cases other than ``throughput-tail``, and ``accuracy``, ``accuracy-linear`` and ``accuracy-survey`` run with every tail zero against the model, and the tailed stimulus of the last three runs as ``accuracy-tail``, ``accuracy-linear-tail`` and ``accuracy-survey-tail``. The full-traffic seeds draw one of four tail profiles for every bank load, of which only the profiles with every tail zero or every SCALE zero take the zero-tail path, so these seeds check that path beside tailed loads and not alone. The model's self-tests of the zero-tail path.
   * - S4
     - The plan had the fluence vector carry ``X_j`` so that a record could be read without its epoch's tables. The variance of F also needs W and N, and placing tau in time needs ``on``, which only the window entry holds, and the vector's first word is full.
     - medium
     - Records and the vector are unchanged. The specification states that the host keeps each epoch's window entries and SCALE table, as it already must for ``on``, N and E.
     - The record section of the specification; no test
   * - S5
     - The fit's cycles per job on the narrow build's mixed stream of four-subband jobs rose from 269 to 281 (4.5%) and on the wide build from 233 to 246 (5.6%) when the DM fit was added, where the plan of the arrival allowed 2%.
     - low
     - No change. The rise is one job in twenty, a running power law with two usable subbands, which the spectral fit ends at once and which now runs its DM fit in about 240 cycles, the work of any job that runs both fits. Every README throughput figure and every stream whose jobs run both fits is unchanged. The microarchitecture and the README state the figure.
     - ``test-tb_hvf_fit`` (cycles per job); the README's throughput figures

Fixed-point sizing is derived in the fixed-point chapter.
