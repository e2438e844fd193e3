Timing
======

Each unit is synthesized on its own with the OpenROAD flow scripts for the ASAP7 PDK and timed
with OpenSTA at the slow corner (``CORNER = WC``). ``make synth SYN_UNIT=<unit>`` reads
``rtl/<unit>/files.f`` with ``syn/config.mk`` and ``syn/constraint.sdc`` and writes the timing
report to ``synth/<unit>/sta_wc.txt`` in the build folder. The clock is 533 MHz (1.876 ns) with
40 ps of uncertainty, and every input and output has 30% of the period as its maximum delay.

The figures are taken after synthesis and before placement. The clock is ideal, and a net
carries only the capacitance of its pins because the libraries have no wire-load model. The
only timing exception is a false path from ``i_rst_n``, set in syn/sta.tcl, because the reset
tree is built during placement and so cannot be timed before it.

Results
-------

The cell count and area include every submodule and, for ``alr_se``, the two
``fakeram7_256x32`` macros of its top-row syntax RAM.

.. list-table::
   :header-rows: 1
   :widths: 13 8 8 8 29 17 17

   * - Unit
     - Cells
     - Area (µm²)
     - Worst setup slack
     - Worst path
     - Change
     - Measured by
   * - ``alr_chroma`` as landed
     - 195,566
     - 24,046
     - -123.3 ps
     - ``back_position_r`` through the AC level select into the dequantizer multiply
       (``u_dequant/o_coef``)
     -
     - ``make synth SYN_UNIT=chroma``
   * - ``alr_chroma``
     - 198,142
     - 24,454
     - +144.7 ps
     - ``u_dc/o_forward_valid`` through the quantizer input select and multiply
       (``u_quant/product_r``)
     - Level register ahead of the dequantizer multiply
     - ``make synth SYN_UNIT=chroma``
   * - ``alr_se``
     - 392,478
     - 52,854
     - +198.5 ps
     - Reader item register ``u_read/o_item`` through the level attributes and running counts of
       preparation stage one (``u_prep/one_attr_r``)
     - Item FIFO split into two halves
     - ``make synth SYN_UNIT=se``
   * - ``alr_cd`` before clock gating on work
     - 85,380
     - 10,981
     - +542.8 ps
     - Input ``i_rb_data`` through the source row sums (``u_load/sum_right_r``)
     - None
     - ``make synth SYN_UNIT=cd``
   * - ``alr_cd``
     - 84,775
     - 10,925
     - +329.2 ps
     - Block counter ``u_blkprep/blk_r`` through the reference preparation start into the
       output ``o_busy``
     - ``o_busy`` formed from the cycles with work
     - ``make synth SYN_UNIT=cd``

The first ``alr_chroma`` and ``alr_cd`` rows are the RTL before the change. The worst path of ``alr_cd`` between
registers has +685.4 ps, in the engine's absolute-difference stage (``u_engine/t_pair_r``).

Changes
-------

alr_chroma
~~~~~~~~~~

The AC levels of the position being reconstructed are selected from the level store by
``back_position_r``, and the select drives all 32 dequantizer lanes. Synthesis buffered that
select as a chain of 17 buffers, which left the multiply behind it 123 ps short.
``alr_chroma_dequant`` now registers the selected levels and their position, and multiplies from
that register in the next cycle. The dequantizer paths now have more than 740 ps of slack.

The inverse path is one cycle longer, so a macroblock leaves the loop every 31 cycles (38 in a
frame one macroblock wide), against the budget of 48.

The quantizer input select is now the worst path. Its logic did not change, yet it had
+71.6 ps in the netlist before the change, which shows how far the mapping alone can move it.
A register at the quantizer input would cost one cycle per macroblock.

alr_se
~~~~~~

Synthesis refused the unit as landed. The two-entry item FIFO in front of the generator was one
array of 6,384 bits, and the flow accepts at most 4,096 bits in an inferred memory. The item is
now split bitwise over two ``alr_fifo`` instances of half the width, which are pushed and
popped together. The assertion ``a_item_halves`` checks that their counts stay equal. No timing
change was needed.

alr_cd
~~~~~~

The unit met timing as landed. Its ``o_busy`` is now high only in cycles in which a register
changes, and the start term of the reference preparation behind the fanout of ``blk_r`` became
the worst path, to the output port with 30% of the period as its delay. At the top level
``o_busy`` drives the clock gate of the unit directly.

Not covered
-----------

Hold is not judged before the clock tree exists. The reports list hold slacks of -7.2 ps
(``alr_chroma``), -8.0 ps (``alr_se``) and -8.0 ps (``alr_cd``) on paths from input ports with
20 ps of minimum delay. Placement, routing and the fast corner have not been run on these units.
