Synthesis
=========

``make synth`` synthesizes ``hvf_top`` of the default build (``rtl/hvf.f``)
with ``HVF_ASAP7_MACROS`` defined, so every array over 4,096 bits is an ASAP7
macro. It uses the slow-corner (SS) RVT standard cells of the ASAP7 platform,
the Liberty files of the macros and ``syn/hvf_synth.sdc`` at a period of
2,353 ps (425 MHz). ``make synth-TOP`` does the same for one unit top, with
the same constraints, so each unit is timed out of context with its inputs
arriving and its outputs due at 40% of the period. The netlist, the report
and the log are written to ``build/synth/TOP``. Settings are in
``syn/synth.mk``.

The run fails if a section of the report is missing or the worst setup slack
is negative. Setup slack is taken from the layout estimate of the synthesis
tool, which counts wire loads, the clock tree and the buffers that placement
adds. The report also gives timing at ideal clocks before buffering. Nets of
high fan-out are still unbuffered there, so those slacks are negative and
are not checked. Hold is not timed.

Results
-------

Measured by ``make synth`` and ``make synth-TOP`` at the slow corner.

.. list-table::
   :header-rows: 1

   * - Top
     - Cells
     - Area (um\ :sup:`2`)
     - Worst setup slack (ps)
     - Latest path
   * - ``hvf_cfg``
     - 43,476
     - 23,091
     - 11
     - ``cnd_ref_take`` to the reference count of an epoch
   * - ``hvf_ingest``
     - 74,129
     - 17,374
     - 68
     - beam context to the row address in ``hvf_ingest_rx``
   * - ``hvf_cand``
     - 115,717
     - 16,997
     - 38
     - ``cnd_job_ready`` to ``s_axis_cand_tready``
   * - ``hvf_delay``
     - 9,531
     - 5,807
     - 185
     - delay product, upper partial sum
   * - ``hvf_fetch``
     - 51,552
     - 10,325
     - 50
     - reorder buffer index to the absolute row
   * - ``hvf_integ``
     - 26,190
     - 7,738
     - 4
     - forwarding select to the channel state
   * - ``hvf_mask``
     - 90,596
     - 24,356
     - 18
     - gain group sum of the variance rows in pass two
   * - ``hvf_log``
     - 39,012
     - 5,696
     - 30
     - exp2 coefficient to the second interpolation product
   * - ``hvf_fit``
     - 61,276
     - 9,620
     - 30
     - aligned weight to a weighted moment product
   * - ``hvf_out``
     - 7,804
     - 1,155
     - 90
     - ``cnd_drop_valid`` to ``fit_res_ready``
   * - ``hvf_top``
     - 500,156
     - 124,847
     - 41
     - moment weight to a partial product in ``hvf_fit``

The subband and job queues of ``hvf_mask`` (64 x 68 and 32 x 227 bits) are
``hvf_fifo_ram`` queues, so they take register-file macros. The row adder
trees of ``hvf_mask`` add the low halves of their sums a cycle before the
high halves. Its subband accumulators add their sums in three parts,
each a cycle after the part below. Its variance products and the gain
products of the on- and off-sums cut their wider operand into 8-bit pieces,
so each partial product is short.

The unit rows were measured before two later changes, the clearing of the
invalid ranges in one event at a generation bump (``hvf_ingest``,
``hvf_fetch``, ``hvf_cand``) and the 1R1W wrapper's move from
``fakeregfile_128x64`` to smaller register files (``hvf_delay``,
``hvf_fetch``, ``hvf_mask``). The ``hvf_top``, ``hvf_log`` and ``hvf_fit``
rows are from the RTL of this release, with y at 20 fraction bits. The narrow and wide builds were not synthesized for these
figures. Placement, routing, both corners and the equivalence of the routed
netlists are given in the layout document.
