Mutation check
==============

The mutation check measures how well the unit tests catch faults in the RTL.
A mutant is a deliberate test bug: one line of a unit's RTL is changed in a
copy of the ``rtl`` tree under ``build/mutants/<id>``, and the unit test named
for it is run on that copy. The files in ``rtl`` are never changed, and no
mutant is a define or parameter of the product. The check holds three
mutants in each of the ten units, half of them in control logic, further
rows drawn from the lines that a change added or modified, and rows that
bring back the faults of rows that had left the table.

Every mutant is a row of ``dv/mutants/table.tsv``. The table is committed
before any of its mutants is run, so the result of a run cannot steer the
choice of lines.

Running the mutants
-------------------

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make mutants``
     - every row whose ``ci`` column is ``yes``
   * - ``make mutants-all``
     - every row of the table
   * - ``make mutant-ID``
     - one row, for example ``make mutant-m07``

For each row, the named test is first run on the unchanged RTL, as
``make test-NAME`` runs it, and must pass. The ``rtl`` tree is then copied,
the row's line is replaced, and the RTL files of the test's list are parsed
by slang with the module under test as top. The testbenches are left out of
this build check, because some of them use constructs that only the
simulator accepts. The test then runs in the simulator with the same command
and seed as ``make test``, under a wall-clock limit of ``MUTANT_TIMEOUT``
seconds (300 by default). The run is stopped at the first error line, since
the test has failed by then and a broken design can print an error in every
cycle. Only the first megabyte of its log is kept. Mutants run in parallel,
as tests do. Each mutant prints one line when it ends, and the target closes
with a summary of all of them.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - ``KILLED``
     - The test failed: a mismatch, a failed assertion or the testbench's
       own cycle watchdog reported an error, or the run ended without
       ``TEST PASSED``.
   * - ``SURVIVED``
     - The test passed with the mutant in place.
   * - ``KNOWN-SURVIVED``
     - The test passed, and ``dv/known_issues.txt`` lists the row as
       ``mutant-ID``. The row is reported and does not fail the target.
   * - ``PROVED``
     - The test passed, and the proof named in the row's reason showed the
       mutated design equivalent to the unchanged one. A proved row is
       resolved and is not a waiver.
   * - ``WAIVED``
     - The test passed, and the row carries a waiver with its reason.
   * - ``FAIL``
     - No verdict: the line was not found, the copy did not parse, the test
       fails without the mutant, a wall-clock limit was reached, the
       simulator exited non-zero without an error line, or a claimed
       equivalence was not proved.

A target fails on any ``SURVIVED`` or ``FAIL`` verdict, when the table holds
more than two waivers (rows whose reason does not claim equivalence), and
when ``make mutants`` finds no row marked for CI. A build error or a
time-out is never counted as a kill. The summary line gives the count of
each verdict apart.

When other edits move a line, the runner takes the copy of its old text
nearest to the recorded line number and reports the new number. If the old
text is found nowhere in the file, the row fails.

The table
---------

The table has one row per mutant and one tab between fields. Text fields hold
the line without its indentation.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - ``m`` and a serial number, never reused
   * - ``unit``
     - Unit folder under ``rtl``
   * - ``class``
     - ``control`` or ``data``
   * - ``file``
     - RTL file of the line
   * - ``line``
     - Line number of the statement, moved with it when other edits move it
   * - ``operator``
     - Fault applied, from the list below
   * - ``old``
     - Line as drawn, or as a rename of the same statement left it
   * - ``new``
     - Line with the fault
   * - ``test``
     - Unit test in ``dv/unit/<unit>`` that must catch it
   * - ``ci``
     - ``yes`` once the unit's own tests pass, so ``make mutants`` runs it
   * - ``waiver``
     - Empty, the proof of an equivalent mutant, or the reason a surviving
       mutant is accepted

Rows are only ever added, and a row is kept while the logic it faults is in
the design. When a change rewrites the line of a row, the row follows the
line that now does the same job, with the same operator at the same place,
and the results below name the row. A mutant that survives gets a new or
stronger test in the unit's own test folder, and the row then names that
test. A survivor that no test can kill is either proved equivalent or
waived, with its reason, and at most two rows carry a waiver. Every row is
marked for CI, so ``make mutants`` runs the whole table, and its summary
gives the number of rows in the table and of rows run, with the count of
each verdict, as figures of ``make ci``.

A reason that begins with ``equivalent`` is a proof, not a waiver, and is
proved again on every run. It ends with ``proved by eqy on MODULE``,
optionally followed by ``with NET, NET and NET unmatched``, or with one of
the other forms below. The named
module (the module of the changed line where none is named) is compared by
eqy, with the unchanged tree as gold and the mutated copy as gate, using
SymbiYosys with smtbmc and yices, depth 5, on each partition and every bit
of a net in one partition. Nets named as unmatched are not used as cut
points (the design is flattened first), so a register whose reset value
changed stays inside a partition together with the registers that decide
when it is read, and the proof compares them over cycles. The registers of
gold start undefined and an undefined gold bit is not compared, while those
of gate start at any value. The reset input stays free, so the proof covers
every run that starts with a reset. A matched net is a free input of each
partition that reads it, so the list must also hold any decode that carries
the read condition of the changed register, and not only the registers
behind it. The
mutant counts as proved only if eqy proves the two equal within
``MUTANT_PROOF_TIMEOUT`` seconds (1800 by default); otherwise the row fails.
A passed proof keeps only its eqy script and log under ``build/mutants/<id>``.

A reason that says ``proved by eqy and pdr on MODULE`` is proved in the same
way, except that each partition is first tried by Yosys's own induction
(``sat``, depth 5) and, where that is undecided, by abc's ``pdr`` engine
through SymbiYosys. Property-directed reachability finds an inductive
invariant of the partition itself, so it proves a partition in which a
register differs between the two designs only while a valid bit is low, even
when a stall can hold that state for longer than any induction depth. A
partition that ``pdr`` cannot decide fails the row. The ROMs that Yosys
infers from ``case`` statements are mapped to logic in such a proof, because
abc reads no memory cell.

A payload that counts only while its valid is high is named after the
module, as in ``proved by eqy and pdr on MODULE with PORT and PORT masked by
VALID``, optionally followed by ``and NET and NET unmatched``. The named module is then placed in a wrapper,
read into gold and gate alike, that zeroes each listed output while
``VALID`` is low, and the unmatched nets are named inside its instance. The
wrapper gives ``VALID`` and every other unmasked output out one cycle late
through a register, and the module's own output nets are left unmatched.
Because eqy uses every output port as a cut point, the mask would otherwise
see ``VALID`` as a free input and take any value. The same holds for logic
inside the module that shares a net with an output, such as the state decode
that drives both ``fit_res_valid`` and a ``case`` of ``hvf_fit``. Comparing
an output one cycle late in both designs compares the same values.

A reason that says ``proved by induction on MODULE`` is proved without eqy,
by one step of induction over the whole module. The unchanged tree and the
mutated copy are flattened, their memories are mapped to registers, and each
register of the copy is paired with the register of the same name in the
tree. Each register then becomes an input for its present value and an
output for its next value, and an asynchronous reset acts within the step as
it does in SymbiYosys. From any state in which the two registers of each pair
hold the same value, and for any inputs, the step must give equal outputs and
equal next values. Paired registers are taken to power up equal, so the two
designs then agree in all cycles, whether or not a reset comes first.

A register that the fault changes only while it is not in use is named as
``REG guarded by VALID``, for example ``proved by induction on hvf_cand with
drp_slot_s2 guarded by drp_valid_s2 and drp_slot_s3 guarded by
drp_valid_s3``. ``VALID`` is a register that is not guarded itself. It counts
as high while any of its bits is set, so a state register whose idle state is
zero can serve as a guard. Several registers joined by ``or``, as in ``REG
guarded by fit_state_q or fit_rd_valid_q``, give a guard that is high while
any of them is. The two copies of ``REG`` may then differ while the guard is
low, the step starts from each such state, and the next values of ``REG``
must be equal when the next value of the guard is high. The guard is
therefore an invariant that the step proves, not an assumption, and a wrong
guard fails the row.

A ``*`` in ``REG`` stands for any text, so one item can guard a family of
registers. Where ``REG`` holds exactly one ``*``, a ``*`` in the guard stands
for the same text, as in ``u_moments.mom_dx_d[*] guarded by
u_moments.mom_valid[*]``. Otherwise a ``*`` in the guard stands for any text,
and each register that it matches is part of the guard. A register that two
items match fails the row.

An output that the specification leaves undefined while its valid is low is
named as ``PORT masked by VALID``, where ``VALID`` is a one-bit output of the
module. The two copies of ``PORT`` are then compared only while ``VALID`` of
the unchanged tree is high. ``VALID`` itself is compared in every step.

Logic that is the same in both designs is merged before the check, so only
the logic that the fault reaches is bit-blasted. SAT sweeping in abc
(``&fraig``) then proves most checks at once, and each check that is left is
proved on its own cone by ``iprove``. Before that, each bit of a guard
register and each one-bit input of the module that the check reads, the reset
among them, is set to 0 and to 1 in turn. Where one value makes the check the
constant 0, the check can fail only with the other value, so that value is
set in the cone, and the search is repeated until no such bit is found. This
matters where a guarded register feeds a multiplier. While the guard is low,
the two designs multiply different values, and SAT cannot show two copies of
a multiplier equal when their inputs are equal only under a condition. With
the guard bit and the reset set, both copies read the shared state and merge.

An undefined value, such as an out-of-range select, is a free input, shared
by the two designs only where the logic that makes it is shared. The module
must have a single clock, taken on its rising edge, and no latch or black
box. The row fails when a register has no namesake in the other design, when
``iprove`` leaves a check undecided, or at the limit of
``MUTANT_PROOF_TIMEOUT``, and the status then names the first output or
register that differs. A passed proof keeps its scripts, the step module and
the logs under ``build/mutants/<id>/proof``.

Drawing the lines
-----------------

``dv/mutants/mutants.py draw UNIT...`` adds the rows of the named units,
reading the files listed in ``rtl/<unit>/<unit>.f`` that lie in the unit's
own folder. Files whose first line says they are generated are left out,
because a fault there belongs to the generator.

A candidate line belongs to a statement that can be mutated: a continuous or
procedural assignment, a net declaration with an assignment, an ``if`` or
``case`` condition, or the condition of a procedural ``for`` loop. Module
headers, declarations, instance connections, generate loops, comments and
the reset test of an always block are skipped. A line of a statement that
spans several lines is a candidate of its own. Within a line, the fault may
touch an expression but not the assigned target, an index, a part select,
a replication count or a system function argument.

A line is control when it is a condition, assigns a counter (the target
appears in its own sum), or assigns a target whose name marks a handshake,
enable, state, count, pointer, credit or event (for example ``valid``,
``ready``, ``en``, ``busy``, ``cnt``, ``ptr``, ``done``, ``take``). Every
other line is data. Each unit gets three rows. The units ``cfg``, ``cand``,
``fetch``, ``mask`` and ``fit`` get two control lines and one data line, and
``ingest``, ``delay``, ``integ``, ``log`` and ``out`` get one control line
and two data lines.

Lines are drawn with ``shuf --random-source``. The random source of each draw
is a stream of SHA-256 blocks of the seed in ``dv/mutants/seed`` and the
draw's key (the unit and class for lines, the file and line for a fault), so
the same RTL and seed give the same rows in any order of units. Lines whose
text is already in the table for the same file are skipped.

The fault of a drawn line is picked the same way: first an operator among
those that apply to the line, then one of its places in the line.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``not-cond``
     - Invert an ``if`` condition
   * - ``eq``
     - Swap ``==`` and ``!=``
   * - ``rel``
     - Swap ``<`` and ``<=``, or ``>`` and ``>=``
   * - ``arith``
     - Swap binary ``+`` and ``-``
   * - ``bitwise``
     - Swap ``&`` and ``|``
   * - ``logical``
     - Swap ``&&`` and ``||``
   * - ``drop-not``
     - Remove a ``~`` or ``!``
   * - ``const``
     - Swap ``1'b0`` and ``1'b1``, which also covers a wrong reset value
   * - ``drop-or``
     - Drop one term of an OR
   * - ``off-by-one``
     - Add one to a decimal constant (subtract one where it would overflow)

The test named in a drawn row is the unit test that covers the module of the
line (``tb_<module>``), or else the unit's main test ``tb_hvf_<unit>``.

Drawing from a change
---------------------

``dv/mutants/mutants.py draw-changed --since REV --rows N UNIT...`` adds N
rows to each named unit, drawn only from the lines that a change added or
modified. It scans the same files as ``draw``, with the same classes,
operators, seeded shuffle and keys, and keeps the candidate lines that
``git diff REV`` shows as added or changed in the working tree. A file that
does not exist at ``REV`` counts as added in full. Lines whose text is
already in the table for the same file are skipped, as in ``draw``.

Half of the rows of a unit, rounded down, are control lines. Where a unit has
too few changed lines of one class, the other class makes up the rest. A
unit with fewer than N changed candidate lines gets the lines it has, and the
command names it. The new rows have ``ci`` set to ``yes``, so the command is
used once the unit tests of the named units pass. The existing rows of a
unit do not count against N.

``mutants.py candidates --since REV UNIT`` lists the lines that such a draw
chooses from.

Results
-------

The table holds 83 rows, and every row is marked for CI. Rows m01 to m30
were the first draw of three rows per unit, and m31 and m32 were drawn for
``integ`` and ``log`` after m17 and m24 had left. Rows m33 to m47 were drawn by
``draw-changed`` from the lines that the linear delay mode added or
modified, two per unit where the unit had them (``out`` changed one
candidate line, and ``fetch`` and ``ingest`` none). Rows m48 to m53 were
drawn in the same way, two each from the lines that the registered APB
decode and port registers changed in ``cfg``, ``cand`` and ``ingest``.
Rows m54 to m65 were drawn by ``draw-changed`` from the lines that the
per-subband arrival and the DM fit added or modified, two each in ``cfg``,
``integ``, ``mask``, ``log``, ``fit`` and ``out``. They cover the edge-table
decode, the moment weight and its carry-select add, the ARRIVAL rule of
linear mode and the token's T, the tau divider's leading-one search and the
log-add sum, the DM solve's issue count and the fit's start state, and
DM_SINGULAR and word 6 of the result. Eight were killed by their unit tests
at once (m54, m56 to m59, m61, m62, m64). m60 is proved by eqy on
``hvf_log_div`` with the loop variable unmatched, because its extra pass
reads one bit past the input, which is never taken as set. m63 is proved by
eqy and pdr on ``hvf_fit`` with ``fit_few_q``, the state and its read
decode unmatched, because the start state loads ``fit_few_q`` before
``ST_START`` reads it (6 minutes). m55 and m65 change reset values that
are never used, and their eqy plans did not close. Both are proved by
induction with a guard, m65 with the engine's state register as its guard.

Rows m69 to m84 were drawn by ``draw-changed`` from the lines that the
scattering tail and the reference retirement from a register added or
modified, two each in ``cfg``, ``cand``, ``delay``, ``fetch``, ``integ``,
``log`` and ``fit``, one in ``mask``, which changed one candidate line, and
one in ``out``. They cover the subband enables and the settle flags of the
largest SCALE, the round-up carry and the sum of ``X_max`` in the intake,
the round-up and the span end of ``X_j`` in the delay unit, the write of the
fetch's tail table, the on-pulse end and the tail's zero extension in the
integrator, the width ``on + X_j`` in the mask, the slice sum shared by U
and ``U_T``, the run flag and outstanding count of the fit's shared solve
engine, and the bank flop of the reference release. Thirteen were killed by
their unit tests at once (m69, m71 to m80, m82, m83). m81 is proved by eqy
on ``hvf_log_slice_sum``, because the loop assigns every slice of the sum
before it is read. m70 and m84 change reset values that are never used and
are proved by induction, m70 with the settle flag guarded by the written
flags of the banks and m84 with the bank flop guarded by the release flop.

Rows m85 and m86 were drawn by ``draw-changed`` from the lines that keep the
reset off the bank, address and data of the channel-table macros, two rows
in ``cfg`` from 14 changed candidate lines, 13 of them control. m85 makes a
macro's write enable compare the wrong bank and is killed by
``a_write_enabled`` in ``tb_hvf_cfg``. m86 never captures the even half of
a gain read and is killed by ``tb_hvf_cfg``. The same change moved m03,
m48, m49, m55 and m66 to the lines where their statements now stand, and
the writes that followed the accept cycle moved m86 before it was run.

When the fit's two solves came to share one engine, the line of m62, the
outstanding count of the DM solve, went into the engine, and m62 followed
it there with the same operator. The guards of m27's proof were renamed to
their places in the engine. m27 moved to the reset copy of its line and m56
to the moment weight's copy, the copies of their text that they stood on
before, where the nearest copy of the text would have taken the other.

Rows m66 to m68 bring back three rows that had left the table. m17 and m24
left it when the linear delay mode rewrote their lines, and ``draw`` added
m31 and m32 for the same units, with other faults. The statements that did
their jobs stayed in the design. m01 left it with the stated reason that
its line went when the address decode of the access phase of ``hvf_cfg``
moved into the setup phase. That reason did not hold, because the same
change had moved m01 to the registered decode (``if (ap_depth_q) begin``),
which is still in the design, and no draw replaced it (m48 to m53 come out
the same with m01 kept). Each fault came back as an extra row with its
original operator, on the line that now does its job.

.. list-table::
   :header-rows: 1

   * - Row
     - Brings back
     - Fault
     - Verdict
   * - m66
     - m01
     - The ring-depth write enable of ``hvf_cfg`` is inverted
     - Killed by ``tb_hvf_cfg``
   * - m67
     - m17
     - The zero extension of a lane's delay entry in ``hvf_integ`` is
       filled with ones
     - Killed by ``tb_hvf_integ``
   * - m68
     - m24
     - The sum of the integer part and the fraction in ``hvf_log2`` becomes
       a difference
     - Killed by ``tb_hvf_log2``

m01, m17 and m24 had been killed in every run that held them, so no
survivor had left the table. Some rows changed while they stayed in it.
No row's unit, class or operator ever changed.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
   * - m01
     - Moved from ``if (ap_depth) begin`` to ``if (ap_depth_q) begin`` when
       the APB decode was registered, before it left the table.
   * - m20
     - Moved from ``sum_valid_e25`` to ``sum_valid_e26`` when the subband
       sum of ``hvf_mask`` gained a stage, so it stays on the first
       registered valid stage.
   * - m44
     - For one change, its line number pointed at the clear of the word
       counter in ``ST_VEC_READ``, a copy of its text, when the reset of
       ``hvf_fit`` was realigned. It was put back on the reset line, whose
       text then differed only in spaces. No run was made while it pointed
       at the clear.
   * - m15
     - Named ``tb_hvf_fetch_setup`` after it survived ``tb_hvf_fetch``.
   * - m25, m26
     - Named ``tb_hvf_fit_acc`` and ``tb_hvf_fit_fpmul``, new unit tests of
       the fit's accumulator and multiplier, instead of ``tb_hvf_fit`` in
       the change after the table was drawn. No record says whether they
       had survived ``tb_hvf_fit``.
   * - 32 rows
     - Line numbers moved to where the statements now stand, each to the
       copy of its text that the runner already took.

The reasons of m09, m12, m13, m30, m39 and m49 changed only in how they are
proved. After the linear delay mode, every row of the units whose RTL had
changed was run with ``make mutant-ID``, seed 1, at most three at a time on
eight cores shared with other work. These were m01 to m03, m07 to m12, m16,
m18 to m23 and m25 to m47. The rows of ``ingest`` and ``fetch`` (m04 to m06
and m13 to m15) were not run again then, although ``hvf_ingest_ring.v`` and
``hvf_fetch_issue.v`` had changed since the earlier run of ``make mutants``.
Every later run of ``make mutants`` ran them. The eqy proof of m09 took
about 29 minutes under that load, close to the 1,800 s limit, and the other
proofs took 2 minutes (m30), 3 minutes (m44), 6 minutes (m12) and 13 minutes
(m39). Every test outside a proof took under 10 s.

The proofs of m09, m12, m13, m30 and m39 were then moved to induction. Run
again with ``make mutant-ID`` at a load average of five to six on eight
cores, m09 took 81 s and 100 s in two runs, with its test. Of that, the two
designs took 13 s to 16 s to cut, in parallel, the step module 44 s to 52 s
with a peak of 1.6 GB, and ``iprove`` 8 s. m12 took 51 s to 65 s, m39 8 s to
9 s, and m13 and m30 2 s each. The proof of m09 fails, as it must, without
its guards, with ``drp_slot_s3`` guarded by ``drp_valid_s2``, and when
``drp_slot_s3`` is loaded from ``drp_pick``.

The induction step then took guards of any width, joined by ``or`` and named
with ``*``, masked outputs and the cofactor search, and m27 and m65 were
proved with it. Every induction row was run again with ``make mutant-ID`` at
a load average of 15 to 28 on eight cores shared with other work, at most
three at a time. m09 took 105 s, m12 85 s, m13 3 s, m30 4 s, m39 10 s, m55
165 s, m65 4 s and m27 733 s, each with its test. Of m27's time, the two
designs took 9 s to cut, the step module 74 s, and the sweep 135 s. The
sweep left 85 of the 795 checks, and their cones took 8.5 minutes.
m55, m65 and m27 were run once more with ``make mutant-ID``, two at a time,
on the RTL whose fit multipliers split their wider operand and whose
always-ready ports come from a flop of the reset synchronizer, at a load
average of about ten on eight cores: m55 took 135 s, m65 3 s and m27 649 s,
each with its test, and all three were proved.

The counts below are those of ``make mutants`` in a rehearsal of the CI
run on a clean clone of the RTL whose channel-table writes follow the accept
cycle, on eight cores shared with the whole-top layout. The longest proofs
took 467 s (m49), 443 s (m27), 275 s (m44), 246 s (m63) and 196 s (m55).

.. list-table::
   :header-rows: 1

   * - Verdict
     - Count
     - Rows
   * - ``KILLED``
     - 66
     - m02 to m07, m10, m11, m15, m16, m18 to m23, m25, m26, m28, m29,
       m31 to m38, m40 to m43, m45 to m48, m50 to m54, m56 to m59, m61,
       m62, m64, m66 to m69, m71 to m80, m82, m83, m85, m86
   * - ``PROVED``
     - 15
     - m09, m12, m13, m27, m30, m39, m44, m49, m55, m60, m63, m65, m70,
       m81, m84
   * - ``WAIVED``
     - 2
     - m08, m14

No row is left as a known survivor. Every row that passed its test is
resolved as follows.

.. list-table::
   :header-rows: 1

   * - Row
     - Resolution
   * - m08
     - Waived. ``>`` becomes ``>=`` in a node of the candidate tree, which
       changes the pick only when two valid leaves carry equal keys. A key
       holds the entry's rank, and the ranks of valid entries are a
       permutation, which the cand checker asserts in every test. An eqy
       proof would need that invariant of the 64-entry queue.
   * - m14
     - Waived. The remembered drop of a job is never set. Drops are found by
       the generation check, which keeps failing for the rest of the job, so
       each later subband still passes as one token from its first burst.
       The beats are the same and only the cycles spent on a dropped job
       grow. Neither document states a rate for dropped jobs, so no test may
       check it, and eqy cannot prove a change of timing equivalent.
   * - m30
     - Proved by induction on ``hvf_out_regs`` with ``rg_timer_q`` guarded
       by ``rg_running_q``. The timer is read only while ``rg_running_q`` is
       set, reset clears that bit, and the cycle that sets it loads the
       timer.
   * - m09
     - Proved by induction on ``hvf_cand`` with ``drp_slot_s2`` guarded by
       ``drp_valid_s2`` and ``drp_slot_s3`` guarded by ``drp_valid_s3``.
       The default of ``drp_pick`` is taken only when no entry is doomed. In
       that cycle the queue sees no drop claim and ``drp_valid_s2`` is
       loaded low. The slots of the drop pipeline are read only while their
       valid bits are set, and the queue reads its free and claim slots only
       with their valid bits, so the default slot is never used. A full drop
       buffer can hold the pipeline for any number of cycles, so the slots
       of the two designs can differ for longer than the induction depth of
       eqy, and eqy with ``pdr`` took about 29 minutes. The guards state the
       invariant, and the single step proves it in about a minute.
   * - m15
     - Killed by ``tb_hvf_fetch_setup``. The job-table generation is read at
       the issue stage (s8) and at the reorder buffer (r2) only for the
       slot of a span that has already written it at s1, so no test of
       ``hvf_fetch`` can see the reset value. An eqy proof on ``hvf_fetch``
       does not hold either, because a read beat on an ID with no burst
       outstanding, which AXI forbids, reaches the return check with an
       unwritten slot. The job table is an output of ``hvf_fetch_setup``
       and is zero after reset, as the microarchitecture document states.
       The new unit test compares it with its own model in every cycle,
       through a reset with spans in flight.
   * - m27
     - Proved by induction on ``hvf_fit``. The changed line is the reset
       value of the solver's fixed-point results, and every job start clears
       them before a pass or the solver reads them. Until the first job they
       differ between the designs, and they reach the result payload, the
       solver's load converter and the unreset stages of the moments
       pipeline with its multipliers. ``hvf_out`` takes the payload only
       while ``fit_res_valid`` is high, and the converter and the pipeline
       pass a value on only with its valid bit. The results are therefore
       guarded by the fit's state, ``fit_rd_valid_q``, the pipeline's valid
       bits and the solver's run bit, each data stage, partial product and
       converter stage is guarded by its own valid bit, and the five result
       fields of the payload are masked by ``fit_res_valid``. The eqy plan
       tried before, with the payload masked and the results, the solver's
       control and the pipeline unmatched, stopped at the 1,800 s limit with
       192 of 690 partitions proved, because induction and ``pdr`` on the
       partitions of the accumulators stayed undecided. The single step
       needs the cofactor search, because each guarded multiplier of the
       pipeline holds two copies that are equal only under the guard. The
       proof took about 12 minutes with its test. It fails, as it must,
       without the masks, on ``fit_res_index``, and without the pipeline's
       valid bits in the guard of the results, on ``u_moments.mom_r_d[7]``.
   * - m55
     - Proved by induction on ``hvf_cfg`` with ``ap_edge_q`` guarded by
       ``ap_bank_reg_q``. The changed line is the reset value of the
       edge-table select. Every capture loads it together with
       ``ap_bank_reg_q``, which reset clears, and the bank reads and writes
       the select only while ``ap_bank_reg_q`` is set. The eqy plans tried
       before, with the select, ``ap_go_q`` and ``ap_start`` unmatched and
       then with the bank's edge strobes and the access strobes as well,
       failed on the window-entry partitions, whose shared write strobe
       stayed a cut point. The proof took about 3 minutes with its test. It
       fails, as it must, with ``ap_window_q`` as the guard, on the bank's
       edge table, and against a tree whose ``ap_bank_reg_q`` resets to 1, on
       the select itself.
   * - m65
     - Proved by induction on ``hvf_out`` with ``oe_word6_q`` guarded by
       ``oe_state_q``. The changed line is the reset value of word 6 of a
       result. The word is read only in ``ENG_RECORD``, the engine leaves
       ``ENG_IDLE``, whose encoding is 0, only through a grant, and every
       grant loads the word, so the reset value never reaches the record
       port. The eqy and pdr plans tried before, with the register, the word
       count and the engine state unmatched and then with the grant and the
       emitted word as well, failed on the push data of the output register.
       The proof takes about 5 s with its test. It fails, as it must, with
       ``oe_vec_q`` as the guard, on the record data, and against a tree in
       which only a result grant loads the word, on ``oe_word6_q``.
   * - m39
     - Proved by induction on ``hvf_mask_pass2``. The loop runs once more with
       ``slot`` equal to ``ROW_LANES``, and that pass writes past the top of
       ``p2_vh_e10``. A write out of range changes nothing.
   * - m44
     - Proved by eqy and pdr on ``hvf_fit`` with ``fit_vec_data`` and
       ``fit_vec_last`` masked by ``fit_vec_valid``. The changed line is the
       reset value of the vector word counter ``fit_vec_word_q``. The
       counter is read only in ``ST_VEC_SEND``, which is entered only
       through ``ST_VEC_READ``, and that state clears it. Until the first
       vector, the designs differ only in the vector payload while
       ``fit_vec_valid`` is low. The counter, its decoded word
       ``fit_vec_word``, the state and ``fit_pass_read`` are kept unmatched.
       Yosys shares the state decodes of ``fit_pass_read`` and
       ``fit_res_valid`` with the selects of the state's ``case``. As cut
       points they let two arms be selected at once, and pdr then found a
       trace that the design cannot take. The wrapper therefore gives every
       unmasked output out through a register. The same proof fails, as it
       must, when ``ST_VEC_READ`` loads the counter with 1 instead of 0.
   * - m49
     - Proved by eqy on ``hvf_cfg`` with ``ap_fwd_q``, ``ap_go_q`` and
       ``ap_start`` unmatched. The changed line is the reset value of the
       forwarded-access decode ``ap_fwd_q``, which is read only while
       ``ap_start`` is high. That needs ``ap_go_q``, which is set only in the
       cycle after a capture, and every capture loads ``ap_fwd_q``. With
       ``ap_start`` matched, the partitions of the access state machine took
       it as a free input, and the proof failed two cycles after a reset
       with a start that the design cannot take. The proof took 4.5 minutes
       on eight shared cores. It fails, as it must, against a gold whose
       ``ap_go_q`` also resets to 1, because an access then starts in the
       first cycle after reset and reads the reset value of ``ap_fwd_q``.
   * - m12
     - Proved by induction on ``hvf_delay``. ``<`` becomes ``<=`` in the
       minimum of two accumulated delays, which differs only when the two
       are equal, and then both arms give the same value.
   * - m13
     - Proved by induction on ``hvf_fetch_issue``. The fault sets the pad
       bits above the sum in a difference of which only the low
       ``HVF_SBGRP_W`` bits are used, and those do not depend on the pad.
   * - m60
     - Proved by eqy on ``hvf_log_div`` with the loop variable
       ``num_bit`` unmatched. The leading-one search runs once more and
       reads the numerator one bit past its top, which is never taken as
       set, so the position it finds is unchanged.
   * - m63
     - Proved by eqy and pdr on ``hvf_fit`` with ``fit_few_q``,
       ``fit_state_q`` and ``fit_pass_read`` unmatched. The changed line is
       the reset value of ``fit_few_q``, which is read only in
       ``ST_START``, and the job start that enters it loads the flag. The
       state and its read decode are kept unmatched, because as cut points
       they would be free inputs.
   * - m70
     - Proved by induction on ``hvf_cfg`` with ``u_bank.bk_settle_s2``
       guarded by the written flags of the banks. The changed line is the
       reset value of the second settle flag of the largest SCALE. A bank's
       settle flag is read only with its written flag in the switch
       decision, a bank is unwritten from reset until its first write, and
       the flag takes the first settle flag at every edge after reset.
   * - m81
     - Proved by eqy on ``hvf_log_slice_sum``. The changed line is the
       default of the high slices in a combinational block, and the loop
       assigns every slice before the block's output reads it.
   * - m84
     - Proved by induction on ``hvf_out`` with ``out_ref_bank`` guarded by
       and masked by ``out_ref_release``. The changed line is the reset
       value of the bank flop of the reference release, which counts only
       while the release flop is set, and the edge that sets the release
       flop also loads the bank flop.
