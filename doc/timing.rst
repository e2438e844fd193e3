Timing
======

The design is synthesized with the OpenROAD flow scripts for the ASAP7 PDK and timed with
OpenSTA at the slow corner (``CORNER = WC``) before placement. ``make synth`` synthesizes
``alr_top`` as one block with MAX_WIDTH 7680 and READ_OUTSTANDING 8, which ``syn/config.mk``
passes to the top level.
``make synth SYN_UNIT=<unit>`` synthesizes one unit from ``rtl/<unit>/files.f`` in the same way.
Both read ``syn/config.mk`` and ``syn/constraint.sdc``, and the RAM wrappers are built from ASAP7
fakeram macros (``ALR_ASAP7`` is defined).

Synthesis is hierarchical. Every module above 1,000 NAND2 equivalents keeps its own module in the
netlist, so each unit of ``alr_top`` appears under its instance name (``u_cd``, ``u_se``, and so
on). Smaller modules, such as the clock gates and most FIFOs, are flattened into their parent.

Running
-------

The target writes into ``synth/<unit>/`` of the build folder and prints a summary of the timing
report. The report itself is ``sta_wc.txt`` and the cell statistics are
``reports/asap7/alr_<unit>/base/synth_stat.txt``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Summary line
     - Meaning
   * - ``worst slack max``
     - Worst setup slack of the design, in picoseconds
   * - ``block NAME endpoints N failing F``
     - Worst setup path into the instance ``NAME`` of the top level, the number of its timed
       endpoints and the number of those with negative slack
   * - ``path RANK``
     - One of the ten endpoints with the least setup slack, with the startpoint of its worst
       path
   * - ``macro TYPE COUNT``
     - Memory macros of one type in the netlist
   * - ``ram INSTANCE TYPE COUNT``
     - Memory macros inside one RAM wrapper instance
   * - a count followed by ``cells``
     - Cell count of the whole hierarchy, macros included

An endpoint belongs to the top-level instance whose hierarchy contains it. Output ports and the
registers and clock gates of the top level itself are listed under the design name. The script
fails if an endpoint has no numeric slack, or if the worst slack over all blocks differs from the
worst slack of the design.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Constraint
     - Value
   * - Clock ``core_clock`` on ``i_clk``
     - 1,876 ps (533 MHz), ideal
   * - Clock uncertainty
     - 40 ps
   * - Input delay on every input but ``i_clk``
     - 562.8 ps maximum (30% of the period), 20 ps minimum, from the clock pin of a register
   * - Output delay on every output
     - 562.8 ps maximum, 20 ps minimum, from the clock pin of a register
   * - Libraries
     - ASAP7 RVT at the slow corner (NLDM) and the fakeram macros
   * - Wire load
     - None, so a net carries only the capacitance of its pins

The port delays are given with ``-reference_pin`` on the clock pin of one register of the block,
the first that OpenSTA lists. The registers that drive the inputs and capture the outputs in the
neighbouring blocks sit on the same clock tree, so their edge reaches the port one insertion delay
after the clock source. Before layout the clock is ideal and the reference is the clock edge
itself, so synthesis times the ports exactly as with plain delays. From clock tree synthesis on,
the reference moves with the propagated clock at each corner, and an input no longer arrives
ahead of the clock of the register that captures it. The 20 ps minimum stays under the
clock-to-output delay of a register at the fast corner.

Because the clock is ideal, the gated clock of each unit reaches its registers with no delay. The
enable of each clock gate (``ICGx1_ASAP7_75t_R``) is timed against the clock edge as a setup
check.

Exceptions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Exception
     - Where
     - Reason
   * - ``set_false_path -from [get_ports i_rst_n]``
     - ``syn/sta.tcl``
     - The reset net is buffered during placement. Before that it drives every control register
       through one unbuffered net, and its delay says nothing about the placed design. The SDC
       given to the flow has no exception, so placement times the reset.

There is no multicycle path and no other false path.

Whole design
------------

``make synth`` of ``alr_top`` at MAX_WIDTH 7680 and READ_OUTSTANDING 8 was run on the RTL of
commit dd49c99. Since then only the read pointer move register of ``alr_regs``, on which
``alr_nal`` wakes, has changed in the design, and the whole design has not been synthesized
again. The memory of the flow was capped at 16 GB by ``prlimit --as`` and the run was at nice
level 5 on the shared eight-core machine under a load of 2 to 6, beside a second
whole-design synthesis, the test suite, a gate-level run and a run of ``.ci/run``. Synthesis took
2 hours 10 minutes, most of it in the mapping by ABC, which handles the kept modules one at a
time, with a peak of 5.7 GB. The timing report took 3 minutes.

======================================= ==============================
Figure                                  Value
======================================= ==============================
Cells, macros included                  1,775,496
Area                                    365,178 µm²
``fakeram_256x128``                     98
``fakeram7_256x32``                     10
Clock gates (``ICGx1_ASAP7_75t_R``)     10
======================================= ==============================

The period is met on every endpoint, with +78.0 ps at worst in ``alr_rec``. The ten worst
endpoints all lie in ``alr_rec``. In ``alr_cabac`` the worst path stays inside the range stage
(+127.4 ps). An OpenSTA query of the same netlist gives +216.1 ps as the worst path into the
stage 1 window, from the valid flag of the front's head register through the lane select and
the context read. The hold slack before the clock tree is built is -16.6 ps at worst, on a path
from an input port with 20 ps of minimum delay, and is not judged (see Not run).

For a unit whose own module is small enough to be flattened (``alr_cd``, ``alr_fetch``,
``alr_nbr`` and ``alr_se``), the report lists its kept submodules, and the table gives the worst
of them.

============== ============ ===================================================================
Unit           Worst setup  Worst path
               slack (ps)
============== ============ ===================================================================
``alr_rec``    +78.0        ``u_rec/u_inv/row_out_r[0][264]`` to ``u_rec/u_inv/col_out_r[1][285]``
``alr_regs``   +118.1       ``i_pwdata[1]`` to ``u_regs/value_ok_r``
``alr_cabac``  +127.4       ``u_cabac/u_hpc.u_range/g_path[0].g_lane[0].unit_in[6]`` to
                            ``unit_in[7]`` of the same lane
``alr_se``     +135.0       ``u_se.u_read/o_item`` to ``u_se.u_prep/one_attr_r``
``alr_chroma`` +189.0       ``u_chroma/u_dc/o_forward_valid`` to ``u_chroma/u_quant/product_r``
``alr_fetch``  +289.8       ``u_fetch.u_rowbuf/s2_valid_r[0]`` to a row buffer macro address
``alr_fd``     +346.8       ``u_fd/u_ref/valid_r[1]`` to ``u_fd/u_satd/row1_r``
``alr_top``    +411.8       ``u_regs/size_mbs_r[6]`` to the output ``o_pslverr``
``alr_rc``     +419.8       ``u_cabac/u_emit/desc_final_r[1]`` to ``u_rc/row_sum_r[31]``
``alr_nal``    +449.8       a read word of the ``u_cabac/u_hold`` RAM to ``u_nal/mbs_term_r[23]``
``alr_cd``     +624.9       to ``u_cd.u_load/request_line_r[3]``
``alr_nbr``    +640.3       ``u_fd/u_fetch/load_above_r`` to ``u_nbr.u_luma/u_ram/read_bank_r``
============== ============ ===================================================================

The clock gates sit in ``alr_top`` itself. A second OpenSTA run on the same netlist, which
read the slack of every gate enable pin and every output port, gives +525.0 ps at the worst gate
enable (``g_gate[4]``, the gate of ``alr_rec``, from ``u_fd/u_fetch/load_above_r``), so every
path into a gate enable, from one unit's valid or ready into another unit's gate included, meets
the period with at least that slack. The worst output is ``o_pslverr`` (+411.8 ps) and the next
``o_prdata[15]`` (+702.4 ps).

==== ============ ================================================ ==============================================
Rank Slack (ps)   Startpoint                                       Endpoint
==== ============ ================================================ ==============================================
1    +78.0        ``u_rec/u_inv/row_out_r[0][264]``                ``u_rec/u_inv/col_out_r[1][285]``
2    +84.2        ``u_rec/u_fwd/small_r``                          ``u_rec/u_fwd/o_coef[255]``
3    +90.2        ``u_rec/inject_quad_r[0]``                       ``u_rec/u_dequant/o_deq[161]``
4    +94.4        ``u_rec/u_inv/row_out_r[0][264]``                ``u_rec/u_inv/col_out_r[1][310]``
5    +97.7        ``u_rec/u_inv/row_out_r[1][731]``                ``u_rec/u_inv/col_out_r[0][675]``
6    +98.8        ``u_rec/u_fwd/row_four_r[0][110]``               ``u_rec/u_fwd/o_coef[975]``
7    +101.2       ``u_rec/u_fwd/small_r``                          ``u_rec/u_fwd/o_coef[991]``
8    +102.7       ``u_rec/u_inv/row_out_r[1][755]``                ``u_rec/u_inv/col_out_r[0][467]``
9    +103.0       ``u_rec/u_fwd/small_r``                          ``u_rec/u_fwd/o_coef[269]``
10   +103.4       ``u_rec/u_fwd/row_a_r[1][237]``                  ``u_rec/u_fwd/o_coef[223]``
==== ============ ================================================ ==============================================

Memories
--------

``alr_ram_sp`` tiles each RAM with 256-word macros of the narrowest width that holds a slice of
its word (32, 64 or 128 bits). Words are padded to a whole number of macros, and a RAM that is
not a multiple of 256 words leaves the top of its last bank unused. At MAX_WIDTH 7680 the design
holds 100 macros.

=================================== ==================== =================== =====
RAM wrapper instance                Words x bits         Macro               Count
=================================== ==================== =================== =====
``u_fetch.u_rowbuf``                4 banks, 5,760 x 128 ``fakeram_256x128`` 92
``u_nbr.u_luma``                    480 x 137            ``fakeram_256x128`` 4
``u_nbr.u_chroma``                  480 x 128            ``fakeram_256x128`` 2
``u_se.u_read`` (top-row syntax)    480 x 17             ``fakeram7_256x32`` 2
=================================== ==================== =================== =====

``fakeram_256x64`` is listed in ``syn/config.mk`` for narrower words but is not used at
MAX_WIDTH 7680. Every other array is built from flops. The flow refuses an inferred memory
above 4,096 bits, and ``make synth`` of ``alr_top`` passed that check with 194 inferred
memories. The largest are exactly 4,096 bits: the six luma slots of the coefficient buffer in
``alr_se_coef_buf`` (32 x 128 each), the source rows of ``alr_cd_load`` and the context
initialization table of ``alr_cabac_init_rom``.

Units alone
-----------

A unit synthesized alone sees its ports through the input and output delays above, so a path
from an input port to an output port has 710.4 ps for its logic. In ``alr_top`` the same path
runs between registers of two units. The figures below are measured with
``make synth SYN_UNIT=<unit>``. The cell count includes the memory macros.

=============== ======== ============ ============ ================================================
Unit            Cells    Area (µm²)   Worst setup  Worst path
                                      slack (ps)
=============== ======== ============ ============ ================================================
``alr_regs``    19,126   2,579        +298.7       ``i_pwdata[0]`` to ``value_ok_r``
``alr_fetch``   39,506   130,845      +77.4        ``i_chroma_rb_addr[13]`` to
                                                   ``o_chroma_rb_ready`` through the row buffer
                                                   arbiter
``alr_cd``      84,913   10,931       +329.2       ``u_blkprep/blk_r[0]`` to ``o_busy``
``alr_fd``      166,870  22,311       +169.4       ``i_coef_slot_free[3]`` to ``o_busy``
``alr_rec``     530,649  66,068       +73.5        ``u_fwd/row_a_r`` through the last row level and
                                                   the column transform to ``u_fwd/o_coef``
``alr_chroma``  209,921  26,023       +77.0        ``u_dc/o_forward_valid`` through the quantizer
                                                   input select and multiply
                                                   (``u_quant/product_r``)
``alr_nbr``     2,196    8,544        +287.2       ``i_cd_req[25]`` to ``o_luma_wr_ready``
``alr_nal``     31,928   4,328        +206.5       ``i_out_item[126]`` to ``o_busy`` through the
                                                   slice start decode
``alr_cabac``   151,511  21,391       +40.7        ``i_reg_entries`` through the lane select
                                                   and the context read into the entries of
                                                   ``u_hpc.u_window``
=============== ======== ============ ============ ================================================

The ``alr_cd``, ``alr_fd`` and ``alr_rec`` rows are the present RTL, with ``release_r`` out of the
clock enable of ``alr_cd``, ``prev_flag`` and ``rem_mode`` out of the luma record, and the stage 1
rows of each transform size of ``alr_rec`` in registers of their own. The three runs were made one
after the other at nice level 10 with ``JOBS=2`` and the memory of the flow capped at 10 GB by
``prlimit --as``, on a shared eight-core machine under a load of about 20. Synthesis of ``alr_rec``
took 51 minutes with a peak of 2.3 GB, and those of ``alr_cd`` and ``alr_fd`` 5 and 6 minutes. In
``alr_rec`` the worst path from an input port runs from ``i_blk`` through the residual and two row
levels of stage 1 into ``u_fwd/row_a_r`` and has +74.5 ps. In ``alr_cd`` the worst path into a
register runs from ``i_rb_data`` to the source row sums (``u_load/sum_right_r``) and has +490.6 ps.
``alr_fd`` had 165,864 cells and +139.9 ps on the same path before the luma record changed.

The ``alr_regs``, ``alr_fetch``, ``alr_nal`` and ``alr_cabac`` rows are the present RTL. The
``alr_fetch`` run was made at nice level 5, beside a whole-design synthesis and the layout of
``alr_regs``, under a load of 8 to 12, and took 1.5 minutes. The ``alr_cabac`` run, at normal
priority beside two whole-design syntheses and the test suite, took 10 minutes. The ``alr_nal``
and ``alr_regs`` runs were made one after the other at nice level 10, beside unit tests and
layouts of other blocks, under a load of 9 to 12, and took 2 and 2.5 minutes. In ``alr_fetch``
and ``alr_nal`` no input reaches ``o_busy`` through more than a handshake or decode of a few
gates. ``alr_nal`` wakes on the registered read pointer move of ``alr_regs``, so it has no path
from ``i_ring_rdptr`` to ``o_busy``, and the path from ``i_ring_rdptr_moved`` to ``o_busy`` has
+406.0 ps. ``alr_cabac`` gives stage 3 its clock from the state of stage 3 alone.

The other units were timed alone by the same target on earlier RTL. ``alr_se`` with the run-long
wait +147.4 ps (518,037 cells), and ``alr_rc`` +47.1 ps (``i_bits`` to ``total_r``). The
``alr_chroma`` row is the unit with its reconstruction rows. Its worst path did not change, but its
slack fell from +144.7 ps, and the cause has not been traced.

In ``alr_regs`` the idle flags of the units are registered before STATUS.BUSY, so no path runs
from ``i_unit_idle`` to ``o_prdata``. The worst path is the compare of a written RING_RDPTR value
with RING_SIZE in the setup phase. Its slack was +118.3 ps in the run before the read pointer
move was added, although its logic has not changed. The register of ``o_ring_rdptr_moved`` has
+607.0 ps.

Pipelining for timing
---------------------

Stage 1 of ``alr_rec_fwd`` writes the rows of an 8x8 block and those of an Intra 16x16
quadrant into two registers, and only the register of the block's size loads. The select by
transform size then sits in stage 2. With one register for both sizes the select lay between
the input port and the register. On that RTL, which also predates the six multipliers shared
by both sizes, the unit missed the period by 1.1 ps there (533,492 cells). The change adds no
cycle.

``alr_chroma_dequant`` registers the selected AC levels and their position and multiplies from
that register in the next cycle. Before the change, the select by ``back_position_r`` drove all
32 dequantizer lanes through a chain of 17 buffers and the multiply behind it missed the period
by 123.3 ps. The inverse path is one cycle longer, and a macroblock still leaves the chroma loop
in 31 cycles (38 in a frame one macroblock wide) against its budget of 48.

``alr_se`` splits its item FIFO bitwise over two ``alr_fifo`` instances of half the width,
pushed and popped together, because the single 6,384-bit array was refused by synthesis.

Layout
------

Blocks are placed and routed by ``make pnr``, which runs the stock flow of the OpenROAD flow
scripts from synthesis to the final report on one block at a time. It reads the same
``syn/config.mk`` and ``syn/constraint.sdc`` as ``make synth``. ``make pnr PNR_UNIT=<unit>`` lays
out ``alr_<unit>`` into ``pnr/<unit>/`` of the build folder. Without ``PNR_UNIT`` the target runs
``alr_regs``, ``alr_cabac_hpc_range``, ``alr_nbr``, ``alr_cabac_hpc_window``, ``alr_rc``,
``alr_fetch`` and ``alr_nal`` one after another. Every run is timed at the slow corner
(WC, SS at 0.63 V and 100 °C) and the fast corner (BC, FF at 0.77 V and 25 °C). The flow repairs
setup and hold at both corners after clock tree synthesis and again after global routing, and the
clock is propagated from clock tree synthesis on. The port delays then follow
the insertion delay of the clock tree at each corner (see Constraints).

After the flow's own final report, ``syn/pnr_report.tcl`` (the flow's ``POST_FINAL_REPORT_TCL``
hook) writes ``6_layout.rpt``. It holds the worst slack, the total negative slack and the number
of failing endpoints for setup and hold at each corner, because the flow's report merges the
corners into one figure. It also holds the cell count without fill and tap cells, and the number
of signal nets that connect two or more pins and have no wire. ``syn/pnr_table.py`` then collects
that file, the area and utilization of ``6_report.log``, the last violation count of the detailed
router in ``5_2_route.log`` and the WC power of ``6_finish.rpt`` into one table. A missing report
or line fails the target, and so does a block with an unrouted net, a router DRC violation or a
negative slack.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Clock and port delays
     - ``syn/constraint.sdc`` as in Constraints above, with no exception, so the reset net is
       timed after it is buffered
   * - ``CORE_UTILIZATION``
     - 40%
   * - ``PLACE_DENSITY``
     - 0.55
   * - ``SKIP_LAST_GASP``
     - 1
   * - Routing layers
     - M2 to M7, clock nets from M4 (platform defaults)
   * - Memory macros
     - the fakeram LEFs and LIBs of ``syn/config.mk``, placed by the flow's macro placer with
       ``MACRO_PLACE_HALO = 2 2``
   * - Rows near a macro
     - cut within 3 µm (``MACRO_ROWS_HALO_X`` and ``_Y``), 1 µm past the 2 µm halo of the
       macro power grid. With 2 µm the power grid of ``alr_nbr`` left a strip of rows above two
       macros unconnected and floorplanning stopped (PDN-0179).
   * - Hold repair
     - 10 ps margin (``HOLD_SLACK_MARGIN``), because hold is repaired on estimated wires and
       the routed wires can take a few picoseconds from it. Hold buffers may reach 60% of the
       instances (``ALR_HOLD_BUFFER_PERCENT``, passed to ``repair_timing`` by
       ``syn/pnr_hold.tcl`` after clock tree synthesis and after global routing). The flow's
       limit of 20% stopped ``alr_nbr``, whose macro write data pins have a 50 ps hold time.
       ``alr_nbr`` alone uses a 30 ps margin and a limit of 100% (see Results).
   * - Threads
     - ``JOBS`` (``NUM_CORES`` of the flow)

Some blocks are laid out at a reduced size or as their parts, and ``syn/config.mk`` selects these
settings only when ``make pnr`` sets ``LAYOUT``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Block
     - Setting
   * - ``alr_fetch``
     - MAX_WIDTH 1920 (design ``alr_fetch_1920``). At MAX_WIDTH 7680 the row buffer alone is
       92 macros.
   * - ``alr_cabac_hpc_range``, ``alr_cabac_hpc_window``
     - Top modules from ``rtl/cabac/hpc.f``. The whole four-bin core ``alr_cabac_hpc`` has
       97,203 cells, 76,839 of them in its context store (``u_ctx``), so its range stage, which
       holds the worst path of the design, and its bin window are laid out alone.

A part laid out alone sees its ports through the same 30% input and output delays, as a unit
does in synthesis.

Results
~~~~~~~

The ``alr_regs``, ``alr_nbr`` and ``alr_rc`` runs used the present ``syn/config.mk`` and
``syn/constraint.sdc``. ``alr_rc`` ran at nice level 5 with ``JOBS=2`` and the memory of the flow
capped at 8 GiB by ``prlimit --as``, and ``alr_nbr`` at nice level 10 with ``JOBS=2`` and a cap of
6 GB, each beside one other layout on the eight-core machine shared with a whole-design synthesis
and other builds. The one-minute load average was between 7 and 25 while they ran. The second
attempt at ``alr_nbr`` ran the flow command of ``make pnr`` directly, with the same variables, and
``syn/pnr_table.py`` then read its reports. The ``alr_cabac_hpc_range`` row is an earlier run under
earlier settings, described below. Run time is the sum of the flow's stages and peak memory the largest
of them, both read from the stage logs by ``syn/pnr_table.py``.

Slacks are in picoseconds, as the worst slack and the total negative slack at each corner, on
parasitics extracted from the routed layout. The power is OpenSTA's total at WC and is given for
information only.

.. list-table::
   :header-rows: 1
   :widths: 14 7 7 5 9 9 9 9 4 6 6 6 6 7

   * - Block
     - Cells
     - Area (µm²)
     - Util.
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted nets
     - Power (mW)
     - Run time (min)
     - Peak memory (GiB)
     - Result
   * - ``alr_nbr``
     - 6,016
     - 9,047
     - 42%
     - +61.8 / 0
     - +93.8 / 0
     - +400.7 / 0
     - +3.7 / 0
     - 0
     - 0
     - 10.00
     - 31
     - 5.3
     - pass
   * - ``alr_rc``
     - 23,151
     - 3,149
     - 42%
     - +25.9 / 0
     - +46.9 / 0
     - +402.4 / 0
     - +8.8 / 0
     - 0
     - 0
     - 5.02
     - 126
     - 6.8
     - pass
   * - ``alr_regs``
     - 20,392
     - 2,765
     - 43%
     - +74.2 / 0
     - +53.7 / 0
     - +500.4 / 0
     - +10.8 / 0
     - 0
     - 0
     - 2.34
     - 38
     - 6.7
     - pass
   * - ``alr_cabac_hpc_range``
     - 4,841
     - 599
     - 46%
     - +47.6 / 0
     - +17.5 / 0
     - +651.9 / 0
     - -1.5 / -2.8
     - 0
     - 0
     - 1.88
     - 79
     - 3.3
     - fail, BC hold, no hold margin

Every figure of the table is measured by ``make pnr PNR_UNIT=<unit>``, with the unit named
without its ``alr_`` prefix.

``alr_nbr`` passes in its second attempt. Its first attempt, with the 10 ps hold margin of the
other blocks, had 2,209 cells after synthesis. Clock tree synthesis found 524 hold endpoints down
to -91.8 ps, nearly all at the write data of the macros, and met hold with the 10 ps margin by
inserting 1,507 buffers. Global routing added 474 more for 403 endpoints. On the routed layout 57
endpoints missed hold at BC by up to 12.8 ps (-202.0 ps in total), every one of them a pin of a
macro: 53 write data bits, two address bits, one chip enable and one write enable. The worst
path ran from ``i_luma_wr_data[24]`` to the write data of luma bank 1. On the estimated wires
after global routing that path had +3.4 ps. On the routed wires the clock reached the macro
8.8 ps later, relative to the register clock pin that the port delays are taken from, and the
data path was 7.4 ps faster. That layout had 5,130 cells, +63.0 ps WC setup and took 98 minutes.

For the second attempt ``syn/config.mk`` repairs hold in ``alr_nbr`` with a 30 ps margin, which
covers the 16.2 ps that the worst path lost from the estimated to the routed wires, and lets hold
buffers reach 100% of the instances. Clock tree synthesis found 875 hold endpoints and inserted
2,480 buffers, and global routing 130 more for 338 endpoints, with no setup violation. On the
estimated wires after global routing the worst hold slack at BC was +18.9 ps and the worst setup
slack at WC +20.9 ps. The detailed router found 1,038 violations after its first pass and none
after its fourth. On the routed layout the worst hold path at BC runs from ``i_luma_wr_data[39]``
to the write data of luma bank 0 (+3.7 ps), and the worst setup path at WC from ``i_cd_req[23]``
to ``o_busy`` (+61.8 ps). The run started once the router of ``alr_nal`` had stopped, beside the
second attempt at ``alr_fetch``.

``alr_rc`` has 22,481 cells after synthesis. Clock tree synthesis found 287 hold endpoints and
met hold with the 10 ps margin by inserting 569 buffers. After global routing, setup repair left
``total_r[13]``, behind the ``i_bits`` input, at -2.1 ps on estimated wires, and two more hold
buffers were inserted. The detailed router found 4,194 violations after its first pass and none
after its fourth. The routed layout meets every check. Its worst setup path at WC runs from
``i_bits[0]`` to ``total_r[13]`` (+25.9 ps), and its worst hold path at BC runs between two bits
of ``cap_mb_r`` (+8.8 ps). The detailed router used 6.8 GiB, close to the cap of 8 GiB.

``alr_nal`` and ``alr_fetch`` have no finished layout, and the "Not laid out" table gives the
stage each reached. Their first attempts ran under the settings of ``alr_rc`` above. ``alr_nal``
then had 31,675 cells after synthesis, and clock tree synthesis met hold with 246 buffers. After
global routing one endpoint missed setup at WC by 66.7 ps on estimated wires, the output
``o_busy`` from ``i_ring_rdptr[27]`` through the read pointer compare of ``u_axi`` and the OR of
the busy terms. The detailed router then ran out of the 8 GiB cap at 7.8 GiB, 20.6 minutes into
its first pass, with 2,524 violations at 70% of it. ``alr_fetch`` at MAX_WIDTH 1920 had 21,794
cells after synthesis, 24 of them ``fakeram_256x128`` macros. Setup repair after global routing
left five endpoints failing at WC on estimated wires, the worst at -180.2 ps from
``i_cd_rb_addr[14]`` to ``o_busy`` through the row buffer arbiter. It was stopped in the first
pass of detailed routing at the end of the time available.

The second attempts ran on the RTL in which no input reached ``o_busy`` through more than a
handshake or a decode of a few gates (see Units alone). For ``alr_nal`` that RTL kept the
writer's clock while a chunk waited for ring space, so that the read pointer reached only
``gap_r``. That form lost two slice NAL units in ``nal.bursty`` with ``SEED=3`` and was
withdrawn. The writer then woke on a compare of ``i_ring_rdptr`` with its last sample, until
that compare was replaced by the registered move pulse of ``alr_regs`` (see Units alone), so
neither layout of ``alr_nal`` is of the present RTL. They ran the flow of ``make pnr`` with the
same variables in two parts, at nice level 10 with ``JOBS=2``, under a load average between 10
and 20. Up to global routing the two blocks ran side by side, with the memory capped at 5.5 GB
for ``alr_nal`` and 6 GB for ``alr_fetch``. The rest of ``alr_nal`` then ran alone under 11 GB,
because its detailed router had passed 8 GiB in the first attempt, and ``alr_fetch`` was stopped
in global routing to leave it the memory.

In its second attempt ``alr_nal`` has 31,664 cells after synthesis. Clock tree synthesis found
119 hold endpoints and met hold with the 10 ps margin by inserting 207 buffers. It found no setup
violation, and neither did global routing, after which the worst setup slack at WC was +18.3 ps
on estimated wires, from a register to ``o_busy``. The stages up to global routing took 35
minutes with a peak of 1.1 GiB. The detailed router then ran alone under the 11 GB cap. Its first
pass took 22 minutes and ended with 7,165 violations. Two minutes into the second pass, 33
minutes after it started, the kernel stopped it because the shared machine had run out of
memory, with 9.0 GiB resident and below the cap. There was no time for a third attempt.

In its second attempt ``alr_fetch`` has 21,595 cells after synthesis. Clock tree synthesis met
hold with 551 buffers for 865 endpoints, and ``o_busy`` no longer fails. Setup repair after
clock tree synthesis brought 49 failing endpoints at WC down to three (-412.5 ps in total), the
worst at -140.1 ps from ``i_chroma_rb_addr[14]`` to ``o_cd_rb_ready``. That path runs from port
to port through the bank arbiter of the row buffer, because the ready of one reader depends on the
addresses of the others. It needs an RTL change, for example a request register ahead of the
arbiter, which has not been made. Global routing was resumed once the router of ``alr_nal`` had
stopped. Its slew repair inserted 305 buffers on 215 nets, and detailed placement could not place
one of them, on a net of the first row buffer bank (``u_rowbuf/g_bank[0].u_ram``), so the flow
stopped with DPL-0036 after 18 minutes of global routing.

``alr_regs`` is laid out on the present settings and on the RTL before ``o_ring_rdptr_moved`` was
added, with the refusal of an access phase that crosses a reset and the registered idle flags. It
had 19,466 cells after synthesis. Clock tree synthesis found 340 hold endpoints and met hold with
the 10 ps margin by inserting 323 buffers, and global routing added one. The detailed router found
4,161 violations after its first pass and none after its fourth. On the routed layout the worst
setup path at WC runs from ``i_pwdata[1]`` to ``value_ok_r``. The run was made at nice level 5 with
``JOBS=3`` and the memory of the flow capped at 15 GB, beside a whole-design synthesis.

The range stage was run twice, with 4,090 cells after synthesis in the first run and 4,175 in
the second, both at nice level 5 with ``JOBS=2`` under a load of about 20. The first run, with
the earlier port delays, stopped in clock tree synthesis. Hold repair found 406 endpoints down to
-150.3 ps, mostly the ``group_r`` registers behind the input ports, and reached the flow's limit
on inserted buffers. The second run, with the port delays taken from a register clock pin, found
341 hold endpoints down to -9.9 ps after clock tree synthesis and fixed them with 341 buffers.
Setup repair after global routing left the range loop of lane 0 (``unit_in`` of ``g_path[0]``)
at -9.5 ps, and it meets at +47.6 ps on the routed layout. The layout misses hold at BC by 1.5 ps
on five paths from ``i_group`` to ``group_r``, because hold was repaired on estimated wires with
no margin. The 10 ps hold margin of the present flow has not been tried on the range stage.

Not laid out
~~~~~~~~~~~~

The cell counts are from ``make synth SYN_UNIT=<unit>`` and include the memory macros.

.. list-table::
   :header-rows: 1
   :widths: 28 17 55

   * - Block
     - Cells
     - Reason
   * - ``alr_nal``
     - 31,928
     - Not laid out on the present RTL. Both attempts ran on earlier forms, and neither finished.
       The second was stopped by the kernel in the second pass of detailed routing, when the
       shared machine ran out of memory with 9.0 GiB resident in the router, below its 11 GB cap.
       Its first pass ended with 7,165 violations. No setup or hold endpoint failed after global
       routing (worst WC setup +18.3 ps). The first attempt ran out of the 8 GiB memory cap in its
       first routing pass, after missing setup by 66.7 ps on ``o_busy``.
   * - ``alr_fetch`` at MAX_WIDTH 1920
     - 21,595, from the synthesis step of ``make pnr`` (39,506 at MAX_WIDTH 7680)
     - Not finished after two attempts. The second stopped in global routing, where detailed
       placement could not place one of the buffers of the slew repair (DPL-0036). After clock tree
       synthesis three endpoints missed setup at WC by up to 140.1 ps (-412.5 ps in total), from the
       read addresses through the row buffer arbiter to the read readies, port to port, which needs
       an RTL change. The first attempt was stopped in its first routing pass, after missing setup
       by 180.2 ps on ``o_busy``.
   * - ``alr_cabac_hpc_window``
     - 13,196
     - Not started, because the second attempts at ``alr_nal``, ``alr_fetch`` and ``alr_nbr``
       came first and took the time available
   * - ``alr_cabac_hpc``
     - 97,203
     - Past 40,000 cells. Its context store alone (76,839 cells) would need about 23 GB at the
       rate of 18 GB for 60,000 cells, so its range stage and bin window are laid out alone.
   * - ``alr_cabac``
     - above 97,203
     - Contains ``alr_cabac_hpc``
   * - ``alr_cd``
     - 84,732
     - Past 40,000 cells and above the memory of this machine, with no size parameter that
       reduces it
   * - ``alr_chroma``
     - 209,921
     - Past 40,000 cells and above the memory of this machine, with no size parameter that
       reduces it
   * - ``alr_fd``
     - 166,285
     - Past 40,000 cells and above the memory of this machine, with no size parameter that
       reduces it
   * - ``alr_rec``, ``alr_se``
     - not measured in this run
     - Not attempted
   * - ``alr_top``
     - 1,775,496
     - Exceeds this machine (about 60,000 cells take 18 GB). The count is from the whole-design
       run above.

Not run
-------

* Hold is not judged before the clock tree exists. The unit reports list hold slacks from
  -18 ps to -8 ps on paths from input ports with 20 ps of minimum delay, and -70 ps from
  ``i_chroma_wr_data`` to the write data of an ``alr_nbr`` macro, whose hold time is longer.
* Placement, routing and the fast corner were completed with the present settings on ``alr_regs``
  (on the RTL before ``o_ring_rdptr_moved``), ``alr_rc`` and ``alr_nbr``, which pass. An earlier run
  completed them on the range stage of ``alr_cabac_hpc``, without the hold margin. The second
  attempt at ``alr_nal`` was stopped by the kernel in detailed routing when the machine ran out of
  memory, and that at ``alr_fetch`` at MAX_WIDTH 1920 stopped in global routing with a placement
  error. The bin window of ``alr_cabac_hpc`` was not started (see Layout), and the range stage was
  not repeated with the present settings. The gate-level simulation of the synthesized netlists is
  described in the verification manual.
