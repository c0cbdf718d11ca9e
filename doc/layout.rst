Layout
======

The default build of ``hvf_top`` has about 680,000 cells, far past the
40,000 cells up to which the specification lays out a block whole, so it is
laid out unit by unit. Each of the ten units below the top is
synthesized and then placed, clock-tree synthesized and routed on its own,
out of context, with the ASAP7 macros that its RAM wrappers select. Every
unit uses the same flow configuration (``syn/config.mk``) and the same
constraints (``syn/hvf.sdc``), with ``DESIGN_NAME`` set to the unit. The top
level itself, which holds the reset synchronizer and the wiring between the
units, is laid out only in the run of the whole top described below.

Flow
----

``make pnr-TOP`` runs one unit and ``make pnr`` runs all ten in turn, the
smallest first. For each unit the steps are:

#. Synthesis as ``make synth-TOP`` does it, at the slow corner with
   ``syn/hvf_synth.sdc``. The inner stages of synthesis are kept for the
   equivalence check.
#. The stock OpenROAD-flow-scripts flow for ``asap7`` on that netlist, from
   floorplan to the final report. Clock tree synthesis and hold repair are
   the flow's own, except that ``hvf_mask`` has a second hold repair after
   global routing (see Settings).
#. A check of the flow's final metrics and reports.

After the last unit, ``make pnr`` proves every routed netlist equal to its
RTL and runs the gate-level checks on the synthesized ``hvf_top``. Their
results are given in the gate-level document.

Timing is analysed at two corners, WC (slow cells) and BC (fast cells), at
the clock period of 2,353 ps. Every input has a maximum delay of 40% and a
minimum delay of 5% of the period, and every output a maximum delay of 40%
and a minimum delay of zero. The only exception is ``rst_n``, which is a
false path because it asserts asynchronously and is released through
``hvf_reset_sync`` in the top level.

The tool that runs each step is given in ``tools/README.rst``.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Variable
     - Value
     - Use
   * - ``CORE_UTILIZATION``
     - 40 (18 for ``hvf_mask``, 30 for the whole top)
     - Core area from the cell area
   * - ``PLACE_DENSITY``
     - 0.60
     - Global placement target density
   * - ``MACRO_PLACE_HALO``
     - 2 2 (6 6 for the whole top)
     - Keep-out around each macro (um)
   * - ``HOLD_SLACK_MARGIN``
     - 0 (30 for ``hvf_mask``, 50 for the whole top)
     - Margin that hold repair aims for (ps)
   * - ``CORNERS``
     - WC BC
     - Timing corners
   * - ``POST_GLOBAL_ROUTE_TCL``
     - ``syn/grt_hold.tcl`` (``hvf_mask`` only)
     - Second hold repair after global routing
   * - ``HVF_HOLD_BUFFERS``
     - 40 (``hvf_mask`` only)
     - Buffer cap of the second hold repair (% of the cells)
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/final_corners.tcl``
     - Worst paths per corner and open nets

A unit takes its own utilization from ``HVF_UTILIZATION_<unit>`` in
``syn/config.mk``, and so do the halo, the hold margin and the cap of the
second hold repair. ``hvf_mask`` is laid out at 18%, because at 40% its
global route left thousands of gcell edges over capacity, and at 25% still
1,501 once its pool words carried the centred moment.

The flow's own hold repair stops once it has added buffers for 20% of the
cells. A unit that sets ``HVF_HOLD_BUFFERS_<unit>`` gets the global-route
hook ``syn/grt_hold.tcl``, which repairs hold again to the same margin with
that cap, in two rounds. Each round runs in an incremental global route and
is legalized, because routing the new buffers around congestion takes back
part of the margin of the first round.

The synthesis of the whole top differs from that of ``make synth`` in one
setting: it copies every register without a reset that has more than 128
readers (``PNR_COPY_FANOUT_hvf_top``), and shares its readers out among the
copies, counting the power-up value of such registers as unknown. A unit's
wide selects are spread far in the whole top, where a single register could
not reach its readers in time. Registers with a reset stay single, because
the synthesis constraints name their reset pins. The unit layouts take no
copies, because the equivalence check pairs registers one to one.

The final-report hook writes ``6_finish_corners.rpt`` with the three worst
setup and hold paths of each corner and the count of signal nets that have
no wire. The flow's own metrics give only the worst slack over both
corners.

Pass criteria
-------------

A unit passes only if all of the following hold:

* the flow ends without error and writes the routed netlist,
* every signal net with two or more pins has a wire,
* the detailed router reports no violation,
* the worst setup and hold slacks are zero or more at both WC and BC.

A missing report or a figure that cannot be read fails the unit. A unit
whose flow runs past 30 minutes is stopped and fails.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Contents
   * - ``build/pnr/TOP/6_final.v``
     - Routed netlist, without fill and tap cells
   * - ``build/pnr/TOP/synth/TOP.v``
     - Synthesized netlist
   * - ``build/pnr/TOP/synth/stages``
     - Inner stages of synthesis for the equivalence check
   * - ``build/pnr/TOP/figures.txt``
     - One line of figures for the unit
   * - ``build/pnr/summary.txt``
     - Figures of every unit run so far, with the failing checks and paths
   * - ``build/pnr/TOP/flow.log``
     - Log of the flow; its reports are under ``reports/`` and ``logs/``

Results
-------

Measured by ``make pnr``, one unit after another, with ``JOBS=3`` and
``PNR_THREADS=3``, on a shared machine of eight cores that ran the whole-top
layout and simulations at the same time. ``hvf_cfg`` was laid out by
``make pnr-TOP`` on the RTL whose channel-table writes follow the accept
cycle, with ``JOBS=2`` and ``PNR_THREADS=2``. The other nine units were laid
out in a tree whose RTL differed from this one only in ``hvf_cfg``, and each
gave the figures of its run before, which was made before the constants of
the fit moved into an include file. Every routed netlist was proved equal
to its RTL with ``make equiv-TOP EQ_FROM=routed``.
The target of each figure is given in its heading. Cells are the standard cells
after layout, buffers and tap cells included, without fill. Area is that of
the standard cells and macros. Violations are those of the detailed router,
and the minutes are the flow's wall time. Every unit passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Setup WC (ps, >= 0)
     - Setup BC (ps, >= 0)
     - Hold WC (ps, >= 0)
     - Hold BC (ps, >= 0)
     - Violations (0)
     - Open nets (0)
     - Minutes (< 30)
   * - ``hvf_out``
     - 10,446
     - 1,390
     - 330
     - 401
     - 24.9
     - 34.0
     - 0
     - 0
     - 0.9
   * - ``hvf_delay``
     - 32,339
     - 14,465
     - 374
     - 924
     - 34.4
     - 14.4
     - 0
     - 0
     - 2.4
   * - ``hvf_integ``
     - 108,234
     - 20,589
     - 254
     - 877
     - 44.4
     - 10.9
     - 0
     - 0
     - 3.6
   * - ``hvf_log``
     - 83,181
     - 12,418
     - 114
     - 820
     - 38.6
     - 12.4
     - 0
     - 0
     - 4.7
   * - ``hvf_cfg``
     - 85,357
     - 27,588
     - 369
     - 907
     - 65.3
     - 30.4
     - 0
     - 0
     - 3.7
   * - ``hvf_fetch``
     - 67,707
     - 13,111
     - 280
     - 471
     - 48.0
     - 4.0
     - 0
     - 0
     - 1.8
   * - ``hvf_fit``
     - 131,052
     - 19,108
     - 144
     - 848
     - 25.9
     - 11.7
     - 0
     - 0
     - 3.8
   * - ``hvf_ingest``
     - 95,927
     - 19,440
     - 321
     - 471
     - 57.4
     - 7.0
     - 0
     - 0
     - 1.9
   * - ``hvf_mask``
     - 279,558
     - 52,848
     - 173
     - 804
     - 23.6
     - 12.4
     - 0
     - 0
     - 7.5
   * - ``hvf_cand``
     - 140,534
     - 18,866
     - 121
     - 369
     - 58.3
     - 21.1
     - 0
     - 0
     - 3.9

The smallest setup margins are 114 ps at WC in ``hvf_log`` and 369 ps at
BC in ``hvf_cand``. The smallest hold margins are at BC, 4.0 ps in
``hvf_fetch`` and 7.0 ps in ``hvf_ingest``. The BC setup margin of
``hvf_ingest`` and ``hvf_fetch``, 471 ps, is the feed-through from their
``port_rdy`` input to their ready outputs, which the unit constraints allow
20% of the period; in the top level that input is a flop of the reset
synchronizer.

``hvf_mask`` took five runs on the RTL with the arrival. At 25% its global
route left 1,501 gcell edges short of tracks, because the pool words grew by
the centred moment, so the unit is laid out at 18%. At 18% it missed hold at
BC by 15.9 ps, and by 12.9 ps with a 30 ps hold margin
(``HVF_HOLD_MARGIN_hvf_mask``), on the paths from the input register to the
write-data pins of the pool macros. The clock of these pins arrives about
37 ps after that of the register, and they need 50 ps of hold. A fourth run
of the same settings gave the same figures.

These paths were left short because hold repair reached its buffer cap
first. The inputs of the unit, among them the 3,968 bits of ``int_fw_data``,
missed hold by up to 467 ps at WC, because the minimum input delay of 118 ps
is counted against a clock insertion delay of about 620 ps at the input
register. The flow's repair after global routing spent 35,977 buffers on its
first pass, most of them on these inputs, and stopped at its cap of 43,435
with 394 write-data pins still below zero at BC. The fifth run adds the
second hold repair of ``syn/grt_hold.tcl`` with a cap of 40%. Its two rounds
added 38,684 and 3,734 buffers and reached the 30 ps margin on the global
routes, of which 13.1 ps at BC were left after detailed routing. That run
passed, at 42,418 more cells and
3,436 um\ :sup:`2` more area than the runs before it, and its routed
netlist was proved equal to the RTL.

The 1R1W wrapper does not use ``fakeregfile_128x64``. With it, the layouts
of ``hvf_delay``, ``hvf_fetch`` and ``hvf_mask`` ended with router violations
on M4, between the pins at the macro's edge and the ends of the macro's own
VDD and VSS strips, which stop 0.024 um from those pins. The strips of
``fakeregfile_64x64`` and ``fakeregfile_32x46`` stop 0.096 um from their
pins and route cleanly.

Whole top
---------

The port budgets of the unit runs do not add up across a unit boundary. A
path from a register in one unit through logic to its output is allowed 60%
of the period, and the logic after the input of the next unit another 60%,
so two units that each pass can still hold a path of 120% of the period plus
the wire between them. ``make pnr-whole`` times these paths. It synthesizes
``hvf_top`` as ``make synth`` does, with the register copies above, and lays it out whole in one run of the
same flow, with the same configuration and constraints as a unit, so the
final timing sees every path from register to register across the units.
The budgets of the constraints then apply only at the ports of ``hvf_top``.

For ``hvf_top`` the final-report hook also takes the worst path to every
endpoint at each corner and keeps the worst one between each two units,
where a unit is the first level of the instance name. The run passes under
the pass criteria of a unit, within 120 minutes, and fails as well if a
corner gives no path between units. It took 30 to 72 minutes and 8 to 11 GB of
memory, and is part of neither ``make pnr`` nor ``make ci``.

The figures below come from runs with ``JOBS=4`` and ``PNR_THREADS=4`` on a
shared machine of eight cores. The first was ``make pnr-hvf_top`` with
``PNR_TIMEOUT=3600``, the same layout that ``make pnr-whole`` runs, on the
RTL of release 1.0, and it passed. The second was ``make pnr-whole`` on the
RTL with the linear delay mode, and it failed on setup at WC on three paths
through ports. The third and fourth were ``make pnr-whole`` on the RTL whose
ports are registered (see Ports of the top in the microarchitecture): the
third failed on setup at WC on paths through ports, and the fourth, after a
second round of port fixes, passed. The last two were ``make pnr-whole`` on the RTL with
the per-subband arrival and the port-ready flop. The first of them failed
on setup at WC by 47 ps, on the forwarding selects of the integrator, each
of which drove every bit of the state word (over 2,200) through a chain of 27
buffers across the spread-out unit, and on hold at BC by 6.3 ps, at a write
pin of a reorder-buffer macro of the fetch, where detailed routing took
36 ps of the 30 ps hold margin. The second, with the integrator's one-hot
selects, the register copies of the whole-top synthesis and a hold margin
of 50 ps, passed; its smallest margin is the path from
``m_axis_rec_tready`` to a reference count of ``hvf_cfg`` (4.3 ps at WC).
A run before these two was stopped unfinished; after global routing it
showed ``m_axi_rready`` 137 ps short at WC, because the port was driven
from the end of the reset tree, which led to the port-ready flop. Cells, area and violations are counted
as for the units, and the between-units slacks leave out the paths to and
from ports.

.. list-table::
   :header-rows: 1

   * - Figure
     - Release 1.0
     - Linear delay mode
     - Ports, first round
     - Ports, second round
     - Arrival, first run
     - Arrival, second run
     - Target
   * - Cells after layout
     - 649,543
     - 737,050
     - 723,188
     - 687,853
     - 907,177
     - 989,486
     -
   * - Area (um\ :sup:`2`)
     - 137,519
     - 156,264
     - 154,769
     - 152,410
     - 183,889
     - 190,684
     -
   * - Setup WC, all paths (ps)
     - 38
     - -138
     - -115
     - 86
     - -47
     - 4.3
     - >= 0
   * - Setup BC, all paths (ps)
     - 657
     - 575
     - 728
     - 797
     - 760
     - 795
     - >= 0
   * - Hold WC, all paths (ps)
     - 27
     - 21
     - 19
     - 32
     - 36
     - 65
     - >= 0
   * - Hold BC, all paths (ps)
     - 6.3
     - 5.3
     - 13.8
     - 11.5
     - -6.3
     - 21.6
     - >= 0
   * - Setup WC, between units (ps)
     - 382
     - 387
     - 309
     - 438
     - 371
     - 299
     - >= 0
   * - Setup BC, between units (ps)
     - 1,416
     - 1,415
     - 1,320
     - 1,435
     - 1,387
     - 1,361
     - >= 0
   * - Hold WC, between units (ps)
     - 38
     - 43
     - 19
     - 39
     - 50
     - 86
     - >= 0
   * - Hold BC, between units (ps)
     - 13
     - 12
     - 17
     - 19
     - 25
     - 30
     - >= 0
   * - Router violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Open nets
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Minutes of the flow
     - 59.0
     - 71.6
     - 44.0
     - 30.5
     - 48.7
     - 51.5
     -
   * - Peak memory of a flow step (GB)
     - 7.9
     - 9.0
     - 8.9
     - 8.6
     - 10.8
     - 11.1
     -

In the run with the linear delay mode three paths through ports missed
setup at WC: from ``paddr`` to the write data register of the table engine
in ``hvf_cfg`` (-138 ps), from the victim tree of ``hvf_cand`` to
``s_axis_cand_tready`` (-128 ps), and from ``paddr`` to a window entry
register of ``hvf_cfg`` (-125 ps). These are the port budgets of the
constraints (40% of the period at an input and at an output) meeting the
longer wires of the larger die. After the first round of port registers
(the APB decode in the setup phase, a registered ``s_axis_cand_tready``, and
register slices on the write address and data), 61 endpoints behind ports
still missed setup at WC, the worst from ``pwdata`` through the depth range
compare of the setup-phase decode (-115 ps), from ``m_axi_rvalid`` to the
enables of the read data register (-111 ps), from ``m_axis_rec_tready`` to
the reference count flags of ``hvf_cfg`` (-99 ps), and from the valids of
both streams to the enables of their payload registers (-74 and -67 ps).
The second round moved the depth compare behind the decode registers, takes
those payload registers in every cycle or while empty, and forms the count
flags of each outcome from the registered count. In the run that passed,
the smallest setup margin at WC, 86 ps, is on the path from
``m_axis_rec_tready`` to a reference count of ``hvf_cfg``, one of the two
same-cycle reference paths that the ports section of the microarchitecture
names, and the next is from ``m_axi_awready`` to the write address slice
(98 ps). The smallest hold margin is 11.5 ps at BC, and 19.4 ps between units
(from ``hvf_integ`` to the job register of ``hvf_mask``).

The insertion delay of the clock tree reaches 680 ps in the flow's final
skew report, and the minimum input delay of 5% (118 ps) at the ports is
counted against it. Hold repair therefore inserted about 65,000 buffers in
the first run, most of them after clock tree synthesis, where the worst hold
slack was -600 ps on the register that takes ``m_axi_rdata``.

The tail of the window and the reference retirement from a register took
three runs of ``make pnr-whole``, each with ``JOBS=4`` while long simulations
and unit layouts ran beside it. The first stopped in the floorplan, where the
power grid found a channel between two macros too narrow for its straps
(PDN-0179) at the 4 um halo that the run before had used, as the larger die
had moved the macros. The second, with a 5 um halo, routed cleanly and
missed setup at WC by 130 ps on the path from ``m_axi_awready`` to the data
registers of the write address slice. The clock tree of the larger die
reached 817 ps at those registers, so hold repair padded the port with about
700 ps of buffers, and it padded each branch of the fan-out from the ready,
which drove the enables of every data register of the slice, so that the
setup path took three chains of buffers in a row. The register slice now
holds its two words in entries taken in turn, and the ready of the port
moves only the pointers and valid bits, four flops, as the rule for port
valids already required of payload registers. The slice's behaviour at its
ports is unchanged (a random comparison of both slices over 200,000 cycles
with a reset in the middle found no difference, and the slice checker and
every unit and top-level test that holds a slice pass). The third run, with
``PNR_THREADS=5``, passed, and its smallest margin at WC is 71 ps from
``penable`` to the table index register of the APB decode of ``hvf_cfg``.
The path from ``m_axis_rec_tready`` no longer reaches ``hvf_cfg``, and no
path from a stream port is among the smallest margins.

.. list-table::
   :header-rows: 1

   * - Figure
     - Tail, first run
     - Tail, second run
     - Tail, third run
     - Target
   * - Cells after layout
     - stopped in the floorplan
     - 1,075,274
     - 1,002,099
     -
   * - Area (um\ :sup:`2`)
     -
     - 199,354
     - 192,787
     -
   * - Setup WC, all paths (ps)
     -
     - -129.7
     - 71.3
     - >= 0
   * - Setup BC, all paths (ps)
     -
     - 721
     - 816
     - >= 0
   * - Hold WC, all paths (ps)
     -
     - 55
     - 71
     - >= 0
   * - Hold BC, all paths (ps)
     -
     - 32.3
     - 34.4
     - >= 0
   * - Setup WC, between units (ps)
     -
     - 350
     - 416
     - >= 0
   * - Setup BC, between units (ps)
     -
     - 1,324
     - 1,424
     - >= 0
   * - Hold WC, between units (ps)
     -
     - 73
     - 78
     - >= 0
   * - Hold BC, between units (ps)
     -
     - 36.6
     - 34.4
     - >= 0
   * - Router violations
     -
     - 0
     - 0
     - 0
   * - Open nets
     -
     - 0
     - 0
     - 0
   * - Minutes of the flow
     - 2.4
     - 31.1
     - 13.0
     -
   * - Peak memory of a flow step (GB)
     - 4.2
     - 12.1
     - 11.1
     -

The RTL whose channel-table writes follow the accept cycle took two runs of
``make pnr-whole``, with ``JOBS=4`` and ``PNR_THREADS=4`` while the CI run
and unit layouts shared the machine. The first, at the 5 um halo of the run
before, stopped in the floorplan, where the power grid cut off 16 edge cells
of a sliver of rows between two macros. The second, with a 6 um halo,
passed. Its smallest margin at WC is 82.8 ps from ``s_axis_spec_tvalid`` to
the last-beat register of the spectrum receiver in ``hvf_ingest``, and the
next are 84.7 ps from ``paddr`` to the refusal register of the APB decode
and 98.2 ps from ``penable`` to the write data register of the APB decode,
all port paths within their budgets. A run of the layout on the RTL before
the writes moved, with the first part of the mend only, passed the
floorplan at 5 um and was stopped before its end when the second part
was made, so it gave no figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - First run
     - Second run
     - Target
   * - Cells after layout
     - stopped in the floorplan
     - 1,001,726
     -
   * - Area (um\ :sup:`2`)
     -
     - 192,534
     -
   * - Setup WC, all paths (ps)
     -
     - 82.8
     - >= 0
   * - Setup BC, all paths (ps)
     -
     - 841
     - >= 0
   * - Hold WC, all paths (ps)
     -
     - 65.6
     - >= 0
   * - Hold BC, all paths (ps)
     -
     - 31.4
     - >= 0
   * - Setup WC, between units (ps)
     -
     - 421
     - >= 0
   * - Setup BC, between units (ps)
     -
     - 1,432
     - >= 0
   * - Hold WC, between units (ps)
     -
     - 80.5
     - >= 0
   * - Hold BC, between units (ps)
     -
     - 37.5
     - >= 0
   * - Router violations
     -
     - 0
     - 0
   * - Open nets
     -
     - 0
     - 0
   * - Minutes of the flow
     - 1.5
     - 33.1
     -
   * - Peak memory of a flow step (GB)
     -
     - 10.7
     -

Not run
-------

The following were not run for these results: the narrow and wide builds,
the equivalence check and gate-level runs of the routed whole top, a top
level built from the routed units as hardened blocks, KLayout DRC and LVS
of the merged GDS, and IR drop limits.
