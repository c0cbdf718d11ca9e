Layout
======

The default build of ``hvf_top`` has about 500,000 cells, far past the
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

Measured by ``make pnr-TOP`` for each unit, two or three units at a time on
eight cores, on the RTL of this release. The target of each figure is given
in its heading. Cells are the standard cells after layout, buffers and tap
cells included, without fill. Area is that of the standard cells and macros.
The minutes are the flow's wall time. Every unit ended with no router
violation and no open net.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Setup WC (ps, >= 0)
     - Setup BC (ps, >= 0)
     - Hold WC (ps, >= 0)
     - Hold BC (ps, >= 0)
     - Minutes (< 30)
   * - ``hvf_out``
     - 9,669
     - 1,269
     - 341
     - 407
     - 30
     - 34
     - 1.6
   * - ``hvf_delay``
     - 20,677
     - 9,680
     - 271
     - 883
     - 54
     - 18
     - 2.4
   * - ``hvf_integ``
     - 47,533
     - 10,003
     - 545
     - 1,019
     - 49
     - 6
     - 3.5
   * - ``hvf_log``
     - 43,942
     - 6,023
     - 394
     - 934
     - 43
     - 16
     - 3.5
   * - ``hvf_cfg``
     - 68,951
     - 25,219
     - 196
     - 815
     - 44
     - 31
     - 4.3
   * - ``hvf_fetch``
     - 65,441
     - 12,854
     - 392
     - 1,132
     - 45
     - 5
     - 4.4
   * - ``hvf_fit``
     - 73,243
     - 10,597
     - 208
     - 946
     - 43
     - 21
     - 5.7
   * - ``hvf_ingest``
     - 91,078
     - 18,648
     - 419
     - 1,004
     - 67
     - 11
     - 4.5
   * - ``hvf_mask``
     - 138,396
     - 29,374
     - 327
     - 911
     - 40
     - 4
     - 6.2
   * - ``hvf_cand``
     - 136,425
     - 18,471
     - 124
     - 303
     - 49
     - 19
     - 9.4

The smallest margins are the setup slack of ``hvf_cand`` at WC (124 ps) and
the hold slack of ``hvf_mask`` and ``hvf_fetch`` at BC (4 and 5 ps).

The 1R1W wrapper does not use ``fakeregfile_128x64``. With it, the layouts
of ``hvf_delay``, ``hvf_fetch`` and ``hvf_mask`` ended with 2,086, 1,186 and
612 router violations on M4, between the pins at the macro's edge and the
ends of the macro's own VDD and VSS strips, which stop 0.024 um from those
pins. The strips of ``fakeregfile_64x64`` and ``fakeregfile_32x46`` stop
0.096 um from their pins and route cleanly.

Not run
-------

The following were not run for these results: the top level as a whole,
the narrow and wide builds, KLayout DRC and LVS of the merged GDS, and IR
drop limits. ``make pnr`` goes on to the equivalence check of every routed
netlist and the gate-level runs, whose results are given with the
gate-level checks. For this release ``make pnr`` was not run as one
command. Its steps were run as ``make pnr-TOP`` for every unit,
``make equiv-TOP EQ_FROM=routed`` for every unit, ``make gate-test`` and
``make gate-reset``.
