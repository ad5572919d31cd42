`verilator_config

// Line and branch points left out of make coverage. Every entry names its lines and its reason.
// The ranges follow the RTL, so a change to one of these files must be checked against this list.

// only the RTL is measured
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"

// macro selection of the RAM wrappers, run only in the layout build (SQ_ASAP7_MACROS)
coverage_off -file "rtl/sq_ram_1r1w.sv" -lines 17-62
coverage_off -file "rtl/sq_ram_sp.sv" -lines 16-73

// cost tables and the port operation count of the factor program, computed at elaboration into
// localparams and never run in simulation
coverage_off -file "rtl/sq_jobq_cost.sv" -lines 68-297
coverage_off -file "rtl/sq_post_factor.sv" -lines 283-291

// Functions whose branches end in a return. Verilator 5.052 does not count a point whose block
// leaves the function through a return (a small example with every branch taken read 0 on each),
// so these points would read 0 whatever the tests do.
coverage_off -file "rtl/sq_fpu.sv" -lines 38-56
coverage_off -file "rtl/sq_post_factor.sv" -lines 274-280
coverage_off -file "rtl/sq_post_scale.sv" -lines 70-95
coverage_off -file "rtl/sq_array_drain.sv" -lines 191-225

// defaults of state machines whose case lists every state; a reset state never reaches them
coverage_off -file "rtl/sq_jobq.sv" -lines 265
coverage_off -file "rtl/sq_jobq.sv" -lines 439
coverage_off -file "rtl/sq_cvt_load.sv" -lines 480
coverage_off -file "rtl/sq_post_record.sv" -lines 148
