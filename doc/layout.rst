Layout
======

The default build of ``hvf_top`` has about 488,000 cells, far past the
40,000 cells up to which the specification lays out a block whole, so it is
laid out unit by unit. Each of the ten units below the top is
synthesized and then placed, clock-tree synthesized and routed on its own,
out of context, with the ASAP7 macros that its RAM wrappers select. Every
unit uses the same flow configuration (``syn/config.mk``) and the same
constraints (``syn/hvf.sdc``), with ``DESIGN_NAME`` set to the unit. The top
level itself, which holds the reset synchronizer and the wiring between the
units, is not laid out.

Flow
----

``make pnr-TOP`` runs one unit and ``make pnr`` runs all ten in turn, the
smallest first. For each unit the steps are:

#. Synthesis as ``make synth-TOP`` does it, at the slow corner with
   ``syn/hvf_synth.sdc``. The inner stages of synthesis are kept for the
   equivalence check.
#. The stock OpenROAD-flow-scripts flow for ``asap7`` on that netlist, from
   floorplan to the final report. Clock tree synthesis and hold repair are
   the flow's own.
#. A check of the flow's final metrics and reports.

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
     - 40 (25 for ``hvf_mask``)
     - Core area from the cell area
   * - ``PLACE_DENSITY``
     - 0.60
     - Global placement target density
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - Keep-out around each macro (um)
   * - ``CORNERS``
     - WC BC
     - Timing corners
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/final_corners.tcl``
     - Worst paths per corner and open nets

A unit takes its own utilization from ``HVF_UTILIZATION_<unit>`` in
``syn/config.mk``. ``hvf_mask`` is laid out at 25%. At 40% its global route
left thousands of gcell edges over capacity, and detailed routing was stopped
at 30 minutes with 9,398 violations left.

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

Measured by ``make pnr`` with three threads, and for ``hvf_mask`` at 25% by
``make pnr-hvf_mask``. The target of each figure is given in its heading.
Cells are the standard cells after layout, buffers and tap cells included,
without fill. Area is that of the standard cells and macros. The minutes are
the flow's wall time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Setup WC (ps, >= 0)
     - Setup BC (ps, >= 0)
     - Hold WC (ps, >= 0)
     - Hold BC (ps, >= 0)
     - Router violations (0)
     - Open nets (0)
     - Minutes (< 30)
     - Result
   * - ``hvf_out``
     - 9,552
     - 1,265
     - 338
     - 404
     - 29
     - 36
     - 0
     - 0
     - 0.9
     - Pass
   * - ``hvf_delay``
     - --
     - --
     - --
     - --
     - --
     - --
     - 2,086
     - --
     - 1.7
     - Fail
   * - ``hvf_integ``
     - 47,533
     - 10,003
     - 545
     - 1,019
     - 49
     - 6
     - 0
     - 0
     - 2.8
     - Pass
   * - ``hvf_log``
     - 43,942
     - 6,023
     - 394
     - 934
     - 43
     - 16
     - 0
     - 0
     - 4.1
     - Pass
   * - ``hvf_cfg``
     - 68,951
     - 25,219
     - 196
     - 815
     - 44
     - 31
     - 0
     - 0
     - 4.1
     - Pass
   * - ``hvf_fetch``
     - --
     - --
     - --
     - --
     - --
     - --
     - 1,186
     - --
     - 7.2
     - Fail
   * - ``hvf_fit``
     - 73,243
     - 10,597
     - 208
     - 946
     - 43
     - 21
     - 0
     - 0
     - 7.6
     - Pass
   * - ``hvf_ingest``
     - 89,675
     - 18,534
     - 480
     - 967
     - 65
     - 12
     - 0
     - 0
     - 4.9
     - Pass
   * - ``hvf_mask``
     - --
     - --
     - --
     - --
     - --
     - --
     - 612
     - --
     - 5.8
     - Fail
   * - ``hvf_cand``
     - 136,905
     - 18,472
     - 79
     - 298
     - 44
     - 21
     - 0
     - 0
     - 8.2
     - Pass

``hvf_delay``, ``hvf_fetch`` and ``hvf_mask`` fail because some of their
RAMs are built from ``fakeregfile_128x64`` macros (16 in ``hvf_delay``, 8 in
``hvf_fetch`` and 6 in ``hvf_mask``). The router's violations lie on M4
between the pins at the macro's edge and the ends of the macro's own VDD and
VSS strips, which stop 0.024 um from those pins. In ``hvf_mask``, 610 of the
612 violations are at its six ``fakeregfile_128x64`` macros and none at its
32 ``fakeregfile_64x64`` macros. The strips of ``fakeregfile_64x64`` and
``fakeregfile_32x46`` stop 0.096 um from the pins, and ``hvf_integ`` and
``hvf_fit`` route their ``fakeregfile_32x46`` macros with no violation. The
final report stops at parasitic extraction, which refuses a layout with
violations, so no timing is given for these three units.

Not run
-------

The following were not run for these results: the top level as a whole,
the narrow and wide builds, KLayout DRC and LVS of the merged GDS, and IR
drop limits. The equivalence check of the routed netlists and the
gate-level test are separate targets.
