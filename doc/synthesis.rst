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

Measured at the slow corner on the RTL of this release, ``hvf_top`` by
``make synth`` and the units by ``make synth-units``, which runs
``make synth-TOP`` for every unit. The synthesis step of ``make pnr`` runs
the same command for each unit and gave the same cells, area and slack.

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
     - 76,798
     - 17,569
     - 62
     - beam context to the row address in ``hvf_ingest_rx``
   * - ``hvf_cand``
     - 113,660
     - 17,036
     - 37
     - victim tree index to ``s_axis_cand_tready``
   * - ``hvf_delay``
     - 10,121
     - 8,825
     - 96
     - delay constant to a middle partial product of the lane delays
   * - ``hvf_fetch``
     - 51,975
     - 11,848
     - 41
     - beam to the beam offset in ``hvf_fetch_setup``
   * - ``hvf_integ``
     - 26,190
     - 7,738
     - 4
     - forwarding select to the channel state
   * - ``hvf_mask``
     - 90,882
     - 25,479
     - 0.2
     - pass-one count to a partial product of the variance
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
     - 7,915
     - 1,158
     - 57
     - ``cnd_drop_valid`` to ``cnd_drop_ready``
   * - ``hvf_top``
     - 501,275
     - 124,846
     - 16
     - aligned weight to an upper partial product of a weighted moment
       product in ``hvf_fit``

``make synth`` took 6.5 minutes, and each unit took 2 to 35 seconds. The
smallest margin is that of ``hvf_mask`` (0.2 ps), on the product of the
sample count and the square sum in pass one. It is an estimate before
placement, and the routed unit is timed in the layout document.

The subband and job queues of ``hvf_mask`` (64 x 68 and 32 x 227 bits) are
``hvf_fifo_ram`` queues, so they take register-file macros. The row adder
trees of ``hvf_mask`` add the low halves of their sums a cycle before the
high halves. Its subband accumulators add their sums in three parts,
each a cycle after the part below. Its variance products and the gain
products of the on- and off-sums cut their wider operand into 8-bit pieces,
so each partial product is short.

The narrow and wide builds were not synthesized for these figures.
Placement, routing, both corners and the equivalence of the routed netlists
are given in the layout and gate-level documents.
