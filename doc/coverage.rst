Coverage
========

Line and branch coverage of the RTL is measured in Verilator. Every unit test,
every top-level test and every short full-traffic seed of the default build is
built with ``--coverage-line --coverage-user``, run once, and writes its own
coverage data file. The files of the tests that pass are merged with
``verilator_coverage --write``, and the merged data is reported for the files
under ``rtl`` alone, so testbench, checker and model code never count. The
target is 90% of the lines and 90% of the branches, with every exclusion
listed below with its reason, and every cover point of the test plan hit.

Running coverage
----------------

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make coverage``
     - the unit tests that set no build size, the top-level tests of build
       ``hvf`` without random initial state, and the full-traffic seeds
       ``traffic-mixed``, ``traffic-reset``, ``traffic-reset-b``,
       ``traffic-stall`` and ``traffic-bump``
   * - ``make coverage COVERAGE_ALL=1``
     - every unit test, top-level test and short full-traffic seed that
       ``make test`` runs, including the narrow, wide and
       random-initial-state builds (``traffic-narrow`` and ``traffic-wide``
       among them)

Results go to ``build/coverage``. The report is ``build/coverage/report.txt``
and the annotated sources are in ``build/coverage/report/annotated``, where
a line whose count is zero is marked with ``%000000``. The target ends with
the usual summary, which lists every test and the check named ``coverage``.
The figures ``coverage_line`` and ``coverage_branch`` give the totals in
percent, ``coverage_line_<unit>`` and ``coverage_branch_<unit>`` the figures of
one folder of ``rtl``, and ``coverage_plan_points_hit`` the number of test
plan cover points hit.

The coverage check fails when either total is below 90%, when a figure
cannot be computed (no test passed, a data file is missing, or a line of
the data cannot be parsed), when an exclusion has no reason or matches no
coverage point, or when a test plan cover point is not hit. A test that
fails fails the target, and its data is left out of the merge.

Unit tests are compiled without optimization, because their run takes well
under a second and their build is most of the time. The top-level testbench
and the full-traffic testbench are each compiled once per build, with the test
plan cover points bound in, and the Verilator object folders are removed once
each model is linked. The full-traffic seeds are started first because they
are the longest runs.

A full-traffic seed is generated and judged by the scoreboard as in
the simulator, with the case seed. The memory model draws its latencies,
stalls and error responses from the simulator's own random numbers, so a
seed meets a different memory schedule in Verilator than in the simulator and
the two runs are checked independently. ``make top-traffic-<name>
TOP_SIM=verilator`` runs one seed in Verilator without coverage.

Counting
--------

Verilator places a line point on each block of statements, a branch point
on each arm of an ``if`` and of a ``?:`` operator, and a line point on each
case item and on each arm of an ``if``, ``else if`` chain. The report counts
as follows.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted
   * - lines
     - every source line that a line or branch point spans; a line is hit
       when any point that spans it has a nonzero count
   * - branches
     - every ``if``, ``else if`` and ``else`` arm, every arm of a ``?:``
       operator, and every case item, ``default`` included
   * - units
     - the folder of ``rtl`` that holds the file (``rtl/top`` has only
       instances and continuous assignments, so it has no points)

A point counts once over all instances, parameter sets and tests, so a
branch of ``hvf_fifo`` is hit when any FIFO in any test takes it. Continuous
assignments carry no points in Verilator and are covered by the tests and
checkers alone.

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line, as
``FILE:LINE`` or ``FILE:FIRST-LAST`` followed by the reason. An excluded
line is counted neither as a line nor for the branches that start on it. A
suffix such as ``:if`` limits the branches removed to that arm, so the other
arm of the same statement still counts. The report lists every exclusion
with the number of lines and branches it removes, and notes one whose
points were hit in the run.

.. list-table::
   :header-rows: 1

   * - Lines
     - Reason
   * - ``rtl/include/hvf_ram_macros.vh`` 6-94
     - constant functions of both RAM wrappers that choose the macro tiling
       run at elaboration only
   * - ``rtl/fit/hvf_fit.v`` 465
     - default of the state machine, the state register is loaded with the
       eight named states only
   * - ``rtl/fit/hvf_fit_solve.v`` 354-359
     - the solve program names these constants as operand b only
   * - ``rtl/fit/hvf_fit_solve.v`` 363
     - the solve program names the constant one as operand a only
   * - ``rtl/fit/hvf_fit_solve.v`` 381
     - default of the program select, all four codes are listed
   * - ``rtl/log/hvf_exp2_rom.v`` 171-174
     - default of the table, all 32 segment indices are listed
   * - ``rtl/log/hvf_log2_rom.v`` 171-174
     - default of the table, all 32 segment indices are listed
   * - ``rtl/mask/hvf_mask_div.v`` 119 and 151
     - defaults of the state machine, the state register is loaded with the
       five named states only
   * - ``rtl/log/hvf_exp2.v`` 135-137, ``if`` arm
     - the rounding carry, which the table cannot produce. The mantissa
       depends on the 16 fraction bits alone, and ``tb_hvf_exp2`` sends
       every fraction without one rounding up to 2.0.
   * - ``rtl/mask/hvf_mask_pass1.v`` 282, ``if`` arm
     - the upper clamp of the histogram bin, which cannot act. The leading
       one of a variance is at most bit 37 in every shipped build, so the
       raw bin is at most 63.

Measured figures
----------------

The figures below are from one run of ``make coverage`` on a loaded build
machine, with the RTL whose ports are registered. It merged 73 tests: the
unit tests, the top-level tests (``intake-backlog`` and ``intake-stall``
among them) and the full-traffic seeds ``traffic-mixed``, ``traffic-reset``,
``traffic-reset-b``, ``traffic-stall`` and ``traffic-bump`` of the default
build, with the delay mode drawn per bank load. The narrow, wide and
random-initial-state tests (``COVERAGE_ALL=1``) were not part of this run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Hit
     - Branches
     - Hit
   * - ``cand``
     - 430
     - 100.0%
     - 147
     - 100.0%
   * - ``cfg``
     - 441
     - 99.3%
     - 180
     - 99.4%
   * - ``common``
     - 129
     - 100.0%
     - 68
     - 100.0%
   * - ``delay``
     - 163
     - 100.0%
     - 65
     - 100.0%
   * - ``fetch``
     - 495
     - 100.0%
     - 158
     - 100.0%
   * - ``fit``
     - 647
     - 99.8%
     - 389
     - 99.2%
   * - ``ingest``
     - 643
     - 100.0%
     - 272
     - 99.6%
   * - ``integ``
     - 128
     - 100.0%
     - 45
     - 100.0%
   * - ``log``
     - 398
     - 100.0%
     - 87
     - 100.0%
   * - ``mask``
     - 423
     - 100.0%
     - 136
     - 100.0%
   * - ``out``
     - 185
     - 100.0%
     - 84
     - 98.8%
   * - **total**
     - 4082
     - 99.9%
     - 1631
     - 99.6%

The points that no test reaches are listed below. Each can be reached in
the hardware and is left in the count.

.. list-table::
   :header-rows: 1

   * - Lines
     - Missed
     - Why no test reaches it
   * - ``rtl/cfg/hvf_cfg_epoch.v`` 222-224
     - the time-out of an armed generation bump
     - ingest must stay silent for the whole arming time after a switch
       that changes the layout
   * - ``rtl/fit/hvf_fit_fpdiv.v`` 97, ``?:``
     - a zero operand of the divider
     - no test drives a zero moment into a division
   * - ``rtl/fit/hvf_fit_moments.v`` 159-160, ``?:``
     - the clamps of the residual
     - the residual must leave its range, which the fitted test spectra
       never do
   * - ``rtl/ingest/hvf_ingest_ring.v`` 450, ``?:``
     - a completion that takes its successor from the link written in the
       cycle before
     - needs a completion to meet the link write of the same row
   * - ``rtl/out/hvf_out_regs.v`` 125, ``?:``
     - saturation of the interrupt timer
     - the 32-bit timer saturates after 2^32 cycles

Test plan cover points
----------------------

The corner cases of the test plan are checked by cover properties in
``dv/coverage``, bound into the RTL of the top-level model. Their labels are
listed in ``dv/coverage/plan.txt``. The report gives the count of each point
over all tests and the tests whose own data hit it, so a corner case is
credited to a test only when the test reached it.

.. list-table::
   :header-rows: 1

   * - Corner case
     - Cover property
     - Condition
   * - a dispersed track crossing the ring wrap
     - ``c_plan_wrap`` in ``hvf_fetch_issue``
     - a read burst is issued from the last block of the ring region while
       more bursts of the same subband span follow, so the next burst starts
       at the first block
   * - DM zero
     - ``c_plan_dm_zero`` in ``hvf_top``
     - a job with DM code 0 leaves the candidate unit
   * - maximum DM
     - ``c_plan_dm_max_admitted`` in ``hvf_cand_intake``
     - a candidate with a nonzero DM code passes the length check at stage
       5 while the next code, with ``D`` computed from the specification's
       formula, would not
   * - maximum DM
     - ``c_plan_dm_code_max`` in ``hvf_top``
     - a candidate with DM code 65,535 is accepted at the candidate port
   * - one-beat subbands at back-to-back rows
     - ``c_plan_onebeat_b2b`` in ``hvf_integ``
     - the state read of a beat is forwarded from the write of the beat one
       cycle ahead, which only a one-beat subband in consecutive rows causes
   * - a switch request while both banks are referenced
     - ``c_plan_switch_both_refs`` in ``hvf_cfg_epoch``
     - a switch request arrives while both reference counts are nonzero
   * - a gap inside the burst window
     - ``c_plan_gap`` in ``hvf_fetch_setup``
     - the rows of a subband span overlap an invalid range of the ring
   * - the intake backed up to its first stage
     - ``c_plan_intake_full`` in ``hvf_cand_intake``
     - all seven stages of the intake pipeline hold a candidate and stage 1
       cannot move

A corner case is credited to a test in the table below only when that
test's own coverage data shows the cover property hit.

.. list-table::
   :header-rows: 1

   * - Corner case
     - Cover property
     - Count
     - Tests that hit it
   * - a dispersed track crossing the ring wrap
     - ``c_plan_wrap``
     - 2072
     - four traffic seeds and five top-level tests, among them
       ``top-traffic-mixed``, ``top-linear-wrap`` and ``top-wrap``
   * - DM zero
     - ``c_plan_dm_zero``
     - 1386
     - 33 tests, among them ``top-traffic-bump``, ``top-basic`` and
       ``top-backpressure``
   * - maximum DM, largest code admitted
     - ``c_plan_dm_max_admitted``
     - 82
     - the five traffic seeds, ``top-dm-large``, ``top-linear-dm``,
       ``top-throughput-16x32`` and ``top-wrap-dm-edge``
   * - maximum DM, code 65,535
     - ``c_plan_dm_code_max``
     - 144
     - the five traffic seeds, ``top-dm-large`` and ``top-linear-dm``
   * - one-beat subbands at back-to-back rows
     - ``c_plan_onebeat_b2b``
     - 285935
     - 38 tests, among them ``top-traffic-mixed``, ``top-basic`` and
       ``top-bad-input``
   * - a switch request while both banks are referenced
     - ``c_plan_switch_both_refs``
     - 46
     - the five traffic seeds, ``top-switch-intake`` and ``top-switch``
   * - a gap inside the burst window
     - ``c_plan_gap``
     - 5536
     - the five traffic seeds, ``top-bad-input``, ``top-corrupt-seq``,
       ``top-gap``, ``top-linear-gap``, ``top-range-retire`` and
       ``top-rowbuf-place``
   * - the intake backed up to its first stage
     - ``c_plan_intake_full``
     - 2644
     - ``top-intake-backlog``

The report also lists the cover properties of the checkers in
``dv/checkers`` with their counts. They are not part of the test plan and do
not fail the target. In the run above one was not hit, ``c_switch_with_take``
in ``hvf_cfg_chk``.
