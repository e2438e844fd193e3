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
     - 562.8 ps maximum (30% of the period), 20 ps minimum
   * - Output delay on every output
     - 562.8 ps maximum, 20 ps minimum
   * - Libraries
     - ASAP7 RVT at the slow corner (NLDM) and the fakeram macros
   * - Wire load
     - None, so a net carries only the capacitance of its pins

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

``make synth`` of ``alr_top`` has not completed. A run on this RTL, with the memory of the flow
capped at 14 GB by ``prlimit --as`` and at nice level 10 on a shared eight-core machine, read and
elaborated the design in 4 minutes and finished generic synthesis after 30 minutes. ABC then
maps the kept modules onto ASAP7 cells one at a time. After 2 hours 30 minutes it had mapped
65 of the 69 modules, with part of ``alr_se`` and the top level still to go, when the run was
stopped. Its resident memory stayed at about 5.1 GB. There is therefore no cell count, per-unit
slack or list of worst paths for the whole design, and the run has not been repeated on later
RTL.

Until it completes, every unit is timed alone (below). The paths between units, and the clock
gate enables, which depend on the ``o_busy`` outputs of the units, are timed only against the
30% port budgets.

Memories
--------

``alr_ram_sp`` tiles each RAM with 256-word macros of the narrowest width that holds a slice of
its word (32, 64 or 128 bits). Words are padded to a whole number of macros, and a RAM that is
not a multiple of 256 words leaves the top of its last bank unused. At MAX_WIDTH 7680 the design
holds 100 macros.

=================================== ============= =================== =====
RAM wrapper instance                Words x bits  Macro               Count
=================================== ============= =================== =====
``u_fetch/u_rowbuf``, 4 banks       5,760 x 128   ``fakeram_256x128`` 92
``u_nbr/u_luma``                    480 x 137     ``fakeram_256x128`` 4
``u_nbr/u_chroma``                  480 x 128     ``fakeram_256x128`` 2
``u_se/u_read`` (top-row syntax)    480 x 17      ``fakeram7_256x32`` 2
=================================== ============= =================== =====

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
``alr_regs``    8,269    1,259        +480.5       ``i_unit_idle[4]`` to ``o_prdata[13]``
``alr_fetch``   39,379   130,830      +93.5        ``i_chroma_rb_addr[13]`` to ``o_fd_rb_ready``
                                                   through the row buffer arbiter
``alr_cd``      85,380   10,981       +542.8       ``i_rb_data[65]`` to the source row sums
                                                   (``u_load/sum_right_r``)
``alr_chroma``  198,142  24,454       +144.7       ``u_dc/o_forward_valid`` through the quantizer
                                                   input select and multiply
                                                   (``u_quant/product_r``)
``alr_nbr``     2,196    8,544        +287.2       ``i_cd_req[25]`` to ``o_luma_wr_ready``
``alr_nal``     30,361   4,066        +454.0       ``i_flush`` to ``o_out_ready``
=============== ======== ============ ============ ================================================

The other units were timed by the same target when they were written, and their figures are
kept in the README table. ``alr_rec`` has not been timed on the current RTL. An earlier state of
its loop missed the period by 563 ps.

Pipelining for timing
---------------------

``alr_chroma_dequant`` registers the selected AC levels and their position and multiplies from
that register in the next cycle. Before the change, the select by ``back_position_r`` drove all
32 dequantizer lanes through a chain of 17 buffers and the multiply behind it missed the period
by 123.3 ps. The inverse path is one cycle longer, and a macroblock still leaves the chroma loop
in 31 cycles (38 in a frame one macroblock wide) against its budget of 48.

``alr_se`` splits its item FIFO bitwise over two ``alr_fifo`` instances of half the width,
pushed and popped together, because the single 6,384-bit array was refused by synthesis.

Not run
-------

* The whole design has not completed synthesis, so it has no cell count, no per-unit slack
  inside ``alr_top`` and no ten worst paths. No failing path of the whole design is known, and
  none has been fixed.
* Hold is not judged before the clock tree exists. The unit reports list hold slacks from
  -18 ps to -8 ps on paths from input ports with 20 ps of minimum delay, and -70 ps from
  ``i_chroma_wr_data`` to the write data of an ``alr_nbr`` macro, whose hold time is longer.
* Placement, routing, the fast corner and gate-level simulation of the netlist have not been
  run.
