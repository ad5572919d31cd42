# Suqian-MIMO

Suqian-MIMO is a massive-MIMO linear detector and precoder for a 64-transmit, 64-receive 5G NR
TDD radio. It reads channel estimates and antenna samples from system memory, forms one Gram
matrix per resource-block group on a single 16 x 16 complex multiply-accumulate array, inverts it
in binary32 by Gauss-Jordan elimination, forms the group's filter on the same array and applies it
to every resource element of the group. Layer outputs and one record per group are written back
to memory. The block runs on one clock at 368.64 MHz (ASAP7 reference flow).

```
            APB4                 256-bit AXI4 (descriptors)
              |                          |
         +---------+   cfg/report   +---------+
 irq <---| sq_csr  |<-------------->| sq_jobq |
         +---------+                +---------+
                                         | job, terminate
                                    +----------+   fetch    +---------+  2 x 512-bit AXI4
                                    | sq_sched |----------->| sq_dma  |<==================>
                                    +----------+            +---------+
                                      | commands              | landing   ^ writes
                                      v                       v           |
   +--------+  Gram rows  +----------+  reads/writes   +---------+        |
   | sq_cvt |<------------| sq_array |<--------------->| sq_hbuf |        |
   +--------+             +----------+                 +---------+        |
     |   ^ coefficients ^      | detection drain                          |
     v   |              |      v                                          |
   +-------+ inverse  +---------+  factors, packed outputs, records       |
   | sq_gj |--------->| sq_post |-----------------------------------------+
   +-------+          +---------+
                          ^ binary32 operators (sq_fpu, shared with sq_cvt)
```

## Repository

| path | content |
| --- | --- |
| `rtl/` | SystemVerilog RTL; `sq_top.f` (product, D = 16) and `sq_top_d4.f` (layout build, D = 4) |
| `doc/` | `interface.rst` (ports, registers, descriptor, memory layouts), `numerics.rst`, `microarchitecture.rst`, `design_review.rst`, `verification.rst`, `implementation.rst` |
| `dv/` | C reference model, unit and top-level testbenches, test inputs in `dv/tests/cases/`, mutant table |
| `sw/sq_regs.h` | C register header for software; the testbench keeps its own register package written from the interface chapter |
| `syn/` | OpenROAD flow configuration and constraints |
| `scripts/` | test runner, mutant runner, elaboration check, seed-table generator, area of a synthesized netlist by register array |

## Running the checks

The test command is

```
make -j 4 --output-sync=target lint test elab coverage formal mutants
```

`.ci/run` installs the packages it uses (apt and pip) and runs this command, so that elab runs
beside the tests and the mutants reuse the testbenches that the tests compiled. It expects
Verilator 5.052 (with `verilator_coverage`), slang, Yosys with `read_slang`, Verible, eqy, sby,
Yices and Bitwuzla on the PATH, as on the reference machine image, and fails if one is missing.

| target | content |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the D = 16 and the D = 4 build; waivers in `rtl/sq_lint.vlt` and next to the code, each with its reason |
| `make test` | every suite through `scripts/run_tests.py`: reference model self-checks, unit testbenches (operators, Gauss-Jordan engine, DMA and buffers, job queue and registers, array and scheduler, conversion, factor and output unit), the SINR measurement, and the top-level testbench at D = 16 and its D = 4 list |
| `make elab` | Yosys with `read_slang` on both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net. `make elab-faults` runs it on planted faults, each of which must fail it (not part of CI) |
| `make coverage` | line and branch coverage of the RTL and the cover points of the test plan, merged over the top-level lists at D = 16 and D = 4 (`scripts/coverage.sh`); fails below 90 % lines or branches or on an unhit bin. Exclusions, each with its reason, are in `dv/coverage/exclude.vlt`. Given with `test`, it reads the files of that run |
| `make formal` | four SymbiYosys proofs by k-induction (`dv/formal/run.sh`): one phase owns the array, admission never accepts a slot over budget, tags retire from the Gauss-Jordan engine in order, one record per group in order across an abort; each property also runs as a concurrent assertion in every top-level test |
| `make mutants` | the 30 one-line mutants of `dv/mutants/table.tsv` (deliberate test bugs, applied to copies), each against its unit's test, or proved equivalent with eqy where the table's `proof` column names a module; needs eqy, sby and Yices |
| `make sinr`, `make sinr-rtl` | post-detection SINR against double-precision MMSE on the model and on the RTL, 1,000 draws per level |
| `make synth`, `make synth-unit`, `make synth-top`, `make pnr` | the OpenROAD flow (implementation chapter). The whole top at D = 16 does not fit one synthesis run, so `make synth` synthesizes it as a split (every unit, the array as its sub-units and one quad counted four times) from the same config and SDC, synthesizes the logic of `sq_top` and `sq_array` with the runs as black boxes, and times the whole design in one OpenSTA run against a timing model of every run (the drain and the operand staging as netlists); it fails on negative setup slack of a run or of the whole design. `make synth-unit UNIT=<unit>` runs one unit, `make synth-top` the whole-design timing alone; `make pnr` runs the array at 4 by 4 from the same config. None is part of CI |

A test or a surviving mutant listed in `dv/tests/known_issues.txt` is still run and reported but
does not fail the run.

## Features

Working and tested at the top level:

- Uplink MMSE and ZF jobs for 8, 16, 32 and 64 antennas, 1 to 8 layers, group sizes 1, 2 and 4
  with partial last groups, 1 to 14 symbols, any resource-block range, bit-exact against the
  reference model, at D = 16 and at D = 4.
- Descriptor ring with prefetch, field checks, admission with per-slot cost sums, status
  write-back, interrupt, abort and termination with one record per group in order, bus-error
  handling on every channel, ring halt on descriptor errors, register file with running counters.
- Admission as an upper bound of the array cycles of every group in both directions, for the
  build's array size, checked group by group at the top level, with a retry allowance per job
  (RETRY_MAX, by default a retry for every group) that admission charges in full.
- Two 512-bit managers with 32 tagged reads and 16 writes outstanding each, read data landing by
  ID, 4 KB-safe bursts of up to 16 beats.
- Gauss-Jordan engine with eight interleaved slots on four complex lanes, partial pivoting, retry
  with added loading and in-order retirement.
- binary32 operators with round to nearest even and flush to zero, Newton-Raphson reciprocal and
  reciprocal square root from generated seed tables.
- Downlink ZF and RZF precoding for 8, 16, 32 and 64 antennas and 1 to 16 layers, group sizes 1,
  2 and 4 with partial last groups, with a norm pass that measures every precoder column and a
  write pass that stores unit-norm columns, bit-exact against the reference model at D = 16 and
  at D = 4. The
  top-level tests cover the all-zero group, two identical users with the retry, one layer, a
  square 8 x 8 ZF job, an uplink-to-downlink switch under output backpressure, abort and a read
  error.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| reference uplink job (64 x 8, 273 RB, G = 1, S = 12, AXI latency up to 200) | 110,592 cycles | 101,423 cycles (JOB_CYCLES, seed 1) | `make test` (suite tb, test `ul_full`) |
| largest accepted downlink job (64 x 16, 273 RB, G = 4, S = 11, AXI latency up to 200) | within SLOT_LEN, 184,320 cycles | 165,061 cycles (JOB_CYCLES, seed 1), precoding 4.001 array cycles per resource element | `make test` (suite tb, test `dl_budget`) |
| 8 x 8 inverse, batch | 1 per 160 cycles | 1 per 143.1 cycles | `make -C dv/gj test` |
| 16 x 16 inverse, batch | 1 per 1,200 cycles | 1 per 1,019.6 cycles | `make -C dv/gj test` |
| worst `||XG - I||_F / sqrt(n)`, n = 1 to 16, condition number up to 100 | 2^-12 (2.4e-4) | 5.3e-6 | `make -C dv/gj test` |
| post-detection SINR against double-precision MMSE, 30 dB SNR, 1,000 draws at channel rms 2^-6 and 2^-2, on the RTL | within 0.1 dB | worst -0.060 dB (2^-6) and -0.011 dB (2^-2), no miss | `make sinr-rtl` |
| the same on the bit-exact reference model | within 0.1 dB | worst -0.064 dB, no miss | `make sinr` |
| downlink ZF inter-layer leakage of `H^H W` on the bit-exact model, condition number up to 100, 200 draws per row | none stated | worst -57.4 dB (condition number 100) | `make -C dv/model test` |
| downlink RZF column error against the closed-form precoder on the model, condition number up to 100 | none stated | worst -69.3 dB | `make -C dv/model test` |
| reciprocal, reciprocal square root error over all normal inputs | none stated | 1.98 ulp, 2.16 ulp | `make fpu-sweep` |
| setup slack of the whole full-size design at 368.64 MHz (2,712.7 ps), before placement, every path between units and the glue of `sq_top` and `sq_array` included | no negative slack at WC and BC | WC +433.0 ps, BC +1,286.5 ps, TNS 0 (worst path inside `sq_array_drain`; worst path between two units +784.7 ps, drain to `sq_cvt`) | `make synth` |
| setup slack of every run of the split, register to register | no negative slack at WC and BC | met in all 14 runs (tightest +433.0 ps, `sq_array_drain` at WC) | `make synth` |
| cells and area at D = 16 (split and glue) | none stated | 3,620,167 cells and 555,978 um2, of which 141 macros take 108,350 um2; operand staging 42,848 um2 (55,972 before), drain 30,451 um2 (43,875 before) | `make synth` |
| line and branch coverage of the RTL, top-level lists at D = 16 and D = 4 merged | 90 % each | 98.9 % of lines (1,199 of 1,212), 97.7 % of branches (1,679 of 1,718), 246 of 246 cover bins | `make coverage` |
| formal proofs at small sizes | ownership, admission, tag order | four properties proved by k-induction (depth 3 or 4), the record order across an abort included | `make formal` |

`make sinr-rtl` runs the draws through the RTL with the scoreboard on, reads the filter back from
the outputs and compares each layer's SINR with NumPy's double-precision MMSE. Timing figures of
the synthesized units and of the whole design are in the implementation chapter (`make synth`).
The figures of `make synth` come from unit runs of this tree's RTL. The runs of `sq_gj` and
`sq_post` were made before `FORMAL`-only assertion blocks were added to them, which the flow does
not read.

## Known issues

| item | reason |
| --- | --- |
| Downlink capacity at the reset value of RETRY_MAX | Admission charges a retry for every group by default, which doubles the inversion cycles. A 273-block 64 x 16 downlink job then fits a slot only at G = 4 (S up to 11), and at most 69 groups at G = 1. Software can lower RETRY_MAX to fit larger jobs, and a group that fails beyond the allowance is delivered singular with RETRY_DENIED (interface chapter, Admission). |
| SINR misses below channel rms 2^-6.5 | At rms 2^-7 the worst draw is 0.24 dB below double-precision MMSE, at 2^-8 0.76 dB. A double-precision filter built from the same Q1.15 channel loses the same, so the loss is the input quantization. |
| One waived mutant | M09 writes one entry past the end of a pipeline array, which the language drops, but its eqy proof stays undecided after 300 s on one partition, so it is waived as a survivor with that reason. 25 of 30 are killed and 4 proved equivalent. M24 and M25 index past the end of an array, which slang refuses, so their copies are proved with that error demoted to a warning. |
| `make synth` is a split | The whole top at D = 16 (about 3.6 million cells) does not fit one synthesis run, so every unit is synthesized on its own and the array as its sub-units and one quad counted four times. The whole design is timed from a timing model of every run, which has one setup and hold value per input with no dependence on slew, and from netlists of the drain and the operand staging. The netlists have no wires and ideal clocks. |
| `make pnr` not completed | Even the D = 4 build is far over 40,000 cells because every buffer keeps its full size; the layout needs a split by unit that is not defined yet. |
| Hold before clock-tree synthesis | `sq_cvt` (-2.8 ps) and `sq_post` (-1.7 ps) miss hold at BC on address pins of register-file macros driven straight from a flop. The macro models ask for 50 ps of hold at every corner and the clocks are ideal before clock-tree synthesis, after which the flow repairs hold. |
| Sample read bandwidth not shown at full rate | The DMA testbench reaches 1.53 to 1.70 beats per cycle against the 1.73 of the budget; the reference job still meets its target. |
| Downlink symbol fetch at N = 8 | At N = 8 and G = 1 the 32 sample entries of the fetch table cover 200 cycles of read latency only at 0.48 (L <= 4) or 0.96 (L = 8) beats per cycle against the 0.5 or 1 needed. The figures are computed, not measured (DMA chapter). |
| Formal proofs and coverage | The proofs do not cover that the array's owner is always a phase of the running job's direction (`owner_in_direction` runs in simulation only, because its induction fails on a state with the previous job's command still in the sequencer, which was not shown to be reachable), nor progress within a bound (the retry bound and abort-to-status run only as simulation assertions). Coverage exclusions are given by line and must be checked by hand when a listed RTL file changes. Unreached by any test: an error response after a job has ended in `sq_jobq`, a termination while a record is being read in `sq_post_record`, a read from the landing queue of `sq_hbuf`, and an R-channel stall under heavy backpressure (left out of the cover plan with its reason). |
| CI time | The last run of `.ci/run` on a clean clone of this tree passed in 2,090 seconds on 8 cores, above the half-hour aim. `test`, `coverage`, `formal` and `mutants` finish after about 20 minutes, and the two elaborations bound the run (`elab-d16` 1,622 seconds, `elab-d4` 1,650). The check pass that bounded it before is now cheap (its cause, a cell port copied for every bit edge, is in the verification chapter, CI), but with the register arrays read as registers the cuts before the check take most of the time. Two attempts: mapping the memories after the front end ran out of memory at D = 16 with the in-place sample transpose, and reading arrays as registers is correct but slow. The D = 16 elaboration waits for `test` in CI because of its memory. |
