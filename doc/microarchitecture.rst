Hoverfly-BSI microarchitecture
==============================

The block is ten units on one clock. Jobs flow through them in dispatch order and no unit reorders jobs. The widths below are the localparams of ``rtl/include/hvf_params.vh`` and the packed fields those of ``rtl/include/hvf_defs.vh``. Every unit has ``clk`` and ``rst_n``, the latter already synchronized in ``hvf_top``.

.. list-table::
   :header-rows: 1

   * - unit
     - prefix
     - takes
     - gives
   * - hvf_cfg
     - ``cfg_``
     - APB4, references, bump status
     - registers, bank parameters, table read data
   * - hvf_ingest
     - ``ing_``
     - spectrum stream
     - AXI writes, ring broadcast
   * - hvf_ring_view
     - ``rv_``
     - ring broadcast
     - a local copy of every beam's pointers and the invalid-range table
   * - hvf_cand
     - ``cnd_``
     - candidate stream, broadcast
     - jobs in priority order, drop records
   * - hvf_delay
     - ``dly_``
     - jobs, delay constants
     - spans, delay RAM reads, slot descriptors
   * - hvf_fetch
     - ``fch_``
     - spans, broadcast, mask credits
     - AXI reads, beats in issue order
   * - hvf_integ
     - ``int_``
     - beats, delays
     - final channel words, slot release
   * - hvf_mask
     - ``msk_``
     - final words, gains, masks, log-frequencies
     - subband results, mask credits
   * - hvf_log
     - ``log_``
     - subband results
     - log-domain subbands
   * - hvf_fit
     - ``fit_``
     - log-domain subbands
     - results, fluence vectors
   * - hvf_out
     - ``out_``
     - drop records, results, vectors, events
     - record stream, reference release, counters, ``irq``

Conventions
-----------

Valid/ready interfaces transfer when both are high, and valid and payload hold until the transfer. Interfaces marked valid-only have no ready and must be taken in the cycle they are offered. Table read ports have a fixed latency of ``HVF_TBL_LAT`` cycles from the cycle the address is presented. Event outputs (``*_evt``) are one-cycle pulses indexed by ``HVF_EVT_*``, one bit per counter. A job descriptor is the packed ``HVF_JOB_W``-bit bus of ``hvf_defs.vh``; its ``DROP`` field holds a drop reason once one is known, its ``REF`` bit tells whether the job holds a bank reference, and its ``DMODE`` bit is the delay mode of the job's bank, set at intake with the epoch.

Ports of the top
----------------

Every output of ``hvf_top`` is driven from a register or through at most a short decode of registers, and every input lands on a register or passes at most a short decode before one. A short decode is a gate or two, or the read select of a register slice. Apart from the reference path described at the end of this section, no compare, adder, priority tree, RAM enable or FIFO flag lies between a port and its register. The ports are constrained with inputs arriving at 40% of the period and outputs due 40% of the period before the edge, which leaves 60% of the period for the logic and the wires between a port and its register. The APB request is decoded in the setup phase into registers, so the access phase starts from registers, and ``s_axis_cand_tready`` is driven from a register.

The AXI address and write data channels and the record stream leave through ``hvf_skid`` register slices. A slice holds two words in entries that are written and read in turn, so its ready input moves only the read pointer, the two valid bits and the registered ready of its input side, and never the enables of a data register. Its outputs are the entry that the read pointer selects. The write data slice is fed from a two-word FIFO that it bypasses while empty, so a word read from the row buffer reaches ``m_axi_w*`` in the cycle after its read. The write response is registered as it arrives. The logic after that register drives the row completions and the write events without a further register, so a row completion reaches the pointer engine in the cycle after its last response. The count of outstanding bursts holds a registered response until the cycle after it arrives, and the limit of 64 is tested with that response subtracted.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - between the port and the register
   * - ``rst_n``
     - in
     - asserts at once, released through the two flops of ``hvf_reset_sync``
   * - ``s_axis_spec_tvalid``, ``_tdata``
     - in
     - flops taken in every cycle
   * - ``s_axis_spec_tlast``
     - in
     - AND with tvalid into a flop
   * - ``s_axis_spec_tready``
     - out
     - ``port_rdy``, a flop of ``hvf_reset_sync`` beside the last stage
   * - ``s_axis_cand_tvalid``, ``_tdata``
     - in
     - AND with the registered tready into the intake registers and the bank reference taken at intake
   * - ``s_axis_cand_tready``
     - out
     - flop
   * - ``m_axi_awaddr``, ``awlen``, ``awvalid``
     - out
     - flops of the address slice
   * - ``m_axi_awready``
     - in
     - enables of the address slice
   * - ``m_axi_wdata``, ``wvalid``
     - out
     - flops of the data slice
   * - ``m_axi_wlast``
     - out
     - AND of two flops of the data slice
   * - ``m_axi_wready``
     - in
     - enables of the data slice
   * - ``m_axi_bvalid``, ``bresp``
     - in
     - flops, bresp through an OR of its two bits
   * - ``m_axi_bid``
     - in
     - not used, as writes use one ID
   * - ``m_axi_bready``, ``m_axi_rready``
     - out
     - ``port_rdy``, a flop of ``hvf_reset_sync`` beside the last stage
   * - ``m_axi_araddr``, ``arlen``, ``arid``, ``arvalid``
     - out
     - flops of the address slice
   * - ``m_axi_arready``
     - in
     - enables of the address slice
   * - ``m_axi_rvalid``, ``rid``, ``rdata``, ``rresp``
     - in
     - flops taken in every cycle, and only bit 1 of rresp is kept
   * - ``m_axi_rlast``
     - in
     - not used, as a burst ends on the beat count of its own length
   * - other ``m_axi_aw*``, ``m_axi_ar*``, ``m_axi_wstrb``
     - out
     - constants
   * - ``m_axis_rec_tvalid``, ``_tdata``
     - out
     - flops of the record slice
   * - ``m_axis_rec_tlast``
     - out
     - AND of two flops of the record slice
   * - ``m_axis_rec_tready``
     - in
     - enables of the record slice, and AND with its flops into the record events and the reference release flop
   * - ``irq``
     - out
     - flop
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - decoded in the setup phase into registers
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - flops

One path is an exception. A candidate takes its bank reference in the cycle it is accepted (see Epochs and switching in the interface specification), so ``s_axis_cand_tvalid`` reaches the reference counts and the switch decision of hvf_cfg in the same cycle, through the AND that forms ``cnd_ref_take``. Registering it would move the intake rule by a cycle. To keep this path short, ``hvf_cfg_epoch`` forms the zero and one flags of each outcome (taken, released, neither) from the registered count, so the take only selects among flags and the count's own adder is not on its path. A record retires its reference from a flop of hvf_out at the edge after its last word is accepted, so ``m_axis_rec_tready`` ends at that flop and does not reach hvf_cfg. Payload registers behind a port (the candidate skid register, the spectrum beat, the read data) are taken in every cycle or while empty, so a valid from a port drives a flop or two and never the enables of a wide register.

Ring broadcast
--------------

hvf_ingest owns the ring pointers and the invalid-range table. It announces every change of a beam as one event carrying that beam's whole state after the change, at most one event per cycle. Consumers keep copies through ``hvf_ring_view``.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``ing_bc_valid``
     - 1
     - an event this cycle (valid-only)
   * - ``ing_bc_beam``
     - ``HVF_BEAM_W``
     - beam
   * - ``ing_bc_started``
     - 1
     - the beam is started
   * - ``ing_bc_issued``, ``ing_bc_committed``, ``ing_bc_oldest``, ``ing_bc_gen_start``
     - ``HVF_SEQ_W`` each
     - pointers after the change
   * - ``ing_bc_issued_slot``
     - ``HVF_DEPTH_W``
     - ring slot of ``issued``, ``(issued - gen_start) mod depth``
   * - ``ing_bc_gen``
     - ``HVF_GEN_W``
     - generation
   * - ``ing_bc_range_op``
     - ``HVF_RANGE_OP_W``
     - none, add or retire of one invalid-range entry
   * - ``ing_bc_range_idx``
     - ``HVF_RANGE_W``
     - entry index
   * - ``ing_bc_range_first``, ``ing_bc_range_last``
     - ``HVF_SEQ_W`` each
     - rows of the added entry (beam is ``ing_bc_beam``)
   * - ``ing_bc_range_clear``
     - 1
     - every invalid-range entry is retired with this event
   * - ``ing_bump_busy``
     - 1
     - a generation bump is being announced

The slot of a readable row r is ``issued_slot - (issued - r)``, plus the depth when negative. hvf_ingest presents the first AW of a row no earlier than the cycle after the event that advanced ``issued`` past it. A generation bump marks all 32 beams changed and holds ``ing_bump_busy`` until each has been announced. The announcement of the last beam also carries ``ing_bc_range_clear`` with no range operation, so the whole invalid-range table is emptied in one event as soon as every view holds the new generation. Tickets that wait in the pointer engine when the announcement ends are then taken ahead of write completions, and ``ing_bump_busy`` falls when none is left.

hvf_ring_view presents, for each of the 32 beams, ``rv_started``, ``rv_issued``, ``rv_committed``, ``rv_oldest``, ``rv_gen_start``, ``rv_issued_slot`` and ``rv_gen`` as flat buses (beam b in the b-th slice), and for each of the 32 range entries ``rv_range_valid``, ``rv_range_beam``, ``rv_range_first`` and ``rv_range_last``. Its outputs are registered and reflect every event up to the previous cycle.

hvf_cfg
-------

APB4 slave ports as at the top, plus:

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``cfg_enable``, ``cfg_ingest_en``, ``cfg_vector_en``
     - out
     - 1
     - CTRL fields
   * - ``cfg_ring_base``, ``cfg_beam_stride``
     - out
     - ``HVF_AXI_AW``
     - ring geometry registers
   * - ``cfg_ring_depth``
     - out
     - ``HVF_DEPTH_W``
     - RING_DEPTH
   * - ``cfg_margin``
     - out
     - 16
     - MARGIN
   * - ``cfg_age_tick``, ``cfg_timeout``
     - out
     - 32
     - AGE_TICK, TIMEOUT
   * - ``cfg_active_valid``, ``cfg_active_bank``
     - out
     - 1
     - the active bank
   * - ``cfg_bank_param``
     - out
     - ``2*HVF_BP_W``
     - both banks' parameter bundles, bank b in slice b
   * - ``cfg_bank_win``
     - out
     - ``2*HVF_WCODES*HVF_WENT_W``
     - both banks' window entries with their tails, bank b entry w in slice ``b*HVF_WCODES + w``
   * - ``cfg_bank_edge``
     - out
     - ``2*HVF_WCODES*HVF_EDGE_W``
     - both banks' edge margins, bank b entry w in slice ``b*HVF_WCODES + w``
   * - ``cfg_bank_ref``
     - out
     - ``2*HVF_SB_MAX*HVF_CONST_W``
     - both banks' REF_DELAY tables, bank b subband j in slice ``b*HVF_SB_MAX + j``
   * - ``cfg_bank_scale``
     - out
     - ``2*HVF_SB_MAX*HVF_SCALE_W``
     - both banks' SCALE tables, bank b subband j in slice ``b*HVF_SB_MAX + j``
   * - ``cfg_gen_bump``
     - out
     - 1
     - pulse: bump the ring generation, latching geometry and the active bank's layout this cycle
   * - ``cfg_intake_hold``
     - out
     - 1
     - admissions must wait (bump pending or announced)
   * - ``ing_bump_busy``
     - in
     - 1
     - from hvf_ingest
   * - ``cnd_ref_take``
     - in
     - 1
     - pulse: a candidate latched ``cfg_active_bank`` this cycle
   * - ``out_ref_release``, ``out_ref_bank``
     - in
     - 1, 1
     - pulse: a record referencing that bank retired, at the edge after its last word
   * - ``dly_const_rd_en``, ``dly_const_rd_bank``, ``dly_const_rd_addr``
     - in
     - 1, 1, ``HVF_CH_W-2``
     - delay constants of channels 4a to 4a+3
   * - ``cfg_const_rd_data``
     - out
     - ``4*HVF_CONST_W``
     - channel 4a + i in slice i
   * - ``msk_tbl_rd_en``, ``msk_tbl_rd_bank``, ``msk_tbl_rd_addr``, ``msk_tbl_rd_beam``
     - in
     - 1, 1, ``HVF_CH_W-3``, ``HVF_BEAM_W``
     - tables of channels 8a to 8a+7
   * - ``cfg_lf_rd_data``
     - out
     - ``8*HVF_LF_W``
     - log-frequencies, channel 8a + i in slice i
   * - ``cfg_mask_rd_data``
     - out
     - 8
     - static mask bits
   * - ``cfg_gain_rd_data``
     - out
     - ``HVF_GAIN_W``
     - gain of the beam's 64-channel group holding channel 8a
   * - ``cfg_ob_wr``, ``cfg_ob_rd``, ``cfg_ob_addr``, ``cfg_ob_wdata``
     - out
     - 1, 1, 7, 32
     - forwarded access to offsets 0x040 to 0x1FC (word address bits [8:2])
   * - ``out_ob_rdata``
     - in
     - 32
     - read data, the cycle after ``cfg_ob_rd``
   * - ``cfg_evt``
     - out
     - ``HVF_EVT_W``
     - APB_REFUSED, SWITCH_REFUSED, SWITCH_DONE, GEN_BUMP

The address, direction, write data and strobes are decoded in the setup phase into registers, and the access phase works from these registers only. No APB input reaches the tables, the bank registers or ``pslverr`` through logic, and the master must hold its setup values through the access as APB4 requires. An access is accepted or refused at the edge that ends its first access cycle, which is where a switch takes effect and where a refusal is decided against the bank references of that cycle. ``pready`` is high in the access cycle given below.

.. list-table::
   :header-rows: 1

   * - access
     - ``pready`` high in access cycle
   * - refused, own register, forwarded write, bank parameter, window entry, edge margin, tail, REF_DELAY or SCALE entry
     - 2
   * - delay, log-frequency or mask table
     - 3
   * - forwarded read, gain table
     - 4

An access whose setup phase falls in reset has no decode captured. It is decoded in its first access cycle and everything above happens one cycle later. Reset clears the bank registers, so a switch made this way is always refused.

The channel tables keep their contents over a reset. The registers that hold the bank, index and write data of a table access have no reset, and the table engine selects the bank, address and data of its macros by a copy of its state that has no reset either, so a reset that falls between two edges leaves them as they were until the next edge. A macro is written only in the engine's steps after the access is accepted, from registers that a reset only clears, and its write enable is raised only on the macro that the engine writes. The accept cycle only reads, because its decision holds terms that a reset raises. A reset can therefore lower a write enable but never raise one, and only the word that an interrupted write addresses can take a wrong value, when the reset falls within the setup time of its edge. The read ports of the delay and mask units can move their addresses as the reset clears their counters, on macros that are only read. The bound checker asserts that a reset leaves the address and data of every macro whose write enable is high unchanged until the next edge, and that no macro is written in the accept cycle.

The bank parameters, window entries, edge margins, tails, REF_DELAY and SCALE entries are flops in ``hvf_cfg_bank`` and leave the unit as they are held. A SCALE write above ``HVF_SCALE_ONE`` is refused in the access cycle from the registered write data, as the RING_DEPTH range is. The validity flag of each window entry is registered every cycle from the full 16-bit fields, so it is correct one cycle after a write of either the entry's on-pulse or its tail. An invalid entry leaves with ``on`` 0.

Each bank's SCALE_max is formed by ``hvf_cfg_smax``, one max tree of 64 leaves shared by both banks. A leaf is the bank's SCALE entry ANDed with its bit of a per-bank mask, which a SUBBANDS write sets to the subbands below the written value. The tree is registered after depths 4 and 2, and its root is written to the register of its bank at the third edge, so every stage holds at most two levels of 17-bit compare. Unused leaves are constant zero. The tree reads the bank of the last SUBBANDS or SCALE write and carries that bank with its stages.

.. list-table::
   :header-rows: 1

   * - edge after the write is accepted
     - SCALE_max tree
     - switch to the written bank
   * - 1
     - first cut holds the new table
     - none, the write is completing
   * - 2
     - second cut holds the new table
     - refused
   * - 3
     - bank's SCALE_max register holds the new value
     - accepted, the bank active from this edge

An APB master that keeps the protocol cannot have a switch take effect before the third edge, so the refusal at the second edge is seen only by a master that starts its setup phase while ``pready`` of the write is high. Every bank that is active or referenced therefore carries its settled SCALE_max (``a_scale_max_settled`` in simulation, and ``p_switch_settled``, ``p_tree_value`` and ``p_tree_hold`` in the formal proofs).

hvf_ingest
----------

Inputs: ``s_axis_spec_*``, ``cfg_ingest_en``, ``cfg_ring_base``, ``cfg_beam_stride``, ``cfg_ring_depth``, ``cfg_active_bank``, ``cfg_bank_param``, ``cfg_gen_bump``, and the AXI write response channel. Outputs: the AXI write address and data channels (``m_axi_aw*``, ``m_axi_w*``, ``m_axi_bready``), the ring broadcast, ``ing_bump_busy`` and ``ing_evt``.

hvf_cand
--------

Inputs: ``s_axis_cand_*``, ``cfg_enable``, ``cfg_active_valid``, ``cfg_active_bank``, ``cfg_bank_param``, ``cfg_bank_win``, ``cfg_ring_depth``, ``cfg_margin``, ``cfg_age_tick``, ``cfg_timeout``, ``cfg_intake_hold``, ``cfg_gen_bump`` and the ring broadcast. Outputs: ``cnd_ref_take``, ``cnd_evt`` and two valid/ready streams.

.. list-table::
   :header-rows: 1

   * - stream
     - payload
   * - ``cnd_job_valid``/``_ready``
     - ``cnd_job`` (``HVF_JOB_W``), a dispatched job with ``FIRST`` and ``LAST`` set, and ``cnd_job_stale``
   * - ``cnd_drop_valid``/``_ready``
     - ``cnd_drop_job`` (``HVF_JOB_W``), with ``DROP`` holding the reason

``hvf_cand_intake`` takes at most one candidate every fourth cycle and checks it in a pipeline of seven stages. A candidate that never waits is loaded into stage 1 at the edge that accepts it and is offered to admission after the sixth edge that follows. The bank is latched with the beat, and its parameters and window entry are read from ``cfg_bank_param`` and ``cfg_bank_win`` in stage 1.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - the candidate fields, the window entry and the validity of the entry
   * - 2
     - DISABLED and BAD_PARAM, the sums of the window lengths, and the registered ``TAIL`` and ``SCALE_max``
   * - 3
     - the three partial products of ``m * C_MAX`` and the product ``TAIL * SCALE_max`` (``HVF_WIN_W`` x ``HVF_SCALE_W`` bits)
   * - 4
     - D with the rounding of the bank's delay mode, and ``X_max`` added to the window sums
   * - 5
     - BAD_DM, and the offsets of ``last`` and of the whole row range from s
   * - 6
     - TOO_LONG, ``first`` and ``last``, and the snapshot of the beam's ring view
   * - 7
     - the generation, EXPIRED, FUTURE and readiness checks

``X_max`` is rounded up without an adder of its own. The integer part of the product is added to the window sums in stage 4, and the OR of its 16 fraction bits enters that addition as the carry. Every check that uses ``last`` therefore sees the tail: TOO_LONG, FUTURE, and readiness in the intake and in the queue. A window entry whose ``on + TAIL`` exceeds ``HVF_MAX_WINDOW`` reads from hvf_cfg with ``on`` at 0, so stage 2 gives it BAD_PARAM through the existing check of ``on``. The job descriptor carries the whole window entry, tail included, from ``cfg_bank_win`` at dispatch.

hvf_delay
---------

Inputs: the job stream from hvf_cand, ``ing_bc_valid``, ``ing_bc_beam`` and ``ing_bc_gen`` of the ring broadcast, ``cfg_bank_param``, ``cfg_bank_scale`` (``2*HVF_SB_MAX*HVF_SCALE_W``, SCALE of bank b and subband j in slice ``b * HVF_SB_MAX + j``), ``cfg_const_rd_data``, the delay RAM read port from hvf_integ, and ``int_slot_free``/``int_slot_free_id`` (pulse when a slot's job-end beat has left hvf_integ). Outputs: ``dly_const_rd_*``, ``dly_slot_job`` (``2*HVF_JOB_W``, the descriptor of each slot), ``dly_slot_stale`` (2, the stale mark of each slot), ``dly_rd_data`` and the span stream.

Every dispatched job carries a stale mark from the generation check at dispatch until its slot takes the next job. A broadcast of the job's beam with a generation other than the job's sets the mark, and only the next job clears it, so a generation that wraps back to the job's leaves the mark set. hvf_cand_dispatch starts no dispatch while ``cfg_intake_hold`` is high, and ``cfg_gen_bump`` marks a job at every stage of its pipeline, because the ring views keep a beam's old generation until the bump's announcement reaches that beam. Otherwise it compares the broadcast with the job from the cycle in which s3 samples the ring view. A change before the hand-over cycle drops the job at s4 as a generation failure, and a change in that cycle is passed on as ``cnd_job_stale``, which holds with the job. hvf_delay watches the job from the first cycle it is offered, while it waits for a slot, and then keeps one register per slot, which it presents as ``dly_slot_stale``. Each mark is registered, one cycle after its broadcast, like the ring views.

.. list-table::
   :header-rows: 1

   * - holder
     - from
     - until
   * - hvf_cand_dispatch (``disp_stale_s3``, ``disp_stale_s4``)
     - the ring view sample at s3
     - the hand-over cycle, as ``cnd_job_stale``
   * - hvf_delay (``wait_stale_q``)
     - the first cycle ``cnd_job_valid`` is high
     - the take
   * - hvf_delay (``slot_stale_q``)
     - the take
     - the take of the slot's next job

The delay RAM has two slots of ``HVF_GROUPS_MAX`` words of ``HVF_DWORD_W`` bits, word g holding the delays of channels 32g to 32g + 31 (channel 32g + i in slice i of ``HVF_DENTRY_W`` bits). An entry holds the whole rows ``i_k`` from bit ``HVF_DENT_ROWS_LSB`` and the fraction ``f_k`` from bit ``HVF_DENT_FRAC_LSB``, which is 0 in nearest mode. ``int_dly_rd_en``, ``int_dly_rd_slot`` and ``int_dly_rd_group`` (``HVF_GROUP_W``) give ``dly_rd_data`` one cycle later. A span is released only after every delay word of its subband is written.

.. list-table::
   :header-rows: 1

   * - span field
     - width
     - meaning
   * - ``dly_span_valid``/``_ready``
     - 1
     - handshake
   * - ``dly_span_slot``
     - 1
     - delay slot of the job
   * - ``dly_span_sb``
     - ``HVF_SB_W``
     - subband index
   * - ``dly_span_first``, ``dly_span_last``
     - ``HVF_ROWOFF_W`` each
     - span rows as signed offsets from the job's sequence number, the extra row of linear mode and the tail ``X_j`` included
   * - ``dly_span_flags``
     - ``HVF_FLAGS_W``
     - TABLE when a delay of the subband was clipped
   * - ``dly_span_tail``
     - ``HVF_WIN_W``
     - tail ``X_j`` of the subband
   * - ``dly_span_sb_last``
     - 1
     - last subband of the job
   * - ``dly_span_job``
     - ``HVF_JOB_W``
     - descriptor

The engine expands one job at a time. It reads four delay constants per cycle, one quad after another through every subband of the job, and multiplies each by the DM code in four stages after the table read. Each quad carries a tag with its subband, and the span of a subband is formed from the least and greatest delays of its quads.

.. list-table::
   :header-rows: 1

   * - cycle after the read of a quad
     - work
   * - 2
     - constants from the table
   * - 3 to 6
     - partial products, rounding and clipping of the four delays, and beside them the subband's SCALE, the product ``TAIL * SCALE_j`` (``HVF_WIN_W`` x ``HVF_SCALE_W`` bits) and ``X_j`` rounded up
   * - 7
     - least and greatest delay of the quad, and the word write at the end of each word
   * - 8
     - the span of the subband from its running least and greatest delays, and ``X_j`` added to the job's offset after the window
   * - 9
     - the span registered for its buffer
   * - 10
     - the span offered on ``dly_span_valid`` when the buffer was empty

The tail adds no cycle to the expansion, which keeps four channels per cycle. It stalls only at the last quad of a subband while four spans are in flight or waiting in the buffer. ``X_j`` is kept in the span buffer beside its span, so each span of a job leaves with the tail of its own subband. The SCALE table of a bank cannot change while a job references it.

hvf_fetch
---------

Inputs: the span stream, ``dly_slot_stale``, the ring broadcast with ``ing_bump_busy`` (the fetch latches the ring geometry while it is high), ``cfg_ring_base``, ``cfg_beam_stride``, ``cfg_ring_depth``, ``cfg_bank_param``, the AXI read data channel, and the mask credit return ``msk_credit_valid``/``msk_credit_words`` (``HVF_POOLCNT_W``). Outputs: the AXI read address channel, ``m_axi_rready``, ``fch_evt`` and the beat interface (valid-only).

.. list-table::
   :header-rows: 1

   * - beat field
     - width
     - meaning
   * - ``fch_bt_valid``
     - 1
     - a beat this cycle
   * - ``fch_bt_slot``
     - 1
     - delay slot of the job
   * - ``fch_bt_sb``
     - ``HVF_SB_W``
     - subband
   * - ``fch_bt_row``
     - ``HVF_ROWOFF_W``
     - row as a signed offset from the job's sequence number
   * - ``fch_bt_group``
     - ``HVF_SBGRP_W``
     - channel group within the subband
   * - ``fch_bt_chgroup``
     - ``HVF_GROUP_W``
     - channel group within the row (delay RAM word)
   * - ``fch_bt_first``, ``fch_bt_last``
     - 1, 1
     - first and last row of the subband's span
   * - ``fch_bt_sb_end``
     - 1
     - last beat of the subband
   * - ``fch_bt_token``
     - 1
     - a data-less beat standing for the whole subband (``first``, ``last`` and ``sb_end`` also set)
   * - ``fch_bt_flags``
     - ``HVF_FLAGS_W``
     - the subband's flags so far
   * - ``fch_bt_drop``
     - ``HVF_REASON_W``
     - GENERATION once the job is known to be dropped
   * - ``fch_bt_job_end``
     - 1
     - last beat of the job
   * - ``fch_bt_data``
     - ``HVF_BEAT_W``
     - channel ``32 * chgroup + i`` in byte i
   * - ``fch_bt_tail``
     - ``HVF_WIN_W``
     - tail ``X_j`` of the subband, the same on every beat of the subband and on its token

hvf_fetch_setup keeps a job table with one entry per delay slot (``fch_jt_beam``, ``fch_jt_seq``, ``fch_jt_gen`` and ``fch_jt_b32``), read by the issue and return checks. Every entry is zero after reset. A span writes the job's beam, sequence number, generation and channel groups per row into the entry of its slot in the cycle after it is accepted, so the entry shows them from the second cycle on, well before any burst of the span is issued.

The span's ``dly_span_tail`` is written in the same cycle into a tail table of ``HVF_SLOTS x HVF_SB_MAX`` entries (``fch_jt_sb_tail``, entry ``slot * HVF_SB_MAX + sb``), which is also zero after reset. The reorder buffer reads the entry of each beat's slot and subband in the cycle before the beat leaves and registers it as ``fch_bt_tail``. The tail is not carried through the span queue, the burst generator or the buffer entries, which keeps its cost to one table of flops and a read multiplexer. Both tables rely on the slot rule of hvf_delay. A slot takes its next job only after the job-end word of its current job has left hvf_integ, and no span of the next job can reach the fetch while a beat of the current one is still to be released. The fetch checker asserts this rule at the span input.

The fetch does not use the tail otherwise. A span with a tail is ``X_j`` rows longer and lies within the job's rows ``first`` to ``last`` like any other, so its rows are split into bursts, wrap at the end of the region and are checked for GAP, RACE and RDERR as the rows before them are. The row counts of the fetch are bounded by the ring depth, not by the window, and need no change.

The generation check at each burst issue (s9) and at each burst return (r3) also fails when ``dly_slot_stale`` of the burst's slot is set. Both stages sample the mark in the same cycle as the ring view's generation. The check before a subband's first burst (s4 of the setup) does not use the mark, because the issue check of that burst makes the same decision.

Beats of a subband come row by row, and within a row in group order. Every subband of every job passes: a subband that is not read, or every subband after a job is known to be dropped, passes as one token beat. A GAP found at the issue of a subband's first burst makes the subband a token too, and none of its bursts is issued, because the subband has not been read. A later burst that is not issued because of a GAP found at issue is still released as beats with zero data, so a subband is either one token or every row of its span. The fetch takes ``B/32`` credits before it releases the first beat of a subband's last row, and one credit before it releases a token. The mask returns them when pass two of the subband ends, so the credits bound both the words and the subbands held in the mask. The fetch never holds more than ``HVF_POOL_WORDS`` credits. A token's row is the span's first row, its group 0 and its channel group the subband's first.

hvf_integ
---------

Inputs: the beat interface with ``fch_bt_tail``, ``dly_rd_data`` and ``dly_slot_job``. Outputs: ``int_dly_rd_*``, ``int_slot_free``/``int_slot_free_id`` and the final word interface (valid-only).

The integrator is a pipeline of six stages that never stalls, so every final word leaves six cycles after the clock edge that samples the beat ending it. Stage 1 registers the beat and reads the delay RAM. The on-pulse width of the beat's subband, ``W = on + X_j``, is added from ``fch_bt_tail`` and the ``on`` of the slot's descriptor as the beat is registered, so the window offsets of stage 2 have no more terms than they had without the tail. This is safe because a slot's descriptor is loaded well before the first beat of its job. The ``tail`` field of the window entry itself is not read. Stage 2 forms the window offsets from W, so the bounds follow the tail of each beat and change at a subband boundary without a lost cycle, one-beat subbands at back-to-back rows included. Stage 3 compares each lane's delay with the row bounds and gives the on-pulse weight ``a_k(p)``, the moment weight ``t_k(p)`` (``HVF_TWT_W`` bits, signed) and the off-pulse select. The on-pulse rows are ``0 <= p < W + L``, the end weight of linear mode falls at p = W and the post-flank starts at ``W + L + guard``, while the pre-flank does not depend on the tail. The lag ``2p - W + 1`` is formed modulo ``2^(HVF_TWT_W - 8)`` from ``2 * row - W + 1`` of stage 2, which is exact because ``|t_k(p)| <= 256 * (W - 1)`` and W is at most ``HVF_MAX_WINDOW``. The two edge rows of linear mode share one multiply per lane, ``(f_k - 256) * (W - 1)`` at p = 0 and ``f_k * (W - 1)`` at p = W. No width of the state changes, and nothing is added to the read-modify-write of stage 5.

Stage 4 issues the state read and multiplies each sample by both weights, and stage 5 adds the registered products to the state word. The state word of a lane is ``{M, S_2, S_1, S_on}`` (``HVF_STATE_W`` bits) and the state RAM holds one word per channel group of a subband. A read misses the writes of the two beats ahead of it, so stage 5 takes the word from stage 6 or stage 7 when the group matches. The products are ready before the read-modify-write, so a one-beat subband at back-to-back rows keeps one beat per cycle and the loop adds one term per field. Under ``HVF_ASAP7_MACROS`` the state RAM is tiled from 32 x 46 register files, 76 of them in the default build.

.. list-table::
   :header-rows: 1

   * - final word field
     - width
     - meaning
   * - ``int_fw_valid``
     - 1
     - a word this cycle
   * - ``int_fw_data``
     - ``HVF_FWORD_W``
     - channel i of the group in slice i of ``HVF_FW_LANE_W`` bits, each ``{h, M, S_2, S_1, S_on}`` from the most significant end (``HVF_H_W``, ``HVF_MOM_W``, ``HVF_SQS_W``, ``HVF_OFS_W``, ``HVF_ONS_W``); ``S_on`` and the signed ``M`` have 8 fractional bits
   * - ``int_fw_sb``, ``int_fw_group``
     - ``HVF_SB_W``, ``HVF_SBGRP_W``
     - subband and group within it
   * - ``int_fw_sb_end``
     - 1
     - last word of the subband
   * - ``int_fw_token``
     - 1
     - the subband is a token (no data)
   * - ``int_fw_flags``, ``int_fw_drop``
     - ``HVF_FLAGS_W``, ``HVF_REASON_W``
     - OR of the flags of every beat of the subband so far, and the first drop reason seen in the job
   * - ``int_fw_job_end``
     - 1
     - last word of the job
   * - ``int_fw_job``
     - ``HVF_JOB_W``
     - descriptor
   * - ``int_fw_tail``
     - ``HVF_WIN_W``
     - tail ``X_j`` of the subband, from the beat that ends the word

hvf_mask
--------

Inputs: the final word interface with ``int_fw_tail``, ``cfg_bank_param``, ``cfg_bank_edge``, ``cfg_lf_rd_data``, ``cfg_mask_rd_data``, ``cfg_gain_rd_data``. Outputs: ``msk_tbl_rd_*``, ``msk_credit_valid``/``msk_credit_words`` (returned when pass two of a subband ends) and the subband stream.

The tail ``X_j`` of a subband arrives on ``int_fw_tail`` with each of its final words. The input register adds it to the job's ``on``, and the subband descriptor carries the sum ``W_j`` and the tail through both passes, so every per-subband use of W in this unit (``X_k``, the ARRIVAL compare and its one- and two-row rules) takes the subband's own width even while pass two of one subband overlaps pass one of the next.

.. list-table::
   :header-rows: 1

   * - subband field
     - width
     - meaning
   * - ``msk_sb_valid``/``_ready``
     - 1
     - handshake
   * - ``msk_sb_f``, ``msk_sb_q``, ``msk_sb_p``
     - ``HVF_F_W``, ``HVF_Q_W``, ``HVF_P_W``
     - F (signed, 8 fractional bits), Q and P
   * - ``msk_sb_t``
     - ``HVF_T_W``
     - T (signed, 8 fractional bits)
   * - ``msk_sb_x``
     - ``HVF_LF_W``
     - mean log-frequency
   * - ``msk_sb_count``
     - ``HVF_SBCH_W``
     - unmasked count n
   * - ``msk_sb_flags``, ``msk_sb_drop``
     - ``HVF_FLAGS_W``, ``HVF_REASON_W``
     - flags (MASKED and ARRIVAL added) and job drop reason
   * - ``msk_sb_idx``, ``msk_sb_last``
     - ``HVF_SB_W``, 1
     - subband index, last subband of the job
   * - ``msk_sb_job``
     - ``HVF_JOB_W``
     - descriptor
   * - ``msk_sb_tail``
     - ``HVF_WIN_W``
     - tail ``X_j`` of the subband, as received

Pass one reads a subband's words from the pool to find the median bin, and pass two reads them again, one row of 8 channels per cycle, to mask the channels and form the sums. T is formed beside F in pass two. The signed ``M`` of the unmasked channels is summed per row and per 64-channel gain group like ``S_on``, each group sum is multiplied by its gain, the products are accumulated over the subband and the total is multiplied by N. T therefore leaves pass two in the same cycle as F.

The edge margin E of the subband's window entry is selected from ``cfg_bank_edge`` by the job's bank and width code when pass two starts. It waits in a queue of four entries, with ``W_j`` and the delay mode, until the subband enters the divider that forms the mean log-frequency. The ARRIVAL compare (``hvf_mask_arrival``) has no valid and works on the payload that the divider holds. It forms ``256 W_j - 2 E`` and ``|T|`` in an input register, multiplies the margin term by F in three stages and compares the two sides in halves over two more, six register stages in all (``ARR_LAT``, the sum of the three counts). A subband with unmasked channels holds the divider for 12 cycles, so the flag is settled when its x leaves. Tokens and empty subbands leave after one cycle with an unsettled flag, which the output clears together with the flags that make a subband unmeasured. The bound checker asserts that the compare's inputs have held for six cycles whenever a subband with unmasked channels leaves the divider.

The divider takes a subband with unmasked channels every 12 cycles, which sets the rate of subbands of 32 channels. From 128 channels on, pass two sets it at one cycle a row plus one (33 cycles for 256 channels). The arrival uses three multipliers of its own (gain by group moment, N by subband moment, margin term by F) and adds no cycle to the subband path.

hvf_log
-------

Takes the subband stream and gives ``log_sb_*`` with the same fields (``log_sb_p``, ``log_sb_t`` and ``log_sb_tail`` included) plus ``log_sb_y`` (``HVF_Y_W``, 20 fractional bits), ``log_sb_wm`` (``HVF_WM_W``) and ``log_sb_we`` (``HVF_WE_W``), the arrival ``log_sb_tau`` (``HVF_TAU_W``, signed, 16 fractional bits), its weight ``log_sb_twm`` and ``log_sb_twe`` (``HVF_WM_W``, ``HVF_WE_W``) and its error ``log_sb_terr`` (``HVF_RES_W``, unsigned, 16 fractional bits), and NEG added to the flags. The log2 and exp2 cores are ``hvf_log2`` and ``hvf_exp2``, each fully pipelined. ``hvf_log2`` rounds one sum twice, to 16 fractional bits (``out_data``) for the weight and to 20 (``out_fine``) for y.

W in this unit is the subband's width ``W_j``, the job's ``on`` plus ``msk_sb_tail``, which is added before the input register and used for U, ``U_T``, A and the one-row rule. Every subband takes its own width, so a stream whose width changes at every subband still passes one subband per cycle.

The arrival is formed in ``hvf_log_arrival`` beside the weight, from the same input register. A subband carries an arrival when it is measured and ``W_j`` is two rows or more. Every other subband leaves with tau, ``w_tau`` and ``err_tau`` at zero. A subband whose only flag is ARRIVAL keeps its y and w, because the spectral fit still uses it. The weight of the arrival is formed in the log domain from logarithms with 20 fraction bits, in the steps below, counted in cycles after the input register.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 1
     - magnitude of T, ``W^2 - 1``, slice products ``W * Q_i`` and ``3 * P_i``
   * - 4
     - ``U_T``, summed from the slices as U is (both in ``hvf_log_slice_sum``, the low halves in one cycle and the high halves with their carry in the next)
   * - 5 to 9
     - log2 of F, N and N - 1 (cycle 5), of ``|T|`` and ``W^2 - 1`` (6), of ``U_T`` and U (9)
   * - 10
     - ``lA = log2 N + log2 (W^2 - 1) + log2 U_T - log2 6`` and ``lB = 2 log2 |T| - 2 log2 F - 1 + log2 U``
   * - 11
     - the larger of lA and lB, and ``-d = -|lA - lB|`` rounded to 16 fraction bits (lA alone when T = 0)
   * - 14
     - ``2^-d`` from ``hvf_exp2``
   * - 15
     - ``1 + 2^-d`` with 40 fraction bits
   * - 20
     - its log2, which completes ``log2 w_tau = log2 (N - 1) + 2 log2 F - log2 (A + B)``
   * - 21
     - the exponents ``log2 w_tau`` and ``-log2 w_tau / 2``, rounded to 16 fraction bits
   * - 24
     - ``w_tau`` and ``err_tau`` from two ``hvf_exp2`` instances
   * - 25
     - ``err_tau`` shifted to 16 fraction bits, rounded and saturated, and the results queued

``w_tau`` is held to the exponent's range by ``hvf_exp2``, as the spectral weight is. ``err_tau`` is taken from the logarithm before that hold and saturates at 2^32 - 1.

tau is divided in ``hvf_log_div`` in cycles 1 to 13 and waits for the weight. Both ``|T|`` and F are normalized to 24-bit mantissas after a leading-one detect, a restoring division gives 28 quotient bits at four per stage, and the quotient is shifted back by the difference of the exponents, rounded to nearest and saturated to a magnitude of 2^31 - 1 before the sign of T is applied. T = 0 gives tau = 0.

A subband is held for 27 cycles from acceptance to output when the sink is ready, against 15 before the arrival was added. The queues are 32 deep, so one subband per cycle still passes. The side fields (F, Q, P, T, x, n, flags, drop reason, index, last, the descriptor and the tail) are too wide for flops at that depth and are held in an ``hvf_fifo_ram``. The spectral results (y, w) and the arrival results each have a queue of flops. The output is valid when the arrival queue holds a word, since the arrival of a subband is always queued after its spectral results.

hvf_fit
-------

Takes ``log_sb_*``, ``cfg_bank_param``, ``cfg_bank_ref`` and ``cfg_vector_en``. Gives the result stream ``fit_res_valid``/``_ready`` with ``fit_res_job``, ``fit_res_index``, ``fit_res_err``, ``fit_res_curv``, ``fit_res_amp``, ``fit_res_chi2`` (``HVF_RES_W`` each), ``fit_res_count`` (7 bits), ``fit_res_flags``, ``fit_res_drop`` and ``fit_res_vec`` (a vector follows), the DM fit's ``fit_res_dm``, ``fit_res_dm_err``, ``fit_res_arr``, ``fit_res_arr_err`` (``HVF_RES_W`` each, the record's formats), ``fit_res_dm_chi2`` (``HVF_DMCHI_W``), ``fit_res_dm_count`` (7 bits) and ``fit_res_dm_singular``, and the vector stream ``fit_vec_valid``/``_ready`` with ``fit_vec_data`` (64 bits, the ``HVF_VEC_SB_WORDS`` words of each subband of the vector record) and ``fit_vec_last``. The subband store keeps F, Q, P, T, tau and the arrival error of every subband for the vector, and the tail ``X_j`` (``log_sb_tail``) for the DM fit. The fit has its own instances of the log2 and exp2 cores for the square root, so it never waits on hvf_log.

Each job is read from the subband store in three passes. The means pass forms the weighted sums of x and y, the moments pass the moments about the rounded means, and the residual pass the weighted squares of the residuals about the fitted curve. After each pass a solve runs a short program on a pipelined floating-point multiplier and adder and a restoring divider, and converts its results to fixed point for the next pass or for the record. The spectral fit reads the subbands whose flags are 0 apart from ARRIVAL.

Both solves are built on one sequencer, ``hvf_fit_engine``. It fetches one instruction a cycle from the program of its solve and issues in order, holding an instruction while a source or its destination is pending in the scoreboard or while the divider is busy. It contains the register file of 32 floating-point registers, the count of conversions and roots in flight, and the multiplier, adder, divider, the load and store conversions and the square root. A program ends when its end instruction is reached with nothing pending, or after a failed determinant check. Each solve (``hvf_fit_solve`` and ``hvf_fit_dm_solve``) keeps only its program, the constants and moment sums that its operands select, the fraction bits of each conversion, and its result fields. Operand codes 32 and above name the constants of the solve and never wait on the scoreboard. The float format, the instruction fields and the operation codes are the localparams of ``rtl/include/hvf_fit_isa.vh``, which the engine and both solves include.

In linear mode the DM fit is fed in the same three passes by its own accumulators (``hvf_fit_dm_moments``) and has its own solve (``hvf_fit_dm_solve``) with a second instance of the engine. It reads the subbands with no flag at all, with the arrival weight aligned once to the largest arrival exponent among them. The delay constant of subband j is taken from slice ``b * HVF_SB_MAX + j`` of ``cfg_bank_ref`` for the job's bank b, in the cycle of the store read.

The DM fit uses ``tau' = tau + X_j / 2`` in place of tau. ``X_j / 2`` is added, as ``X_j`` shifted left by 15 bits, in the same sum that centres the arrival on its mean, so it adds no stage, and it is exact in the 16 fractional bits of tau. The spectral fit and the fluence vector keep tau.

.. list-table::
   :header-rows: 1

   * - pass
     - DM sums
     - DM solve
   * - means
     - ``w``, ``w r``, ``w tau'``
     - means of r and tau', rounded to 20 and 16 fractional bits
   * - moments
     - ``w``, ``w dr``, ``w dr^2``, ``w dt``, ``w dr dt`` with ``dr`` and ``dt`` taken about the rounded means
     - determinant checks, slope b, centred intercept, both variances, arrival offset ``on / 2 + a``
   * - residual
     - ``w (dt - a_c - b dr)^2``
     - DM chi-square

The state machine, the sequencers of both solves and the job's few-subband and delay-mode flags are reset. The other job values are loaded at each job start and leave the unit only in a result or a vector word, so they have no reset.

Both solves start together when a pass has drained, and the next pass starts when both have finished. A fit that has too few subbands at the start of the job, or whose determinant check fails, drops out, and the passes continue while the other fit still runs. A job in which neither fit has enough subbands goes to its result without a pass. The spectral results do not depend on the DM fit, and for subbands without ARRIVAL they are bit for bit those of the fit before the DM fit was added.

The DM solve issues both square roots as soon as its divider returns and finishes the slope, the intercept and the arrival offset while they are in flight. It takes 110 cycles after the moments pass, against 118 for the spectral solve of the power law and 210 for the running power law, and both solves take 50 cycles after the means pass and 14 after the residual pass. A job in which both fits run therefore takes exactly the cycles it took before. A job whose spectral fit has too few subbands while its DM fit has two or more now runs the three passes (about 240 cycles with four subbands), where it used to end at once.

The cycles per job below are measured by ``tb_hvf_fit`` on 20 back-to-back jobs in linear mode (seed 1). The mixed four-subband stream has the flags of the random test, and the clean one has every subband in both fits. Every figure of the last column is unchanged with the shared engine, and the cycles of a job do not depend on its tails.

.. list-table::
   :header-rows: 1

   * - build
     - job
     - before the DM fit
     - with the DM fit
   * - default
     - 16 subbands
     - 327
     - 327
   * - default
     - 4 subbands, mixed
     - 283
     - 283
   * - default
     - 4 subbands, clean
     - 296
     - 296
   * - narrow
     - 32 subbands
     - 394
     - 394
   * - narrow
     - 4 subbands, mixed
     - 269
     - 281
   * - narrow
     - 4 subbands, clean
     - 296
     - 296
   * - wide
     - 8 subbands
     - 313
     - 313
   * - wide
     - 4 subbands, mixed
     - 233
     - 246
   * - wide
     - 4 subbands, clean
     - 301
     - 301
   * - 64 subbands
     - 64 subbands
     - 466
     - 466
   * - 64 subbands
     - 4 subbands, mixed
     - 291
     - 291
   * - 64 subbands
     - 4 subbands, clean
     - 281
     - 281

The rise in the mixed streams of the narrow and wide builds is one job in twenty whose running power law had only two usable subbands, and which now runs its DM fit.

hvf_out
-------

Takes the drop stream from hvf_cand, the result and vector streams from hvf_fit, every unit's ``*_evt`` and the forwarded register access. Gives ``m_axis_rec_*``, ``out_ref_release``/``out_ref_bank``, ``out_ob_rdata`` and ``irq``.

The ``HVF_RES_WORDS`` words of a result are formed from the ``fit_res_*`` fields when the result is granted. ``out_ref_release`` and ``out_ref_bank`` are flops loaded at every edge from the record slice, so a reference retires at the edge after the last word of its record is accepted. The record events and the retirement that feeds the RECORDS count are registered at the acceptance edge as well, so the counters and the coalescing count move at the edge at which the reference retires, as before the release was registered. The words of a vector are passed on as ``fit_vec_data`` gives them and are not counted, so ``fit_vec_last`` alone ends the vector record.
