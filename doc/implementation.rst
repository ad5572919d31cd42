Implementation
==============

The block is implemented with the stock OpenROAD flow (OpenROAD-flow-scripts, found through
``$FLOW_HOME``) on the ASAP7 platform. One configuration and one SDC file in ``syn/`` serve both
builds. The make variable ``D`` selects the array size, which the configuration passes to
``sq_top`` as a top-level parameter. The full-size design (D = 16, about 3.6 million cells) is
synthesized as a split and timed as a whole (``make synth``), and a 4 by 4 array (D = 4) is taken
through layout (``make pnr``).

Flow
----

``syn/`` holds the flow configuration (``config.mk``), the SDC (``constraint.sdc``), the timing
scripts of a run (``sta.tcl``, the flow's OpenROAD) and of the whole design (``top.tcl``,
OpenSTA), the report script (``report.sh``) and the targets (``Makefile``). ``D`` (default 16)
selects the array size, ``SQ_TOP`` a unit to run on its own and ``SQ_PARAMS`` its parameters.
The targets take ``NUM_CORES`` and ``RTL_DIR``.

=========================  ==============================================================================
Command                    Steps
=========================  ==============================================================================
``make synth``             D = 16: every run of the split (``synth-units``), the glue and the
                           whole-design timing (``synth-top``), then ``build/syn/units/summary.txt``
``make synth-unit``        one unit (``UNIT=``) at its parameter defaults, which are those of the
                           D = 16 build, its timing at WC and BC and its two timing models
``make synth-top``         the glue synthesis and the whole-design timing from runs already made
``make pnr``               the layout runs of the array at D = 4 (Layout), work folder ``build/syn/pnr``
``make pnr-units``         the layout runs of the other units; ``make pnr-unit-<run>`` makes one
=========================  ==============================================================================

``make synth`` fails on negative setup slack between the registers and macros of a run or in the
whole design at WC or BC, on a run without a model, and on a missing report, section or figure.
Hold before clock-tree synthesis is reported but not judged, because the flow repairs hold after
the clock tree is built. ``report.sh`` reads every figure and fails when one cannot be parsed.
The flow runs with ``TMPDIR=/tmp`` and a terminal type other than ``dumb``, because yosys-abc
hangs otherwise, and with ``-j1``, because a parallel make starts one Yosys run per Yosys
output. An elaborated copy older than ``config.mk`` is deleted first, since the flow would
reuse it.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Setting
     - Value and reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``, for the packages and packed structs of the RTL.
   * - ``SYNTH_ARGS``
     - ``-noabc``. The flow still maps the logic with ABC.
   * - ``SYNTH_SLANG_ARGS``
     - ``--no-implicit-memories``, so that register arrays stay flops. Otherwise slang infers a
       memory from the operand staging (up to 32,768 bits), which fails the memory limit.
   * - ``VERILOG_FILES``, ``SYNTH_HIERARCHICAL``
     - The quad and the array read the cell as the netlist of the ``sq_array_cell`` run with
       hierarchy kept, because the front end gives every instance its own module.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - Flow default, 4,096 bits. Only the three 1,024-bit seed tables are inferred as memories.
   * - ``ADDER_MAP_FILE``
     - Empty, so the platform's adder cells are not used.
   * - ``CORNER``, ``CORNERS``
     - ``WC`` for optimization, timing at ``WC`` and ``BC``.
   * - ``ADDITIONAL_LEFS``, ``*_LIB_FILES``
     - Every macro that the RAM wrappers can select. ``GDS_ALLOW_EMPTY`` is ``fake.*``, as the
       fake macros have no layout.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``, ``MACRO_PLACE_HALO``
     - 40 %, 0.60 and 2 um.

Constraints
-----------

One clock, ``i_clk``, is defined at 368.64 MHz (2,712.7 ps). Every other input, the synchronous
reset included, has a maximum input delay of 813.8 ps (30 % of the period) and a minimum of
40 ps, and every output a maximum output delay of 813.8 ps and a minimum of 0 ps. Inputs are
driven by ``BUFx2_ASAP7_75t_R`` and outputs load 2 fF. No SoC budget is given, so the port delays
are assumptions. Every run reads the same SDC, so its own ports carry them too, but in the
whole-design timing they stand only at the ports of ``sq_top``.

Timing exceptions
~~~~~~~~~~~~~~~~~

The SDC has no timing exception and the clock period is never changed. The timing scripts add
the following.

===================================  ===============================  ============================================
Exception                            Where                            Reason
===================================  ===============================  ============================================
false path from ``i_rst_n``          ``sta.tcl`` and ``top.tcl``,     before placement the reset net drives every
                                     synthesized netlists and their   control register unbuffered, so its slope
                                     models only                      would set every unit's worst slack; routed
                                                                      netlists are timed with the reset paths
ports of a run cut                   ``sta.tcl``, after the models    a run is judged on its internal paths; its
                                     are written                      port paths are timed in the whole design
ports of ``sq_top`` cut              ``top.tcl``, second report only  reports the paths between units on their own
===================================  ===============================  ============================================

RAMs
----

The flow refuses an inferred memory over 4,096 bits, so the configuration defines
``SQ_ASAP7_MACROS``, with which the wrappers ``sq_ram_sp`` and ``sq_ram_1r1w`` build every array of
4,096 bits or more from the platform's macros, choosing the tiling with the fewest macros and
then the least area. Simulation, lint and ``elab`` use the flop model. The macros do not hold
their read data after a write or an idle cycle, so a mapped wrapper keeps the last word read in
a register (about 19,600 flops in all). A one-read one-write macro read and written at one
address in one cycle is taken to return the old word, as the flop model does. Macro areas are
from the ``SIZE`` line of the LEF view.

.. table:: RAMs built from macros (``make synth``)

   =============================================  ============  ========  =====================  ==========
   RAM (instance)                                 Words x bits  Wrappers  Macros                 Area (um2)
   =============================================  ============  ========  =====================  ==========
   Channel slots (``u_hbuf.g_ch``)                64 x 256      32        32 fakeram7_64x256     49,795
   Sample buffer (``u_hbuf.g_smp``)               64 x 256      24        24 fakeram7_64x256     37,346
   Filter copies (``u_hbuf.g_flt``)               128 x 512     2         16 fakeregfile_128x64  4,494
   Matrix slots (``u_gj.u_store``)                64 x 64       32        32 fakeregfile_64x64   7,491
   Gram store (``u_cvt.u_load.g_bank``)           64 x 192      8         24 fakeregfile_64x64   5,618
   Diagonal (``u_cvt.u_load.u_diag_ram``)         128 x 32      1         1 fakeregfile_128x64   281
   Loaded diagonal (``u_cvt.u_load.u_load_ram``)  128 x 32      1         1 fakeregfile_128x64   281
   SINR store (``u_post.u_sinr_ram``)             128 x 32      1         1 fakeregfile_128x64   281
   Beat queue (``u_post.u_pack.u_beat_queue``)    128 x 526     1         9 fakeregfile_128x64   2,528
   Request queue (``u_post.u_pack.u_req_queue``)  64 x 64       1         1 fakeregfile_64x64    234
   =============================================  ============  ========  =====================  ==========

The 141 macros take 108,350 um2, 87,142 um2 of it in ``sq_hbuf``. The three 128 x 32 stores use
half of their macros, because a store of two matrices (1,024 bits) would stay in flops and take
more area. The request queue needs 32 entries, and 64 is the smallest depth that maps at 64 bits.
Smaller arrays stay in flops (queues of 8 to 64 words, the address stores of ``sq_dma``), and so
does the operand staging of the array, which is read many words at a time. At 0.29 um2 per bit a
flop array is larger than one ``fakeregfile_64x64`` from about 800 bits on.

=====================================================  ================  ====================================================
Register array of ``sq_array`` (D = 16)                Instances x bits  Content
=====================================================  ================  ====================================================
``u_stage.g_sample[p].u_sample.smp_r``                 2 x 8,192         Sample transpose of one port, written in place
``u_stage.g_filter_port[p].g_bank[b].u_filter.flt_r``  4 x 4,096         Filter transpose by port and bank, downlink ring
``u_stage.g_gram[h].u_gram.gram_r``                    2 x 4,096         Gram transpose, four rows in both banks
``u_coef.g_bank[b].u_bank.value_r``                    4 x 2,048         Filter coefficients
=====================================================  ================  ====================================================

Synthesis split
---------------

``make synth`` synthesizes the top at D = 16 as a split with the configuration and SDC of the
top. Every unit of ``sq_top`` except ``sq_array`` is one run. The array is taken as its sub-units
(``sq_array_stage``, ``sq_array_drain``, ``sq_array_coef``, ``sq_array_seq``) and one quad
(``sq_array_quad``, 64 cells with their operand registers and pre-adds), counted four times in
the totals. The quad reads the cell as the netlist
of the ``sq_array_cell`` run, so the cell is mapped once for all 64 instances. ``sq_array`` is not
run whole, because read as RTL its 256 cells are mapped one by one, and the synthesis of one quad
from the cell netlist already peaks at 4.1 GB.

The whole design is timed in one OpenSTA run (``top.tcl``). Its netlist is the glue run, the
flow's synthesis of ``sq_top`` with every unit of the split as a black box
(``SYNTH_BLACKBOXES``), which holds the logic of ``sq_top`` and ``sq_array`` itself (tap lines,
read-port multiplexers, pass completion, line counter). Each black box is linked to a timing
model of its run or to the run's netlist. A model is written per corner by
``write_timing_model`` from the synthesized netlist with the port delays and output load set
aside. It holds a setup and a hold check from every input to the clock, a clock-to-output delay
per output as a table over its load, and the delay of every input-to-output path. Paths between
two registers of a run are judged in the run itself.

``write_timing_model`` searches the whole unit once per input bit. The drain (24,844 input bits)
and the operand staging (3,303) would take hours, so they are listed in ``NETLIST_UNITS`` and
enter the whole design as netlists, which times their internal paths again.

Every run is synthesized at its parameter defaults, which are the values that ``sq_top`` and
``sq_array`` pass, so the black boxes, the ports and the models match and one quad model serves
all four. ``top.tcl`` removes the parameter values from a copy of the glue netlist, because
OpenSTA does not read them.

The netlists have no wire parasitics and are timed with ideal clocks. ABC buffers high-fanout nets
while it maps them, and the flow's own buffering and sizing follow only at floorplan. Cells are
the instances of the OpenROAD database, and area is its design area, macros included.

Results
-------

Every run of the split and the whole design meet setup at WC and BC. The only negative figures
are hold before clock-tree synthesis in two runs (below). The figures are those of the RTL before the design
review's rows V8 to V17 and before the operand staging and coefficient store were split into
sub-units, which is proved equivalent with the former modules (array chapter).

.. table:: Worst slack per run in ps (``make synth``)

   ==================  ========  ========  =======  =============  ==========  ==========
   Run                 Setup WC  Setup BC  Hold WC  Hold BC        Reg. WC     Reg. BC
   ==================  ========  ========  =======  =============  ==========  ==========
   ``sq_csr``          +1,408.8  +1,662.2  +49.8    +45.2          +2,114.7    +2,426.2
   ``sq_jobq``         +971.5    +1,456.3  +33.0    +36.4          +1,678.4    +2,216.6
   ``sq_dma``          +575.2    +841.0    +46.8    +44.3          +1,308.6    +2,033.5
   ``sq_hbuf``         +1,084.3  +1,481.7  +17.8    +3.4           +1,847.1    +2,274.2
   ``sq_sched``        +744.9    +1,008.6  +52.4    +36.7          +1,388.9    +2,074.1
   ``sq_array_stage``  +495.0    +799.2    +28.1    +34.5          +2,221.6    +2,473.0
   ``sq_array_quad``   +1,023.4  +1,850.9  +25.9    +33.7          +1,023.4    +1,916.7
   ``sq_array_drain``  +392.6    +1,002.5  +71.6    +36.7          +392.6      +1,606.6
   ``sq_array_coef``   +518.0    +810.7    +65.9    +50.9          +2,159.0    +2,447.5
   ``sq_array_seq``    +897.6    +1,414.7  +83.9    +45.2          +1,268.3    +2,019.8
   ``sq_cvt``          +86.3     +834.5    +5.1     -2.8 (-83.4)   +1,343.3    +1,937.2
   ``sq_gj``           +827.3    +959.0    +28.1    +19.7          +1,148.1    +1,968.7
   ``sq_fpu``          +769.0    +932.5    +49.9    +36.7          +1,444.4    +2,101.2
   ``sq_post``         +414.8    +764.8    +25.9    -1.7 (-16.4)   +1,214.7    +2,006.2
   ==================  ========  ========  =======  =============  ==========  ==========

The first four columns are with the port delays, the last two between the run's own registers and
macros (setup), which ``make synth`` judges. Every TNS is 0.0 ps except the two hold figures in
parentheses.

.. table:: Cells, area and peak memory by unit (``make synth``)

   =====================  ======  =======  ==========  ===========================
   Unit                   Copies  Cells    Area (um2)  Peak GB, synthesis / timing
   =====================  ======  =======  ==========  ===========================
   ``sq_csr``             1       5,076    724         0.3 / 0.3
   ``sq_jobq``            1       15,706   2,329       0.3 / 0.4
   ``sq_dma``             1       61,689   8,759       0.4 / 0.6
   ``sq_hbuf``            1       155,141  111,169     0.7 / 1.0
   ``sq_sched``           1       5,583    741         0.3 / 0.3
   ``sq_array_stage``     1       338,273  42,848      1.2 / 1.7
   ``sq_array_quad``      4       541,773  65,791      4.1 / 2.5
   ``sq_array_drain``     1       259,891  30,427      1.2 / 1.4
   ``sq_array_coef``      1       45,453   6,038       0.4 / 0.6
   ``sq_array_seq``       1       4,956    634         0.3 / 0.3
   ``sq_cvt``             1       66,135   14,868      0.4 / 0.6
   ``sq_gj``              1       255,716  40,474      1.1 / 1.3
   ``sq_fpu``             1       52,516   7,076       0.4 / 0.5
   ``sq_post``            1       181,772  25,468      1.8 / 1.1
   glue and whole design  1       6,847    1,479       0.2 / 3.7
   =====================  ======  =======  ==========  ===========================

The split and the glue come to 3,621,846 cells and 556,198 um2, of which the four quads take
2,167,092 cells (59.8 %) and 263,164 um2 (47.3 %). The quad's figures leave out the
``sq_array_cell`` run that it reads (8,401 cells, 1,015 um2, 0.3 GB). The glue row includes the
whole-design timing of ``sq_top`` and ``sq_array``.

The 141 macros are in ``sq_hbuf`` (56 ``fakeram7_64x256``, 16 ``fakeregfile_128x64``), ``sq_gj``
(32 ``fakeregfile_64x64``), ``sq_cvt`` (24 and 2) and ``sq_post`` (1 and 10); no array run has one.

With the port delays the tightest run is ``sq_cvt`` at WC (+86.3 ps), from the row field of
``i_gram`` to the write address of the Gram-store banks, where one ``AO21x1`` drives 24 macro pins
(120 fF, 785 ps) because nothing sizes or buffers a net before floorplan. The tightest
register-to-register path is in ``sq_array_drain`` at WC (+392.6 ps), from the squared magnitudes
of the norm path (``norm_sq_r``) through the sum of a quarter of the antennas into the partial
energies (``norm_part_r``). Next come the paths from the registered quadrant rows (``gram_sel_r``)
through the sum of the four quadrants into ``o_gram`` (+416.2 ps). Outside the array it is in
``sq_gj`` (+1,148.1 ps, from the state of a matrix slot into the magnitude register of the pivot
search, with the multiplier partial products of the reciprocal within 0.5 ps).

Hold before clock-tree synthesis fails at BC in ``sq_cvt`` and ``sq_post``, the only negative
figures of ``make synth``. The failing endpoints are address pins of a register-file macro driven
straight from a flop: in ``sq_cvt`` the worst are the tag bits of ``i_fpu_rsp``, modelled by the
40 ps minimum input delay, into the load store (-2.8 ps), and in ``sq_post`` the read and write
pointers of the request queue (-1.1 to -1.7 ps). The fakeregfile views ask for a flat 50 ps of
hold, a flop reaches its output after about 48 ps at BC, and the clocks are ideal. The flow
repairs such paths with delay cells after clock-tree synthesis, which the RTL cannot express, so
the RTL is not changed.

.. table:: Whole design in ps, WNS / TNS (``make synth``)

   =============  ============  ==============  ===========  ===========
   Paths          Setup WC      Setup BC        Hold WC      Hold BC
   =============  ============  ==============  ===========  ===========
   All            +392.6 / 0.0  +1,284.5 / 0.0  +55.3 / 0.0  +14.5 / 0.0
   Between units  +392.6 / 0.0  +1,379.8 / 0.0  +62.4 / 0.0  +14.5 / 0.0
   =============  ============  ==============  ===========  ===========

The first row has the port delays at the ports of ``sq_top``, the second cuts those ports. Every
unit is in the whole design, twelve runs as models (the quad's serving all four) and the staging
and the drain as netlists. At WC the worst setup path is the tightest path of the drain, and the
worst path between two units runs from ``sq_array_drain`` into ``sq_cvt`` (+765.7 ps). At BC the
worst setup path runs from ``i_m0_awready`` into ``sq_post``. The worst hold path at BC runs from
the write-data registers of ``sq_array_drain`` into ``sq_hbuf``. With ``sq_post`` and ``sq_csr``
also read as netlists (``make -f syn/Makefile top-timing NETLIST_UNITS="sq_array_drain
sq_array_stage sq_csr sq_post"``) the path from ``sq_jobq`` into ``sq_post`` keeps 1,106.9 ps at
WC against 1,079.5 ps with the model, so the model is the more pessimistic there.

The next table gives the pairs of units with the least setup slack at WC. Launch is the delay
inside the start unit up to its output, between the delay to the input of the end unit, and
capture the setup that the end unit asks for at its input, each the largest over the pair's paths
at WC. The full list is in the summary.

.. table:: Worst pairs of units in ps (``make synth``)

   ==================  ================  ========  ========  ======  =======  =======
   Start               End               Slack WC  Slack BC  Launch  Between  Capture
   ==================  ================  ========  ========  ======  =======  =======
   ``sq_array_drain``  ``sq_cvt``        +765.7    +1,802.6  296.5   0.0      1,812.6
   ``sq_jobq``         ``sq_post``       +1,079.5  +1,379.8  134.1   993.9    1,405.7
   ``sq_gj``           ``sq_cvt``        +1,105.8  +1,754.6  407.6   0.0      1,225.9
   ``sq_gj``           ``sq_post``       +1,184.1  +1,792.1  397.4   0.0      1,153.1
   ``sq_array_seq``    ``sq_jobq``       +1,234.6  +1,469.5  964.2   142.6    371.3
   ``sq_array_seq``    ``sq_csr``        +1,243.6  +1,474.8  991.2   184.5    390.3
   ``sq_array_seq``    ``sq_sched``      +1,280.6  +1,528.9  964.2   68.4     610.4
   ``sq_jobq``         ``sq_dma``        +1,301.4  +1,975.4  134.1   0.0      1,316.4
   ``sq_jobq``         ``sq_cvt``        +1,356.4  +1,552.5  134.1   910.1    1,222.2
   ``sq_sched``        ``sq_dma``        +1,373.0  +2,013.8  109.8   0.0      1,248.8
   ==================  ================  ========  ========  ======  =======  =======

Operand staging and drain
~~~~~~~~~~~~~~~~~~~~~~~~~

The table splits the netlist of the ``sq_array_stage`` run by register array, before the staging
was split into sub-units. A logic cell that drives an output counts as a read of the arrays in its
fan-in, and a cell that drives only flops as write logic of their array.

.. table:: Area of ``sq_array_stage`` by part (``make synth``)

   =============================================  ======  ==========  ======
   Part                                           Cells   Area (um2)  Share
   =============================================  ======  ==========  ======
   Flops of every staging array                   43,012  15,678      36.6 %
   Write logic of ``flt_r``                       71,571  6,345       14.8 %
   Write logic of ``smp_r``                       66,633  6,245       14.6 %
   Write logic of ``gram_r``                      24,606  2,291       5.3 %
   Reads of ``smp_r`` (sample lanes)              47,316  4,742       11.1 %
   Reads of ``flt_r`` (filter lanes, delay line)  33,173  2,919       6.8 %
   Reads of ``gram_r`` (Gram lanes)               24,925  2,388       5.6 %
   Reads of ports only                            20,543  1,597       3.7 %
   Other reads and shared write logic             6,494   643         1.5 %
   =============================================  ======  ==========  ======

Every staging flop maps to ``DFFHQx4_ASAP7_75t_R``, and as ASAP7 has no flop with an enable,
each carries a hold multiplexer (two with two landing sources). ABC adds 40,820 ``BUFx2`` on nets
of high fanout. The size follows from the rates: the filter transpose lands a 16-antenna word per
cycle while the tap frees one antenna of at most eight layers, so it cannot be written in place,
the Gram transpose receives a plane while the previous one is reduced, and detection uses one
antenna of 32 elements and 16 filter rows per cycle.

The drain selects one row and two columns of the four quadrants per beat in its first stage, and
every path takes its lanes from these, so its widest multiplexer is 768 bits. The first rounding
step places the value 17 places up, so each part needs one arithmetic right shifter (0 to 63)
instead of a left and a right one. The filter and the norm path keep 32 shifters each, because
the norm path knows its word exponent one stage after the filter path shifts. The drain netlist
has 17,209 flops (``DFFHQx4``, 6,273 um2), and its largest logic groups (``OA211x2``,
``XNOR2x2``, ``AO21x1``, ``AND2x2``, 2,257 to 3,347 um2 each) form the selects and the adders.

Layout
------

Layout uses the configuration and SDC of synthesis with the stock flow from synthesis to detailed
route, and ``report.sh pnr`` reads the flow's reports of each run. The D = 4 build of ``sq_top``
is about 790,000 generic gates and the array alone at D = 4 about 343,000 cells, far over the
40,000 cells up to which a block is laid out whole, because the operand staging keeps whole
16-antenna plane words whatever D is. Layout therefore goes by runs, each meant to stay under
40,000 cells, from the same configuration and SDC.

* ``make pnr`` takes the array at 4 by 4 as its runs. The multiply-accumulate cell
  (``sq_array_cell``) is laid out once as a hard macro, and its abstract (a LEF and a Liberty
  model per corner from the flow's ``generate_abstract`` step) is placed four times in the quad
  run (``sq_array_quad`` at ``Q = 2``), which stands for all four quads. The sequencer, one
  coefficient bank, the drain and the sub-units of the operand staging follow, at ``D = 4``
  where they take D. Sub-units that differ only in a bank or row constant are one run, port 1 of
  the sample transpose (port 0 with one more landing path) stands for both ports, and the two
  port halves of the filter transpose, which land different words, are a run each.
* ``make pnr-units`` takes every other unit whole where it fits (``sq_csr``, and ``sq_sched`` and
  ``sq_jobq`` at D = 16), and otherwise as its sub-units at the parameters that the unit passes
  to them. A sub-unit used more than once is one run. ``make pnr-unit-<run>`` makes one run.

No copy of the RTL is made for layout, and a reduced size is only a parameter of the shipped RTL.
The logic of a split unit outside its sub-units is not laid out: 1,050 cells for
``sq_array_stage`` and 1,207 for ``sq_array_coef`` at D = 4, 1,339 for ``sq_hbuf`` (the landing
arbitration and the output register of the filter store), 35,909 for ``sq_gj`` and 20,445 for
``sq_post``, besides the glue of ``sq_array`` and ``sq_fpu``.

The cell counts below are from a quick Yosys synthesis mapped to the slow-corner ASAP7 cells,
flattened for a run without sub-units and hierarchical for a split unit, and run 21 to 30 % below
the flow's own count where both were taken. Counts marked (flow) are the flow's.

============================  ========================================  =========================  ==========================
Run                           Parameters                                Cells                      Copies
============================  ========================================  =========================  ==========================
``sq_array_cell``             hard macro                                8,401 (flow)               16 in the array
``sq_array_quad_d4``          ``Q = 2``, four cell macros               1,151 and 4 macros (flow)  4
``sq_array_seq_d4``           ``D = 4``                                 3,395                      1
``sq_array_coef_bank_d4``     ``D = 4``                                 10,093                     4
``sq_array_drain_d4``         ``D = 4``                                 not measured               1
``sq_array_stage_sample_d4``  ``D = 4``, ``PORT = 1``                   22,796 (22,139 at port 0)  2
``sq_array_stage_filter_p0``  ``PORT = 0``, ``BANK = 0``                18,512                     2
``sq_array_stage_filter_p1``  ``PORT = 1``, ``BANK = 1``                18,206                     2
``sq_array_stage_gram``       ``FIRST_ROW = 4``                         22,327                     2
``sq_array_stage_build_d4``   ``D = 4``                                 12,021                     1
``sq_array_delay_flt``        ``WIDTH = 512``, ``DEPTH = 4``, no reset  2,048                      1
``sq_csr``                    whole                                     3,683                      1
``sq_sched``                  whole, ``D = 16``                         4,439                      1
``sq_jobq``                   whole, ``D = 16``                         12,636                     1
``sq_fp_add``                 in ``sq_fpu``                             1,314                      2
``sq_fp_mul``                 in ``sq_fpu``                             3,273                      3
``sq_fp_recip``               in ``sq_fpu``                             16,549                     1
``sq_fp_rsqrt``               in ``sq_fpu``                             23,844                     1
``sq_cvt_load``               in ``sq_cvt``                             22,392                     1
``sq_cvt_coef``               in ``sq_cvt``                             33,902                     1
``sq_dma_fetch_tab``          in ``sq_dma``                             2,631                      1
``sq_dma_gather``             in ``sq_dma``                             3,600                      1
``sq_dma_rd``                 in ``sq_dma``                             14,515                     2
``sq_dma_wr``                 in ``sq_dma``                             2,738                      1
``sq_dma_wr_port``            in ``sq_dma``, ``INFO_W = 11``            7,801                      2
``sq_hbuf_bank``              in ``sq_hbuf``                            2,058 and 2 macros         28 (16 channel, 12 sample)
``sq_hbuf_land``              in ``sq_hbuf``                            3,687                      2
``sq_hbuf_read_channel``      in ``sq_hbuf``, channel port              15,821                     1
``sq_hbuf_read_sample``       in ``sq_hbuf``, ``BANKS = 12``,           13,383                     2
                              ``SEL = HBUF_SMP``
``sq_hbuf_select_channel``    in ``sq_hbuf``, channel slots             17,222                     1
``sq_hbuf_select_sample``     in ``sq_hbuf``, ``BANKS = 12``,           13,135                     1
                              ``READS = 2``
``sq_gj_slot``                in ``sq_gj``                              6,725                      8
``sq_gj_store``               in ``sq_gj``                              18,916                     1
``sq_gj_pivot``               in ``sq_gj``                              25,262                     1
``sq_gj_rdout``               in ``sq_gj``                              1,827                      1
``sq_gj_mag2``                in ``sq_gj``, ``SIDE_W = 7``              8,342                      2
``sq_fp_cmsub``               in ``sq_gj``                              18,624                     4
``sq_post_factor``            in ``sq_post``                            39,578                     1
``sq_post_scale``             in ``sq_post``                            17,158                     1
``sq_post_round``             in ``sq_post``, ``LAYERS = 4``            23,175 (46,319 at 8)       1
``sq_post_pack``              in ``sq_post``                            15,330                     1
``sq_post_record``            in ``sq_post``, ``LAYERS = 16``           5,378                      1
============================  ========================================  =========================  ==========================

Every run sets ``SQ_LAYOUT=1``, names its work folder by ``SQ_RUN`` and passes its parameters in
``SQ_PARAMS`` (work folder ``build/syn/pnr``, one summary per run in ``timing/<run>``). The
settings of the layout runs are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value and reason
   * - ``PDN_TCL`` (cell)
     - The platform's ``BLOCK_grid_strategy.tcl``, whose grid ends on M5, so the macro's power pins
       are on M5.
   * - ``MAX_ROUTING_LAYER`` (cell)
     - M5, because the grid of the run that places the cell runs its M6 stripes over it.
   * - ``PDN_TCL`` (quad)
     - The platform's ``BLOCKS_grid_strategy.tcl``, with M5 and M6 rings and a macro grid that
       connects the cells' M5 pins to the M6 stripes. ``MACRO_ROWS_HALO_X`` and
       ``MACRO_ROWS_HALO_Y`` are 2 um.
   * - ``CORE_MARGIN`` (quad)
     - 2 um, the room that the rings take between core and die.
   * - ``CTS_ARGS`` (quad)
     - The flow's default arguments and ``-no_insertion_delay``. The cell's own run meets hold at
       its inputs against a launch at its clock pin, so the clock tree balances the cells' clock
       pins with the registers, not the flops inside the cells.
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps. The flow repairs hold on estimated wires, and the routed run is timed on extracted
       ones, which put a port-to-register path of ``sq_sched`` 3.3 ps below zero when the repair
       aimed at zero.
   * - ``VERILOG_FILES``, ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS`` (quad)
     - The cell's RTL is left out, and the cell's LEF and slow-corner model are added, so that
       synthesis takes the cell as a black box from its Liberty view. ``WC_LIB_FILES`` and
       ``BC_LIB_FILES`` get the model of their own corner.

``pnr-run`` runs the flow to ``route`` (to ``generate_abstract`` for the cell), then ``sta.tcl``
on the routed database with parasitics extracted by the flow's RC rules and propagated clocks, at
WC and BC, with the port delays of the SDC, the reset paths and no timing exception.
``report.sh pnr`` fails the run when a net with a driver and a load has no wire, when the
detailed router's final DRC count is not zero, when a worst setup or hold slack is negative at WC
or BC, or when one of its sources (``5_1_grt.json`` for cells and utilization, ``5_2_route.json``
for DRC, ``/usr/bin/time -v`` for wall time and peak memory) or a figure in it is missing.

Results
~~~~~~~

Cells are standard cells after global route without tap and filler cells. Times are those of the
whole flow from scratch on a shared machine with other builds beside it, at ``NUM_CORES=3``
(``NUM_CORES=4`` for ``sq_array_seq_d4`` and ``sq_csr``). ``sq_array_cell``, ``sq_array_seq_d4``
and ``sq_csr`` were laid out with a hold margin of 0 ps, the others with the 20 ps of the
configuration. Every passing run is routed with no DRC violation and a TNS of 0.0 ps for setup and
hold at both corners.

.. table:: Passing layout runs, WNS in ps (``make pnr`` for ``sq_array_*``, ``make pnr-units`` for the others)

   ====================  =====  ======  ========  ========  =======  =======  ===  ================
   Run                   Cells  Util.   Setup WC  Setup BC  Hold WC  Hold BC  DRC  Time, memory
   ====================  =====  ======  ========  ========  =======  =======  ===  ================
   ``sq_array_cell``     8,817  40.8 %  +455.3    +1,221.3  +7.9     +20.5    0    1:09:52, 3.7 GB
   ``sq_array_seq_d4``   5,379  42.5 %  +685.5    +1,314.7  +9.3     +23.5    0    26:33, 2.9 GB
   ``sq_csr``            6,075  44.3 %  +809.3    +946.2    +3.8     +17.4    0    24:35, 6.6 GB
   ``sq_sched``          5,908  41.4 %  +848.9    +970.3    +30.3    +29.5    0    49:14, 3.6 GB
   ``sq_dma_fetch_tab``  3,302  41.0 %  +1,449.2  +1,688.5  +22.8    +30.2    0    39:09, 3.7 GB
   ``sq_dma_gather``     5,833  45.3 %  +746.0    +919.1    +28.8    +30.8    0    21:15, 2.5 GB
   ``sq_dma_wr``         4,220  46.1 %  +640.1    +867.2    +22.1    +28.3    0    18:27, 3.7 GB
   ``sq_fp_add``         2,268  43.5 %  +994.7    +1,457.9  +7.8     +23.3    0    13:18, 1.7 GB
   ``sq_fp_mul``         4,811  41.3 %  +854.8    +1,408.7  +18.2    +25.8    0    20:53, 3.7 GB
   ``sq_gj_rdout``       3,184  48.5 %  +866.3    +981.2    +27.2    +30.2    0    10:09, 1.9 GB
   ====================  =====  ======  ========  ========  =======  =======  ===  ================

The cell's macro is 52.4 um square (2,744 um2, 203 pins) with 1,030 um2 of cells, routed on M2
to M5, and its abstract models a clock insertion delay of 99 to 122 ps at WC and 54 to 64 ps at BC.
The timing of a routed run takes under a minute and 0.4 GB.

Six runs fail hold in clock-tree synthesis, where the flow's hold repair stops at its limit of
hold buffers, 20 % of the run's instances, which the configuration cannot change. Their ports
feed registers or RAM pins directly, the SDC gives every input a minimum delay of 40 ps from the
clock edge at the port, and the run's own clock tree reaches those registers one to several
hundred picoseconds later. None of them has a routed figure.

.. table:: Runs that fail hold in clock-tree synthesis, as the repair reports them (``make pnr``, ``make pnr-units``)

   ====================  ========================================  =========  ============  ============
   Run                   Endpoints missing hold                    Buffers    Hold WNS      Hold TNS
   ====================  ========================================  =========  ============  ============
   ``sq_array_quad_d4``  operand registers ``row0_r``, ``col0_r``  800        -309.0 ps     -28,618 ps
   ``sq_hbuf_bank``      529, RAM write-data pins                  822        -128.0 ps     -53,814 ps
   ``sq_hbuf_land``      1,050 entry registers behind ``i_entry``  1,275      -87.2 ps      -23,065 ps
   ``sq_post_record``    594, record registers                     1,695      -10.6 ps      -633 ps
   ``sq_gj_slot``        1,253, pivot row registers                1,922      -50.9 ps      -15,888 ps
   ``sq_dma_wr_port``    1,916, response and write data registers  2,098      -84.8 ps      -65,179 ps
   ====================  ========================================  =========  ============  ============

The quad's die is 171 um square, and its clock tree reaches the registers 180 to 540 ps after the
clock port (about 370 ps for the operand registers at BC). Balancing the cells' clock pins instead
of their inner flops (``-no_insertion_delay``), or sink clusters of at most five registers within
15 um, change the misses before repair by less than 35 ps (OpenROAD's ``clock_tree_synthesis``
and ``report_clock_latency`` on the placed database of the run). The repair of
``sq_post_record`` aims at the 20 ps margin, and on its placed database a repair aimed at zero
slack meets hold within the limit, but ``sq_sched`` needs the margin on its extracted wires.

In the array the quad's ports are driven by the operand staging on the same clock tree. A minimum
input delay taken from the clock arrival at the register that each port feeds
(``set_input_delay -reference_pin``) lets the quad pass with 201 hold buffers, but it takes the
run's own clock tree out of the hold check at those ports and assumes that the driving logic is
clocked within 40 ps of the quad's registers, which no run checks. The SDC therefore keeps the
clock edge at the port as the reference of every port delay. The runs that were not made are
listed in the README (Known issues).

Known limitations
-----------------

* The whole design is timed from timing models with one setup and hold value per input and no
  dependence on slew, and the synthesized netlists have no wires and ideal clocks, so a net into
  many macro pins can carry a slew of over a nanosecond before floorplan.
* With ``--no-implicit-memories`` the flow's memory limit does not catch a large register array
  outside the wrappers; it shows up as flops in the unit's area.
* The fakeregfile Liberty files have one typical characterisation (25 C), used at both corners,
  and the fake macros' timing is not physical.
* The platform's fakeregfile Verilog models have one address port and do not match their LEF and
  Liberty views, so the gate-level simulations use the macro models of ``dv/gate/macros``, which
  the ``ram`` suite of ``make test`` checks against the flop branch of the wrappers
  (verification chapter, Gate level).
* The layout split leaves out the glue of ``sq_array`` and the logic of every split unit outside
  its sub-units (Layout).
