Gate-Level Checks
=================

The netlists of the default build (``rtl/hvf.f`` with ``HVF_ASAP7_MACROS``)
are checked against the RTL in three ways. Each unit netlist is proved
equal to its RTL, the synthesized ``hvf_top`` runs a top-level test, and
the same netlist is started from unknown values to show that reset makes
every control output known. These checks run outside ``make ci``, after
synthesis and layout. The commands of the tools are in ``tools/``.

Equivalence of Unit Netlists
----------------------------

``make equiv-TOP`` proves the netlist of one unit equal to the RTL of the
default build, and ``make equiv`` does so for all ten units. The
reference is read from the file list and Liberty files of synthesis, so
the ASAP7 macros are black boxes in both designs and are compared at their
pins. The inner stages that synthesis keeps in ``build/synth/TOP/stages``
guide the proof. Registers are matched by the proof rather than by name,
the netlist may power up in any state that the RTL can reach, and an
unknown value in the RTL is not taken as a don't-care.

``EQ_FROM`` selects the netlist.

.. list-table::
   :header-rows: 1

   * - ``EQ_FROM``
     - Netlist
     - Stages
   * - ``synth`` (default)
     - ``build/synth/TOP/TOP.v`` from ``make synth-TOP``
     - ``build/synth/TOP/stages``
   * - ``routed``
     - ``build/pnr/TOP/6_final.v`` from the layout
     - ``build/pnr/TOP/synth/stages``

``EQ_NETLIST`` and ``EQ_STAGES`` can name other files, with ``%`` standing
for the unit. The check passes only on a proof. A difference fails and
prints the first differing output with the cells that the checker suspects.
No answer within ``EQ_BUDGET`` seconds (1,800 by default) also fails.
Results are written to ``build/equiv/synth/TOP`` or
``build/equiv/routed/TOP``.

A routed netlist must be compared with the RTL that its layout was
synthesized from. The check reads the RTL of the work tree, so a layout
made before an RTL change fails at the changed outputs.

Gate-Level Top-Level Test
-------------------------

``make gate-test`` runs one top-level test case (``GATE_TEST``, ``basic`` by
default) on the netlist of ``hvf_top`` from ``make synth``. The netlist is
simulated with the RVT cell models of the ASAP7 platform, without timing,
and with the macro models in ``rtl/common/macros``. Stimulus, testbench and
the comparison of records with the reference model are those of
``make top-NAME``. Only cases of the default build can run.

The unit checkers are left out, because they are bound to RTL instances
that a flat netlist does not contain. The top-level checker
(``hvf_top_chk``) names only ports of ``hvf_top``, so it stays bound and its
final count check runs.

Reset from Unknown Values
-------------------------

``make gate-reset`` starts ``hvf_top`` from unknown values in a four-state
simulation (``dv/gate/tb_hvf_reset.sv``). Every input is driven low, which
is the idle level of every valid, APB select and enable, and data input.
``rst_n`` is asserted from time 0 for 16 cycles and released half a cycle
after a rising edge, and the block then runs for 300 cycles. The block
counts as in reset until the second rising edge after ``rst_n`` rises.
Half a cycle after every rising edge, from the first one on, the outputs
below are checked.

.. list-table::
   :header-rows: 1

   * - Output
     - In reset
     - After reset
   * - ``s_axis_spec_tready``
     - low
     - high
   * - ``s_axis_cand_tready``
     - low
     - high in the first cycle, then known
   * - ``m_axi_bready``, ``m_axi_rready``
     - low
     - high
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axis_rec_tvalid``
     - low
     - low
   * - ``m_axi_wlast``, ``m_axis_rec_tlast``, ``prdata``
     - known
     - known
   * - ``pready``, ``pslverr``, ``irq``
     - low
     - low

The valids, ``pready``, ``pslverr`` and ``irq`` stay low after reset
because no input asks for a transfer or an access. The macro models report
unknown read and write controls as errors, so a passing run also shows that
no macro is enabled by an unknown value.

The testbench runs three times. The netlist and the RTL of the same build
must pass. The RTL with ``+skip_reset``, which leaves ``rst_n`` high, must
fail with an unknown output, which shows that the check can fail.

Results
-------

The routed netlists and the gate-level runs below were checked on the RTL
whose channel-table writes follow the accept cycle, by the commands that
``make pnr`` runs, on a machine of eight cores shared with the whole-top
layout and the CI run. ``hvf_cfg`` was laid out and checked on this RTL. The
other nine units were laid out and checked by ``make pnr`` in a tree whose
RTL differed from this one only in ``hvf_cfg``. ``make gate-test`` and ``make gate-reset`` ran on the
``hvf_top`` netlist of ``make synth`` of this RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Routed netlist (``make equiv EQ_FROM=routed``)
     - Time (s)
   * - ``hvf_out``
     - proved
     - 10
   * - ``hvf_delay``
     - proved
     - 10
   * - ``hvf_integ``
     - proved
     - 63
   * - ``hvf_log``
     - proved
     - 59
   * - ``hvf_cfg``
     - proved
     - 19
   * - ``hvf_fetch``
     - proved
     - 93
   * - ``hvf_fit``
     - proved
     - 201
   * - ``hvf_ingest``
     - proved
     - 53
   * - ``hvf_mask``
     - proved
     - 90
   * - ``hvf_cand``
     - proved
     - 80

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Time (s)
   * - ``make gate-test`` (``basic``)
     - passed, the records equal to those of the reference model
     - 337
   * - ``make gate-reset``, netlist
     - passed, no unknown sample in 315 checked cycles
     - 20
   * - ``make gate-reset``, RTL
     - passed, no unknown sample in 315 checked cycles
     - 3
   * - ``make gate-reset``, RTL without reset
     - failed as required
     - 9

The synthesized unit netlists of ``make synth-TOP`` of the release RTL were
checked by ``make equiv``, two checks at a time while the layout ran. That
check was not run again on the RTL with the linear delay mode.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized netlist (``make equiv``)
     - Time (s)
   * - ``hvf_cfg``
     - proved
     - 27
   * - ``hvf_ingest``
     - proved
     - 61
   * - ``hvf_cand``
     - proved
     - 121
   * - ``hvf_delay``
     - proved
     - 11
   * - ``hvf_fetch``
     - proved
     - 31
   * - ``hvf_integ``
     - proved
     - 17
   * - ``hvf_mask``
     - proved
     - 69
   * - ``hvf_log``
     - proved
     - 21
   * - ``hvf_fit``
     - proved
     - 64
   * - ``hvf_out``
     - proved
     - 6

Not Run
-------

Timing is not simulated, because the cell models run without their
specify blocks and no delays are annotated. The gate-level test covers the
``basic`` case only, and the narrow and wide builds have no gate-level run.
The reset check drives every input idle, so it does not cover a reset
asserted in the middle of traffic.
