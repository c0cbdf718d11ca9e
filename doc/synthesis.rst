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

Measured at the slow corner on the RTL with the linear delay mode,
``hvf_top`` by ``make synth`` and the units by the synthesis step of
``make pnr-TOP``, which runs the same command as ``make synth-TOP``.
``hvf_top``, ``hvf_cfg``, ``hvf_cand``, ``hvf_ingest`` and ``hvf_fetch`` were
synthesized again on the RTL whose ports are registered, and ``hvf_top``
and ``hvf_cfg`` once more on the RTL whose channel-table writes follow the
accept cycle. The other units have the same RTL as before.

.. list-table::
   :header-rows: 1

   * - Top
     - Cells
     - Area (um\ :sup:`2`)
     - Worst setup slack (ps)
     - Latest path
   * - ``hvf_cfg``
     - 55,842
     - 24,962
     - 16
     - SUBBANDS of bank 1 to the bank's consistency flag
   * - ``hvf_ingest``
     - 81,285
     - 18,347
     - 25
     - beam of the packet context to the low beam offset of the row address in ``hvf_ingest_rx``
   * - ``hvf_cand``
     - 115,417
     - 16,952
     - 17
     - ``cfg_age_tick`` to the top bit of the queue's age tick counter
   * - ``hvf_delay``
     - 12,582
     - 12,844
     - 145
     - delay constant to a middle partial product of the lane delays
   * - ``hvf_fetch``
     - 51,557
     - 11,804
     - 5.4
     - beam of a span to its beam offset in the address setup
   * - ``hvf_integ``
     - 41,269
     - 10,293
     - 17
     - forwarding select to the channel state
   * - ``hvf_mask``
     - 119,000
     - 32,798
     - 9.8
     - variance product to the variance in pass two
   * - ``hvf_log``
     - 50,782
     - 7,550
     - 31
     - window product to a slice term of U
   * - ``hvf_fit``
     - 61,488
     - 9,884
     - 27
     - partial product to its sum in a weighted moment product
   * - ``hvf_out``
     - 7,863
     - 1,157
     - 55
     - ``cnd_drop_valid`` to ``fit_res_ready``
   * - ``hvf_top``
     - 695,647
     - 169,082
     - 49.5
     - forwarding select of the integrator to its state word

``make synth`` took 2 to 10 minutes on a loaded machine. The ``hvf_top`` row
is the run on the RTL whose channel-table writes follow the accept cycle.
Its smallest margin is 49.5 ps, on the integrator's forwarding select to
its state word, and the next is a weighted moment product of the spectral
fit (50.9 ps). The runs on the RTL with the tail of the window, the
reference retirement from a register and the register slices that take
their words in turn gave 3.5 ps and 693,691 cells, on the product of the
regressor and the arrival in the DM moments of the fit, and 10.5 ps and
692,964 cells before the register slice change. The run before the
tail gave 30.6 ps, described below. The unit rows are those of the RTL
before the arrival unless the text below says otherwise. The ``hvf_cand`` row is that of the RTL whose intake keeps a
refused candidate's reason. Before the tail, the smallest margin of ``hvf_top`` was 30.6 ps, on a weighted
moment product of the spectral fit; the next is the integrator's forwarding
select to its state word (48.6 ps). The run before the select change, with
the port flop, gave 4.3 ps on a step of the arrival divider, whose four
dependent 26-bit subtractions per stage fill the cycle, and 689,713 cells;
the run before the port change gave 4.6 ps on a weighted moment product of
the spectral fit. The run before that, after the fit's REF_DELAY
select was made to suit any subband count and the intake's admission
register kept its refusal, gave -11.7 ps on the 40-bit top part of a DM
accumulator and on the partial products of two moment multipliers whose
wider operand was not the split one, where the run before those changes
had given 1.0 ps. Each multiplier of the fit now splits its wider operand
in halves and each accumulator adds in three equal parts; products and
sums are unchanged. The runs before the arrival gave 2.8 ps and 18 ps on
paths of the same products. The first run with the arrival missed by 41 ps in the
integrator's read-modify-write, whose 37-bit moment add was a ripple chain
after the forwarding select. The moment now adds its product into the low
bits and picks the high bits from the old value, one above or one below it
by the carry, so the loop is as long as that of the square sum. The pool
read address of ``hvf_mask`` is now kept in a register instead of being
added from the base and the row, because the wider pool drives twice as
many macro pins. The
smallest margin of a unit run alone is that of ``hvf_fetch`` (5.4 ps), on
the address setup, whose RTL did not change. It is an
estimate before placement, and the routed unit is timed in the layout
document.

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
