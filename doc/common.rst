Common blocks
=============

The blocks in ``rtl/common`` are shared by every unit. They take no include
file and are configured by parameters alone. All of them run on ``clk``, and
those with state use the active-low asynchronous reset ``rst_n``.

Memories
--------

Every RAM of the design is an instance of ``hvf_ram_1p`` or ``hvf_ram_1r1w``.
Both read with a latency of one cycle: the word addressed at a rising edge is
on ``rdata`` after that edge. ``rdata`` keeps the last word read through
cycles without a read. Contents are not reset.

An array of 4,096 bits or fewer is always built from flops. A larger array is
a behavioral array unless ``HVF_ASAP7_MACROS`` is defined, in which case the
wrapper tiles ASAP7 macros. It picks the macro of the smallest total area that
covers the array, places as many tiles side by side as the width needs and
stacks rows of them for the depth. The row of the last read is registered to
select the read data.

.. list-table:: hvf_ram_1p
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``en``
     - in
     - 1
     - Access enable
   * - ``we``
     - in
     - 1
     - Write when ``en`` is asserted, read otherwise
   * - ``addr``
     - in
     - ``ADDR_WIDTH``
     - Word address, below ``DEPTH``
   * - ``wdata``
     - in
     - ``WIDTH``
     - Write data
   * - ``rdata``
     - out
     - ``WIDTH``
     - Read data, valid in the cycle after a read

After a write, ``rdata`` is unspecified until the next read, because the
macros do not define their output in a write cycle.

.. list-table:: hvf_ram_1r1w
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``wen``
     - in
     - 1
     - Write enable
   * - ``waddr``
     - in
     - ``ADDR_WIDTH``
     - Write address, below ``DEPTH``
   * - ``wdata``
     - in
     - ``WIDTH``
     - Write data
   * - ``ren``
     - in
     - 1
     - Read enable
   * - ``raddr``
     - in
     - ``ADDR_WIDTH``
     - Read address, below ``DEPTH``
   * - ``rdata``
     - out
     - ``WIDTH``
     - Read data, valid in the cycle after a read

A read and a write may happen in the same cycle. When both address the same
word, the read returns the word as it was before the write. A unit that needs
the new word must forward it itself.

The macros that the block's sizes select are listed below for the three
builds. One-port depths scale with the channel count. Register-file depths
range from 32 to 256 words.

.. list-table:: Macro selection
   :header-rows: 1

   * - Array (words x bits)
     - Macro
     - Tiles
   * - 512 x 256, 1,024 x 256
     - fakeram7_256x256
     - 2, 4
   * - 128 x 256, 128 x 128
     - fakeram7_128x64
     - 4, 2
   * - 256 x 96 to 2,048 x 96, 256 x 32
     - fakeram7_256x32
     - 3 to 24, 1
   * - 512 x 128, 1,024 x 128
     - fakeram_256x128
     - 2, 4
   * - 512 x 16 to 4,096 x 16
     - fakeram_512x8
     - 2 to 16
   * - 64 to 256 words
     - fakeregfile_64x64
     - 4 to 32
   * - 32 words, and 64 x 68
     - fakeregfile_32x46
     - 4 to 45

The register-file wrapper never selects fakeregfile_128x64. The power strips
of its abstract end 0.024 um from its edge pins on M4, and the router cannot
reach those pins without spacing violations.

Simulation models of the macros are in ``rtl/common/macros`` and are listed in
``rtl/common/macros/hvf_macro_models.f``. They are never given to synthesis,
which takes the macros from the PDK.

FIFO
----

``hvf_fifo`` is a synchronous FIFO in flops. ``DEPTH`` must be a power of two
of at least 2. ``pop_data`` shows the oldest word whenever ``empty`` is low,
and ``pop`` removes it. ``full``, ``empty``, ``almost_full`` and ``count`` are
registered and change in the cycle after a push or pop. ``almost_full`` is
asserted while ``count`` is at least ``AFULL_LEVEL``.

A push while ``full`` or a pop while ``empty`` is a fault of the caller. The
FIFO ignores it and the bound checker reports it.

.. list-table:: hvf_fifo
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``push``, ``push_data``
     - in
     - 1, ``WIDTH``
     - Write a word
   * - ``pop``
     - in
     - 1
     - Remove the oldest word
   * - ``pop_data``
     - out
     - ``WIDTH``
     - Oldest word
   * - ``full``, ``empty``, ``almost_full``
     - out
     - 1
     - Occupancy flags
   * - ``count``
     - out
     - ``COUNT_WIDTH``
     - Words held

RAM FIFO
--------

``hvf_fifo_ram`` has the parameters, ports and port behaviour of
``hvf_fifo``, with its words in an ``hvf_ram_1r1w`` of ``DEPTH`` words, so
a queue of more than 4,096 bits takes macros when ``HVF_ASAP7_MACROS`` is
defined. The two oldest words wait in a two-word output stage of flops, so
``pop_data`` is a register and shows the oldest word in the cycle that
``empty`` falls, as in ``hvf_fifo``. A push goes straight to the stage while
the RAM holds no word and the stage has room; otherwise it is written to the
RAM, and the oldest word of the RAM is read as soon as the stage has room
for it in the next cycle. The RAM never reads the word being written. The bound checker applies the
rules of ``hvf_fifo`` and also checks ``pop_data`` against the words pushed.

Register slice
--------------

``hvf_skid`` cuts the valid, ready and data paths of a valid/ready interface
with registers and passes one word per cycle. It holds two words. ``s_ready``
is a register output and is low during reset and in the first cycle after
it, so no word is taken while the slice is in reset.

Reset synchronizer
------------------

``hvf_reset_sync`` asserts ``rst_sync_n`` as soon as ``rst_n`` falls and
releases it on the second rising edge of ``clk`` after ``rst_n`` rises.
Its output ``port_rdy`` equals ``rst_sync_n`` in every cycle but comes from a
flop of its own, held inverted so that synthesis keeps it apart from the last
stage. It drives the ports that are ready in every cycle outside reset
(``s_axis_spec_tready``, ``m_axi_bready``, ``m_axi_rready``), which would
otherwise hang off the end of the reset tree's buffers and miss their output
budget.

Checkers
--------

``dv/checkers/hvf_common_bind.sv`` binds a checker to every instance of the
blocks above. ``hvf_hs_chk`` checks one valid/ready interface: ``valid`` and
``ready`` known after reset, ``valid`` and the payload held until the
transfer, and optionally a known payload while ``valid`` is asserted. Units
bind it to their own interfaces.
