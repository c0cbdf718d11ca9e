Formal proofs
=============

Two units carry formal proofs at a reduced build: the bank isolation of
hvf_cfg with the SCALE_max tree of its banks, and the retention check of the
fetch reorder buffer. Each proof is a
SymbiYosys job in ``dv/formal`` that reads the unit's RTL and a checker from
``dv/checkers`` with ``FORMAL`` defined. Under ``FORMAL`` the checker states
its properties as immediate assertions and constrains the unit's inputs with
assumptions. Without ``FORMAL`` the same checker states the same properties as
concurrent assertions, and these run in the simulator against the unit's own
testbench. Table RAMs and the reorder buffer's data RAM are cut points, so
their read data is free in the proofs.

Running
-------

``make formal`` runs every ``dv/formal/*.sby`` and every simulator run
``dv/formal/*.f``, and fails if a proof fails, is undecided or cannot run.
Results go to ``build/formal``. ``make formal-faults`` places each fault of
``dv/formal/faults.txt`` in its own copy of the sources and passes only if
every faulted proof fails on the property the fault is aimed at.

Results
-------

Every proof uses the build ``HVF_CHANNELS=1024``, ``HVF_SUBBANDS=4`` and
``HVF_MAX_WINDOW=32``. The beam count, sequence width (32 bits), read data
width (256 bits), 32 reorder-buffer entries and four read IDs are fixed by
the design and are not reduced. Run times are for one core.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - engine
     - depth
     - result
     - run time
   * - ``p_refs_match``: each bank's reference count equals its intakes less its releases
     - hvf_cfg
     - abc pdr
     - unbounded
     - proved
     - 6 s for the seven hvf_cfg properties
   * - ``p_table_closed``: no table RAM access, read or write, from APB reaches a bank that is active or holds a reference
     - hvf_cfg
     - abc pdr
     - unbounded
     - proved
     -
   * - ``p_register_closed``: the same for bank parameter and window registers
     - hvf_cfg
     - abc pdr
     - unbounded
     - proved
     -
   * - ``p_switch_only``: the active bank changes only after a switch request to a written, consistent bank with no bump in progress
     - hvf_cfg
     - abc pdr
     - unbounded
     - proved
     -
   * - ``p_switch_to_free``: a bank becomes active only with no reference
     - hvf_cfg
     - abc pdr
     - unbounded
     - proved
     -
   * - ``p_done_bound``: SWITCH_DONE within 8 cycles of the later of the switch and the old bank's last retirement
     - hvf_cfg
     - abc pdr
     - unbounded
     - proved
     -
   * - ``p_switch_settled``: no bank becomes active within three edges of an accepted SUBBANDS or SCALE write to it
     - hvf_cfg
     - abc pdr
     - unbounded
     - proved
     -
   * - ``p_tree_value``: the SCALE_max written at an edge is the largest enabled scale of the bank the tree read three edges before
     - hvf_cfg_smax
     - smtbmc bitwuzla
     - induction, 5 cycles
     - proved
     - 1 s for the two hvf_cfg_smax properties
   * - ``p_tree_hold``: the SCALE_max of the other bank holds
     - hvf_cfg_smax
     - smtbmc bitwuzla
     - induction, 5 cycles
     - proved
     -
   * - ``p_release_after_check``: no beat of a burst is released before its last beat is accepted and checked
     - hvf_fetch_rob
     - smtbmc bitwuzla
     - 11 cycles
     - no failure within the bound
     - 67 s for the three hvf_fetch_rob properties
   * - ``p_release_order``: a burst's first beat is released after every beat allocated before it, with its own slot, subband, row and group
     - hvf_fetch_rob
     - smtbmc bitwuzla
     - 11 cycles
     - no failure within the bound
     -
   * - ``p_clean_passed``: a beat released without GAP, RACE or GENERATION belongs to a burst allocated without GAP or drop whose last beat passed the retention rule
     - hvf_fetch_rob
     - smtbmc bitwuzla
     - 11 cycles
     - no failure within the bound
     -

The retention rule of ``p_clean_passed`` is the one of "Reading the ring" in
the specification, computed in the checker from the ring view of the cycle
after the last beat: the job's generation is current and the beam started,
``issued - r`` is at most ``RING_DEPTH`` and ``r`` is not older than oldest
valid for the oldest row, and the newest row is older than issued.

Each property failed in a copy of the RTL with the fault of
``dv/formal/faults.txt`` aimed at it. The step is the first cycle of the
counterexample.

.. list-table::
   :header-rows: 1

   * - property
     - fault
     - failed at
   * - ``p_refs_match``
     - intake counted with no bank active
     - step 2
   * - ``p_table_closed``
     - table engine follows the live APB bank bit after its first cycle
     - step 12
   * - ``p_register_closed``
     - bank busy check applied to tables only
     - step 13
   * - ``p_switch_only``
     - switch accepted to an inconsistent bank
     - step 5
   * - ``p_switch_to_free``
     - switch accepted to a referenced bank
     - step 22
   * - ``p_done_bound``
     - switch leaves no switch-done pending
     - step 16
   * - ``p_switch_settled``
     - switch accepted while the SCALE_max tree settles
     - step 9
   * - ``p_tree_value``
     - leaves not masked by SUBBANDS
     - step 4
   * - ``p_tree_hold``
     - root written to both banks
     - step 4
   * - ``p_release_after_check``
     - data entries released without waiting for their return
     - step 5
   * - ``p_release_order``
     - release takes the row of the previous beat instead of the entry's first row
     - step 10
   * - ``p_clean_passed``
     - no oldest-valid test at the last beat
     - step 10

Environment
-----------

In every proof reset is asserted in the first cycle only.

In the hvf_cfg proof the APB inputs are free, also against the APB protocol,
as are ``ing_bump_busy`` and the candidate intake. A free master can request a
switch two edges after a SUBBANDS or SCALE write, one edge earlier than the
protocol allows, so the proof covers the refusal of that switch. A release is
made only on a bank whose shadow count is not zero, an intake never overflows
the count, and the delay and mask read ports read only banks that still hold a
reference after the releases of the cycle. The release is otherwise free, so
the proof holds for any cycle at which hvf_out retires a record's reference,
the edge after its last word included.

In the hvf_cfg_smax proof the selected bank, both SCALE tables and both
subband masks are free in every cycle. Together with ``p_switch_settled``, and
with the bank isolation that keeps the tables of an active bank still, the two
tree properties give the rule of the specification that a bank carries its
settled SCALE_max from the first cycle it is active. The simulator checks that
rule directly with ``a_scale_max_settled`` of ``hvf_cfg_chk``.

In the reorder-buffer proof the allocation, read data and mask credit inputs
are free within these rules: allocation only while ``fch_rob_room`` is high,
lengths of 1 to 8 beats, data bursts on read IDs in turn, read data only on
an ID with a burst outstanding, and channel groups below the subband's group
count, with SB_CHANNELS at most 1,024. The job table and ring depth hold
still, and the slots' stale marks are free, since a mark can only add drops.
Even beams share one free set of ring-view pointers and odd beams another.
For the watched burst's beam, the generation only increments and never
returns to the job's once left, the beam is started while the job's
generation is current, and within one generation of a started beam issued
moves by at most one row a cycle, oldest valid never moves back and stays
within a depth behind issued. The checks at issue are taken as a contract: a
burst allocated without GAP or drop, in the job's current generation, ends on
a row older than issued.

Not covered
-----------

The bound of 32 outstanding bursts is not proved. The pdr engine had not
converged after 3 minutes, and a bounded run needs more than 34 cycles to fill
the buffer. It is checked in simulation by ``a_outstanding``.

The checks at issue in hvf_fetch_issue and the ring view's copy of the
broadcast are not proved; the reorder-buffer proof assumes the first and
takes the second as free inputs. The retention proof is bounded at 11 cycles,
which lets only bursts allocated in the first cycles after reset reach
release. A depth of 12 took 5 minutes. Beam selection is covered only between
even and odd beams. Reset in mid-traffic, the generation bump sequencing and
the table contents are outside both proofs.
