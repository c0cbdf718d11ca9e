Verification
============

The block is verified by self-checking testbenches at two levels. Unit tests
in ``dv/unit/<unit>`` drive one unit, and top-level tests in ``dv/top`` drive
``hvf_top``. Every test runs in the simulator and in Verilator, which also
measures coverage. Protocol and invariant assertions sit in checkers under
``dv/checkers``, which are bound to the RTL and are active in every test.

Running the tests
-----------------

The make targets below are run from the repository root. Results go to
``build`` unless ``BUILD`` names another folder.

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make test``
     - every unit and top-level test in the simulator
   * - ``make test-NAME``
     - one test in the simulator
   * - ``make test-verilator``
     - every test in Verilator
   * - ``make test-verilator-NAME``
     - one test in Verilator
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each build
   * - ``make elab``
     - synthesis lint of each build
   * - ``make ci``
     - ``lint``, ``test``, ``elab``, ``formal``, ``mutants`` and ``coverage``
   * - ``make model``
     - the protocol models in ``dv/protocol``

Tests run in parallel, as many at a time as ``nproc`` reports unless
``JOBS`` is set. ``SEED`` sets the seed of every test (default 1).
``RANDOM_INIT=1`` starts every register and memory from a random value
instead of X: Verilator builds with ``--x-initial unique --x-assign unique``
and runs with ``+verilator+rand+reset+2``, and the simulator randomizes the
state of the module under test. Such runs keep their results apart, in
``build/sim-random-init`` and ``build/verilator-random-init``.

Each target ends with a summary of its checks and the closing line
``N passed, N failed``, and exits non-zero if any check failed. A check that
cannot run fails: a missing tool, a missing file, a crash or a time-out is
reported as a failure with its reason. The log of each check is kept next
to its verdict, for example ``build/sim/tb_hvf_fifo/log``. The simulator and
synthesis commands are set in ``tools/tools.mk``.

Test convention
---------------

Every file ``dv/unit/<unit>/<name>.f`` is one unit test, and every file
``dv/top/<name>.f`` is one top-level test. No other ``.f`` file may be
placed in those folders, and no two tests may share a name. Paths inside a
``.f`` file are relative to the repository root, and a ``.f`` file may
include another with ``-f``.

The top module of a test is the part of ``<name>`` before the first ``__``.
``tb_hvf_fetch.f`` and ``tb_hvf_fetch__narrow.f`` both run the module
``tb_hvf_fetch``, the second with the defines that its own ``.f`` file adds.
A testbench is named ``tb_<module>`` after the module it tests, and
instantiates that module as ``dut``. Random initial state is applied to the
module named by the testbench.

A test passes when the simulator exits with 0, the log holds the line
``TEST PASSED``, and no line of the log reports an error, a fatal error or a
failed assertion. Testbenches report a mismatch with ``$error`` and print
``TEST PASSED`` only at the end of a run without one. They must not print
other lines that begin with ``ERROR`` or ``Error:``.

The testbench drives ``rst_n`` high at time 0 and low at 1 ns, so every
asynchronous reset sees a falling edge before the first clock edge, also
from a random initial state. No file sets a timescale; both simulators are
run with 1 ns units and 1 ps precision.

Top-level tests
---------------

A top-level test is described by a case file ``dv/tests/cases/<name>.json``
and runs as ``make top-<name>``. ``dv/top/gen.py`` turns the case into a
stimulus script, spectra, candidates, table contents and the expected
records, using the transaction-level reference model in ``dv/model``
(Python with NumPy and SciPy). The testbench ``dv/tb/tb_hvf_top.sv`` plays
the script against ``hvf_top`` through models of the spectrometer, the
candidate source, a sparse DRAM with latency, ID reordering, beat
interleaving, backpressure and error injection, an APB host and a record
sink with backpressure, and writes the records it receives.
``dv/top/compare.py`` then compares every record with the model, matched by
host tag since the order of records is free, and checks the ring contents in
DRAM. Where the testbench cannot time an event exactly (a candidate in
flight at a switch, a reset), the model gives the set of outcomes the
specification allows. A case runs within 900 s of wall time unless its
file gives a ``timeout`` of its own (``accuracy-survey``, 1,800 s, as it
needs 6 to 15 minutes in the simulator) or it belongs to ``make top-long``,
whose runs have two hours and run in Verilator unless ``TOP_LONG_SIM``
names the simulator.

Where a test needs one outcome, the memory model holds back the read data
of chosen address ranges until the script releases them. The testbench
waits until the held bursts carry exactly the beats the model computed
for the job and no other read is open, so the job is known to be
dispatched and its other subbands read. Anything the script does before
the release (ingest lapping the ring in ``top-lap-race``, 256 restarts of
the beam in ``top-gen-wrap``) is then seen by every held burst at its
return.

A job can also be stopped part way by the record sink alone. The memory
model counts the read beats returned from the job's ring, and the
testbench waits until no read has moved for 5,000 cycles. The test fails
unless at least one beat and fewer than all of the job's beats have
returned, and again if any read moves before the sink is released. In
``top-gen-wrap-sink`` 14 jobs ahead stop the long job after 1,048 of its
3,224 beats. Ten did so before the records grew to seven words, and now let
every beat return, while 16 stop the job before its first beat. That number
of jobs suits the present buffering of the record path. A change of
buffering shows as a failure of this condition, and the case parameter
``ahead`` must then be set again.

``make top`` runs the set that ``make test`` includes. ``make top-long``
runs the long ones, named in ``TOP_LONG_TESTS`` of ``dv/top/top.mk`` and
marked long in their case files, in Verilator, each with a time limit of
two hours (``TOP_LONG_TIMEOUT``). ``TOP_SIM=verilator`` runs a test of
``make top`` in Verilator instead of the simulator. ``make top-refmodel``
checks the reference model itself against worked cases and against NumPy
and SciPy fits, and the record matcher against an ideal float64 block, which
must pass, and the same block with each of eight arrival and DM faults
planted, which must fail.

Assertions that a unit is idle in reset skip the first clock edge of a
run, because a reset that is low from time zero clears the flops only at
that edge.

Throughput and accuracy runs
----------------------------

The survey configuration is the default build with 4,096 active channels in
16 subbands of 256. The cases ``throughput``, ``throughput-linear``,
``accuracy`` and ``accuracy-linear`` of ``make top-long`` measure the block
there. The other cases below are shorter or use narrower subbands, and most
of them run in ``make test``.

Throughput
~~~~~~~~~~

A throughput case fills the rings of beams 0 to 7 and then sends 64
candidates on those beams back to back, all with window entry 6 and the
largest DM whose row range fits the ring depth less the margin of 16 rows.
While the jobs run, the other 24 beams receive spectra at full rate. The
memory answers every read and write after 200 cycles, reorders IDs and
interleaves beats, and never stalls a channel. Read-data use is the number
of read beats divided by the cycles from the first to the last read beat
of the jobs. A case fails when read-data use is below 0.85, when any cycle
between two read requests has no read outstanding (``integ_stall_cycles``)
or when a ring row differs in DRAM at the end (``lost_spectra``).
``throughput-short`` checks only the last. ``throughput-linear`` is
``throughput`` in linear delay mode, with every pulse placed at its exact
arrival. ``throughput-tail`` is ``throughput`` with a tail of 512 rows on
entry 6, so that ``on + TAIL`` is the largest window, and every SCALE 1.0,
so that every subband reads the longest span. Its DM code is the largest
whose row range with the tail fits the ring less the margin.

.. list-table::
   :header-rows: 1

   * - case
     - run by
     - subbands x channels
     - window entry 6 (on, pre, post, guard)
     - DM code (D in rows)
     - ring depth
     - rows per other beam
   * - ``throughput``
     - ``make top-long``
     - 16 x 256
     - 512, 512, 512, 64
     - 1,221 (2,415)
     - 4,096
     - 640
   * - ``throughput-linear``
     - ``make top-long``
     - 16 x 256
     - 512, 512, 512, 64
     - 1,221 (2,415)
     - 4,096
     - 640
   * - ``throughput-tail``
     - ``make top-long``
     - 16 x 256
     - 512, 512, 512, 64, TAIL 512
     - 962 (1,903)
     - 4,096
     - 640
   * - ``throughput-full``
     - ``make top-long``
     - 16 x 256
     - 32, 32, 32, 4
     - 4 (8)
     - 128
     - 6
   * - ``throughput-16x32``
     - ``make test``
     - 16 x 32
     - 8, 8, 8, 2
     - 10 (20)
     - 64
     - 16
   * - ``throughput-short``
     - ``make test``
     - 16 x 32
     - 1, 1, 1, 0
     - 0 (0)
     - 64
     - 16

``throughput-tail`` passes in Verilator in ``make top-long`` (58 minutes)
with a read-data use of 0.999999 over 18,796,000 read beats, no integrator
stall cycle and no ring row lost, and in the simulator
(``TOP_LONG_SIM=sim``, 453 s) with a read-data use of 0.999998.

Accuracy
~~~~~~~~

An accuracy case injects bursts with an index drawn uniformly from -10 to
+10 and a DM code from 0 to 4. The first half is fitted as a power law
from bank 0, and the second half as a running power law from bank 1, with
a curvature drawn from -20 to +20. The survey cases run these two phases
once for each delay mode in their parameter ``delay_modes``, nearest mode
first, and share the bursts equally among the phases unless
``phase_counts`` gives the number of each. ``accuracy`` and
``accuracy-survey`` therefore run four phases (nearest power law, nearest
running power law, linear power law, linear running power law), and
``accuracy-linear`` runs the two linear ones. Each burst is scaled so that
its weakest subband has a nominal S/N drawn from 5 to 20 against the mean
noise level.

The survey cases place every burst as a box at each channel's exact
arrival. In nearest mode the box fills window entry 7 (on 2, pre 4,
post 4, guard 1) at the candidate's DM code, so rows straddle the edges of
the window. In linear mode the box is 2 rows wide in window entry 8 (on 8,
pre 4, post 4, guard 1, EDGE 2 rows), and the burst's true DM differs from
the candidate's DM code by an offset drawn uniformly from a range that
keeps the box at least 2 rows clear of its window's edges in every channel.
At zero offset the box is centred in the window. The half-width of that
range is reported as ``dm_offset_limit`` (0.505 DM code at the survey
configuration). The other accuracy cases place bursts on whole rows at the
nearest-mode delays in window entry 7, without an offset.

The survey cases run without tails, as use case 1 states them. Their
stimulus with tails runs as ``accuracy-survey-tail``, ``accuracy-tail``
and ``accuracy-linear-tail``, with the same seeds. These give entries 7
and 8 a tail of 2 rows (parameter ``tails``) and the bank a SCALE table
that follows f^-4, from 0.41 at the top subband to 1.0 at the lowest, so
``X_j`` is 1 or 2 and every subband of a job has its own ``W_j``. The bursts themselves are not scattered, so
the tail adds noise and no signal, and more bursts fall below the S/N
floor than without it. Bursts on one beam are spaced further apart by
``X_max``.

Every result is compared with a float64 fit of the subbands as described
in the specification, and in linear mode also with a float64 DM fit of the
arrivals computed from the exact T, F, Q, P, N and W. The figures below
are reported, and one is held to a range. The pull of the DM offset shows
whether the arrival errors describe the scatter of the arrivals, so the
float64 pull must lie from 0.8 to 1.25. The block's pull, from its own
offset and error, is reported beside it.

.. list-table::
   :header-rows: 1

   * - figure
     - content
   * - ``index_worst``, ``error_worst_rel``
     - largest index difference and relative index error difference from
       the float64 fit, also per delay mode in a case that runs both
       (``index_worst_nearest``, ``error_worst_rel_linear`` and so on)
   * - ``index_offset_<mode>_mean``, ``_rms``, ``_count``
     - fitted index minus injected index per delay mode, without SINGULAR
       results
   * - ``tau_worst_of_bound``, ``err_tau_worst_of_bound``
     - largest difference of tau from ``T / (2F)`` and of ``err_tau`` from
       float64, each as a fraction of its tolerance, over every measured
       subband of every vector
   * - ``dm_offset_worst_of_error``, ``arrival_offset_worst_of_error``
     - largest difference of the DM offset and the arrival offset from the
       float64 DM fit, in units of their float64 errors
   * - ``dm_error_worst_rel``, ``arrival_error_worst_rel``,
       ``dm_chi2_worst_of_bound``
     - largest relative differences of the two errors, and the largest
       difference of the DM chi-square as a fraction of its tolerance
   * - ``dm_pull_rms``, ``dm_pull_mean``, ``dm_pull_count``
     - float64 DM offset minus injected offset over the float64 DM offset
       error, over the linear-mode results without DM_SINGULAR
       (``dm_pull_rms`` from 0.8 to 1.25)
   * - ``dm_pull_rms_block``
     - the same with the block's DM offset and error
   * - ``arrival_pull_rms``
     - float64 arrival offset minus the injected arrival over its float64
       error, over the same results
   * - ``arrival_bias_nearest``
     - mean over the measured subbands of nearest-mode results of the
       block's tau plus half the subband's tail minus the true arrival,
       which is the fluence-weighted offset of the box's middle from the
       middle of the on rows of each channel's window

The survey cases enable fluence vectors, so the F, Q, P, T, n, x and flags
of every subband must equal the model exactly, and tau and ``err_tau``
must lie within their tolerances of ``T / (2F)`` and float64. They also
hold every subband to an S/N of at least 5 in the data as written. The
model integrates each burst from the generated rows and takes the S/N of a
subband as F divided by the square root of its variance 2U / (N - 1), with
U as defined in the Masking section of the interface specification. A
burst whose weakest subband measures below 5 stays in the data, but no
candidate is sent for it. The lowest S/N of a measured subband is reported
as ``snr_lowest`` and the number of bursts left out as
``bursts_rejected``.

The DM pull depends only on the exact sums, which the block must
reproduce, so the model alone gives its float64 value before a run. The
survey cases and their tailed twins pass with the figures below, all in
the simulator on one RTL, on a machine of eight cores shared with other
runs: ``accuracy-survey`` and ``accuracy-survey-tail`` in ``make test`` in
241 s and 263 s, and the four cases of ``make top-long`` with
``TOP_LONG_SIM=sim`` in 73 to 80 minutes each.

.. list-table::
   :header-rows: 1

   * - figure
     - ``accuracy-survey``
     - ``accuracy``
     - ``accuracy-linear``
   * - ``index_worst``, ``error_worst_rel``
     - 1.1e-5, 9.1e-5
     - 1.6e-5, 9.2e-5
     - 1.3e-5, 1.0e-4
   * - ``snr_lowest``, ``bursts_rejected``
     - 5.057, 16
     - 5.009, 174
     - 5.001, 147
   * - ``tau_worst_of_bound``, ``err_tau_worst_of_bound``
     - 0.495, 0.455 (4,000 arrivals)
     - 0.500, 0.471 (32,000 arrivals)
     - 0.499, 0.433 (32,000 arrivals)
   * - ``dm_offset_worst_of_error``, ``arrival_offset_worst_of_error``
     - 6.0e-4, 8.8e-4
     - 8.6e-4, 1.1e-3
     - 7.8e-4, 1.5e-3
   * - ``dm_error_worst_rel``, ``arrival_error_worst_rel``
     - 4.9e-4, 5.3e-4
     - 6.1e-4, 8.4e-4
     - 6.0e-4, 9.3e-4
   * - ``dm_chi2_worst_of_bound``
     - 0.015
     - 0.021
     - 0.023
   * - ``dm_pull_rms`` and ``dm_pull_rms_block``
     - 0.922 and 0.922 (200 fits)
     - 1.006 and 1.006 (1,000 fits)
     - 0.978 and 0.978 (2,000 fits)
   * - ``dm_pull_mean``, ``arrival_pull_rms``
     - 0.092, 0.943
     - 0.026, 1.019
     - 0.009, 0.976
   * - ``index_offset_nearest_mean``, ``_rms``
     - 0.058, 0.243 (50 results)
     - 0.053, 0.289 (1,000 results)
     -
   * - ``index_offset_linear_mean``, ``_rms``
     - -0.035, 0.204 (200 results)
     - -0.016, 0.257 (1,000 results)
     - 0.003, 0.259 (2,000 results)
   * - ``arrival_bias_nearest``
     - -0.006 rows (800 subbands)
     - -0.004 rows (16,000 subbands)
     -

.. list-table::
   :header-rows: 1

   * - figure
     - ``accuracy-survey-tail``
     - ``accuracy-tail``
     - ``accuracy-linear-tail``
   * - ``index_worst``, ``error_worst_rel``
     - 1.2e-5, 6.5e-5
     - 1.6e-5, 7.3e-5
     - 1.5e-5, 7.7e-5
   * - ``snr_lowest``, ``bursts_rejected``
     - 5.011, 52
     - 5.001, 485
     - 5.011, 261
   * - ``tau_worst_of_bound``, ``err_tau_worst_of_bound``
     - 0.483, 0.427 (4,000 arrivals)
     - 0.487, 0.424 (32,000 arrivals)
     - 0.496, 0.389 (32,000 arrivals)
   * - ``dm_offset_worst_of_error``, ``arrival_offset_worst_of_error``
     - 6.0e-4, 1.0e-3
     - 6.0e-4, 1.1e-3
     - 7.1e-4, 1.1e-3
   * - ``dm_error_worst_rel``, ``arrival_error_worst_rel``
     - 3.1e-4, 6.6e-4
     - 3.2e-4, 6.8e-4
     - 4.1e-4, 7.2e-4
   * - ``dm_chi2_worst_of_bound``
     - 0.021
     - 0.021
     - 0.021
   * - ``dm_pull_rms`` and ``dm_pull_rms_block``
     - 1.032 and 1.032 (200 fits)
     - 1.059 and 1.059 (1,000 fits)
     - 1.025 and 1.025 (2,000 fits)
   * - ``dm_pull_mean``, ``arrival_pull_rms``
     - 0.016, 1.022
     - -0.005, 1.054
     - 0.010, 1.020
   * - ``index_offset_nearest_mean``, ``_rms``
     - 0.206, 0.289 (50 results)
     - 0.131, 0.340 (1,000 results)
     -
   * - ``index_offset_linear_mean``, ``_rms``
     - 0.019, 0.286 (200 results)
     - -0.005, 0.297 (1,000 results)
     - -0.004, 0.275 (2,000 results)
   * - ``arrival_bias_nearest``
     - 0.070 rows (800 subbands)
     - 0.068 rows (16,000 subbands)
     -

The bursts of these cases are not scattered. The fitted index of scattered
bursts, with the tail off and on, is measured by ``make top-tail-scatter``
and given under Scattered bursts below.

In nearest mode the box of ``accuracy-survey-tail`` fills the on rows of
its window, and its centroid lies ``X_j / 2`` rows before the middle of
``W_j``, which is exactly the ARRIVAL threshold with E of one row, so 283
of the 800 measured nearest-mode subbands are flagged ARRIVAL. Because tau
is taken from the middle of ``W_j`` and the true arrival from the middle of
on, ``arrival_bias_nearest`` adds ``X_j / 2`` to the block's tau before the
difference is taken. Without tails ``X_j`` is 0 and the correction adds
nothing.

.. list-table::
   :header-rows: 1

   * - case
     - run by
     - subbands x channels
     - bursts
     - beams
     - S/N of every subband
     - vectors
     - delay modes
   * - ``accuracy``
     - ``make top-long``
     - 16 x 256
     - 2,000
     - 8
     - measured, 5 or more
     - yes
     - nearest, linear
   * - ``accuracy-linear``
     - ``make top-long``
     - 16 x 256
     - 2,000
     - 8
     - measured, 5 or more
     - yes
     - linear
   * - ``accuracy-survey``
     - ``make test``
     - 16 x 256
     - 250 (25, 25, 100, 100 by phase)
     - 8
     - measured, 5 or more
     - yes
     - nearest, linear
   * - ``accuracy-tail``, ``accuracy-linear-tail``
     - ``make top-long``
     - 16 x 256
     - 2,000 each
     - 8
     - measured, 5 or more
     - yes
     - as ``accuracy`` and ``accuracy-linear``
   * - ``accuracy-survey-tail``
     - ``make test``
     - 16 x 256
     - 250 (25, 25, 100, 100 by phase)
     - 8
     - measured, 5 or more
     - yes
     - nearest, linear
   * - ``accuracy-8x32``
     - ``make top-long``
     - 8 x 32
     - 2,000
     - 32
     - nominal only
     - no
     - nearest
   * - ``accuracy-short``
     - ``make test``
     - 8 x 32
     - 64
     - 8
     - nominal only
     - no
     - nearest

Delay mode cases
----------------

The cases below run in ``make test`` and hold the linear delay mode to the
model where it differs from nearest mode. Their pulses are placed at each
channel's exact arrival at the table's delay (placement ``box``, or
``gauss`` for one pulse of ``phase-sweep``), where the older cases place
them on whole rows (placement ``row``). Vectors are enabled, so every vector
word of every result is compared with the model. In every top-level test
bit 22 of result word 1 must show the delay mode of the job's bank.

.. list-table::
   :header-rows: 1

   * - case
     - build
     - content
   * - ``linear-wrap``
     - default
     - the extra row of a span in the first slot after the ring wraps, and
       a track that straddles the wrap
   * - ``linear-gap``
     - default
     - one row missing on exactly the extra row of subbands 2, 5 and 11.
       The linear-mode job must flag GAP on exactly those subbands, and the
       nearest-mode job, whose spans end a row earlier, no subband. A
       second beam without the missing row must have no flag.
   * - ``linear-race``
     - default
     - at 16 subbands of 256, the read of the extra row of the last
       subband is held while ingest laps exactly that row. The linear-mode
       job must flag RACE on exactly the last subband. The nearest-mode job
       never reads the row and completes while it is held.
   * - ``linear-dm``
     - default
     - DM code 0, and the largest DM code that the ring admits in linear
       mode across the wrap, with TABLE on the channels above ``C_MAX``.
       The next DM code with a larger D, the first whose D reaches the ring
       depth and DM code 65,535 must be dropped.
   * - ``linear-onebeat-b2b``
     - narrow
     - one-beat subbands, with jobs on back-to-back rows of one beam
   * - ``phase-sweep``
     - narrow
     - noise-free pulses at 32 phases of a row, one phase per subband, in
       both delay modes

In ``phase-sweep`` subband j has a delay of 2 + j / 32 rows at DM code 1.
Beam 0 carries a Gaussian pulse of FWHM 2 rows centred in an on-window of 3
rows, and beam 1 a box exactly as wide as that window. The same two jobs
run in nearest mode and then, after a switch to a bank that differs only in
``DELAY_MODE``, in linear mode. Every F must equal the model. The F of the
box must also equal the fluence that the interface specification gives for
a box at the table's delay (section What the delay modes measure), and the
generator refuses to run when the model disagrees with that formula. The
case reports the captured fluence per pulse and mode as
``captured_<pulse>_<mode>_min``, ``_max`` and ``_mean`` (for example
``captured_gauss_linear_mean``), the Gaussian as a share of its whole
fluence and the box in rows of its amplitude. These figures have no target.

Arrival cases
-------------

The cases below run in ``make test`` and hold the arrival and the DM fit to
the model. Each also writes the property it is about to
``arrival_checks.json``, and ``dv/top/scenarios_arrival.py`` checks that
property on the records the testbench saw before ``compare.py`` runs, so a
case fails on its own property even where block and model agree. Every case
runs on the default build with vectors enabled. Except in ``arrival-single``,
the same bursts are read first through a nearest-mode bank and then, after
a switch to a bank that differs only in ``DELAY_MODE``, through a
linear-mode bank. Where the edge margin E is not named it is a quarter
row. A subband is measured when the vector shows F > 0, Q > 0 and none of
GAP, RACE, RDERR, MASKED and TABLE.

.. list-table::
   :header-rows: 1

   * - case
     - content
     - own checks
   * - ``arrival-w1``
     - four bursts filling a window of W = 1 (N = 2), DM codes 0 to 12, E = 0
     - every measured subband ARRIVAL, tau and ``err_tau`` 0, at least 32
       measured subbands; linear mode DM_SINGULAR with DM count 0 and zero
       DM fields; nearest mode every DM field, the count and DM_SINGULAR 0
   * - ``arrival-w2``
     - four bursts filling a window of W = 2, E = 0
     - linear mode every measured subband ARRIVAL and DM_SINGULAR with
       count 0; nearest mode no subband ARRIVAL, so that the linear-mode
       flags come from the W <= 2 rule alone
   * - ``arrival-cut``
     - a box pulse 4 rows wide in a window of 16 rows, E of 2 rows plus one
       row in linear mode, moved by a DM offset of +5 and -5 codes at DM
       code 12 so that the window cuts it in the subbands of largest delay
     - ARRIVAL on every subband whose predicted centroid lies 0.75 row or
       more beyond the threshold ``W / 2 - E``, none on those 0.75 row or
       more inside it, the subband count equal to the subbands without a
       flag other than ARRIVAL, and in linear mode a DM fit whose count is
       the subbands without a flag and excludes every cut subband
   * - ``arrival-single``
     - a linear bank whose static mask leaves one subband, a linear bank
       whose REF_DELAY entries are all equal, and the masked bank in nearest
       mode
     - DM_SINGULAR with count 1 and zeros; DM_SINGULAR from the determinant
       with every unflagged subband counted; no DM field and DM_SINGULAR
       clear in nearest mode
   * - ``arrival-dm-low``
     - the 16-row window with a centred 4-row pulse at DM codes 0 and 1
     - no ARRIVAL; in linear mode a DM fit with the DM offset within 5
       errors plus 0.002 of 0, and the arrival offset within as much of
       8 rows, the middle of the pulse
   * - ``arrival-dm-sweep``
     - 16 bursts at DM code 10 whose true DM differs from the code by -1.5
       to +1.5, noise of about one input step and an S/N of about 600 per
       subband
     - no ARRIVAL; in linear mode every recovered offset within 5 errors
       plus 0.002 of the injected one, and a slope of recovered against
       injected offset within 0.02 of 1, which a staircase of the row
       rounding would break

The pulses of the last three cases are boxes at each channel's arrival at
the true DM, 4 rows wide and centred in the window at the table's delay.
These cases report the arrival bias, tau minus the centroid of the pulse in
a window placed exactly at the table's delay, over every measured subband
as ``arrival_bias_MODE_LABEL_mean`` and ``_max`` (largest magnitude), with
LABEL ``dm0``, ``dm1`` or ``sweep``. In nearest mode this is the mean
rounding residual of the subband's delays, and in linear mode it should be
near 0. ``arrival-dm-sweep`` reports ``dm_sweep_linear_residual_rms`` and
``_max`` (recovered minus injected offset), ``dm_sweep_linear_pull_rms``
(the residuals over the block's errors), ``dm_sweep_linear_error_mean`` and
``dm_sweep_linear_slope``, and prints each injected and recovered offset.
On the block the sweep gives a residual rms of 0.0026 DM codes against a
mean error of 0.0033 (a pull rms of 0.79), a largest residual of 0.0067, a
slope of 1.001, and a nearest-mode arrival bias of 0.12 row at most against
0.022 in linear mode.

Tail cases
----------

The cases below run in ``make test`` and hold the window tail and the SCALE
table to the model. Like the arrival cases, each writes the property it is
about to ``tail_checks.json``, and ``dv/top/scenarios_tail.py`` checks it on
the records the testbench saw before ``compare.py`` runs. The expected drop
reasons, the widths ``W_j`` and the subbands that a missing or lapped row
reaches are worked out there from the row range and spans of the interface
specification, independently of the model. Every case runs on the default
build with vectors enabled, except ``tail-window``, which runs on the narrow
build so that an entry as long as the largest window stays short. Window
entry 9 holds the tail and entry 10 the same lengths without it.

.. list-table::
   :header-rows: 1

   * - case
     - content
     - own checks
   * - ``tail-window``
     - entries with on 8 and on 1 whose ``on + TAIL`` is 32, and on 32 with
       TAIL 0, each beside the same entry one row longer, with SCALE
       following f^-4 up to 1.0
     - BAD_PARAM for the three longer entries, a result with a vector for
       the others, and ``W_j`` up to 32 in their subbands; in the idle bank
       a SCALE write of 0x10001 and one past the build's subbands refused
       with ``pslverr``, and 0x10000 and a TAIL of 32 read back
   * - ``tail-admission``
     - a row range exactly ``RING_DEPTH - MARGIN`` long without the tail,
       with ``X_max`` one row past that bound and one row within it (largest
       SCALE 0.5); a candidate whose ``last - committed`` is
       ``RING_DEPTH - 1`` without the tail and with ``X_max`` of 1
     - TOO_LONG and FUTURE for the candidates with the longer tails, a
       result for the same candidates without a tail and for the tail that
       ends at the bound
   * - ``tail-wait``
     - every row of a candidate but the last of its longest tail is
       written, the candidate waits 4,000 cycles, then the row is sent
     - no subband flagged GAP; the dispatch counter, read before and after
       the last row, counts only the candidate without the tail before it
   * - ``tail-scale``
     - linear mode, 8 subbands of 64 with SCALE entries 8 to 15 at 1.0, an
       entry with TAIL 100 and a largest active SCALE of 0.5 at a DM whose
       range from TAIL would exceed the ring less the margin, and rows
       written only up to the last row from ``X_max``; then a bank of zero
       SCALEs with ``on + TAIL`` of 1,024 and 1,025 for on 1 and on 16
     - a result without GAP within 200,000 cycles, BAD_PARAM for the two
       longer entries and ``W_j = on`` for the others
   * - ``tail-wrap``
     - a burst whose tail rows alone lie past the ring wrap, one whose spans
       cross the wrap with their tails after it, and one ending 30 rows past
       it, in both delay modes
     - none beyond the model
   * - ``tail-gap``
     - subband j delayed by 16 j rows, TAIL 6 with X_j of 0, 1, 2, 3 and 6
       (a SCALE of 1 gives one row), a row missing just past the tail-free
       span of every even subband on beam 0 and two rows past it on beam 1
     - GAP on exactly the subbands whose span reaches a missing row, in both
       delay modes, and on none of the entry without a tail in nearest mode
   * - ``tail-race``, ``tail-race-linear``
     - 4 subbands of 256, subband j delayed by 8 j rows, X_j of 0, 2, 1 and
       6; memory holds the read of the last tail row of subband 3 while
       ingest laps exactly that row, after a run without the lap
     - RACE on subband 3 alone after the lap, none without it
   * - ``tail-linear-w2``
     - on 1, TAIL 1, SCALE 0 on half the subbands and 1.0 or the smallest
       step on the others, so ``W_j`` is 1 or 2, E = 0, in both modes
     - W = 1 subbands ARRIVAL with tau and ``err_tau`` 0, W = 2 subbands
       with their arrival error reported, ARRIVAL in linear mode and not in
       nearest mode, and in linear mode DM_SINGULAR with count 0

Every tail case passes on the block in the simulator, each in 6 to 15 s.
``tail-gap`` reports 35 subbands flagged GAP by a missing row
(``tail_gap_subbands``), and each race case one subband flagged RACE
(``tail_race_subbands``).

Scattered bursts
~~~~~~~~~~~~~~~~

``tail-scatter`` injects 32 box bursts 2 rows wide, with an index from -3 to
+3 and an S/N of 40, each scattered by the spectrometer model with a time
scale ``tau_ref (f_low / f)^4`` of 0.5, 1, 2 or 4 rows at the lowest channel.
The same rows are read first through entries without a tail (on 4, pre 8,
post 8, guard 2) and then through a bank whose entries have a tail of three
scattering times, rounded up, with SCALE following f^-4. ``make
top-tail-scatter`` prints the fluence kept in the lowest subband, F over the
injected fluence, and the fitted index minus the injected one, both without
the tail (``off``) and with it (``on``), as the figures
``scatter_kept_lowest_T_off`` and ``_on`` and ``scatter_index_offset_T_off``
and ``_on`` for each time T (``0p5``, ``1``, ``2``, ``4``), with their means
over all times. The case fails when the tail does not keep more of the
lowest subband's fluence than the entry without it. The block gives the
figures below.

.. list-table::
   :header-rows: 1

   * - scattering time at the lowest channel (rows)
     - 0.5
     - 1
     - 2
     - 4
     - mean
   * - fluence kept in the lowest subband, no tail
     - 0.988
     - 0.865
     - 0.614
     - 0.345
     - 0.703
   * - fluence kept in the lowest subband, with the tail
     - 1.012
     - 0.999
     - 0.977
     - 0.944
     - 0.983
   * - fitted minus injected index, no tail
     - +0.082
     - +0.614
     - +1.706
     - +3.014
     - +1.354 (rms 1.765)
   * - fitted minus injected index, with the tail
     - -0.001
     - +0.020
     - -0.010
     - -0.029
     - -0.005 (rms 0.164)

Without a tail the window loses the scattered fluence of the low subbands,
so the fitted index rises with the scattering time. With the tail the index
stays within its noise of the injected one. A kept fraction above 1.0 is
noise, because each burst has an S/N of 40 per subband.

Port timing cases
-----------------

Some outcomes of the specification depend on the edge at which a transfer is
taken. For these cases the model allows every outcome that timing could
select, the testbench writes the edge of every candidate, sequence beat,
``tlast``, AW and W transfer to ``edges.txt``, and ``dv/top/compare.py``
decides from those edges which outcome was legal. Both cases run in
``make test``.

``beam-start`` starts twelve beams one after another and offers candidates
on each beam around its first packet, four cycles apart, so that over four
beams one candidate is taken at every edge from 20 before to 20 after a
bound. A candidate taken before the third edge after the sequence beat must
be dropped with GENERATION, and one taken at the second edge after ``tlast``
or later must be admitted. Four beams start with a packet of one sample beat,
whose two bounds fall on the same edge, and eight with a full-length packet,
four around each bound. The candidates are otherwise admissible (DM 0,
window entry 4, first row after the beam's first row, ``MARGIN`` 0), and
neither the queue nor the drop record buffer fills. The case fails when a
record breaks a bound, when no candidate of a one-beat packet is taken at
the sequence beat + 2 or + 3, and when fewer than 41 offsets around a bound
are covered (``start_offsets_short_low``, ``start_offsets_full_low`` and
``start_offsets_full_high``). It reports the candidates taken before, between
and after the bounds (``start_before``, ``start_between``, ``start_after``).

``rowbuf-place`` runs 31 trials, each on a beam of its own. The memory takes
no W beat while four rows fill the row buffer, and then takes one at every
first, second or third edge from a fixed edge on, while the sequence beat of
a fifth packet is placed from 8 to 43 edges after that edge. For that
sequence beat at edge n, an earlier row surely freed its place when its last
W beat was taken at n + 3 or earlier, and surely holds it when the W beat
four before its last was taken at n + 1 or later. The packet must be written
when fewer than four rows may hold a place, and refused when four surely do.
The outcome is seen at the ports in three ways, which must agree: AW bursts
to the row's slot, the step of the refused-packet counter read after each
trial, and GAP on the subbands of a later candidate whose span holds the
row. A written row must also hold its data in DRAM. The case reports how
many packets fell in each class (``rowbuf_free``, ``rowbuf_band`` and
``rowbuf_held``, each at least 1) and how many in the band were refused
(``rowbuf_band_refused``).

Intake cases
------------

``intake-backlog`` fills the queue with 16 entries of the highest S/N, which
wait for two rows of beam 0, and 48 of the lowest S/N, which wait for rows
far ahead. It then offers 1,200 candidates back to back, each of higher S/N
than every one before it, while the two rows arrive. A candidate evicts the
lowest entry unless a dispatch has just left room, and admission waits while
an entry is claimed for dispatch. Evictions and intakes both take one cycle
in four, so every claim leaves the intake further behind, until all seven
stages of the intake pipeline hold a candidate and stage 1 cannot move
(``c_plan_intake_full``). The 16 ready entries are dispatched within the
flood, so exactly the lowest 1,184 entries are evicted whatever the timing.
The reference model does not predict a full queue that holds ready entries,
so the scenario applies this rule to the model's queue itself, and every
record and counter must then match.

``intake-stall`` fills the queue with 64 entries that wait for rows, stalls
the record port and fills the drop record buffer with eight refused
candidates. A switch to a bank of another layout then bumps the generation,
so every queued entry is dropped with GENERATION, while 24 more refused
candidates are offered back to back through the hold. The port then takes
records slowly, so the buffer fills again after each one, and at last at
full rate. Every record must match the model. Because
``s_axis_cand_tready`` follows the full flag and the hold a cycle late, the
intake takes one candidate for each record that leaves, and admission
retires one in the same time, so in this case the intake never backs up
past its last stage.

``intake-wait`` switches to a bank of another layout and has a candidate
taken at the edge after the switch edge, the first cycle of the admission
hold, so its checks wait until the hold ends. Its window ends 70 rows past
the first row of its beam's new generation, which is refused as FUTURE in a
ring of 64 rows. A packet of one sample beat sent during the hold reveals a
gap of 20 rows and is itself short, so the 21 rows are recorded invalid and
``committed`` passes them without a write. The candidate is then 49 rows
ahead, within the ring. The model allows both outcomes, and
``dv/top/compare.py`` judges the record from ``edges.txt``, with the edge at
which a second candidate (beam 40, refused as BAD_PARAM) is taken as the
first edge at which ``s_axis_cand_tready`` is high again. The case fails
when that edge is no later than the fourth after the intake, when the short
packet's ``tlast`` does not come after the intake, and when the candidate is
admitted although that ``tlast`` is less than 6 edges before tready is high
again. It reports the wait (``intake_wait_cycles``), whether the candidate
was admitted (``intake_wait_admitted``), and whether the pointers of the
acceptance edge and the edge before would have refused that admission
(``intake_wait_acceptance_edge_rejects``). On the block the candidate was
taken at edge 12,707, the short packet's ``tlast`` came at 12,715, tready
was high again at 12,748, and the candidate was admitted, which the
pointers of its acceptance edge do not allow.

Invalid range cases
-------------------

``range-pairs`` holds the invalid-range table to the model when it fills
with gaps that are each directly followed by a short or a long row. It runs
on the default build with a ring of 128 rows and a ``MARGIN`` of 0. Beams 0
to 3 each receive eight units of 12 rows, and in every unit a gap of one to
three rows is followed by a short or a long row. The units are sent in turn
over the four beams, which sets the order in which their 32 ranges enter
the table, and they fill it exactly. Beams 4 to 7 then add ranges of their
own in two steps. The first six retire the six oldest pairs. Beam 3 then
laps its ring with rows that end in a short row, which leaves its seven
remaining pairs wholly older than its oldest valid row, and eight more
ranges fill the six places so freed and retire the two oldest pairs still
in use.

Counter 1 is read after each step and must count one range for each pair
(32, 38 and 47). After the first step a candidate at the first row of each
beam must be flagged GAP in every subband, as no pair has retired. After
each later step every probed beam receives a candidate whose first row is
the beam's expected oldest valid row, which must be admitted, and one that
starts a row earlier, which must be dropped with EXPIRED. One admitted
candidate of each step has a DM code of 8, so that its spans cross the
beam's next range and only the subbands that reach it are flagged GAP.
Every record and counter must match the model. The case passes on the block
in 15 s in the simulator and in 8 s in Verilator.

Full-traffic tests
------------------

A full-traffic test runs the spectrometer, the candidate source, the memory,
the APB host and the record sink at once, from bring-up to the end of the
run, each on its own seeded schedule. It is described by a case file
``dv/tests/cases/traffic-NAME.json`` with ``"kind": "traffic"``, the build,
the seed, a watchdog in cycles and the generator parameters, and runs as
``make top-traffic-NAME``. ``dv/top/traffic_gen.py`` writes the stimulus to
the run folder, ``dv/tb/tb_hvf_traffic.sv`` plays it against ``hvf_top`` and
logs every transfer, and ``dv/top/traffic_check.py`` judges the logs. The
case seed is also the simulator seed unless ``SEED`` is given.

.. list-table::
   :header-rows: 1

   * - case
     - build
     - channels, layouts
     - ring depth
     - emphasis
   * - ``traffic-mixed``
     - default
     - 256, 8 x 32 and 4 x 64
     - 64
     - default settings
   * - ``traffic-reset``
     - default
     - 256, 8 x 32 and 4 x 64
     - 64
     - reset at 45% of the run, and candidates that may reach back past the
       start of their generation (``bounded_lag`` false)
   * - ``traffic-reset-b``
     - default
     - 256, 8 x 32 and 4 x 64
     - 64
     - reset at 45% of the run
   * - ``traffic-bump``
     - default
     - 256, 8 x 32 and 4 x 64
     - 64
     - a layout change at every switch, 50,000 to 80,000 cycles apart,
       24 candidates on readable rows around each change (``bump_jobs``),
       20% of memory bursts in the latency tail up to 600 cycles, and at
       least 65 result records and 9 dispatched GENERATION drops
   * - ``traffic-bump-b``
     - default
     - 256, 8 x 32 and 4 x 64
     - 64
     - as ``traffic-bump`` with another seed. In the simulator a candidate
       refused as EXPIRED waits about 1,000 cycles for room in the drop
       record buffer, across the next bump, and must keep its reason
   * - ``traffic-stall``
     - default
     - 256, 8 x 32 and 4 x 64
     - 64
     - heavy backpressure, memory errors and sink stalls, aging, ``MARGIN`` 0
       and many candidates on the oldest readable rows
   * - ``traffic-narrow``
     - narrow
     - 256, 8 x 32 and 4 x 64
     - 64
     - default settings
   * - ``traffic-wide``
     - wide
     - 256, 8 x 32 and 4 x 64
     - 96
     - reset at 60% of the run
   * - ``traffic-long-a``
     - default
     - 512, 16 x 32, 8 x 64 and 4 x 128
     - 256
     - 2,500 rows per beam, two resets (``make top-long``)
   * - ``traffic-long-b``
     - wide
     - 1,024, 8 x 128 and 4 x 256
     - 128
     - 1,200 rows per beam, one reset (``make top-long``)

The short cases take about two minutes each in the simulator and belong to
``make test`` and ``make top``. With ``TOP_SIM=verilator`` a case runs in
Verilator instead, and ``make coverage`` runs the short cases of the default
build (``traffic-mixed``, ``traffic-reset``, ``traffic-reset-b``,
``traffic-stall``, ``traffic-bump`` and ``traffic-bump-b``) in Verilator
with coverage.
``traffic-narrow`` and ``traffic-wide`` join them only with
``COVERAGE_ALL=1``.

Stimulus
~~~~~~~~

The spectrometer sends every beam in turn, in stretches of back-to-back
packets and stretches with random idle cycles. Its stream is never stalled,
so the generator knows when each packet is sent. Each beam starts at a random
sequence number (one of them close to the 32-bit wrap) and has sequence gaps,
short and long packets, corrupt sequence numbers, packets that must be
discarded (wrong type, beam 32 or more, ``tlast`` on a header) and counter
restarts. One beam goes quiet for a stretch of rows, and a few beams have
noisy channels.

Candidates are placed against the rows that the generator expects to be
committed at their planned time. They reach back no further than the rows
written since the last planned bump or reset, unless ``bounded_lag`` is
false. Most point at readable rows, half of these
at injected bursts with a power-law or curved spectrum. The rest aim at the
drop reasons: rows just past the oldest that may be read, rows not yet
written, rows far in the future or long expired, spans too long for the
ring, DM codes up to 65,535, a beam number of 32 or more, an invalid window,
and the quiet beam, whose candidates wait until ``TIMEOUT``. Floods of
candidates on rows not yet written fill the queue for QUEUE_FULL and
EVICTED. Host tags are unique in a run, and a fifth of the candidates carry
random reserved bits. The source treats its idle counts as a schedule, so a
backlog left by ``s_axis_cand_tready`` low is sent without idles. With
``bump_jobs`` (count, cycles before and after) the source also sends a
cluster of candidates on readable rows of the old generation around the
expected switch of every planned layout change, so that jobs are being read
when the generation is bumped.

Every bank keeps the channel count of the run and changes the subband count,
in both fit modes, so a switch to another layout bumps the generation under
traffic. Every bank load also takes a delay mode drawn from a random
stream of its own, so the choice of modes leaves the spectra,
candidates and layout schedule of a seed unchanged. A share of the switches
within one layout (parameter ``mode_only_share``) changes only the delay
mode, which bumps no generation. Half of the bank loads (parameter
``clip_share``, drawn from a third stream) declare ``C_MAX`` as 0.5 to 0.85
of the largest delay constant instead of that constant. A job at a large
enough DM then has channels whose delays are clipped to D and flagged TABLE,
in either delay mode. Every table set also loads EDGE and REF_DELAY, from a
fourth random stream. The pulses of the traffic fill their windows, so the
host's edge margin of half the boxcar plus one row in linear mode would flag
every measured subband ARRIVAL. One entry in ten takes that margin, one in
ten takes 0, and the rest take a margin from 0 to a quarter of the window
plus half a row in linear mode. REF_DELAY is the rounded mean of the
subband's delay constants, and in 30% of the table sets (``ref_off_share``)
each entry is moved off the mean by up to half the spread of the subband's
constants.

Every table set also loads TAIL and SCALE, from a fifth random stream, so
that tail changes ride on the switches with jobs of both tables in flight.
The draws leave the spectra, candidates and host program of a seed
unchanged. A table set takes one of four SCALE profiles
(``scale_profiles``).

.. list-table::
   :header-rows: 1

   * - profile
     - share
     - SCALE
     - TAIL
   * - scattering law
     - 35%
     - ``(f_low / f_j)^alpha`` at the mean frequency of each subband, with
       alpha from 2 to 4.4, so the lowest subband has exactly 1.0
     - drawn
   * - random
     - 35%
     - uniform from 0 to 1.0, with a fifth of the subbands at exactly 1.0
       and 15% at 0
     - drawn
   * - zero scales
     - 15%
     - 0 in every subband
     - drawn
   * - zero tails
     - 15%
     - as random
     - 0 in every entry

A drawn TAIL of a used window entry lies from 0 to a share
(``window_tail_share``) of the rows that the ring depth leaves after
``MARGIN``, ``on``, ``pre``, ``post`` and twice ``guard``, plus one. The
share is a third, a tenth in ``traffic-bump`` and a twentieth in
``traffic-bump-b``, whose few rows between bumps leave little room.
Candidates are placed with the ``X_max`` of the table set whose switch is
planned last before them. In every set with zero scales and in 30% of the
others (``window_max_share``) one used entry takes ``on + TAIL`` equal to
the maximum window. In three of four such sets the scales are then cut so
that ``X_max`` is at most 3 rows, and in the rest the entry's jobs are
TOO_LONG from the tail alone. The invalid window entry of such a set
becomes valid in all but its tail (``on`` 4 and ``on + TAIL`` three rows
over the maximum). In 30% of the sets
(``scale_refused_share``) one SCALE is first written with a value from
0x10001 to 0x1FFFF, which must be refused, and then with its own value. In
30% of the sets (``scale_beyond_share``) every SCALE from the set's subband
count up to the build's is written 1.0, which ``SCALE_max`` must ignore.
Entries beyond the subband count otherwise keep what an earlier load left.
A share of the bursts (``scatter_share``, 40%) is scattered: the pulse is a
box at the channel's whole-row delay convolved with a one-sided exponential
of time scale ``tau_ref * (f_low / f)^4``, with ``tau_ref`` from 0.5 to 4
rows (``scatter_rows``), integrated exactly over each row.

The memory has a latency of 120 to 200
cycles with 5% of bursts up to 420, reorders between IDs, interleaves beats,
and stalls every channel at random (as gaps in valid on R and B, whose ready
the block holds high). It answers 2 in 1,000 read bursts and 1 in 1,000
write bursts with SLVERR. The sink stalls at random and, about every 50,000
cycles, for 2,000 to 9,000 cycles, long enough to fill the drop record
buffer.

Host program
~~~~~~~~~~~~

After bring-up the host runs the program in ``host.txt`` in a thread of its
own. Between any two accesses it services the interrupt (reads
``IRQ_STATUS`` and writes back what it read) and, while the last ``STATUS``
it read showed ``DRAINING``, reads ``STATUS`` again once 60 cycles have
passed.

.. list-table::
   :header-rows: 1

   * - command
     - action
   * - ``wait N``, ``until N``
     - wait N cycles, or until N cycles after the start of traffic
   * - ``status``
     - read ``STATUS`` and ``BANK_REFS``
   * - ``counter I``
     - read counter I
   * - ``load T``
     - poll ``STATUS`` and ``BANK_REFS`` until the inactive bank is neither
       draining nor referenced, then load table set T into it
   * - ``switch``
     - request a switch to the loaded bank, and retry after the bump in
       progress if ``STATUS`` shows it refused (at most 8 tries)
   * - ``refused``
     - write ``DET_THRESH`` of the bank just seen referenced, or else of the
       active bank (the access must be refused)
   * - ``both N``
     - read ``BANK_REFS`` up to N times and request a switch once both banks
       hold references (the switch must be refused)

When the sources are exhausted, every accepted candidate has its record and
the memory port has been quiet for ``quiet`` cycles, the host reads every
counter and the run ends. The testbench stops with an error when its own
watchdog (the case's ``watchdog`` in cycles) expires first.

A reset in mid-traffic (parameter ``resets``, as fractions of the run)
holds ``rst_n`` low for a few cycles, with the memory model. The host is
stopped, skips the command it was running, and brings the block up again on
the table set of the last switch. In the first cycle after the block leaves
reset the spectrometer and the candidate source present a beat, the host's
first access is in its access phase and the sink is ready.

Own checks
~~~~~~~~~~

Besides the bound checkers, the testbench reports an error when a valid is
dropped or its payload changes before its transfer on any of the nine
channels, when more than 32 read bursts are outstanding, when a transfer
happens while the block or the memory port is in reset, when a port does
not transfer in the first cycle after a reset in mid-traffic, and when
``wlast`` or ``rlast`` is misplaced.

Run files
~~~~~~~~~

Every cycle in the logs counts the rising edges of ``clk`` since time 0,
and an event is stamped with the edge at which it is sampled. A change of
``irq`` is stamped with the edge that caused it, and a change of ``rst_n``,
which falls and rises between edges, with the first edge that samples the
new level, so the block leaves reset at the edge after RELEASE and
transfers from RELEASE + 2 on. Numbers are decimal, and hex fields carry
no prefix.

.. list-table::
   :header-rows: 1

   * - file
     - written by
     - lines
   * - ``spec.txt``
     - generator
     - ``p IDLE NBEATS`` and then ``DATA LAST`` per beat; the packet index
       is its position in the file
   * - ``cand.txt``
     - generator
     - ``IDLE TDATA``
   * - ``stim.json``
     - generator
     - build, seed, parameters, the planned restarts and quiet beams, and
       the intent of every candidate by host tag
   * - ``host.txt``, ``setup.txt``, ``table_T.txt``, ``settings.txt``
     - generator
     - the host program, the registers of every bring-up, the table sets
       (bank offset and data) and the model settings
   * - ``spec_log.txt``
     - testbench
     - ``P INDEX FIRST LAST`` per packet sent whole, ``A INDEX FIRST CUT``
       per packet cut by a reset
   * - ``cand_log.txt``
     - testbench
     - ``C CYCLE TDATA`` per candidate taken, and ``T CYCLE LEVEL`` at every
       change of ``s_axis_cand_tready``
   * - ``apb_log.txt``
     - testbench
     - ``W CYCLE ADDR DATA STRB ERR`` and ``R CYCLE ADDR RDATA ERR``
   * - ``rec_log.txt``
     - testbench
     - ``D CYCLE TDATA TLAST``
   * - ``dram_log.txt``
     - testbench
     - ``AW VALID HS ID ADDR LEN``, ``W CYCLE ADDR DATA``,
       ``B CYCLE ID RESP ADDR``, ``AR VALID HS ID ADDR LEN`` and
       ``R CYCLE ID ADDR RESP LAST DATA``
   * - ``irq_log.txt``
     - testbench
     - ``I CYCLE LEVEL``, with the level at cycle 0 first
   * - ``reset_log.txt``
     - testbench
     - ``X ASSERT RELEASE``, the power-on reset first
   * - ``start.txt``
     - testbench
     - ``S CYCLE`` at the start of traffic, ``E CYCLE`` at the end
   * - ``figures.txt``
     - testbench, then scoreboard
     - ``NAME VALUE``

A write beat is stored at its transfer, except that the beats of a burst
answered with SLVERR are not stored at all. A read beat returns the memory
as it is after every write beat of an earlier cycle, and a beat never
written returns the fill pattern ``{8{(address >> 5)[31:0] ^ DEADBEEF}}``.
A reset of the memory port drops every transaction in flight and keeps the
memory. The beats of a write burst cut by the reset stay stored.

The testbench reports these figures.

.. list-table::
   :header-rows: 1

   * - figure
     - meaning
   * - ``traffic_cycles``
     - cycles from the start of traffic to the end
   * - ``spec_packets``, ``spec_packets_cut``
     - packets sent, and packets cut by a reset
   * - ``cand_accepted``, ``records``
     - candidates accepted and records (results and drops) received
   * - ``write_bursts``, ``read_bursts``, ``write_slverr``, ``read_slverr``
     - bursts, and bursts answered with SLVERR
   * - ``reads_open_max``
     - most read bursts outstanding
   * - ``w_before_aw``
     - write beats that arrived before their address
   * - ``switches_requested``, ``switches_taken``,
       ``both_referenced_switches``, ``refused_writes_tried``
     - what the host program did
   * - ``irq_services``
     - interrupts serviced
   * - ``rec_stall_longest``, ``cand_wait_longest``
     - the longest wait of a record word and of a candidate

Full-traffic scoreboard
-----------------------

The full-traffic tests run every device model at once on its own seeded
schedule, so no record is predicted before the run. ``dv/top/traffic_check.py``
instead replays the logs of the run in cycle order and decides, record by
record, whether the block did something the interface specification allows
for the times the testbench observed. It rebuilds the registers and both
banks from the accepted APB writes, the switches from the STATUS reads and
the epochs in records, each beam's rows from the packets sent, each row's
writes and responses from the memory log, and from these the ring pointers
of every generation. Each reset starts a new era, and a record must belong
to a candidate accepted in its own era.

Where the logs fix a pointer move only to within a few cycles, the check is
made at both ends of that interval and either outcome is accepted. A move
with no latency stated in the specification (a write response reaching
``committed``, a packet reaching ``expected``) is allowed up to 80 cycles
after its cause, the bound the specification gives for a queue drop and the
admission hold.

A row-buffer place is judged at the ports for the sequence beat of each
packet, accepted at edge n. An earlier row surely freed its place if its
last W beat was accepted at edge n + 3 or earlier (``FREE_BY``), and surely
held it while the W beat four places before its last (``HELD_BEHIND``) was
accepted at edge n + 1 or later. Between these bounds either outcome is
accepted. A row whose packet is never written is a refusal for lack of
row-buffer space only while four places were possibly held, and every such
refusal must appear in counter 4. A row that is written while four places
were surely held is reported. A short or long packet must be counted in
counter 2 or 3 when fewer than four places were possibly held, and only in
counter 4 when four were surely held. Between these bounds either counter
is accepted.

A packet whose sequence beat falls within 16 cycles of a generation bump is
placed in the generation whose slot address it was written to first. A row
that is never written (refused or recorded invalid) is placed by the next
written row of its beam, which lies in slot 0 of the new layout when the row
is old and one slot further on when the new generation starts at the row.
A beam may count as started for admission from the sequence beat of its first
packet on, and must count as started for a candidate accepted 66 cycles or
more after that packet's ``tlast`` (``STARTED_LATE``). This is the bound of
the interface specification with the 64 cycles by which waiting rows and
write responses can delay it.

Read bursts are attributed to jobs from the order the specification fixes.
Jobs read the ring one after another in dispatch order, subbands in order
and rows ascending within a subband, and the records of dispatched jobs
leave in that order. The scoreboard therefore walks the results and
GENERATION drops in record order and takes from the AR log, in issue order,
exactly the bursts that the model's subband spans give each job (addresses
and lengths). The spans follow the delay mode of the job's bank, so a
linear-mode job must read the extra row of every span and a nearest-mode job
must not. A GENERATION drop counts as a dispatched job only when its last
row can have been committed before the drop began. A job dropped while it
waited in the queue never read, and its drop can leave ahead of the result
of a job that read the same rows. A GENERATION drop therefore keeps the
bursts it would take only when a generation check after the change of its
generation can have dropped it: the return of one of those bursts, or of a
burst issued before them, no more than 4 cycles before the change, or an
issue check that stopped its reads, which requires bursts of its span left
unissued and the next burst on AR presented no earlier than 4 cycles before
the change. A job whose bursts had all returned earlier made its last
generation check before the change, so its drop came from the queue. The
specification places the return check at the last beat and gives no latency
for it, so the scoreboard allows the 4 cycles that it states for the issue
check. Otherwise it takes no burst, and the bursts stay with the job
that read them. A burst the job did not issue, because the
subband or the burst was not read or the job was dropped, is skipped, and
the missing beats then call for GAP or a GENERATION drop. A burst that is
neither the next burst of the current job nor one of a later job is
reported. A burst is only taken by a job that was accepted before the burst
was issued, whose record had not begun and whose last row can have been
committed before the burst was presented, and by a result only if the burst
returned before the result began. A subband that the job's vector shows as a
token (GAP with F, Q, P, n and x all zero) takes no burst, and neither does
a subband with a row recorded invalid more than 80 cycles before the burst
was presented, because such a subband is never read. A job that skipped its
reads therefore cannot take those of the next job. Bursts left after the
last record of an era that ends in a reset must belong to jobs abandoned by
that reset. The beats of each burst are taken by ID, in issue order within
the ID.

A result is checked against the reference model as follows. Every beat of
the job's bursts is compared with the samples of the row it should hold, and
the result must leave after its last burst returned. A subband that read a
wrong beat must carry RACE or GAP, and one with an error response must carry
RDERR. A subband without GAP, RACE or RDERR must equal the model exactly in
F, Q, P, n, x and its flags, computed from the packets as sent in the delay
mode of the job's bank, with every delay clipped to D of the bank's
``C_MAX`` and with the subband's on-pulse width ``W_j = on + X_j``. X_j is
formed twice, by the reference model and by ``dv/top/traffic_arrival.py``
from its own decode of the TAIL and SCALE writes, and the two must agree.
The admission checks and the spans take the job's ``X_max`` from the
largest SCALE of the bank's subbands. TABLE must be set exactly on the subbands with a channel that
meets the TABLE condition, whatever their other flags, tokens included.
Without a vector, TABLE in the result flags is required when a subband is
clipped. RACE on a subband whose beats were all right is
accepted only when, by the record, ``issued`` had passed the burst's oldest
row by more than ``RING_DEPTH``, ``oldest valid`` had passed it or the
generation had ended. The fit is compared with a float64 fit of the block's
own fluences within the tolerances of the Fit section of the specification.
The arrival is checked with a second implementation of the specification
in ``dv/top/traffic_arrival.py``, which also sums F, Q, P and n beside T and
must agree with the reference model on all five. On a subband compared
exactly, T and ARRIVAL are part of that comparison, and tau and ``err_tau``
must lie within the bounds of the Arrival section of the specification
around their float64 values from the exact sums and W_j. They must be 0 for W = 1
and on a subband that is not measured, and a subband with GAP, RACE or
RDERR must carry neither ARRIVAL, tau nor ``err_tau``. A token must have T
0. The spectral fit uses the subbands whose only flag is ARRIVAL. In linear
mode the DM fields are compared with a float64 weighted fit of the
vector's arrivals, each moved by half its subband's tail, over the subbands
without a flag (DM count and
DM_SINGULAR exactly, the offsets within 2% of their errors and the errors
within 2%, each or within half a unit of the last place, and the DM
chi-square within 2% plus 0.01 while every arrival weight is below 2^17),
and a determinant within 0.1% of ``DET_THRESH`` may go either way. In
nearest mode every DM field, the DM count and DM_SINGULAR must be 0. Without a vector, the DM fit is tried with every combination of read
flags that the subbands may carry, as the spectral fit is, and ARRIVAL in
the result flags is required only from subbands that cannot carry a read
flag. On the block, ``top-traffic-mixed`` checks the arrival of 3,957
subbands (1,029 of them ARRIVAL, 1,843 with a nonzero tail), the DM fields
of 840 results and 90 linear-mode DM fits, whose DM offsets lie within
0.001 of their errors of the float64 fit.
Drop reasons are checked against the admission order at intake and, for
queue drops, against the pointers, ``MARGIN``, ``TIMEOUT`` and the possible
queue occupancy up to the record. The intake checks are made with the
pointers of the edge at which the candidate was accepted and of the edge
before. ``s_axis_cand_tready`` must be low in the three cycles after an
intake. A candidate after which it is seen high again later than the fourth
edge may have waited behind a held one or through the hold of a bump, and
its checks are also made with the pointers of every later edge up to the
one at which tready is high again, or up to the first word of its record if
that comes earlier. A candidate's outcome that only these later edges allow
is printed and counted. A candidate accepted at the edge of a switch latches the bank that
was active before it, and the block may check it against the ring as it
was before the bump, admit it and drop it with GENERATION after the hold. Bit 22 of word 1 must show the delay mode
of the job's bank in a result, and bits 22 and 21 (DM_SINGULAR) must be 0 in
a drop.

A job's bank reference retires at the edge after the one that accepts the
last word of its vector when it has one, or else of its record
(``RETIRE_LAG``). Every switch request to a written and consistent bank is
checked against the references of its target at the edge at which the
switch takes effect. It must be refused when a job of the target retires
later, and accepted when none does and no generation bump began within the
160 cycles before, which cover the admission hold. A switch that takes
effect at the edge accepting the last word of its target's last record is
therefore refused, and one edge later accepted. A switch must complete
within 2,000 cycles of the retirement of the last record of the old epoch.
A write of SCALE above 1.0 must be refused, and it is the only refusal of
an access to an inactive bank without references that is legal. When a job of the old epoch is abandoned by a reset, the old bank
stays referenced until the reset, and every STATUS read after the switch
must then show DRAINING. Each counter read must lie between the events
that surely happened since the last clear and those that possibly did. A
read may take the value at any edge of its access, which begins at most 4
cycles before it completes, so an event is surely counted only when it came
5 cycles or more before the read completed.
Every counter is checked this way. A write error whose last response comes
after its generation ended may or may not add an invalid range, because
the specification leaves open whether a range is recorded for a row that
can never be read again.

An invalid range is seen from the edge of its event, and at the latest 70
cycles after that event (``RANGE_LATE``). The event is the ``tlast`` beat
for a short row, the C/4-th sample beat for a long packet (which is earlier
than its ``tlast``), the sequence beat for a refused row, which is seen one
cycle later, and the last write response for a row with a write error. A
gap enters with the row of the packet that reveals it and takes that row's
event, the ``tlast`` beat when the row is written, and only from then on do
the rows of the gap count as recorded invalid for ``committed``. A range
whose generation ends within those 70 cycles may or may not be counted, as
for a late write error.
When the invalid-range table is full, every entry that may have reached the
table before the oldest one was surely there may be the one retired, so the
move of ``oldest valid`` it causes is only possible.

A result must carry its vector when ``VECTOR_EN`` was set from intake to
record. The one exception is the last result before a reset, whose vector the
reset may cut or come ahead of. A result has 7 words, a vector 1 + 7 x
subbands words, and the reserved bits of every subband must be 0.

The interrupt line may fall only within 4 cycles of a write of IRQ_STATUS
or IRQ_ENABLE, and may rise only when an enabled cause was seen since that
cause was last cleared (a record retired, an error response or refusal, a
switch). It must be high 80 cycles after an error response or refusal, and
2 cycles after the completion bound of a switch, unless the cause was
cleared or IRQ_ENABLE changed in between. A read error response is timed
from the last beat of its burst.

A case can ask for a least number of result records (``min_results``), of
GENERATION drops of jobs that had issued reads (``min_generation_drops``)
of subbands with a clipped delay compared exactly, in nearest and in
linear mode (``min_clipped``), and of linear-mode DM fits checked
(``min_dm_fits``), and fails below any of them. The short cases ask for
about half the DM fits their seeds give, except ``traffic-bump``, whose few
bursts in windows of 3 rows or more give none.

The scoreboard prints one ``Error:`` line per fault (the first 50) and the
figures below, which it also appends to ``figures.txt``.

.. list-table::
   :header-rows: 1

   * - figure
     - meaning
   * - ``records_checked``, ``result_records``
     - records seen, and how many were results
   * - ``records_checked_MODE``, ``result_records_MODE``,
       ``subbands_exact_MODE``
     - the same counts for jobs of a bank in delay mode MODE (``nearest``
       or ``linear``)
   * - ``clipped_jobs_MODE``, ``clipped_subbands_MODE``,
       ``clipped_exact_MODE``
     - results in delay mode MODE with a channel that meets the TABLE
       condition, their subbands with such a channel, and how many of these
       were compared exactly with the model
   * - ``drop_records_REASON``
     - drop records per reason
   * - ``generation_drops_dispatched``
     - GENERATION drops of jobs that had issued reads
   * - ``intake_waits``, ``intake_late_outcomes``
     - candidates after which ``s_axis_cand_tready`` was seen high again later
       than the fourth edge, and records that only the pointers of an edge
       after the intake allow
   * - ``subbands_exact``
     - subbands compared exactly with the reference model
   * - ``token_subbands_table_set``, ``token_subbands_table_clear``
     - tokens whose TABLE was checked, with a channel that meets the TABLE
       condition and without one
   * - ``tail_subbands_exact_MODE``
     - subbands with a nonzero tail X_j compared exactly, per delay mode
   * - ``scale_writes_above_one``
     - SCALE writes above 1.0 seen, each of which must be refused
   * - ``switches_checked_against_references``, ``switches_near_retirement``
     - switch requests checked against the references of their target, and
       those within 2 edges of the retirement of one of them
   * - ``epochs_matched``
     - records whose epoch is that of the bank active at intake
   * - ``rows_lost``, ``rows_refused``
     - rows neither written nor legally refused, and rows refused for lack of row-buffer space
   * - ``switch_completion_worst``
     - cycles from the retirement of the last record of the old epoch to the first STATUS read with DRAINING clear (an upper bound)
   * - ``read_bursts_outstanding_worst``
     - largest number of read bursts outstanding
   * - ``read_bursts_attributed``
     - read bursts taken by a job in dispatch order
   * - ``index_worst``, ``error_worst_rel``
     - largest index difference and relative index-error difference against the float64 fit
   * - ``arrivals_checked_MODE``, ``arrival_flags_MODE``
     - subbands whose tau and ``err_tau`` were checked, and how many of them carried ARRIVAL
   * - ``dm_fields_checked_MODE``, ``dm_fits_MODE``, ``dm_singular_MODE``
     - results whose DM fields were checked, and of these the DM fits and the DM_SINGULAR results
   * - ``dm_offset_worst_share``
     - largest DM offset difference against the float64 fit, over its float64 error

``make top-traffic-scoreboard`` runs ``dv/top/test_traffic_check.py``, which
builds a small run of its own that must pass and then plants one fault at a
time. The clean run contains a linear-mode job and two jobs whose reads
overlap, and the test fails if those reads do not overlap. Its linear bank
in the first reset era and its nearest bank in the second declare a
``C_MAX`` below their largest delay constant, so every job of these banks
has a subband flagged TABLE. It has a long packet, and a counter read
placed so that the range of the long packet and that of a gap must be
timed from the events above. In the second era a job waits in the queue
on the rows that another job reads, and is dropped with GENERATION at a
layout change after those reads, with its record ahead of the other job's
result. The sequence beat of a row refused for lack of row-buffer space
comes 10 cycles before that change, so the row belongs to the old
generation and the first row of the new one is written to its slot of the
new layout. A second run is the same block with that row in the new
generation, so slot 0 of the new layout is never written and the range of
the row is counted. A third run adds a candidate whose rows lie beyond
``committed`` plus the ring depth, after which tready is low until 10 edges
after the ``tlast`` of a short packet that reveals a gap and brings those
rows within the ring. It is admitted and dropped with TIMEOUT, and the
scoreboard must count it as a late outcome. The scoreboard must pass all
three runs, must report each
fault below, and must accept 32 read bursts outstanding, the vector of the
last result cut by the reset, the reads of the job ahead of the queued one
moved to return 40 cycles before the layout change, a DM offset moved by 1%
of its error, and the whole run with ``VECTOR_EN`` clear in every CTRL
write and no vector records, in which the refused switch below moves to
the last word of the result. The linear bank of the first era has a window
entry with a tail of 3 rows and the scales 1.0, 0.5, 0 and 1/3, so its
subbands have tails of 3, 2, 0 and 1 rows, and one job uses that entry. Its
load writes one SCALE of 0x10001, which is refused. A switch back to the
first bank takes effect at the edge that accepts the last word of that
bank's last record, so it is refused. The clean run has a linear-mode DM fit of
three subbands, DM_SINGULAR results in linear mode and a subband whose only
flag is ARRIVAL. The faults marked with an asterisk must be reported by the
check they target (a burst that is not the next burst of any job, a TABLE
or ARRIVAL flag, a counter read or a lost row), not through a later effect,
and each arrival fault must be reported by the field it changed.

.. list-table::
   :header-rows: 1

   * - fault
     - log
   * - a changed F
     - records
   * - RACE cleared on a lapped subband
     - records
   * - a duplicate, missing or misplaced record
     - records
   * - a vector missing before a later record
     - records
   * - a wrong epoch
     - records
   * - a wrong P word of a clean linear-mode subband
     - records
   * - the delay mode bit cleared in a linear-mode result
     - records
   * - the delay mode bit set in a drop
     - records
   * - an impossible drop reason
     - records
   * - the extra row of a linear-mode span left unread
     - memory
   * - an extra row read by a nearest-mode job
     - memory
   * - a row never written
     - memory
   * - 33 read bursts outstanding
     - memory
   * - two read bursts of a job swapped
     - memory
   * - a burst of the next job issued among those of the one before
     - memory
   * - the last burst of the first of two jobs with overlapping reads
       swapped with the first burst of the second (*)
     - memory
   * - a burst issued before the commit of its job's last row (*)
     - memory
   * - a burst for each burst of a job, issued ahead of them, as if the job
       dropped from the queue on the same rows had read them (*)
     - memory
   * - the oldest of the four rows held at the refused row's sequence beat
       written before that beat, so that a place was free (*)
     - memory
   * - TABLE cleared on a clipped subband, and on a clipped RACE subband (*)
     - records
   * - F of a clipped subband as computed with its delays not clipped
     - records
   * - the dispatch and GAP counters read one high
     - APB
   * - the invalid-range counter read one high between a gap's revealing
       sequence beat and that row's ``tlast`` (*)
     - APB
   * - the invalid-range counter read one low 86 cycles after a long
       packet's C/4-th sample beat (*)
     - APB
   * - an interrupt pulse with no cause
     - interrupt
   * - in the third run, tready high again at the fourth edge after the late
       candidate, or 5 edges before the short packet's ``tlast``, and the
       candidate taken 90 edges after that ``tlast`` and dropped with FUTURE
     - candidates and records
   * - in the third run, tready high again two edges after an intake
     - candidates
   * - T of a clean subband one high
     - records
   * - ARRIVAL cleared on a subband whose centroid is near the window edge,
       set on a centred subband, and set on a RACE subband (*)
     - records
   * - tau or ``err_tau`` of a clean subband three units of the last place high,
       and tau on a NEG subband
     - records
   * - the subband count lowered by the ARRIVAL subband it includes
     - records
   * - the DM offset or the arrival offset moved by 3% of its error, either error
       or the DM chi-square 3% high
     - records
   * - the DM count one high, DM_SINGULAR set on a DM fit and cleared on a
       singular one, and a DM offset in a DM_SINGULAR result
     - records
   * - a DM offset or DM_SINGULAR in a nearest-mode result, and DM_SINGULAR in a drop
     - records
   * - in the run without vectors, the DM offset moved by 3% of its error, the
       DM count one high, and ARRIVAL cleared or set in the result flags
     - APB and records
   * - F of the subband with the longest tail as the window without its tail
       gives it (*)
     - records
   * - the DM words of the job with a tail as a fit of tau without the half
       tails gives them
     - records
   * - the SCALE write of 0x10001 accepted (*)
     - APB
   * - the refused switch moved one edge later, when the reference has
       retired (*)
     - APB

Ring pointer unit timing
------------------------

The ingest checker times a row or write completion waiting in the ring pointer unit only when it adds an invalid range to its beam's current generation, and it counts each beam's bumps and restarts itself to decide this. Rows and completions of an older generation add no range and can wait through any number of bumps, so they are not timed. The bump-chain phase of ``test-tb_hvf_ingest`` bumps 14 times back to back under a flood of 3-beat packets while the completions of a held window of failed writes wait up to 327 cycles (``ingest_chain_completion_wait_max``). It checks that every range of the current generation is seen from its stated edge and at most 64 cycles later, that the hold stays within 80 cycles and that no packet is refused.

Faults shown to fail the new checks
-----------------------------------

Each check below was added or tightened to close a gap that a real fault could pass. Each was shown to fail once, with the fault applied to a throw-away copy of the RTL or the testbench and run against the unchanged check. None of these faults is a switch in the product.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - check
     - fault applied to a copy
     - result
   * - ``a_snapshot_edge`` of the intake checker, ``top-beam-start``
     - RTL: every candidate held one cycle in the intake's skid register, so the ring pointers are sampled one edge late
     - the assertion fired in ``test-tb_hvf_cand`` (about 6,500 times, while the unit test's own scoreboard passed), ``top-basic`` (20) and ``top-restart-fence`` (6); ``top-beam-start`` failed on the assertion and, on its own comparison, on a candidate taken at the second edge after a one-beat first packet's sequence beat that gave a result
   * - ``a_snapshot_pointers`` of the intake checker
     - RTL: the sampled pointers taken one edge late at the right sampling edge
     - fired 18 times in ``test-tb_hvf_cand`` and once in ``top-traffic-mixed``; it did not fire in ``top-basic`` or ``top-restart-fence``, where no pointer changed in that cycle
   * - ``top-beam-start``
     - testbench: each bound, and the observed edges of the first packet, moved by one edge in the comparison
     - failed in every case
   * - ``top-rowbuf-place``
     - testbench: the held bound moved one edge earlier
     - failed on three trials; the free bound moved one edge later still passes, because the block frees a place with a cycle to spare there
   * - waiting-time assertions of the ingest checker
     - the earlier checker run with the bump-chain phase of ``test-tb_hvf_ingest``; RTL: the range of a current-generation row, or of a failed write, held 70 cycles before it is added
     - the earlier checker fired with no fault (301 cycles); with the held range the limited assertions fired (634 and 518 cycles), as did the testbench's own range timing
   * - APB decode assertions of the ``hvf_cfg`` checker
     - testbench: ``paddr`` changed in mid-access, and an access phase with no setup phase; RTL: the decode of an access set up in reset removed, and the table index captured in the setup phase only
     - ``a_setup_held`` and ``a_decode_registered``, ``a_access_after_setup``, ``a_access_bound_after_reset`` and ``a_decode_registered`` fired
   * - TABLE and F of clipped jobs in the full-traffic scoreboard
     - model without the clip of nearest mode, or of linear mode; the clipped mark of a subband cleared
     - ``top-traffic-mixed`` reported 16,030, 17,901 (8 of them in F) and 1,106 mismatches
   * - range timing, queue drops and a row refused before a bump in the scoreboard
     - scoreboard: a long packet's range timed from ``tlast``, a gap's from its sequence beat, the earlier attribution of bursts to a queue drop, and the data check of written rows removed
     - the planted cases of ``top-traffic-scoreboard`` passed with each earlier rule and fail with the new one, and the clean run failed without the data check
   * - own checks of the arrival cases
     - records written from the model's expectation, with ARRIVAL cleared on every subband or set on every subband, DM_SINGULAR cleared, the DM count set to 16, the subband count one low, and the DM offsets rounded to a quarter code as a staircase would
     - the unchanged records passed every case, and each change failed the case it targets (``arrival-w1``, ``arrival-w2``, ``arrival-cut``, ``arrival-single``, ``arrival-dm-sweep``, ``arrival-dm-low``) with 5 to 18 errors
   * - ``top-range-pairs``
     - model: the earlier block model, which added a gap and the short or long row after it as two ranges and left issued behind a short or long row; then the same model with one range for each pair
     - 20 mismatches with the earlier model (12 results expected as EXPIRED drops, an EXPIRED drop expected as a result, counter 1 expected as 64, 76 and 93 where the block read 32, 38 and 47, and the admission, GAP and EXPIRED counters); 3 with one range for each pair (the candidate a row before the lapped beam's oldest valid row, and the admission and EXPIRED counters)
   * - outstanding write bursts of ``test-tb_hvf_ingest``
     - RTL: the write burst queue set back to 64 entries, one short now that a response leaves it a cycle after it arrives
     - ``a_no_push_full`` of the queue fired, then ``a_b_expected`` and ``a_row_known``

Figures
-------

A test reports a measured figure as a line ``FIGURE <name> <value>``, for
example ``FIGURE read_data_use 0.91``. ``make test`` collects the figures of
all tests into ``build/figures.txt`` as ``<test> <name> <value>`` and prints
them before the closing line. A figure is only reported. The test itself
compares it with its target and fails when the target is missed.

Known issues
------------

``dv/known_issues.txt`` lists tests that are known to fail, one per line,
with the reason after a ``#``::

   tb_hvf_unit__variant  # what fails and why

A listed test still runs. If it fails, it is reported as ``KNOWN-FAIL`` and
does not fail the run. If it passes, it is reported as ``KNOWN-PASS`` and
should leave the list. Known issues are counted on their own line before the
closing line. A planted fault that is known to survive is listed as
``mutant-ID`` in the same way, and its row still runs and is reported as
``KNOWN-SURVIVED``.

Lint
----

Lint runs on the three shipped builds, ``rtl/hvf.f`` (4,096 channels, 16
subbands, window 1,024), ``rtl/hvf_narrow.f`` (1,024 channels, 32 subbands,
window 32) and ``rtl/hvf_wide.f`` (8,192 channels, 8 subbands, window
1,024), for every top in ``LINT_TOPS``. A Verilator waiver is either a
``/* verilator lint_off RULE */`` comment in the source with its reason next
to it, or a line in ``rtl/lint_waivers.vlt`` under a comment that gives the
reason.

``make elab`` reads the same builds with the ASAP7 macros selected, as
synthesis does, and refuses latches, combinational loops, and undriven or
multiply driven nets. The macro models are read as trusted cells there.

Protocol models
---------------

``make model`` runs every Murphi model ``dv/protocol/*.m`` through rumur,
compiles the checker with ``-O2 -mcx16`` and runs it for at most five
minutes. It fails if rumur is missing or no model is found. It is not part
of ``make ci``.
