Implementation
==============

The block is implemented with the stock OpenROAD flow (OpenROAD-flow-scripts, found through
``$FLOW_HOME``) on the ASAP7 platform. One configuration and one SDC file in ``syn/`` serve both
builds: the full-size design (D = 16) is synthesized and timed, and a 4 by 4 array (D = 4) is taken
through layout. The array size is selected by the make variable ``D``, which the configuration
passes to ``sq_top`` as a top-level parameter. The full-size top (about 3.6 million cells) is
too large for one synthesis run, so ``make synth`` synthesizes it as a split from the same
configuration and SDC (every unit of ``sq_top`` except the array on its own, and the array at
D = 16 as its sub-units and one quad). The whole design is then timed from a timing model of every
run (a netlist for the operand staging and the drain) and a netlist of the logic between the runs
(see Results).

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Content
   * - ``syn/config.mk``
     - Flow configuration for both sizes, selected by ``D`` (default 16). ``SQ_TOP`` names a unit
       to be synthesized on its own, ``SQ_PARAMS`` replaces the top-level parameters and
       ``SQ_RTL_DIR`` names an RTL folder other than ``rtl/``.
   * - ``syn/constraint.sdc``
     - Clock and port constraints.
   * - ``syn/sta.tcl``
     - Static timing of the synthesized or routed database at both corners, run by the flow's
       OpenROAD with the flow's own variables. Writes its reports to ``timing/`` in the work
       folder. For a synthesized unit it also writes a timing model per corner
       (``model_WC.lib``, ``model_BC.lib``) and the slack between the unit's own registers and
       macros.
   * - ``syn/top.tcl``
     - Static timing of the whole design at both corners, run by OpenSTA (``sta``) through the
       flow's ``run`` target. Reads the netlist of the logic between the runs, links the model
       of each run to its instances and writes its reports to ``timing/sq_top``.
   * - ``syn/report.sh``
     - Collects the figures into ``summary.txt`` in the work folder. It fails when a report, a
       section of one or a figure in it is missing, and when a check below fails.
   * - ``syn/Makefile``
     - The targets below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Steps
   * - ``make synth``
     - D = 16: ``synth-units``, the glue synthesis and the whole-design timing of ``synth-top``,
       then one summary of every run and of the whole design (slack at WC and BC, cells and area
       by unit with the quad counted four times, macros by unit, peak memory and wall time of each
       step, worst paths between units). Summary ``build/syn/units/summary.txt``.
   * - ``make synth-units``
     - ``synth-unit`` for every unit of the split (``UNITS``), several at a time under ``make -j``.
   * - ``make synth-unit UNIT=<unit>``
     - One module as the top, at its own parameter defaults, which are those of the D = 16 build:
       flow synthesis, then ``unit-timing``. Work folder ``build/syn/units``.
       Every flow step runs under ``/usr/bin/time -v``, whose output is kept next to the reports.
   * - ``make -f syn/Makefile unit-timing UNIT=<unit>``
     - Timing of a synthesized unit at WC and BC, its two models, and a summary with the worst
       paths. Reports and summary in ``build/syn/units/timing/<unit>``.
   * - ``make synth-top``
     - The glue synthesis, which is the flow's synthesis of ``sq_top`` with every unit of
       ``UNITS`` as a black box (results in ``results/asap7/sq_top_glue_d16``), and the timing of
       the whole design at WC and BC with the models of the runs and the netlists of the runs in
       ``NETLIST_UNITS``. Reports and summary in ``build/syn/units/timing/sq_top``. Every run must
       have been synthesized and timed before.
   * - ``make -f syn/Makefile synth-report``
     - The last step of ``make synth``: ``synth-top`` and the summary of every run, without a new
       synthesis of the units.
   * - ``make pnr``
     - D = 4: flow from synthesis to detailed route, timing of the routed database with extracted
       parasitics at WC and BC, summary and layout checks. Work folder ``build/syn/d4``.

``make synth`` fails when a run has negative setup slack between its own registers and macros at
WC or at BC, when a run has no model, when the whole design has negative setup slack at WC or at
BC, and when a report, a section of one or a figure in it is missing. The paths from and to the
ports of a run do not decide the run, because the whole design times them against the logic that
drives and receives them. ``make synth-top`` applies the checks of the whole design. Hold slack
before clock-tree synthesis is reported but does not fail the target, because the flow repairs
hold only after the clock tree is built. ``make pnr`` passes when every signal net is routed, the detailed
router reports no DRC violation, and the worst setup and hold slacks are both non-negative at WC
and at BC. The targets
take ``NUM_CORES`` (default ``nproc``) and ``RTL_DIR``, and they run the flow with
``TMPDIR=/tmp`` and a terminal type other than ``dumb``, because yosys-abc hangs otherwise. The
flow itself always runs with ``-j1``, because under a parallel make its rule for the two Yosys
outputs starts one Yosys run for each. The flow does not elaborate the design again when only
``syn/config.mk`` has changed, so each target first deletes an elaborated copy older than that
file.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value and reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``, which reads the SystemVerilog packages and packed structs of the RTL.
   * - ``SYNTH_ARGS``
     - ``-noabc``. The flow still maps the logic with ABC after Yosys's own synthesis.
   * - ``VERILOG_FILES``, ``SYNTH_HIERARCHICAL``
     - For ``sq_array_quad`` and ``sq_array`` only, the multiply-accumulate cell is read as the
       netlist of the ``sq_array_cell`` run, which must come first, and ``SYNTH_HIERARCHICAL`` is
       1 so that each cell stays a module. The front end gives every instance its own module, so
       a cell read as RTL would be mapped once per instance. Timing is unaffected, because the
       netlist is flattened when it is loaded.
   * - ``SYNTH_SLANG_ARGS``
     - ``--no-implicit-memories``. Without it slang makes a memory of every unpacked array, and
       the operand staging of the array (up to 32,768 bits) fails the memory limit below. Register
       arrays therefore stay flops, and the buffers that are RAMs are macros in the wrappers.
   * - ``ADDER_MAP_FILE``
     - Empty, so the platform's adder cells are not used.
   * - ``CORNER``, ``CORNERS``
     - ``WC`` is used for optimisation. Timing is reported at ``WC`` and ``BC``.
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - The platform's NLDM libraries of the corner plus ``ADDITIONAL_LIBS``.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - Every macro the RAM wrappers can select (see below).
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``, because the platform's fake macros have no layout.
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 % and 0.60.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - The flow default of 4,096 bits is kept. Only the three 1,024-bit seed tables of the
       reciprocal and reciprocal square root are still inferred as (read-only) memories.

Constraints
-----------

One clock, ``i_clk``, is defined at 368.64 MHz (period 2,712.7 ps). Every other input, including
the synchronous reset ``i_rst_n``, has input delays relative to ``i_clk``, and every output has
output delays. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs load 2 fF.

The port delays below are a budget for the ports of the block, and in the whole-design timing they
stand only at the ports of ``sq_top``. Every unit run reads the same SDC, so its own ports carry
them too. That slack is reported for each run but does not decide it, because in the whole design
the ports of a unit are driven and received by the actual logic of its neighbours.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Port delay
     - Maximum
     - Minimum
   * - Input delay
     - 813.8 ps (30 % of the period)
     - 40 ps
   * - Output delay
     - 813.8 ps (30 % of the period)
     - 0 ps

The SDC contains no timing exception. ``sta.tcl`` and ``top.tcl`` set one, a false path from
``i_rst_n``, and only when they time a synthesized netlist. Before placement the reset net drives
every control register of a unit with no buffer, so its transition time would set the worst slack
of every unit without saying anything about the logic. The routed netlist is timed with the reset
paths. The timing models are written with the same false path, so they have no arcs at
``i_rst_n``.

Two more cuts are made after the figures above have been taken. ``sta.tcl`` cuts the paths from
and to the ports of a run once its models are written, which leaves the paths between the run's
own registers and macros, on which the run is judged. ``top.tcl`` cuts the ports of ``sq_top`` to
report the paths between units on their own. The clock period is never changed.

Memory mapping
--------------

The flow refuses an inferred memory over 4,096 bits. The configuration therefore defines
``SQ_ASAP7_MACROS``, and with it the wrappers ``sq_ram_sp`` and ``sq_ram_1r1w`` build every array
of 4,096 bits or more from the platform's macros. Simulation, lint and the ``elab`` target do not
define it and always use the flop model. Each wrapper chooses, among the macros of its kind, the
tiling with the fewest macros, and then the one with the least macro area. Macros are placed side
by side for width and stacked for depth, with the last column or row partly used where the shape
does not divide. Smaller arrays stay in flops.

The macros do not hold their read data after a write or an idle cycle, whereas the wrappers do.
Each mapped wrapper therefore adds a register of its own width that keeps the last word read, and
a multiplexer after the macro output. Read data still appears one cycle after the read enable and
is held until the next read. Where the one-read one-write macro is read and written at the same
address in one cycle, the old word is assumed to be returned, as in the flop model.

.. list-table::
   :header-rows: 1
   :widths: 12 28 10 8 28 14

   * - Wrapper
     - Use
     - Words x bits
     - Count
     - Macros per wrapper
     - Bits used
   * - ``sq_ram_sp``
     - ``u_hbuf`` channel and sample banks
     - 64 x 256
     - 56
     - 1 ``fakeram7_64x256``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_hbuf`` filter copies
     - 128 x 512
     - 2
     - 8 ``fakeregfile_128x64``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_gj.u_store`` banks
     - 64 x 64
     - 32
     - 1 ``fakeregfile_64x64``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_cvt.u_load`` Gram banks
     - 64 x 192
     - 8
     - 3 ``fakeregfile_64x64``
     - 100 %
   * - ``sq_ram_1r1w``
     - ``u_cvt.u_load`` diagonal and load stores, ``u_post`` SINR store
     - 128 x 32
     - 3
     - 1 ``fakeregfile_128x64``
     - 50 %
   * - ``sq_ram_1r1w``
     - ``u_post.u_pack`` beat queue
     - 128 x 526
     - 1
     - 9 ``fakeregfile_128x64``
     - 91 %
   * - ``sq_ram_1r1w``
     - ``u_post.u_pack`` request queue
     - 64 x 64
     - 1
     - 1 ``fakeregfile_64x64``
     - 100 %

This gives 141 macros, the count that ``make synth`` reports. The three 128 x 32 stores leave half
of their macros unused. The remaining wrappers (queues of 8 to 64 words and the DMA address stores)
stay in flops.

RAMs
----

Every array of 4,096 bits or more sits behind ``sq_ram_sp`` or ``sq_ram_1r1w`` and is built from
the platform's macros when ``SQ_ASAP7_MACROS`` is defined, except the array unit's operand staging,
which is written as registers. The tables give each array's shape per wrapper, the macros that the
tiling rule of the wrappers selects, and the area. A macro's area is the product of the ``SIZE``
line of its LEF view: ``fakeram7_64x256`` 1,556.1 um2, ``fakeregfile_128x64`` 280.9 um2 and
``fakeregfile_64x64`` 234.1 um2. The macro counts are those of the synthesized units
(``make synth``, see Results).

.. list-table::
   :header-rows: 1
   :widths: 17 8 10 7 15 8 35

   * - RAM
     - Unit
     - Words x bits
     - Wrappers
     - Macros
     - Area (um2)
     - Reason for the size
   * - Channel slots (``u_hbuf.g_ch``)
     - ``sq_hbuf``
     - 64 x 256
     - 32
     - 32 ``fakeram7_64x256``
     - 49,795
     - Sixteen slots of 64 words of 512 bits, one per group from its channel fetch until its
       filter is formed. A slot holds ``P * L`` words, 32 in uplink at 64 x 8 and 64 in downlink
       at 64 x 16. Each slot has its own macros, so a DMA write and an array read of one cycle
       never meet.
   * - Sample buffer (``u_hbuf.g_smp``)
     - ``sq_hbuf``
     - 64 x 256
     - 24
     - 24 ``fakeram7_64x256``
     - 37,346
     - A ring of 768 words in twelve banks, so that two DMA beat writes and the array's staged
       read of one cycle land in different macros. A reference group takes 576 words, and the
       ring runs about 1.3 groups ahead of detection.
   * - Filter copies (``u_hbuf.g_flt``)
     - ``sq_hbuf``
     - 128 x 512
     - 2
     - 16 ``fakeregfile_128x64``
     - 4,494
     - Two filter slots of 64 words, enough for the downlink filter at 64 x 16 (the uplink filter
       at 64 x 8 takes 32). The two copies hold the same data and serve the two reads of a pass
       that straddles two groups.
   * - Matrix slots (``u_gj.u_store``)
     - ``sq_gj``
     - 64 x 64
     - 32
     - 32 ``fakeregfile_64x64``
     - 7,491
     - Eight slots of a 16 x 16 binary32 matrix, four banks per slot for the four lanes.
   * - Gram store (``u_cvt.u_load.g_bank``)
     - ``sq_cvt``
     - 64 x 192
     - 8
     - 24 ``fakeregfile_64x64``
     - 5,618
     - The strict upper triangle of a raw Gram matrix (96-bit elements) for each of the eight
       matrix slots, folded into eight words. The scheduler issues a Gram whenever a matrix slot
       is free, so all eight can wait for the streamer. A whole row is written in one cycle,
       which sets the eight bank pairs.
   * - Diagonal store (``u_cvt.u_load.u_diag_ram``)
     - ``sq_cvt``
     - 128 x 32
     - 1
     - 1 ``fakeregfile_128x64``
     - 281
     - The converted diagonal of every row of every matrix slot, read by the header engine.
   * - Loaded diagonal (``u_cvt.u_load.u_load_ram``)
     - ``sq_cvt``
     - 128 x 32
     - 1
     - 1 ``fakeregfile_128x64``
     - 281
     - Indexed like the diagonal store. Only two matrices are live at a time, but a store of two
       matrices (1,024 bits) would stay in flops and take more area than the macro.
   * - SINR store (``u_post.u_sinr_ram``)
     - ``sq_post``
     - 128 x 32
     - 1
     - 1 ``fakeregfile_128x64``
     - 281
     - Eight layers for each of the 16 group-table entries. A group holds its entry from the
       first read-out of its inverse until its record is issued, and a full table stalls the
       read-out. The downlink column scale will need 16 values per entry.
   * - Beat queue (``u_post.u_pack.u_beat_queue``)
     - ``sq_post``
     - 128 x 526
     - 1
     - 9 ``fakeregfile_128x64``
     - 2,528
     - Eight output credits (``DL_OUT_CREDITS``) of at most 16 beats each.
   * - Request queue (``u_post.u_pack.u_req_queue``)
     - ``sq_post``
     - 64 x 64
     - 1
     - 1 ``fakeregfile_64x64``
     - 234
     - Four passes of at most eight bursts need 32 entries. At 64 bits, 64 entries is the
       smallest depth that maps to a macro.

The 141 macros take 108,350 um2, of which the two buffers of ``sq_hbuf`` built from
``fakeram7_64x256`` take 87,142 um2.

The operand staging of the array unit is written as register arrays. Their area below counts
only the storage flops (``DFFHQNx1_ASAP7_75t_R``, 0.2916 um2), without write enables and read
multiplexers.

.. list-table::
   :header-rows: 1
   :widths: 30 10 16 12 32

   * - Register array
     - Unit
     - Banks x bits
     - Area (um2)
     - Content
   * - ``u_array.u_stage.smp_r``
     - ``sq_array``
     - 1 x 16,384
     - 4,778
     - Sample transpose, 32 elements of 16 antennas, written in place
   * - ``u_array.u_stage.flt_r``
     - ``sq_array``
     - 2 x 8,192
     - 4,778
     - Filter transpose, and the channel delay line of the wide downlink filter
   * - ``u_array.u_stage.gram_r``
     - ``sq_array``
     - 2 x 4,096
     - 2,389
     - Gram transpose
   * - ``u_array.u_coef.value_r``
     - ``sq_array``
     - 2 x 2,048
     - 1,194
     - Filter coefficients

Wrappers below 4,096 bits stay in flops. The queues of the conversion unit are sized as
follows, with their storage flops counted as above.

.. list-table::
   :header-rows: 1
   :widths: 32 14 12 42

   * - Queue
     - Words x bits
     - Area (um2)
     - Reason for the size
   * - ``u_cvt.u_coef.u_elem_queue``
     - 32 x 83
     - 774
     - Two rows of up to 16 scaled elements, because a row is converted only once its last
       element is known.
   * - ``u_cvt.u_coef.u_fac_queue``
     - 32 x 54
     - 504
     - Factors of two 16-layer groups.
   * - ``u_cvt.u_coef.u_row_queue``
     - 32 x 18
     - 168
     - One entry for each row in the element queue.
   * - ``u_cvt.u_load.u_out_queue``, ``u_cvt.u_coef.u_out_queue``
     - 8 x 76, 8 x 58
     - 177, 135
     - Converter results in flight when the inversion engine or the array stops taking them.
   * - ``u_cvt.u_load.u_mat_queue``
     - 8 x 49
     - 114
     - One entry per matrix slot.

The address stores of ``sq_dma`` (32 x 64 per read manager, 16 x 64 per write manager) also stay
in flops. Note that at 0.29 um2 per bit an array in flops takes more area than one
``fakeregfile_64x64`` from about 800 bits on.

Results
-------

Full size
^^^^^^^^^

The whole top at D = 16 (about four million cells) does not fit one synthesis run, so
``make synth`` synthesizes it as a split, with the configuration and SDC of the top. Every unit of
``sq_top`` except ``sq_array`` is one run. The array is taken as its sub-units
(``sq_array_stage``, ``sq_array_drain``, ``sq_array_coef``, ``sq_array_seq``) and one quad
(``sq_array_quad``: 64 cells with their operand registers and pre-adds), which is counted four
times in the totals. The quad reads the multiply-accumulate cell as the netlist of the
``sq_array_cell`` run, so the cell is mapped once for all 64 instances.

``sq_array`` was not run whole. The front end gives every instance its own module, so read as RTL
the 256 cells are mapped one by one. A quad read that way had mapped 36 of its 64 cells after
about 90 minutes on the shared machine, which puts the array at over ten hours. Read as the cell
netlist, the synthesis of one quad peaks at 4.1 GB, so the whole array would need about four
times that, above the memory that one run may take on the shared machine.

The whole design is timed in one OpenSTA run (``top.tcl``, ``make synth-top``). Its netlist is the
glue run, which is the flow's synthesis of ``sq_top`` with every unit of the split as a black box
(``SYNTH_BLACKBOXES``). It contains the logic of ``sq_top`` and of ``sq_array`` itself: the tap
lines of the read, landing and operand words, the read-port multiplexers, the pass completion and
the line counter. Each black box is linked either to a timing model of its run or to the run's
netlist. A model is written for each corner by ``write_timing_model`` from the synthesized netlist
of the run, with the port delays and the output load of the SDC set aside. It holds a setup and a
hold check from every input to the clock, a clock-to-output delay of every output as a table over
its load, and the delay of every path from an input to an output. The paths between two registers
of a run are not in its model and are judged in the run itself.

``write_timing_model`` searches the whole unit once for every input bit. The sample and channel
buffer (1,619 input bits, 155,141 cells) took four minutes per corner, so at the same rate the drain
(24,844 input bits) would take hours and the operand staging (3,303) most of an hour. These two
are listed in ``NETLIST_UNITS`` and enter the whole-design timing as their netlists, which times
their internal paths a second time.

The front end keeps the module name of a black box and writes its parameter values on the
instance, and a black box takes its ports from the first instance that is elaborated. Every run is
synthesized at its parameter defaults, which are the values that ``sq_top`` and ``sq_array``
pass, so the names, the ports and the models match, and the model of one quad serves all four.
OpenSTA reads no parameter values on an instance, so ``top.tcl`` removes them from a copy of the
glue netlist before it reads it.

In the whole-design timing the port delays of the SDC stand only at the ports of ``sq_top``. The
unit runs still read the same SDC, so their slack with port delays is listed below, but a run is
judged on the paths between its own registers and macros. The netlists have no wire parasitics and
are timed with ideal clocks. ABC buffers high-fanout nets while it maps them, and the flow's own
buffering and sizing follow only at floorplan. Cells are the instances of the OpenROAD database,
and area is its design area, including macros. Peak memory and wall time are those of
``/usr/bin/time -v`` on the shared machine, whose load varied between runs.

The first table gives the slack of each run with the port delays of the SDC, the second the slack
between the run's own registers and macros, which decides the run.

The runs of ``sq_gj`` and ``sq_post`` were synthesized from their RTL before assertion blocks for
formal verification only were added to them. The flow does not read these blocks, because
``FORMAL`` is not defined in synthesis. ``sq_dma`` was synthesized again after the reset gating of
its handshake outputs was added.

.. list-table:: Slack per run with port delays in ps, WNS / TNS (``make synth``)
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Run
     - Setup at WC
     - Setup at BC
     - Hold at WC
     - Hold at BC
   * - ``sq_csr``
     - +1,390.9 / 0.0
     - +1,658.4 / 0.0
     - +51.7 / 0.0
     - +45.2 / 0.0
   * - ``sq_jobq``
     - +932.0 / 0.0
     - +1,431.5 / 0.0
     - +33.1 / 0.0
     - +36.4 / 0.0
   * - ``sq_dma``
     - +575.2 / 0.0
     - +841.0 / 0.0
     - +46.8 / 0.0
     - +44.3 / 0.0
   * - ``sq_hbuf``
     - +1,084.3 / 0.0
     - +1,481.7 / 0.0
     - +17.8 / 0.0
     - +3.4 / 0.0
   * - ``sq_sched``
     - +827.3 / 0.0
     - +961.7 / 0.0
     - +52.6 / 0.0
     - +36.7 / 0.0
   * - ``sq_array_stage``
     - +495.0 / 0.0
     - +799.2 / 0.0
     - +28.1 / 0.0
     - +34.5 / 0.0
   * - ``sq_array_quad``
     - +1,023.4 / 0.0
     - +1,850.9 / 0.0
     - +25.9 / 0.0
     - +33.7 / 0.0
   * - ``sq_array_drain``
     - +433.0 / 0.0
     - +1,002.5 / 0.0
     - +71.6 / 0.0
     - +36.7 / 0.0
   * - ``sq_array_coef``
     - +518.0 / 0.0
     - +810.7 / 0.0
     - +65.9 / 0.0
     - +50.9 / 0.0
   * - ``sq_array_seq``
     - +676.5 / 0.0
     - +1,315.7 / 0.0
     - +80.4 / 0.0
     - +45.2 / 0.0
   * - ``sq_cvt``
     - +100.9 / 0.0
     - +900.5 / 0.0
     - +5.1 / 0.0
     - -2.8 / -53.2
   * - ``sq_gj``
     - +832.5 / 0.0
     - +966.6 / 0.0
     - +28.1 / 0.0
     - +19.7 / 0.0
   * - ``sq_fpu``
     - +769.0 / 0.0
     - +932.5 / 0.0
     - +49.9 / 0.0
     - +36.7 / 0.0
   * - ``sq_post``
     - +378.8 / 0.0
     - +779.8 / 0.0
     - +25.9 / 0.0
     - -1.7 / -16.4

.. list-table:: Setup slack between registers per run in ps, WNS / TNS (``make synth``)
   :header-rows: 1
   :widths: 30 35 35

   * - Run
     - At WC
     - At BC
   * - ``sq_csr``
     - +2,105.7 / 0.0
     - +2,421.8 / 0.0
   * - ``sq_jobq``
     - +1,624.9 / 0.0
     - +2,198.6 / 0.0
   * - ``sq_dma``
     - +1,308.6 / 0.0
     - +2,033.5 / 0.0
   * - ``sq_hbuf``
     - +1,847.1 / 0.0
     - +2,274.2 / 0.0
   * - ``sq_sched``
     - +1,428.6 / 0.0
     - +2,097.0 / 0.0
   * - ``sq_array_stage``
     - +2,221.6 / 0.0
     - +2,473.0 / 0.0
   * - ``sq_array_quad``
     - +1,023.4 / 0.0
     - +1,916.7 / 0.0
   * - ``sq_array_drain``
     - +433.0 / 0.0
     - +1,634.2 / 0.0
   * - ``sq_array_coef``
     - +2,159.0 / 0.0
     - +2,447.5 / 0.0
   * - ``sq_array_seq``
     - +1,450.1 / 0.0
     - +2,104.5 / 0.0
   * - ``sq_cvt``
     - +1,372.7 / 0.0
     - +1,950.7 / 0.0
   * - ``sq_gj``
     - +1,157.9 / 0.0
     - +1,964.9 / 0.0
   * - ``sq_fpu``
     - +1,444.4 / 0.0
     - +2,101.2 / 0.0
   * - ``sq_post``
     - +1,119.8 / 0.0
     - +1,962.2 / 0.0

.. list-table:: Cells and area by unit (``make synth``)
   :header-rows: 1
   :widths: 22 8 12 12 20 26

   * - Unit
     - Copies
     - Cells
     - Area (um2)
     - Peak memory, synthesis / timing (GB)
     - Wall time, synthesis / timing (h:mm:ss)
   * - ``sq_csr``
     - 1
     - 5,139
     - 728
     - 0.3 / 0.3
     - 0:03:13 / 0:00:24
   * - ``sq_jobq``
     - 1
     - 15,782
     - 2,344
     - 0.3 / 0.4
     - 0:04:48 / 0:00:46
   * - ``sq_dma``
     - 1
     - 61,689
     - 8,759
     - 0.4 / 0.6
     - 0:07:06 / 0:03:57
   * - ``sq_hbuf``
     - 1
     - 155,141
     - 111,169
     - 0.7 / 1.0
     - 0:18:42 / 0:10:12
   * - ``sq_sched``
     - 1
     - 5,652
     - 753
     - 0.3 / 0.3
     - 0:02:46 / 0:00:35
   * - ``sq_array_stage``
     - 1
     - 338,273
     - 42,848
     - 1.1 / 1.7
     - 0:51:16 / 0:02:41
   * - ``sq_array_quad``
     - 4
     - 541,773
     - 65,791
     - 4.1 / 2.5
     - 0:10:21 / 0:04:45
   * - ``sq_array_drain``
     - 1
     - 259,986
     - 30,451
     - 1.2 / 1.4
     - 0:35:07 / 0:24:47
   * - ``sq_array_coef``
     - 1
     - 45,453
     - 6,038
     - 0.4 / 0.6
     - 0:13:10 / 0:03:31
   * - ``sq_array_seq``
     - 1
     - 4,482
     - 576
     - 0.3 / 0.3
     - 0:03:49 / 0:00:25
   * - ``sq_cvt``
     - 1
     - 65,507
     - 14,816
     - 0.4 / 0.6
     - 0:15:08 / 0:02:47
   * - ``sq_gj``
     - 1
     - 255,485
     - 40,430
     - 1.1 / 1.3
     - 1:28:55 / 0:02:51
   * - ``sq_fpu``
     - 1
     - 52,516
     - 7,076
     - 0.4 / 0.5
     - 0:27:37 / 0:01:01
   * - ``sq_post``
     - 1
     - 180,945
     - 25,308
     - 1.8 / 1.1
     - 1:04:02 / 0:11:24
   * - glue (``sq_top``, ``sq_array``)
     - 1
     - 7,025
     - 1,518
     - 0.2 / 3.7
     - 0:00:21 / 0:06:20

The split and the glue come to 3,620,167 cells and 555,978 um2, of which the four quads take
2,167,092 cells (59.9 %) and 263,164 um2 (47.3 %). The timing of a run includes its two models,
which took most of the timing time of the larger runs (``sq_post`` 4,291 input bits, ``sq_hbuf``
1,619). The glue row gives the synthesis of the glue and the whole-design timing, which took
6 minutes 21 seconds and 3.7 GB. The quad's figures leave out the ``sq_array_cell`` run that it
reads (8,401 cells, 1,015 um2, 0.3 GB, 4 minutes 46 seconds).

The timing of ``sq_array_drain`` (259,986 cells) took 24 minutes 47 seconds, the longest of all
runs. OpenSTA keeps the input delay in the tag of a path that starts at a port, so a vertex
carries one set of arrivals for every input port in its fan-in. The drain has 24,841 input ports
(the shadow accumulators of all 256 cells) in front of wide multiplexers and shifters, against 518
for the quad, and a stack sample of the run showed every thread creating tags for input arrivals.
With the paths from ``i_shadow`` cut (a diagnostic run, which gives no figure), the timing at WC
finished in 61 seconds, so the port count is the cause. A single path-delay exception on those
ports in place of their input delays was tried and was not faster. The whole-design timing reads
the drain as a netlist driven by the quads, which avoids the problem.

.. list-table:: Macros by unit (``make synth``)
   :header-rows: 1
   :widths: 30 10 60

   * - Macro
     - Count
     - Units
   * - ``fakeram7_64x256``
     - 56
     - ``sq_hbuf`` (56, channel and sample banks)
   * - ``fakeregfile_128x64``
     - 28
     - ``sq_hbuf`` (16, filter copies), ``sq_post`` (10, beat queue and SINR store), ``sq_cvt``
       (2, diagonal and loaded-diagonal stores)
   * - ``fakeregfile_64x64``
     - 57
     - ``sq_gj`` (32, slot banks), ``sq_cvt`` (24, Gram banks), ``sq_post`` (1, request queue)

The 141 macros take 108,350 um2. No array run contains a macro.

Every run meets setup at both corners, with the port delays and between its own registers and
macros. With the port delays the tightest run is ``sq_cvt`` at WC (+100.9 ps), from the row field
of the port ``i_gram`` to the write address of the Gram-store banks. The address is decoded from
the port and one ``AO21x1`` drives it into 24 macro pins (120 fF, 785 ps), because nothing sizes
or buffers a net before floorplan. The tightest register-to-register path of all runs is in
``sq_array_drain`` at WC (+433.0 ps). It runs from the registered quadrant rows (``gram_sel_r``)
through the sum of the four quadrants into ``o_gram``. Outside the array the tightest
register-to-register path is in the lanes of ``sq_gj`` (+1,157.9 ps at WC, multiplier partial
products).

Hold before clock-tree synthesis fails at BC in ``sq_cvt`` (-2.8 ps, TNS -53.2 ps) and
``sq_post`` (-1.7 ps, TNS -16.4 ps). These are the only negative figures of ``make synth``, and
they do not fail the target. Every failing endpoint is an address pin of a register-file
macro driven straight from a flop, with no logic between: the tag bits of ``i_fpu_rsp`` into the
write address of the loaded-diagonal store of ``sq_cvt`` (the response register of ``sq_fpu`` in
the assembled design, modelled here by the 40 ps minimum input delay), the output register of
``u_load.u_diag_fix2f`` into the diagonal store, and the pointer registers of the request queue of
``sq_post``. The fakeregfile Liberty views ask for a flat 50 ps of hold at every corner, a flop
reaches its output after about 48 ps at BC, and both clock pins are ideal. The paths are real, but
whether they hold depends on the clock tree, and the flow repairs hold after clock-tree synthesis
by adding delay cells, which the RTL cannot express. The RTL is therefore not changed. Every other
hold slack is positive.

The whole design is timed with the models of twelve runs, the model of the quad serving all four
quads, and the netlists of ``sq_array_stage`` and ``sq_array_drain``, so every unit of the block is
in it. It meets setup and hold at both corners. The second row cuts the ports of ``sq_top`` and gives the paths between
units. Its hold figures are the worst hold paths of the summary that start inside a unit.

.. list-table:: Whole design in ps, WNS / TNS (``make synth``)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Paths
     - Setup at WC
     - Setup at BC
     - Hold at WC
     - Hold at BC
   * - All, with the port delays at the ports of ``sq_top``
     - +433.0 / 0.0
     - +1,286.5 / 0.0
     - +57.2 / 0.0
     - +14.5 / 0.0
   * - Between units, ports of ``sq_top`` cut
     - +433.0 / 0.0
     - +1,408.6 / 0.0
     - +62.4 / 0.0
     - +14.5 / 0.0

At WC the worst setup path, with and without the ports of ``sq_top``, is the tightest path of the
drain run (+433.0 ps), which the whole design times again in the drain's netlist. The worst path
from one unit into another at WC runs from ``sq_array_drain`` into ``sq_cvt`` (+784.7 ps). At BC
the worst setup path with the port delays runs from the input port ``i_m0_awready`` into
``sq_post`` (+1,286.5 ps). Between units it runs from the job word of ``sq_jobq`` (``o_job``)
through ``sq_fpu``, whose request ready depends on the job, into ``i_fpu_req_ready`` of
``sq_post`` (+1,408.6 ps). The worst hold path at WC runs from the input port ``i_dm_bresp`` into
``sq_jobq`` (+57.2 ps), and between units from the response register of ``sq_fpu`` into
``sq_cvt`` (+62.4 ps). At BC the worst hold path runs from the write-data registers of
``sq_array_drain`` into ``sq_hbuf`` (+14.5 ps).

The models were checked against netlists once. With ``sq_post`` and ``sq_csr`` also read as
netlists (``make -f syn/Makefile top-timing NETLIST_UNITS="sq_array_drain sq_array_stage sq_csr
sq_post"``), the worst path from ``sq_jobq`` into ``sq_post`` keeps 1,066.6 ps at WC, to a
register of the output packer, against 1,073.9 ps with the model, and the setup asked for inside
``sq_post`` is 1,520.5 ps against 1,520.1 ps.

The table lists the pairs of units with the least setup slack at WC. Each is taken over the worst
path of every endpoint. Launch is the delay inside the start unit up to its output (the clock to
output of its model), between is the delay from there to the input of the end unit (glue and any
unit that the path passes through), and capture is the setup that the end unit asks for at its
input. Each column is the largest over the pair's paths, so the three need not belong to one
path. For a unit read as a netlist, launch and capture are the delays of its own logic up to the
output and from the input.

.. list-table:: Worst pairs of units in ps (``make synth``)
   :header-rows: 1
   :widths: 18 18 12 12 13 13 14

   * - Start
     - End
     - Slack at WC
     - Slack at BC
     - Launch at WC
     - Between at WC
     - Capture at WC
   * - ``sq_array_drain``
     - ``sq_cvt``
     - +784.7
     - +1,803.2
     - 296.5
     - 0.0
     - 1,798.0
   * - ``sq_jobq``
     - ``sq_post``
     - +1,073.9
     - +1,408.6
     - 150.3
     - 969.5
     - 1,520.1
   * - ``sq_gj``
     - ``sq_cvt``
     - +1,115.6
     - +1,757.0
     - 407.2
     - 0.0
     - 1,204.5
   * - ``sq_gj``
     - ``sq_post``
     - +1,122.2
     - +1,749.9
     - 403.7
     - 0.0
     - 1,212.4
   * - ``sq_jobq``
     - ``sq_dma``
     - +1,300.8
     - +1,975.2
     - 125.5
     - 0.0
     - 1,316.4
   * - ``sq_jobq``
     - ``sq_cvt``
     - +1,362.2
     - +1,554.9
     - 125.5
     - 886.4
     - 1,212.6
   * - ``sq_sched``
     - ``sq_dma``
     - +1,373.1
     - +2,014.0
     - 110.6
     - 0.0
     - 1,248.8
   * - ``sq_jobq``
     - ``sq_array_seq``
     - +1,390.5
     - +2,026.6
     - 116.5
     - 0.0
     - 1,222.3
   * - ``sq_array_seq``
     - ``sq_sched``
     - +1,394.2
     - +1,590.7
     - 940.2
     - 68.5
     - 568.4
   * - ``sq_jobq``
     - ``sq_fpu``
     - +1,507.4
     - +1,755.1
     - 125.5
     - 650.1
     - 429.6

A flip-flop that drives a port through at most a buffer launches at about 90 to 155 ps at WC,
depending on the load, and a flip-flop input asks for about 20 to 50 ps of setup. By that measure
the outputs of ``sq_csr``, ``sq_sched``, ``sq_fpu`` and the tap lines of ``sq_array`` are
registered, and so are those of ``sq_jobq`` except toward ``sq_csr`` (212 ps). The other units
drive some outputs through logic: ``sq_gj`` (229 to 504 ps), ``sq_cvt`` (460 to 704 ps, registered
only toward ``sq_array_coef``), ``sq_dma`` (up to 681 ps toward ``sq_post``), ``sq_post`` toward
``sq_dma`` (550 ps), ``sq_hbuf`` (161 ps), ``sq_array_seq`` toward ``sq_sched`` (940 ps) and
``sq_array_drain`` (up to 343 ps toward ``sq_sched``). Few inputs are registered, since most
models ask for several hundred picoseconds of setup, up to 1,520 ps at ``i_job`` of ``sq_post``.
The pairs that are registered at both ends are ``sq_array_seq`` into the tap lines of
``sq_array`` (126 ps and 19 ps), ``sq_post`` into ``sq_csr`` (99 ps and 47 ps) and the tap lines
among themselves. The full list of pairs at both corners is in the summary of ``make synth``.

The synthesis of an earlier ``sq_array_stage`` RTL never finished. Its runs were stopped
unfinished, one after 1 h 45 min still in Yosys's coarse passes. The operand build selected a
whole bank of a staging array at every use before it indexed a row and a lane, which elaborated
into 288 bank multiplexers of 4,096 to 16,384 bits, and one CHECK pass over them took more than
40 minutes. The stage now selects the bank and the operand lane once per row (``gram_lane``,
``filter_lane``, ``sample_lane``) and the filter ring word once, ahead of the per-lane loops, with
the same values in the same cycle.

Operand staging area
^^^^^^^^^^^^^^^^^^^^

Before the cuts below, the stage took 440,776 cells and 55,972 um2 in ``make synth``, which with
the drain of that run was 38 % of the area of the 256 cells. Two parts of it held more than the operand rates need, and both
were cut without changing a value or a cycle.

* Sample transpose. At D = 16 a detection plane lands two element words per cycle, and the operand
  tap frees one antenna of all 32 elements in the same cycle, which is 32 lanes either way. The two
  banks of 32 x 16 lanes therefore became one array written in place, the first bank by rows and
  the second by columns (array chapter, Mapping). This removed 16,384 flops. At D = 4 the landing
  is faster than the reads, and precoding folds read a bank several times, so D = 4 keeps two
  banks.
* Channel ring of the wide downlink filter. Every word is read exactly 16 cycles after it lands,
  so the 16 words in the port 1 half of the filter transpose became a delay line. This removed the
  ring position decode of every word and the 16-way selection of a 512-bit word at the operand
  tap.

.. list-table:: ``sq_array_stage`` at D = 16 before and after the cuts (``make synth``)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Cells
     - 440,776
     - 338,273
   * - Area (um2)
     - 55,972
     - 42,848
   * - Setup WNS / TNS at WC (ps)
     - +499.0 / 0.0
     - +495.0 / 0.0
   * - Setup WNS / TNS at BC (ps)
     - +801.5 / 0.0
     - +799.2 / 0.0
   * - Hold WNS at WC and BC (ps)
     - +28.1, +34.5
     - +28.1, +34.5
   * - Synthesis peak memory (GB) and wall time (h:mm:ss)
     - 1.8, 0:42:05
     - 1.1, 0:51:16

The area fell by 13,124 um2 (23 %). The new netlist has 43,012 flops. The 16,384 removed flops
account for 5,972 um2, because the flow maps every staging flop to ``DFFHQx4_ASAP7_75t_R``
(0.3645 um2), and the rest is their write logic, the ring decode and the ring word selection. The
new synthesis ran on a more heavily loaded machine, so its wall time cannot be compared. The
tightest path is the same, from ``i_op`` through the operand build to ``o_row``.

The table below splits the new netlist. Every flop counts for its register array. A logic cell
counts as a read when it drives an output port, and then for the register arrays in its fan-in. A
cell that drives only flops counts as write logic of their array. The figures come from
``python3 scripts/area_by_construct.py`` on ``1_2_yosys.v`` of the run and the WC Liberty files of
the flow. The netlist of the RTL before the cut was not split, because its synthesis did not finish
in time.

.. list-table:: Area of ``sq_array_stage`` by part after the cuts (``make synth``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Cells
     - Area (um2)
     - Share
   * - Flops (``smp_r``, ``flt_r``, ``gram_r``, ``flt_delay_r``, ``ring_shift_r``)
     - 43,012
     - 15,678
     - 36.6 %
   * - Write logic of ``flt_r``
     - 71,571
     - 6,345
     - 14.8 %
   * - Write logic of ``smp_r``
     - 66,633
     - 6,245
     - 14.6 %
   * - Write logic of ``gram_r``
     - 24,606
     - 2,291
     - 5.3 %
   * - Reads of ``smp_r`` (sample lanes)
     - 47,316
     - 4,742
     - 11.1 %
   * - Reads of ``flt_r`` (filter lanes, channel delay line)
     - 33,173
     - 2,919
     - 6.8 %
   * - Reads of ``gram_r`` (Gram lanes)
     - 24,925
     - 2,388
     - 5.6 %
   * - Reads of ports only (coefficients, precoding filter words, controls)
     - 20,543
     - 1,597
     - 3.7 %
   * - Other reads and shared write logic
     - 6,494
     - 643
     - 1.5 %

By cell type the flops take 36.6 %, and ``AO21x1`` (13.6 %), ``OA211x2`` (9.1 %) and ``AND2x2``
(8.5 %) make up most of the selection logic. ABC adds 40,820 ``BUFx2`` (6.9 %) on nets of high
fanout.

The rest stays because the rates need it.

* The filter transpose lands one word of 16 antennas per cycle, but the operand tap frees only one
  antenna of at most eight layers, so it cannot be written in place. A detection pass that
  straddles two groups reads both ports in every cycle.
* The Gram transpose receives the first words of a plane while the previous plane is still being
  reduced (``GRAM_LEAD``), so one bank is not enough.
* Detection uses one antenna of 32 elements and of 16 filter rows in every cycle, so there is one
  lane select per element and per filter row, and none is repeated per quadrant.
* ASAP7 has no flop with an enable, so every staging flop carries its own hold multiplexer. A flop
  with two landing sources (the two orientations of the sample transpose, the detection word and
  the channel word of the filter transpose) carries a second one. This write logic is now the
  largest part after the flops and was not reduced.

The values and cycles were checked by the suites ``array4``, ``array``, ``sched_dl``, ``tb4`` and
``tb`` of ``make test``, which all pass with the reference job still at 101,423 cycles and the
largest downlink job at 165,061 (JOB_CYCLES, seed 1). In simulation the assertion
``sample_lane_in_place`` compares every used sample lane with a two-bank copy.

Drain area
^^^^^^^^^^

The drain before the changes below was almost entirely the selection of shadow values. Every path indexed
``i_shadow`` on its own, and an access whose quadrant index was not a constant elaborated into a
multiplexer of whole quadrants (6,144 bits) ahead of the row and column selects. Yosys's word-level
statistics of that RTL (``read_slang`` of ``sq_pkg``, ``sq_array_pkg`` and ``sq_array_drain``,
then ``synth -run :fine`` and ``stat -width``) count 21 four-way ``$bmux`` cells and 24 two-way
``$mux`` cells of 6,144 bits, beside 22 row selects of 768 bits. The rounding added 128 shifters of
65 bits (``$sshl`` and ``$sshr``), a left and a right shifter for each of the 32 parts of the
filter path and of the norm path.

Two changes remove this replication with the same values in the same cycles:

* The first stage selects one row and two columns of the four quadrants per beat, and every path
  takes its lanes from these. The row serves the Gram, the filter and the column-half hold, the
  columns serve detection, precoding and the hold of a precoding half.
* The first rounding step places the value 17 places up, so every shift becomes one arithmetic
  right shift by 0 to 63, and each part needs one shifter instead of two. Yosys ``sat`` proves the
  new step equal to the old one for every 48-bit value and every 8-bit shift.

The rest stays because the rates need it. One row and two columns per beat are the least that
delivers a Gram row or a filter word per cycle and two detection elements (or two precoding
elements at N = 8) per cycle. The filter and the norm path keep 32 shifters each, because the norm
path knows its word exponent one stage after the filter path shifts. One shared set would need the
leading-one search of the exponent in front of the shifter or one more cycle on the filter path,
which moves ``ARRAY_FLT_TAIL`` and the filter-store gates that admission counts. Each path also
keeps its own first-stage register (1,536 bits for the filter, detection and precoding, 3,072 for
the Gram row). Merging them would save about 4,600 flops at D = 16 but puts a phase multiplexer in
front of every bit, and it has not been tried.

.. list-table:: Drain at D = 16 before and after the changes (``make synth``)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Cells
     - 411,287
     - 259,986
   * - Area (um2)
     - 43,875
     - 30,451
   * - Synthesis wall time (h:mm:ss)
     - 1:38:10
     - 0:35:07
   * - Peak memory of synthesis (GB)
     - 1.6
     - 1.2
   * - Setup WNS / TNS at WC (ps)
     - -39.5 / -96.2
     - +433.0 / 0.0
   * - Setup WNS / TNS at BC (ps)
     - +980.6 / 0.0
     - +1,002.5 / 0.0
   * - Hold WNS / TNS at WC and BC (ps)
     - +71.6 and +36.7 / 0.0
     - +71.6 and +36.7 / 0.0
   * - Timing wall time (h:mm:ss)
     - 0:23:11
     - 0:24:47

The word-level statistics of the changed RTL (the same command as above) show no multiplexer wider
than 768 bits and 64 right shifters of 65 bits. In the changed netlist the 17,209 flops
(``DFFHQx4``) take 6,273 um2, and the largest groups of logic cells (``OA211x2``, ``XNOR2x2``,
``AO21x1``, ``AND2x2``, 2,300 to 3,300 um2 each) form the selects and the adders.

Two earlier attempts changed only the form of the drain's 48-bit quadrant adder, a ripple and a
Kogge-Stone form, and missed setup at WC (-39.5 ps for the ripple form, -86.2 ps for the other).
The structural fix, a register stage between the quadrant row select and the quadrant sum (array
chapter, Drain and rounding), meets it. The changed drain meets setup at both corners. Its
tightest path at WC (+433.0 ps) runs from the registered quadrant rows (``gram_sel_r``) through
the sum of the four quadrants into ``o_gram``, and no path from ``i_shadow`` is among the ten
worst. The timing still takes about as long as before, because the port count is unchanged.

Layout at D = 4
^^^^^^^^^^^^^^^

``make -f syn/Makefile pnr`` did not get past synthesis. After Yosys's own passes (about 40
minutes), ABC had been mapping 790,551 generic gates for 82 minutes when the run was stopped,
because placing a block of this size was expected to exceed the 24 GB of the machine. There is no
floorplan, placement, route or layout check, and the timing and check stages of ``pnr`` (``sta.tcl``
on the routed database and ``report.sh pnr``) have never run.

Known limitations
-----------------

* The whole top at D = 16 does not fit one synthesis run, so it is timed from the runs of the
  split. A timing model has one setup and one hold value for each input and clock edge, the worst
  over every register that the input reaches. Its checks and delays do not depend on the slew of
  the input.
* The netlists of the runs and of the glue are timed without wires and with ideal clocks, both in
  the runs and in the whole design.
* With ``--no-implicit-memories`` the memory limit of the flow no longer catches a large register
  array outside the wrappers. Such an array shows up as flops in the unit's area instead.
* Even at D = 4 the block is far beyond the 40,000 cells at which layout must go unit by unit, so
  ``make pnr`` at D = 4 is not expected to finish in about an hour. The unit split for layout is
  not defined yet.
* The high-fanout nets of a synthesized netlist carry only the buffers that ABC inserts, so a net
  into many macro pins can carry a slew of over a nanosecond.
* The fakeregfile Liberty files have one typical characterisation (25 C), which is used at both
  corners. The fake macros' timing is not physical.
* The repository has no simulation models of the macros, which the gate-level test of a netlist
  needs. The platform's fakeregfile Verilog models have one address port and do not match their
  LEF and Liberty views.
* The read-hold registers add about 19,600 flops over the 141 macros.
* The macro branch of the wrappers has been checked only by a throw-away testbench (random traffic
  against a reference model, with behavioural stand-ins for the macros) covering one-macro,
  side-by-side and stacked tilings.
* The port delays (30 % of the period maximum, 40 ps and 0 ps minimum) are assumptions, since no
  SoC budget has been given.
