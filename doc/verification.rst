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
     - ``lint``, ``test`` and ``elab``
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
specification allows.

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
``top-gen-wrap-sink`` ten jobs ahead stop the long job after 1,048 of its
3,224 beats. That number of jobs suits the present buffering of the record
path. A change of buffering shows as a failure of this condition, and the
case parameter ``ahead`` must then be set again.

``make top`` runs the set that ``make test`` includes. ``make top-long``
runs the long ones, named in ``TOP_LONG_TESTS`` of ``dv/top/top.mk``, each
with a time limit of one hour (``TOP_LONG_TIMEOUT``). ``TOP_SIM=verilator``
runs a test in Verilator instead of the simulator. ``make top-refmodel``
checks the reference model itself against worked cases and against NumPy
and SciPy fits.

Assertions that a unit is idle in reset skip the first clock edge of a
run, because a reset that is low from time zero clears the flops only at
that edge.

Throughput and accuracy runs
----------------------------

The survey configuration is the default build with 4,096 active channels
in 16 subbands of 256. The cases ``throughput`` and ``accuracy`` of
``make top-long`` measure the block there. The other cases below are
shorter or use narrower subbands, and most of them run in ``make test``.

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
``throughput-short`` checks only the last.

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

Accuracy
~~~~~~~~

An accuracy case injects bursts with an index drawn uniformly from -10 to
+10, a DM code from 0 to 4 and window entry 7 (on 2, pre 4, post 4,
guard 1). The first half is fitted as a power law from bank 0, and the
second half as a running power law from bank 1, with a curvature drawn
from -20 to +20. Each burst is scaled so that its weakest subband has a
nominal S/N drawn from 5 to 20 against the mean noise level. Every result
is compared with a float64 fit of the subbands as described in the
specification, and the largest index difference and relative index error
difference are reported as ``index_worst`` and ``error_worst_rel``.

The survey cases enable fluence vectors, so the F, Q, n and x of every
subband must equal the model exactly. They also hold every subband to an
S/N of at least 5 in the data as written. The model integrates each burst
from the generated rows and takes the S/N of a subband as F divided by the
square root of its variance W (N + W) / (N - 1) Q. A burst whose weakest
subband measures below 5 stays in the data, but no candidate is sent for
it. The lowest S/N of a measured subband is reported as ``snr_lowest`` and
the number of bursts left out as ``bursts_rejected``.

.. list-table::
   :header-rows: 1

   * - case
     - run by
     - subbands x channels
     - bursts
     - beams
     - S/N of every subband
     - vectors
   * - ``accuracy``
     - ``make top-long``
     - 16 x 256
     - 2,000
     - 8
     - measured, 5 or more
     - yes
   * - ``accuracy-survey``
     - ``make test``
     - 16 x 256
     - 100
     - 8
     - measured, 5 or more
     - yes
   * - ``accuracy-8x32``
     - ``make top-long``
     - 8 x 32
     - 2,000
     - 32
     - nominal only
     - no
   * - ``accuracy-short``
     - ``make test``
     - 8 x 32
     - 64
     - 8
     - nominal only
     - no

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
closing line.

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
