# Lippe-IFP

Lippe-IFP is a dual-channel SAR image formation processor in SystemVerilog. It
takes raw echoes from two circular-polarization digitizer channels, keeps them
in raw rings in system memory, and focuses segments of up to 16,384 range
samples by 16,384 pulses into binary32 single-look complex or detected power
images. Two builds share one top level, one set of ports and one register map:
the RD build forms images by range-Doppler processing with range cell
migration correction, and the CS build by chirp scaling for wide or squinted
swaths. Every job runs as a fixed program of memory passes over one AXI4 port,
and firmware drives it through APB registers.

```
  s0_axis ──┐                                    s_apb ── lip_csr ── irq
  s1_axis ──┴── lip_ingest ──┐                              │
                             │                           lip_seq
                             ▼                              │ pass control
  m_axi ◄──────────────── lip_axi ◄── lip_ct ◄──┐           ▼ (every unit)
                             ▲          │  ▲     │
                             │          ▼  │     │
                             │       lip_route ──┼── lip_fft x2
                             │          │        ├── lip_spmul
                             │          │        ├── lip_phgen
                             │          │        └── lip_rcmc (RD build)
                             ├── lip_out ◄┘
                             └── lip_dce ◄── raw tap of lip_ct
```

The specification is in `doc/`: `interface.rst` (ports, registers, jobs,
memory layouts, output formats, errors), `arithmetic.rst` (bit-true
arithmetic, FFT, phase path, interpolation, chirp scaling and detected power),
`design.rst` (units, pass control and streams), notes on `lip_fft`,
`lip_ct`, `lip_rcmc`, `lip_out`, `lip_ingest` and `lip_axi`, `formal.rst`,
`verification.rst`, `physical.rst` and `design_review.rst`. The C register header is
`sw/lip_regs.h`.

## Features

- Top module `lip_top` with flat ports: APB4 registers, an AXI4 256-bit memory
  master with 40-bit addresses, two AXI4-Stream digitizer ports and one
  interrupt. Every ready and valid output is low in reset. The `BUILD`
  parameter selects the RD (0) or CS (1) build, and the BUILD register tells
  firmware which one it talks to.
- Ingest of both channels at one sample per cycle each: framing with resync
  after reset, gap zero-fill, duplicates, short and long pulses, counts modulo
  2^32, ring overflow against a per-channel release point, per-slot status
  records, write error marking, mean and power statistics. The RD build
  writes a linear ring, the CS build the corner-turn layout through a
  four-pulse gather per channel with write strobes only for accepted pulses.
- Eight-job queue for both channels with validation and reason codes, the RD
  pass program R, A, W, B, C, D and the CS program T, S1, S2, S3, holds after
  the raw pass and after every pass (STEP), UPDATE of a queued or active job
  at pass boundaries, ABORT per channel, and containment of a processing
  error response to its own job. A job whose mode the build lacks is rejected
  with MODE_ABSENT. The slots' parameter sets sit in a 1R1W RAM, copied in a
  64-bit row per cycle by SUBMIT and UPDATE and loaded into the active bank at
  every pass start, with the APB access after a SUBMIT or UPDATE held until
  its copy is written. A 16-record completion store never loses a record,
  because SUBMIT is refused with RECORD_FULL while the jobs queued or active
  plus the records waiting would exceed 16.
- Radix-2² SDF FFT, 256 to 16,384 points, forward and inverse, natural-order
  output at one sample per cycle on back-to-back lines, bit-true binary32.
- Reference chirp from exact integer phase recurrences and a table sincos
  within 1 ulp, or a loaded replica, times a firmware window. Per-bin geometry
  engine (Doppler centroid with ambiguity number, 1 - D formed as x/(1 + D))
  and the range-dependent azimuth matched filter in pass C.
- Range cell migration correction in pass C of the RD build: 8-tap, 64-phase
  interpolation along range at two samples per cycle on four interleaved
  lines, with the per-line shift from the geometry engines, taps off the line
  ends reading zero, and shifts beyond 64 cells saturated and reported in job
  status.
- Chirp scaling in pass S2 of the CS build: the chirp-scaling, range
  (with bulk RCMC and secondary range compression) and residual phases from
  the firmware's scalar geometry in exact 64-bit recurrences, Φ2 restarting
  at bin N_r/2, both window tables in the spectrum store from pass T, and
  three multiply lanes at one sample per cycle each.
- Corner turn with a four-line write-combining buffer (with a transposing
  mode for the CS aux buffer), at least 128 reads in flight in passes B, C,
  D, S1, S2 and S3 and 256 beats in flight in pass A, and in-place passes B
  and C.
- Output as SLC, or as detected power with 1 to 8 looks per axis (3, 5 and
  7 included), written as binary32 or as scaled uint16 with saturation and a
  sticky status bit, in the trim window set by `AZ_START`, at two samples per
  cycle in every format.
- Doppler centroid correlation per 64-cell range block during pass A, or
  during pass S1 on pairs of azimuth lines.
- QUIESCE for a block-only reset.
- A C reference model with a bit-true binary32 path and a float64 path for
  both builds, point and random scene generation from geometry (with real
  migration, and squinted for the CS build), image measures, and NumPy checks
  of the float64 chains.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make -k -j$(nproc) ci JOBS=2
```

`make ci` first builds the three top-level testbenches and every unit
testbench and runs lint, in one make. It then runs the checks as parts, each
a sub-make under one shared `-j`: the top-level tests (the 2,048 x 2,048
runs and `test-top-sizes` first, as they set the wall time), the
planted-bug rows, the unit tests, the proofs and the elaboration checks. It
ends with the coverage report. `JOBS` is the `-j` of each Verilator C++
build. With `-k` every check runs to its verdict even after one has failed.

A first check of a fresh clone needs none of the long runs: `make lint`, one
unit test such as `make test-route`, and one short top-level test such as
`make test-top-regs`. `JOBS` defaults to the number of cores that `nproc`
reports (under `taskset`, the cores it allows), so on a shared machine it is
given explicitly. The figures below are from one run of each command pinned
to two cores (`taskset -c 6,7 nice -n 10`) while layouts and a synthesis
used the other six. CPU is user plus system time, and the peak memory is
that of the largest process.

| Command | Result line | Wall | CPU | Peak memory |
| --- | --- | --- | --- | --- |
| `make lint` | none, make ends with status 0 | 34 s | 34 s | 0.25 GB |
| `make test-route JOBS=2` | `route: 52 passed, 0 failed`, once per build | 23 s | 34 s | 0.30 GB |
| `make test-top-regs JOBS=2` | `regs: 203 passed, 0 failed` | 163 s | 281 s | 0.39 GB |

`make test-top-regs` builds the RD top-level testbench first (`make tb`),
which takes all but a fraction of a second of its time. Earlier builds of
the testbench on a busier machine took 4 to 7 minutes. Everything is built
under `build/` (`BUILD_DIR`). A unit build writes its Verilator output to
`build.log` in its own folder (`build/unit-route/build.log`), and a
top-level test writes its log next to its testbench (`build/tb/regs.log`).

These targets need the tools listed below to be installed already. Make
does not check them: a missing tool stops the target with the shell's
`command not found`, and only `.ci/run` checks the Verilator version and
the `read_slang` of Yosys. Every make call runs `python3` while it reads the
makefiles, to list the planted-bug rows, so Python 3 must be on the path
even for `make lint`. `.ci/run` can install the missing ones, but it then
goes on to run the whole of `make ci`.

CI runs the suite once with `COVERAGE=1`, and the same run gives both the
test verdicts and the coverage data. Every unit test is instrumented. The
top-level testbenches stay plain, because instrumentation makes them about
four times slower, and `test-top-abort_reads`, which hits the two top-level
cover points, runs on a third, instrumented RD testbench in place of its
plain run (`COV_TOP_ALL=1` instruments every top-level test). That
testbench compiles its per-cycle code at `-O1` (`COV_TB_OPT`), because its
build costs more CPU time than its one test.

Every unit test is split into a build step (`build-<unit>`) and a run step
(`test-<unit>`). Unit binaries are compiled at `UNIT_OPT` (`-O0`, `-O1`
for `lip_fft`), because for runs of a few seconds the compile time
dominates. The top-level testbench compiles its per-cycle code at `-O2` and
Verilator's slow code at `-O0`. A change of the simulation flags, such as
`COVERAGE=1`, rebuilds every binary. Every unit testbench has a cycle
watchdog at about four times its own cycle count and stops at its first
failed check with `+stop_on_fail` (`STOP_ON_FAIL=1`), which the planted-bug
runs use.

Unit C++ is compiled through ccache when make finds it, with the cache in
`build/ccache`, so the Verilator runtime and the C models are compiled once
for all unit builds and planted-bug copies. Without ccache every object is
compiled afresh, which costs time but changes no result. A planted-bug copy
is built with `UNIT_REUSE=1`, which compiles the generated code in three
fixed groups without the precompiled header, so that the groups a fault leaves unchanged come from
the cache of an earlier row of the same build. We run ccache with no
sloppiness and without its inode cache, so that every object is found by
the content of its source, its headers and its command line only. An
earlier set-up that let ccache cache files with the precompiled header
(sloppiness `pch_defines`, `time_macros`, `include_file_mtime` and
`include_file_ctime`) once linked a stale object into the CS `lip_phgen`
test. Every build keeps its own object folder, and `.ci/run` installs ccache
when it is missing. The rows of one unit in the planted-bug table run one
after another, and the elaboration that picks a row's build is done once per
build and kept under a digest of the unchanged tree.

| Target | What it does |
| --- | --- |
| `make ci` | lint, test, elab, mutants, formal and the coverage report, the checks of CI |
| `make lint` | Verilator `-Wall` and slang on the RD and CS builds, waivers in `syn/lint_waivers.vlt` with reasons |
| `make test` | every unit test (`test-<unit>`, in both builds where the unit has a `BUILD` parameter), the model checks (`test-model`) and the top-level tests (`test-top-<name>`, the `test-top-cs_*` tests on a second testbench build with `BUILD = 1`) |
| `make elab` | Yosys with `read_slang` finds no latch, loop, undriven or multiply driven net, in both builds |
| `make mutants` | the planted-bug table `dv/mutants/mutants.tsv` (deliberate test bugs), each row on a copy, built only in the build its line is compiled into, against its unit test with `+stop_on_fail` (`make mutant-M07` for one row). A build error or a time-out is reported as such, never as killed |
| `make formal` | every SymbiYosys proof, one line each with its kind (unbounded, or bounded with its depth) and CPU time; `make formal-ct` and `make formal-ct-cs` run the corner-turn proofs of one build |
| `make formal-faults` | each planted fault of `dv/formal/faults.tsv` on a copy of `rtl/`, which must make its proof fail (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of `doc/verification.rst`, merged from the data of a `COVERAGE=1` run (`make COVERAGE=1 coverage` runs `make test` instrumented first, `make coverage-report` only reports), with the exclusions in `dv/coverage/exclusions.tsv`; fails under 90 % or on a cover point never hit, so on the data of one unit test it prints that unit's figures and then fails |
| `make test-top-large` | a 16,384-point job after a 1,024-point one, compared at every pass, outside `make test` (`LARGE_LOG2=13` for 8,192 points) |
| `make test-top-collect`, `make test-top-cs_collect` | a 1,024 x 1,024 job of each build while both digitizers stream without pause, printing the cycles of each pass, outside `make test` |
| `make synth`, `make synth-rd`, `make synth-cs` | both builds or one at full size, each unit synthesized alone and in parallel, timed alone and linked with OpenSTA at 3.0 ns, slow corner |
| `make synth-fft`, `make synth-ctl`, `make synth-phgen`, `make synth-phgen-cs`, `make synth-ctrcmc`, `make synth-ct-cs` | one unit alone at reduced size |
| `make pnr PNR_UNIT=<unit>` | one unit, or one part of a large unit (`fft_stage`, `rcmc_mul`, `rcmc_sum`, `phgen_geo`, `phgen_cs_seed`, `phgen_cs_tiles`, `phgen_cs_tiles_high`, `phgen_cs_reduce`, `out_power_lane`, `out_power_range`, `ingest_chan`, `ingest_cs_chan`, `spmul_lane`, `spmul_rd_lane`, `fft_reorder`, `rcmc_shift`, `phgen_sincos`, `phgen_shift`, `phgen_cs_lane`, `out_pack`, `out_wr`), or the CS build of a unit (`ct_cs`, `dce_cs`, `seq_cs`, `csr_cs`, `route_cs`), through the OpenROAD flow from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`; prints cells, hold buffers, macros, slack per corner, router violations, wall time and peak memory |
| `make pnr-elab`, `make pnr-synth PNR_UNIT=<unit>`, `make pnr-ports PNR_UNIT=<unit>` | every layout wrapper elaborated with slang; the flow's synthesis step alone, with its cell count; a finished layout timed again with its ports against its own constraints, a virtual clock 215 ps late and flop clock pins |
| `make pnr-hold PNR_UNIT=<unit>`, `make pnr-cts-trial PNR_UNIT=<unit> CTS_TRIAL=<name> CTS_TRIAL_ARGS=<options>` | the hold buffers of a layout stage (after clock tree synthesis unless `HOLD_STAGE` says otherwise) grouped by the kind of path they delay, with the clock arrival at flops and macros; the clock tree step and its hold repair again from a layout's placement with other clock tree options, in a work area of its own |
| `make gls-top-reset`, `make gls-top-chain`, `make gls-unit-<unit>` | the RD block synthesized at `LOG2_N = 9`, started from X in Icarus through reset; the `preload` test on the same netlist; the unit tests of `lip_fft`, `lip_rcmc`, `lip_phgen` and `lip_out` on their own netlists (`fft`, `rcmc`, `phgen`, `out`, and `phgen-cs` for the CS `lip_phgen`), outside CI |
| `make gls-csr` | the `lip_csr` netlist from the synthesis step of `make pnr PNR_UNIT=csr`, started from X in Icarus, with every control output known after reset and one APB read (outside CI) |

`JOBS` sets the parallel C++ compile of the simulation builds only. The
other flows take their own settings:

| Variable | Default | Used by |
| --- | --- | --- |
| `BUILD_DIR` | `build` | every target, for its outputs |
| `JOBS` | the `nproc` count | Verilator C++ builds of unit and top-level testbenches, planted-bug rows |
| `SYNTH_JOBS` | 4 | `make synth*`, units synthesized in parallel |
| `GLS_JOBS` | 3 | `make gls-*`, synthesis and C++ build of the gate-level testbenches |
| `PNR_CORES` | 2 | `make pnr*`, cores given to the OpenROAD flow |
| `FORMAL_TIMEOUT` | 900 | `make formal`, seconds each proof may run |

Tools: Verilator 5.052 or later with `verilator_coverage`, Yosys with its
built-in slang frontend and `yosys-abc`, slang, SymbiYosys with the yices
(`yices-smt2`) and bitwuzla solvers, eqy, Icarus Verilog, OpenSTA (`sta`),
OpenROAD-flow-scripts with ASAP7, gcc and g++, GNU make, Perl, ccache, and
Python 3 with NumPy and mpmath. The synthesis, layout and gate-level
targets find the PDK and the flow through `FLOW_HOME`, which must name the
`flow` folder of OpenROAD-flow-scripts. `.ci/run` installs the system tools and every Python
module that the scripts in `tools/` and `dv/` import, for the `python3` that
make will call, and stops with a message on a tool that no package provides
(`verilator_coverage`, slang, SymbiYosys, `yosys-abc`, yices and bitwuzla),
on a Yosys without `read_slang` or on a Verilator older than 5.052.

### CI time

CI aims at half an hour and must finish within 120 minutes on two cores.
The `.ci/run` of commit `c45fb7c`, whose RTL and tests are those of this
tree, ran on a clean clone with an empty HOME and `CI=true`, pinned to two
cores (`taskset -c 0,1`), while one or two layouts and some unit test runs
used the other six cores, with no swap in use. It passed in 4,126 s (69
minutes) and 137.1 CPU minutes, so it kept both of its cores busy. An idle
two-core machine has not run this suite. `make ci` prints a line `ci part
<name>: <wall> s wall, <user> s user, <sys> s sys` as each part ends, and
every top-level test prints the same figures for itself. The parts of the
checks overlap in time, so only their CPU times add up.

| Part | Targets | Wall (s) | CPU (min) |
| --- | --- | --- | --- |
| Builds | `tb`, `tb-cs` and the instrumented RD testbench, `lint`, every unit testbench | 614 | 20.4 |
| Top-level tests | every `test-top-*` | 3,503 | 69.6 |
| of which the long runs | `test-top-point2k` with `test-top-rate`, `test-top-random2k`, `test-top-cs_point2k`, `test-top-cs_random2k`, `test-top-sizes` | | 33.7 |
| of which the short tests | the other 81 `test-top-*` | | 35.8 |
| Planted-bug rows | `mutants` | 1,689 | 28.1 |
| Unit tests | every `test-<unit>` and `test-model` | 504 | 8.4 |
| Proofs | `formal`, 19 proofs | 467 | 7.8 |
| Elaboration checks | `elab` | 156 | 2.7 |
| Checks in all | the five parts above, sharing the cores | 3,506 | 116.6 |
| Coverage report | `coverage-report` | 2 | 0.0 |
| Whole run | `.ci/run`, installs included | 4,126 | 137.1 |

The run is 51 minutes inside the 120-minute limit and misses the half-hour
aim.

Three measures keep the suite's cost down. Every generated
file of the top-level builds is compiled on its own (`--output-groups 0`),
which takes a third less CPU time than a few concatenated files, and no
single file's compile holds up the build. A planted-bug row reuses the
compiled groups of the rows before it (`UNIT_REUSE=1`), so a later row of
the `lip_seq` build takes 18.3 CPU seconds where a fresh build takes 43.8.
Short tests whose job size is not what they test run the smallest job that
SUBMIT takes, 256 x 256, on the short-pulse RD scene or the X-band CS scene
(`test-top-update_start` in the RD build, `test-top-update_pass`, the
channel 1 job of `test-top-read_error`, `test-top-abort_reads` and
`test-top-write_meet`, the five `test-top-power*` tests, `test-top-cs_mode`
and `test-top-cs_abort`). `test-top-cs_update_start` keeps 512 x 512,
because at 256 x 256 its aim missed two of the three cycles in six tries.
The scene and end-to-end tests keep their sizes.

## Measured results

Every figure below was printed by the make target named beside it. The
rows of `make test` targets are from the `.ci/run` of commit `c45fb7c`
(see "CI time"), whose RTL is that of this tree. The rows of targets
outside `make test` name their commit, and `test-top-large`,
`test-top-collect` and `test-top-cs_collect` ran on commit `b7c61ef`, apart from the runs with idle digitizers in the two
collection rows, which are older. The simulations ran on a machine shared with layouts,
so the simulation speeds are low.

RD build, top level:

| Target | Measure | Result | Requirement |
| --- | --- | --- | --- |
| `test-top-point2k` | SQNR of the SLC against the float64 model, 2,048 x 2,048 point targets, -35 dB Taylor windows, RCMC shifts up to 18.31 cells in the Doppler band and 24.08 cells over all bins | 133.63 dB | at least 110 dB |
| `test-top-random2k` | SQNR, 2,048 x 2,048 random scene, shifts up to 24.08 cells | 130.89 dB | at least 110 dB |
| `test-top-point2k` | peak position, range and azimuth | 512.0167 and 600.0000, equal to float64 | within 0.02 cell |
| `test-top-point2k` | PSLR, range and azimuth | -29.698 and -33.075 dB, equal to float64 | within 0.05 dB, at most -16 dB |
| `test-top-point2k` | ISLR, range and azimuth | -27.118 and -28.087 dB, equal to float64 | within 0.05 dB, at most -13 dB |
| `test-top-rate` | cycles per pixel, whole RD job on the scene of `test-top-point2k` (same run), read latency 100 to 250, taken while both channels collect at 4,000 Hz (channel 0 a 2,048-sample pulse every 20,833 cycles, channel 1 an 8,192-sample pulse every 83,333 cycles) | 2.415 (R, A, W, B, C, D: 0.002, 1.002, 0.001, 0.474, 0.473, 0.464); 2.389 before, with ingest idle | at most 2.8 |
| `test-top-point2k` | every pass of the timed job against the bit-true model, A and B from copies of the work buffer that the memory model takes at the first read of passes B and C | bit-exact at A, B, C and D | |
| `test-top-point2k` | rings, slot status words and every counter of both channels after the timed job, against the C ingest model | equal, 487 pulses on channel 0 and 122 on channel 1 beside the job, none dropped | |
| `test-top-collect` (outside `make test`) | 1,024 x 1,024 RD point scene while both channels stream without pause, one sample per cycle apart from the header beats, read latency 100 to 250, W ready low on a random 10 % of cycles | 2,698,473 cycles, 2.573 cycles per pixel (R, A, W, B, C, D: 0.003, 1.005, 0.001, 0.571, 0.568, 0.425); each port took 2,698,471 beats in the 2,698,473 cycles; bit-exact at every pass; rings and counters equal to the C ingest model, none dropped. The same job with the digitizers idle (`+collect=0` added to `SIM_ARGS`) took 2,390,993 cycles, 2.280 (0.003, 1.005, 0.001, 0.424, 0.423, 0.424) | none |
| `test-top-chain` | 1,024 x 1,024 point targets through the stream ports, shifts up to 24.05 cells, every pass compared | bit-exact at R, A, W, B, C, D; SQNR 135.38 dB | |
| `test-top-preload` | 512 x 512 random scene, every pass compared | bit-exact; SQNR 131.71 dB | |
| `test-top-edge` | 512 x 512 random scene, shifts up to 54.07 cells, taps off the line start on 289 output cells and off its end on 11,036 | bit-exact at every pass | |
| `test-top-centroid-high` | 512 x 512 point targets through the stream ports, centroid 1.47 PRF (ambiguity 1). At the hold after pass A the firmware model sums the block's DCE results, takes the centroid from their phase with the scene's ambiguity number and sets it by UPDATE with its `AZ_START` | DCE sums equal to the model; estimate 1.47008 PRF, the same words as the model's estimate from its own sums; bit-exact at every pass; target where `AZ_START` puts it, equal to float64; SQNR 134.63 dB | |
| `test-top-centroid-low` | the same with centroid -1.47 PRF (ambiguity -1) | estimate -1.47008 PRF; bit-exact at every pass; SQNR 134.40 dB | |
| `test-top-saturate` | 512 x 512 random scene, shifts up to 96.13 cells, 95 lines saturated | bit-exact at every pass; DONE_STATUS.SHIFT_SAT set as in the model | |
| `test-top-power3x5` | 256 x 256 random scene, power binary32 with 3 x 5 looks and a scale of 1/15, every pass compared | bit-exact, 58 rows of 28 pixels, nothing written outside them | |
| `test-top-power8x8` | 256 x 256 random scene, power uint16 with 8 x 8 looks, every pass compared | bit-exact, 93 of 396 pixels saturated, OUT_SAT set | |
| `test-top-power1x1` | 256 x 256 random scene, a power binary32 job and then a power uint16 job on the same segment with 1 x 1 looks, `AZ_START` 155 and 219 of 256 so that both trim windows wrap, every pass of both jobs compared | bit-exact, 176 rows of 144 pixels, 6,810 saturated in uint16 | |
| `test-top-power8x1` | the same with 8 x 1 looks | bit-exact, 22 rows of 144 pixels, 905 saturated in uint16 | |
| `test-top-power1x8` | the same with 1 x 8 looks | bit-exact, 176 rows of 18 pixels, 789 saturated in uint16 | |
| `test-top-update_pass` | 256 x 256 random scene: UPDATE and RESUME in one CMD write at the hold after pass B, an UPDATE of the centroid and `AZ_START` inside pass C, then SUBMIT and ABORT0 in one CMD write | bit-exact at every pass, with the second set in pass C and the third from pass D; the job just submitted removed with an ABORTED record | |
| `test-top-update_start` | UPDATE of `AZ_START` one cycle before, in and one cycle after the start of passes C and D, each cycle shown hit by the counters in `lip_seq_chk` | pass C equal to the model; pass D equal to the model with the first `AZ_START` in all three aimed cycles, since each comes after the load grant | |
| `test-top-queue` | SUBMIT refused for each reason code in turn, eight queued jobs and a ninth, ABORT of each channel, two channel 0 jobs on one segment with a channel 1 job between, all submitted before the segment arrives and checked again with its last pulse missing, ABORT0 in pass B with 128 reads in flight, a read error, and a hold with UPDATE and RESUME | reasons, queue counts and records as specified; no ring read before the segment was collected; both jobs on the shared segment write the same image; the other channel's job ends clean after the abort and after the read error (121 checks) | |
| `test-top-job_end` | SUBMIT with eight jobs queued or active, SUBMIT into the last free slot, and ABORT0, each in the cycle a channel 0 job ends | 107 checks passed; the ended job's slot taken by the SUBMIT | |
| `test-top-nine_records` | eight jobs queued, one CMD write with SUBMIT, ABORT0 and ABORT1 whose request cycle is the cycle the active job ends | nine records in one cycle in the specified order, the new job in the ended job's slot, none lost (154 checks) | |
| `test-top-record_full` | records left unread until SUBMIT is refused, then DONE_POP and the same SUBMIT | RECORD_FULL with the queue unchanged, then accepted (94 checks) | |
| `test-top-soak` | 2 million cycles of SUBMIT, UPDATE, RESUME, ABORT, STEP and DONE_POP at random times on 256 x 256 jobs of both channels, every record and refusal predicted by a firmware model of the queue from the interface specification | 157 SUBMITs, 75 accepted (45 QUEUE_FULL, 37 RECORD_FULL), 75 records with none lost or repeated (5 clean with their images bit-exact, 61 removed, 9 stopped), queue drained, 7,029 checks | |
| `test-top-submit_empty` | SUBMIT into an empty queue, and the first SUBMIT after a block reset with stale rows in the slot RAM; SUBMIT in the first cycle after reset | the first pass runs on the new set, every pass of the 256 x 256 job bit-exact; the first-cycle SUBMIT is rejected because reset clears the staging bank (115 checks) | |
| `test-top-update_grant` | UPDATE of `AZ_START` one cycle before, in and one cycle after a pass-start load grant, each followed at once by staging writes for another job; the tries aimed at the grant cycle run the pass before it on memory timing restarted from one seed | each pass on the set the cut-off rule gives, output pass equal to the model; the grant cycle hit on the second try aimed at it (125 checks) | |
| `test-top-abort_load` | ABORT0 in every cycle from one before a first-load grant to G + 28 | one ABORTED record and no AR or AW each time; the queue usable after (472 checks) | |
| `test-top-abort_queue` | ABORT0 at G - 1, G, G + 1, G + 2, G + 13, G + 27 and G + 28 of a channel 0 job's first load, granted as the channel 1 job ahead of it ends, with two more channel 0 jobs and a second channel 1 job queued behind it | records in the specified order (the ended channel 1 job, then J0, J1, J2 while J0 is still queued, or J1, J2, J0 once its load is cancelled), no AR or AW for the channel 0 jobs, both channel 1 jobs bit-exact at every pass; every aimed cycle hit in 8 tries (310 checks) | |
| `test-top-copy_wait` | APB reads and writes issued during SUBMIT and UPDATE copies, alone, together and behind a load | PREADY low for exactly the specified cycles (28 after SUBMIT, 19 after UPDATE, 47 after both, 44 behind a load, 0 where no copy runs), never over 73, right data after (49 checks) | at most 73 cycles |
| `test-top-reset` | block and memory reset together in pass B (32 reads in flight), QUIESCE in pass B (65), then QUIESCE and a block reset in pass B (65), both resets inside a pulse | APB access in the first cycle after each reset, STATUS idle and no record after it, no AR or AW while quiesced, and a job after each reset that ends clean (40 checks) | |
| `test-top-reset_counters` | `rst_n` low for one clock edge with GAP_EVENTS, RESYNCS, OVERFLOWS and WRITE_ERRORS of both channels non-zero, a pulse stalled on channel 0 and one streaming on channel 1 | APB access and stream beats taken in the first cycle; every statistics value 0 after the reset; rings, status words and counters equal to the ingest model before it and afterwards | |
| `test-top-reset_copy` | QUIESCE and a block reset during a SUBMIT copy, then a normal job | queue and records empty after the reset; the next job bit-exact at every pass (44 checks) | |
| `test-top-release_raw_end` | `CH0_RELEASE` write in the cycle the raw pass of a held job completes, once behind and once beyond the floor | `CH0_RELEASE` reads the further of the two values | |
| `test-top-enable_edge` | first beat of a packet one and two cycles after the access phase of a `CH0_CTRL.ENABLE` write, ENABLE falling and rising | ring, status words and statistics equal to the C ingest model | |
| `test-top-disable_pulse` | ENABLE falling after 100, 1 and 255 samples of a pulse | the cut pulse is a short pulse of the samples taken, equal to the C ingest model | |
| `test-top-cut_geometry` | pulse 36 (N_r 1,024, 4 slots) cut after 126 samples, `CH0_CFG` written with N_r 256 two cycles after the first STATUS read that shows IDLE, then pulses after the next enable; 24 random rounds of cut points, waits and new geometries (N_r shorter, longer or kept, other slot counts and bases) | cut pulse padded to its own N_r in its own slot, status word at the old base, pulses after the enable in the new ring; whole ring and status areas and every W beat equal to the C ingest model (1,381 checks) | |
| `test-top-enable_toggle` | `CH1_CTRL` written 0 and, in the next access, 1 while the channel pads a 4-sample pulse 10 with 3 samples of pulse 11 taken; 24 random rounds of short pulses, toggle points and gaps; 12 rounds with the input held by refused AW | pulse 11 ends after its 3 samples (PADDED, `SHORT`), the rest of its packet is discarded and pulse 20 taken as is; every round equal to the C ingest model (875 checks) | |
| `test-top-cut_random` | 100 random trials on either channel: pulses short, exact or long, cut after the header, near N_r, before `tlast` or anywhere, while streaming or with the input or the memory stalled, ENABLE low for up to 2,452 cycles, a new geometry in half the trials (LOG2_NR from 8 to the build's `LOG2_N`, 4 to 64 slots, new bases) written 0 to 250 cycles after IDLE or without polling, the other channel streaming, overflows, and geometry writes while enabled | after every trial, every counter of both channels, both rings and status areas and every W beat equal to the model; CFG_REJECT for a write while enabled (4,963 checks) | |
| `test-top-write_meet` | ingest bursts of both channels and corner-turn bursts waiting in the same cycle, 2 of those cycles with a read error response arriving (AW held from the failing read's AR to its first R beat) | no pass burst taken while an ingest burst waited; READ_ERR record; channel 0 ring equal to the ingest model; channel 1 job bit-exact at every pass | |
| `test-top-regs` | reset values and access types of the registers, byte strobes, write-one-to-clear, unmapped and unaligned addresses, a refused channel configuration, commands with nothing to act on, and an access in the first cycle after reset | as specified (203 checks) | |
| `test-top-regmap` | every register of the interface specification through the APB port at its `sw/lip_regs.h` address, every field position, whole mask, shift macro and constant of the header against the specification's tables, and every word address up to 0x3FC (with a few beyond and the unaligned addresses inside each register) | addresses, field positions and masks, reset values (also against the reset values the header gives: its reset constants, BUILD from `LIP_BUILD_RD`/`LIP_BUILD_CS`, STATUS from `STATUS.IDLE`), write-only registers reading 0, write behaviour, and `pslverr` with read data 0 exactly on the unlisted addresses, as specified (2,307 checks, and 2,307 in `test-top-cs_regmap`) | |
| `test-top-ingest` | both channels from the digitizer ports: a start inside a pulse, stalls, short and long pulses, gaps, duplicates, a resynchronization, a count restart at 0 and the 32-bit wrap, an ingest write error, ring overflow and a reset inside a pulse, then two jobs on segments with and without a dropped and an errored slot | rings, status words, counters and interrupts as specified; the job on the clean segment ends clean, the other with SLOT_BAD and `DONE_SLOT_BAD` 46 (126 checks) | |
| `test-top-stats` | ingest counters, mean and power sums and rings of both channels after gaps, duplicates, resyncs, overflow, short, long and empty pulses, stalls, W backpressure, disable and reset | every counter and ring word equal to the C ingest model | |
| `test-top-sizes` | 1,024 x 512 job, then `CH0_CFG` changed by its rule and a 4,096 x 512 job | bit-exact at every pass of both jobs | |
| `test-top-large` | 1,024 x 512 job, then a 16,384 x 512 job | bit-exact at every pass of both jobs (34 checks); 23,432,463 cycles in 3,588 s | |
| `test-top-read_error` | channel 1 job after a read error stopped the channel 0 job | bit-exact at every pass | |
| `test-top-pass_write_error` | error responses on the writes of four channel 1 jobs: work buffer in pass A (SLVERR), work buffer in pass B (DECERR), centroid results (DECERR), output image (SLVERR); then a channel 0 256 x 256 job | each job ends with WRITE_ERR, its ERR_RESP and the first failing burst in DONE_ERR_ADDR, no output burst before pass D; the last job bit-exact at every pass (68 checks) | |
| `test-top-chain_generated` | 256 x 256 random scene with the reference chirp generated from the geometry words and the window table (REPLICA 0), every pass compared | bit-exact at every pass; SQNR 132.47 dB (23 checks) | at least 110 dB |
| `test-top-flagged_slots` | 256 x 256 job on a segment with 16 pulses dropped for overflow, one slot with a write error and 100 slots left from the previous lap by a resynchronization | ring equal to the ingest model; bit-exact at every pass on the ring as it stands; DONE_SLOT_BAD 117 as in the model (38 checks) | |
| `test-top-nonfinite` | two 256 x 256 jobs, +infinity and then 2^(128 - e) in one azimuth window entry | bit-exact at every pass; DONE_NONFINITE 25,344 and 21,744, as the model counts | |
| `test-top-abort_output` | ABORT0 in pass D of a channel 0 power job with an output burst open, a channel 0 job queued behind it and a channel 1 job after both | records in the specified order, both ABORTED; no write without its B at the record; nothing outside the stopped job's rows written; the channel 1 job bit-exact at every pass (57 checks) | |
| `test-top-stop_power` | eight channel 0 power jobs (binary32 and uint16, 1 to 8 looks), each stopped in pass D by ABORT0 at a random cycle or by an error response on a random output row or work cell pair, each followed by a channel 0 job of the same format | stopped jobs' records with their stop bits, response and address; nothing outside their rows written; every following job bit-exact at every pass and over its output area; ABORT0 and error responses both land on a sample entering the power path | |
| `test-top-quiesce_passes` | QUIESCE in every pass of a job, while its segment streams in, and around RESUME at each hold | nothing outstanding at each QUIESCED, no AR or AW while quiesced, every pass bit-exact, no pulse dropped (349 checks, 61 QUIESCE spells) | |
| `test-top-pop_end` | DONE_POP from 3 cycles before to 1 cycle after a job's record fills the 16-record store | records in the specified order, the oldest removed, none lost (401 checks) | |
| `test-top-abort_reads` | reads outstanding (AR minus last R beats) when ABORT0 lands in pass B while channel 1 ingests | 128; the channel 1 job bit-exact at every pass | at least 128 |
| `test-top-point2k`, `test-top-random2k` | reads in flight at most (the "reads in flight" figure each run prints) | 230 and 226 | at least 128 |

CS build, top level:

| Target | Measure | Result | Requirement |
| --- | --- | --- | --- |
| `test-top-cs_point2k` | SQNR of the CS SLC against the float64 model, 2,048 x 2,048 squinted point targets (centroid 0.3 PRF), -35 dB Taylor windows | 133.32 dB | at least 110 dB |
| `test-top-cs_random2k` | SQNR, 2,048 x 2,048 random scene | 131.73 dB | at least 110 dB |
| `test-top-cs_point2k` | peak position, range and azimuth | 512.0010 and 770.0009, equal to float64 | within 0.02 cell |
| `test-top-cs_point2k` | PSLR, range and azimuth | -31.019 and -33.612 dB, equal to float64 | within 0.05 dB, at most -16 dB |
| `test-top-cs_point2k` | ISLR, range and azimuth | -24.359 and -28.224 dB, equal to float64 | within 0.05 dB, at most -13 dB |
| `test-top-cs_point2k` | cycles per pixel, whole CS job, read latency 100 to 250, taken while both channels collect at 4,000 Hz as in `test-top-rate` (T, S1, S2, S3) | 1.995 (0.001, 0.507, 1.002, 0.485); 1.991 before, with ingest idle | at most 2.8 |
| `test-top-cs_point2k` | every pass of the timed job against the bit-true model, after the job | bit-exact at T, S1, S2 and S3 | |
| `test-top-cs_point2k` | rings, slot status words and every counter of both channels after the timed job, against the C ingest model | equal, 404 pulses on channel 0 and 104 on channel 1 beside the job, none dropped | |
| `test-top-cs_random2k` | cycles per pixel, whole CS job, ingest idle | 1.991 | at most 2.8 |
| `test-top-cs_collect` (outside `make test`) | 1,024 x 1,024 CS point scene while both channels stream without pause as in `test-top-collect` | 2,177,017 cycles, 2.076 cycles per pixel (T, S1, S2, S3: 0.002, 0.583, 1.008, 0.483); channel 0 took 2,176,484 beats and channel 1 2,176,949 in the 2,177,017 cycles; bit-exact at every pass; rings and counters equal to the C ingest model, none dropped. The same job with the digitizers idle (`+collect=0` added to `SIM_ARGS`) took 2,078,298 cycles, 1.982 (0.002, 0.504, 1.005, 0.471) | none |
| `test-top-cs_chain` | 1,024 x 1,024 squinted point targets through the stream ports, every pass compared | bit-exact at T, S1 (aux buffer and Doppler centroid sums), S2 and S3; SQNR 135.51 dB | |
| `test-top-cs_preload` | 512 x 512 random scene, centroid 1.45 PRF, every pass compared | bit-exact | |
| `test-top-cs_update` | 512 x 512 CS job (scene centroid 2,900 Hz, 1.45 PRF) held after S1; firmware estimates the centroid from the job's Doppler centroid results with ambiguity number 1 and gives it to UPDATE, and the model makes the same estimate from its own sums | estimate 2,906.4 Hz; bit-exact at T, S1, S2 and S3; SQNR 133.72 dB | |
| `test-top-cs_ingest` | both channels into CS rings with gaps, duplicates, stalls, a short and a long pulse, P0 of 5,942 and an overflow inside a four-pulse block | rings, status words and every counter equal to the model | |
| `test-top-cs_write_error` | SLVERR on one ring block beat, one status beat and one cell pair over three groups of channel 1, while a 256 x 256 channel 0 CS job runs | channel 1 ring, status words and counters equal to the model (5 write errors, WRERR1 only); channel 0 job bit-exact; the channel 1 job that reads the segment counts the 20 flagged slots | |
| `test-top-cs_reset` | block and memory reset during S1, then QUIESCE and a block reset during S2 (51 and 33 reads in flight when the pass was reached), each with channel 1 inside a pulse group | APB access and stream beat taken in the first cycle; open group lost and counters cleared as in the model; channel 1 ring exact before and after it resumes; the channel 0 job after each reset bit-exact | |
| `test-top-cs_reset_counters` | the one-cycle reset of `test-top-reset_counters` on CS rings, with DUPLICATES, SHORT and LONG non-zero as well and an open pulse group on each channel whose slots hold earlier pulses | as in the RD build, against the C ingest model; the slots under the open groups keep their bytes and status records | |
| `test-top-cs_disable` | channel 1 disabled in four places inside pulse groups (lanes 1 and 3 cut mid-pulse, lane 0 cut after its header, between pulses), then a gap fill and a resynchronization to counts past the ring | ring, status words and counters equal to the model after each step; channel 0 CS job beside it bit-exact | |
| `test-top-cs_cut_geometry` | pulse 36 (lane 0, N_r 512, 4 slots) cut after 114 samples, ring and status bases moved (status base 0xFF_FC00_0000) two cycles after STATUS shows IDLE; 24 random rounds as in `test-top-cut_geometry` | the cut pulse's group write and status beat at the old bases and slot count; ring and status areas and every W beat equal to the model (1,381 checks) | |
| `test-top-cs_enable_toggle` | the input of `test-top-enable_toggle` (the CS channel keeps taking beats while it pads, so pulse 11 keeps the samples taken before the fall), and the rounds with the input held by refused AW | every round equal to the model (874 checks) | |
| `test-top-cs_cut_random` | 30 trials of `test-top-cut_random` on CS rings | as in the RD build (1,496 checks) | |
| `test-top-cs_abort_passes` | ABORT0 in T, S1, S2 and S3, each with a channel 1 CS job queued behind | every channel 0 job aborted; every channel 1 job bit-exact | |
| `test-top-cs_stop_power` | as `test-top-stop_power`, stopped in S3 | as in the RD build | |
| `test-top-cs_submit_group` | channel 1 job submitted while lane 2 of the group holding its last pulse (lane 1) is arriving, the group's lane 3 held back until the job ends | the job runs to its end with a clean record, so the group was written early; ring, status words and counters equal to the model after lane 3 | |
| `test-top-cs_queue` | eight CS jobs of both channels, a ninth from each channel, then ABORT0 and ABORT1 | QUEUE_FULL with the queue unchanged; removed jobs' records in submission order ahead of the active one; freed slots taken by new jobs | |
| `test-top-cs_soak` | the random job-queue run of `test-top-soak` on the CS build | 278 SUBMITs, 126 accepted (70 QUEUE_FULL, 82 RECORD_FULL), 126 records with none lost or repeated (1 clean and bit-exact, 107 removed, 18 stopped), 8,192 checks | |
| `test-top-cs_abort` | ABORT0 in S1 while channel 1 streams in, then a read error in S2 of the next job | 129 reads in flight at the abort; channel 1 ring exact; READ_ERR record with the burst address; the job behind it bit-exact | at least 128 reads in flight |
| `test-top-cs_update_start`, `test-top-cs_release_raw_end`, `test-top-cs_enable_edge`, `test-top-cs_regmap`, `test-top-cs_job_end` | the meeting points above in the CS build (UPDATE around the starts of S2 and S3) | as in the RD build, `test-top-cs_job_end` included | |
| `test-top-cs_nine_records`, `test-top-cs_record_full`, `test-top-cs_submit_empty`, `test-top-cs_abort_load`, `test-top-cs_abort_queue`, `test-top-cs_copy_wait`, `test-top-cs_reset_copy` | the job-queue tests above in the CS build | as in the RD build (154, 94, 108, 472, 242, 46 and 40 checks; `test-top-cs_abort_queue` hit every aimed cycle in 7 tries) | |
| `test-top-cs_update_grant` | UPDATE of `AZ_START` one cycle before, in and one cycle after the load grant of S3, each followed at once by staging writes for another job; the tries aimed at the grant cycle run S2 on memory timing restarted from one seed | each pass on the set the cut-off rule gives, output pass equal to the model; the grant cycle hit on the second try aimed at it, after one 20 cycles early (113 checks) | |
| `test-top-cs_mode` | RD submission on the CS build, then a CS job | RD rejected with MODE_ABSENT; CS image bit-exact | |
| `test-top-cs_pass_write_error` | as `test-top-pass_write_error`, with the auxiliary buffer in S1 and the work buffer in S2 | as in the RD build (65 checks) | |
| `test-top-cs_flagged_slots` | as `test-top-flagged_slots`, the write error on one block beat of a four-pulse group | as in the RD build, DONE_SLOT_BAD 120 (39 checks) | |
| `test-top-cs_nonfinite` | as `test-top-nonfinite` | bit-exact at every pass; DONE_NONFINITE 36,864 and 6,528, as the model counts | |

Units and model:

| Target | Measure | Result | Requirement |
| --- | --- | --- | --- |
| `test-fft` | 16,384-point forward FFT against float64 | 137.3 dB | at least 120 dB |
| `test-common` | binary32 operators against the C model (1,156 corner and 250,000 random vectors per operator), FIFOs, skid buffer, RAM wrappers as arrays and as macro tiles | passed (1,255,803, 8, 11 and 11 checks) | |
| `test-axi` | `lip_axi` against a slave model with latency, backpressure and error responses | passed (32,796 checks) | |
| `test-csr` | `lip_csr` from its APB port | passed (1,765 checks) | |
| `test-seq` | `lip_seq` with stand-ins for the other units: validation, order, holds, UPDATE, release points, stops, records, reset, slot copies and loads | passed in both builds (12,007 and 9,309 checks) | |
| `test-dce` | `lip_dce` in passes A and S1 against lag-one sums computed in C | passed in both builds (20 checks each) | |
| `test-route` | `lip_route` in every pass type | passed in both builds (52 checks each) | |
| `test-fft` | forward then inverse, every size | 134.4 to 137.3 dB | at least 120 dB |
| `test-fft` | throughput, back-to-back lines of 16,384 and 2,048 points | 1 sample per cycle | 1 sample per cycle |
| `test-ct` | samples per cycle at 250-cycle read latency, passes A, B, C, D | 0.995, 1.981, 1.981, 1.982 | 1, 2, 2, 2 |
| `test-ct` | samples per cycle at 250-cycle read latency, passes S1, S2, S3, and reads in flight | 1.957, 0.996, 1.982; 251, 128, 128 | 2, 1, 2; at least 128 |
| `test-rcmc` | samples per cycle, back-to-back groups | 2.0 | 2 |
| `test-ingest` | beats taken per cycle, both channels at one sample per cycle, W ready 40 % of cycles | RD 1.000, CS 0.999 | 1 |
| `test-out` | samples per cycle into the output pass, every format | 8,192 beats in 8,205 cycles, setup after the start included | 2 |
| `test-phgen` | sincos error against libm | 0.50 ulp | within 1 ulp |
| `test-phgen` | pass C at N_r = 1,024, N_c = 512: cycles waited on geometry after the first beat, shift words included | 0 (65,536 beats in 65,536 cycles) | 0 |
| `test-phgen` | pass S2 at N_r = 1,024, Φ2 and Φ3 sinks opened 2,150 and 4,300 cycles late: cycles waited on geometry after each stream's first phasor | 0, 0, 0 | 0 |
| `test-phgen` | geometry engine cycles per bin, RD and CS build, every bin the same | 214 and 504 (860 per pass-C group of four bins) | |
| `test-phgen` | cycles waited on geometry at N_r = 256, pass C (N_c = 128) and pass S2 | 38,052 of 54,436 cycles; 15,687 per stream (0.5109 phasors per cycle) | none below 1,024 samples |
| `test-spmul` | pass S2 samples per cycle on each lane | 1.000 | 1 |
| `test-model` | float64 RD model against NumPy's own chain with its own interpolation, shifts up to 12.01 cells | relative error at most 7.9e-16 at every pass | |
| `test-model` | L-band point target with 12.01 cells of migration, NumPy chain without and with RCMC | azimuth PSLR -17.89 and -32.71 dB, ISLR -17.56 and -27.87 dB | |
| `test-model` | CS float64 image against the NumPy chain with its own phases, two scenes | 191.9 and 173.6 dB | |
| `test-top-point2k`, `test-top-cs_point2k`, `test-top-random2k` | simulation speed in the two-core `.ci/run` beside one or two layouts | 26,978, 22,015 and 23,851 cycles per second | |

The RD point and random scenes use an L-band geometry with real migration:
0.24 m wavelength, 450 km to the first cell, 7,500 m/s, a PRF of 1,000 Hz and
0.6 m cells. Point scenes carry a target near the first and one near the last
valid range cell besides the measured one. The edge and saturation scenes
raise the PRF, the centroid scenes use X band, and every top-level test
prints the largest shift of its scene. The CS scenes are squinted, with a
centroid of 0.3 PRF, or 1.45 PRF with an ambiguity number of 1.

Timing and layout (ASAP7, 3.0 ns, slow corner before placement unless a
layout is named):

Whole block at full size (`LOG2_N = 14`), each unit synthesized alone and
timed alone with its ports budgeted by `syn/pnr/constraint.sdc`, then linked
and timed whole. Both builds are from one `make synth SYNTH_JOBS=2
SYNTH_REUSE=1` on commit `f0d1359`, whose RTL is that of this tree. It
synthesized `lip_ingest` again and kept every other unit's netlist from a
run on commit `6ece66f`, because their elaboration keys were unchanged:

| Unit | RD cells | RD worst setup slack | CS cells | CS worst setup slack |
| --- | --- | --- | --- | --- |
| `lip_fft` (each of two) | 303,152 | +1,018.8 ps | 303,406 | +1,035.5 ps |
| `lip_phgen` | 230,577 | +490.8 ps | 394,625 | +276.1 ps |
| `lip_rcmc` | 371,475 | +669.1 ps | | |
| `lip_out` | 110,347 | +478.8 ps | 110,343 | +406.6 ps |
| `lip_seq` | 31,827 | +242.2 ps | 31,777 | +259.6 ps |
| `lip_ingest` | 67,302 | +999.0 ps | 86,666 | +834.4 ps |
| `lip_spmul` | 60,244 | +1,030.8 ps | 85,830 | +1,102.8 ps |
| `lip_ct` | 42,395 | +448.6 ps | 45,215 | +785.3 ps |
| `lip_dce` | 20,356 | +1,079.1 ps | 19,396 | +1,079.1 ps |
| `lip_csr` | 13,716 | +556.7 ps | 13,283 | +466.3 ps |
| `lip_axi` | 12,035 | +684.1 ps | 12,065 | +759.5 ps |
| `lip_route` | 1,381 | +991.2 ps | 1,378 | +988.6 ps |
| whole block, linked | 1,567,980 cells, 511 macros | +448.6 ps (in `lip_ct`) | 1,407,411 cells, 431 macros | +276.1 ps (in `lip_phgen`) |
| worst path into any unit from another unit or a port | | +556.7 ps (a port into `lip_csr`) | | +466.3 ps (a port into `lip_csr`) |
| worst path between two units | | +1,041.1 ps (`lip_csr` into `lip_seq`) | | +1,070.5 ps (`lip_csr` into `lip_seq`) |

Every unit of both builds met 3.0 ns alone and linked, and so did every
path between units. `lip_seq` has the least slack alone, on paths from its
staging port, which the constraints give a 900 ps input delay. Linked, that
port is driven by `lip_csr` and the same paths have over 1 ns to spare.
`lip_phgen` contains one geometry engine in each build.

The same run timed the linked block for hold at the fast corner on every
path that enters a unit from another unit, with the clock ideal as the
unit constraints assume (`syn/synth/sta_hold.tcl`, "Hold at unit
boundaries" in `doc/physical.rst`):

| Build | Worst hold slack at a unit input | Boundary endpoints | Earliest arrival at a unit input |
| --- | --- | --- | --- |
| RD | +1.1 ps (`lip_csr` into the slot RAM macro of `lip_seq`) | 52,119 | 43.5 ps |
| CS | +1.1 ps (the same path) | 26,753 | 43.5 ps |

Unit layouts (`make pnr PNR_UNIT=<unit>`, ASAP7, 3.0 ns, WC and BC corners,
ports timed from the clock pin of the unit's first flip-flop, hold repaired
to a 20 ps margin; details, the hold buffers and the units not laid out in
`doc/physical.rst`). The Build column names the build that contains the
row's RTL, "both" for a part that the two builds share unchanged:

| `PNR_UNIT` | Build | `LOG2_N` | Cells | Hold buffers | Macros | Setup WC, BC | Hold WC, BC | Router violations | Wall time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `route` | RD | (none) | 4,143 | 0 | 0 | +880.1, +1,016.9 ps | +100.2, +54.4 ps | 0 | 30 min | 4.6 GB | passed |
| `route_cs` | CS | (none) | 4,150 | 0 | 0 | +851.0, +997.6 ps | +101.9, +53.2 ps | 0 | 14 min | 4.6 GB | passed |
| `out_pack` | both | (none) | 4,293 | 0 | 0 | +529.5 ps, +856.7 ps | +86.2 ps, +50.0 ps | 0 | 31 min | 1.9 GB | passed |
| `fft_reorder` | both | 10 | 4,423 | 223 | 8 | +1,409.0 ps, +1,750.5 ps | +65.4 ps, +15.1 ps | 0 | 60 min | 2.5 GB | passed |
| `phgen_shift` | RD | 10 | 7,557 | 0 | 0 | +1,306.6 ps, +1,698.2 ps | +83.2 ps, +49.7 ps | 0 | 66 min | 2.7 GB | passed |
| `rcmc_shift` | RD | 10 | 10,752 | 0 | 0 | +1,019.7 ps, +1,088.4 ps | +83.6 ps, +48.0 ps | 0 | 89 min | 3.3 GB | passed |
| `phgen_cs_reduce` | CS | (none) | 14,863 | 13 | 0 | +1,276.4, +1,685.8 ps | +60.2, +28.1 ps | 0 | 45 min | 6.0 GB | passed |
| `out_power_range` | both | 10 | 16,752 | 58 | 8 | +499.9, +972.2 ps | +22.2, +20.6 ps | 0 | 67 min | 6.1 GB | passed |
| `axi` | both | (none) | 17,531 | 522 | 5 | +684.8, +924.4 ps | +61.0, +19.9 ps | 0 | 87 min | 6.7 GB | passed |
| `csr` | RD | 14 | 18,420 | 0 | 0 | +112.3, +622.5 ps | +82.0, +53.2 ps | 0 | 112 min | 8.0 GB | passed |
| `csr_cs` | CS | 14 | 18,156 | 0 | 0 | +49.6, +548.5 ps | +78.8, +55.5 ps | 0 | 56 min | 8.0 GB | passed |
| `out_power_lane` | both | (none) | 26,479 | 35 | 0 | +603.8, +1,382.0 ps | +48.8, +24.9 ps | 0 | 151 min, 48.5 of them held | 8.4 GB | passed |
| `dce` | RD | 10 | 27,970 | 22 | 8 | +1,365.5, +1,709.9 ps | +42.9, +12.6 ps | 0 | 103 min | 8.2 GB | passed |
| `dce_cs` | CS | 10 | 32,712 | 29 | 0 | +1,186.9, +1,694.1 ps | +46.7, +21.8 ps | 0 | 55 min | 9.3 GB | passed |
| `phgen_cs_tiles_high` | CS | (none) | 31,510 | 0 | 0 | +411.6, +1,267.4 ps | +82.0, +52.5 ps | 0 | 82 min | 7.5 GB | passed |
| `fft_stage` | both | 10 | 33,907 | 85 | 2 | +431.0, +1,030.7 ps | +59.8, +16.3 ps | 0 | 111 min | 9.2 GB | passed |
| `rcmc_sum` | RD | (none) | 30,850 | 0 | 0 | +774.3, +1,480.7 ps | +85.4, +50.3 ps | 0 | 78 min | 7.7 GB | passed |
| `phgen_geo` | both | (none) | 33,933 | 10 | 0 | +479.7, +1,681.0 ps | +34.5, +30.7 ps | 0 | 73 min | 9.0 GB | passed |
| `spmul_rd_lane` | RD | (none) | 37,706 | 41 | 0 | +432.3 ps, +1,085.4 ps | +29.6 ps, +22.9 ps | 0 | 202 min | 8.9 GB | passed |
| `phgen_cs_seed` | CS | (none) | 38,354 | 0 | 0 | +822.6, +1,462.1 ps | +46.3, +36.0 ps | 0 | 219 min | 11.2 GB | passed |
| `spmul_lane` | CS | (none) | 35,864 | 4 | 0 | +473.5 ps, +1,088.7 ps | +31.3 ps, +17.9 ps | 0 | 62 min | 9.5 GB | passed |
| `phgen_cs_tiles` | CS | (none) | 35,937 | 42 | 0 | +332.0 ps, +1,223.4 ps | +88.2 ps, +55.1 ps | 0 | 76 min | 8.6 GB | passed |
| `seq` | RD | 14 | 35,670 | 9 | 2 | +43.8 ps, +1,117.3 ps | +54.8 ps, +12.5 ps | 0 | 206 min | 9.2 GB | passed |
| `rcmc_mul` | RD | (none) | 36,084 | 0 | 0 | +370.6 ps, +1,268.8 ps | +100.0 ps, +49.5 ps | 0 | 80 min | 8.3 GB | passed |
| `ingest_chan` | RD | 10 | 38,725 | 416 | 8 | +899.0, +1,516.5 ps | +47.2, +26.4 ps | 0 | 83 min | 12.1 GB | passed |
| `ingest_cs_chan` | CS | 10 | 49,660 | 62 | 16 | +823.2, +1,506.9 ps | +32.1, +27.2 ps | 0 | 153 min, 42.4 of them held | 16.4 GB | passed |
| `ct` | RD | 10 | 54,488 | 3,971 | 40 | +818.8 ps, +1,425.6 ps | +51.7 ps, +22.3 ps | 0 | 175 min | 19.6 GB | passed |

The 522 hold buffers of `axi` all sit on
the pins of its register-file macros, whose clock arrives later than that of
the flops driving them.

Planted bugs (`make mutants`, deliberate test bugs): the table holds 55 rows
drawn over every unit, 30 from the first draw, 10 (M31 to M40) from the new
files of the CS build and the power output, 8 (M41 to M48) from the lines
that the CS build added inside older files, 8 (M49 to M56) from the lines
added after that draw, 4 (M57 to M60) from the lines that the slot RAM
and record store added to `lip_seq` and `lip_csr` and 2 (M61 and M62) from
the lines that the geometry carried with each beat added to `lip_ingest`
(the later draws by `tools/mutants.py since`), less M10, M28, M30, M35,
M46, M53 and M54, which left the table with their lines (M30 and M54 when the two multiply lanes of
`lip_spmul` became one module, see `dv/mutants/README.rst`). M15 and M48 are proved equivalent by eqy
(`make eqy-M15` and `make eqy-M48`, not part of CI), and M17 and M38 are
waived as equivalent, with the reasons in `dv/mutants/eqy/README.rst`.
Every other row is killed by its test in the `.ci/run` of commit
`c45fb7c`, M57 to M60 by `lip_seq_chk` and `lip_csr_chk` assertions and M61
and M62 by failed checks of `test-ingest`.

Formal proofs (`make formal`, details in `doc/formal.rst`): 19 proofs, each
printed with its kind. Unbounded: the FIFO (flops and RAM) and skid buffer,
the read side of the corner turn's idle rule in each build, the routing of
every AW, AR, B and R of `lip_axi` to its source with its error event, and
its W order, idle and QUIESCE rules, both with a reset in any cycle and on
queues of two bursts, the range-look
accumulator of `lip_out` (never read while a write to the word is in
flight), the completion records of `lip_seq` (no record lost or duplicated,
RECORD_FULL exactly when queue and records reach 16, nine endings in one
cycle included) and its slot copy and load interlock (no load before its
SUBMIT copy is written, the UPDATE cut-off, no RAM write during a load, the
pass start on the whole set), both with two slot rows in place of 26.
Bounded past a whole pass at the proof size: the corner turn's passes A
(depth 61, through the four-line write-combining buffer as built), B, C, D,
S1 and S2 (at N_r = 4) and S3. Bounded short of a pass or a whole job: S1 at
N_r = 8 (depth 36) and the `lip_seq` queue order (depth 16). `make
formal-faults` shows that each proof fails on one planted one-line fault
(27 rows). F01 to F21 were all caught in a run on commit `c71fa66`, whose
sequencer and accumulator harnesses are older than this tree's, and F22 to
F27, the memory-port rows, were all caught in a run with F12 and F13.

Coverage (`make coverage`, in CI, `doc/verification.rst`): with the
exclusion rows of `dv/coverage/exclusions.tsv`, `make COVERAGE=1
coverage-report` on the data of CI's instrumented simulations (every unit
test and `test-top-cov-abort_reads`) printed 4,368 of 4,368 lines, 1,761
of 1,761 branches and 99 of 99 cover points.

## Known issues

None of these is a known data corruption, lost completion record or hang
in the RTL. The parts named in the first item have no layout, so this tree
is not a release.

- Layout. Every unit and part in the layout table has a passing layout
  under the one `config.mk` and `constraint.sdc`, each in the build its
  Build column names. The CS builds of `ct` and `seq` (`ct_cs`, 47,695
  cells, and `seq_cs`, 35,477 cells) have no finished layout. `ct_cs` holds the CS passes of the corner
  turn, which the RD `ct` leaves out, and going by `ct` (19.6 GB, 175
  minutes) it needs about 20 GB for three hours with no other layout beside
  it. `seq_cs` differs from `seq` only in the job mode that its SUBMIT
  check accepts. `phgen_sincos` (78,092 cells) and `phgen_cs_lane` (94,208 cells)
  must be split below 60,000 cells before they can be laid out, and
  `out_wr` (36,354 cells) has had no complete run. The control logic of
  `lip_fft`, `lip_rcmc`, `lip_phgen` and `lip_out` around their parts is not
  laid out (see "Not laid out" in `doc/physical.rst`). `ct` passed with
  3,971 hold buffers. Nearly all of them sit on the input pins of its 40
  macros, whose clock pins the flow's clock tree reaches a median 95 to 116
  ps after the data is launched at the fast corner, against the macro
  models' 50 ps hold time. The cause is that skew, not the constraint or the
  RTL, and the 522 of `axi` have the same cause. A trial of the clock tree
  step alone with macro clusters of at most two within 30 µm (`make
  pnr-cts-trial`) cut the 3,971 to 609, but no layout has run with that
  setting (see "Hold repair in `ct`" in `doc/physical.rst`).
- Hold at unit ports. A unit layout assumes that its inputs hold for 40 ps
  plus a modelled `BUFx2` driver (about 53 ps at the fast corner) and holds
  its own outputs for 0 ps, so the layouts do not check the two sides of a
  boundary against one figure. The linked hold check of `make synth` passes
  at +1.1 ps, but with an ideal clock and without the layouts' hold buffers,
  and no assembled layout has been timed (see "Hold at unit boundaries" in
  `doc/physical.rst`). Making the two budgets equal needs every unit laid
  out again.
- The flow's memory inference limit is raised to 8,192 bits for `fft` and
  `fft_stage`, because it takes the two twiddle tables of 256 x 32 bits for
  memories, and to 65,536 bits for `phgen_sincos` and `phgen_cs_lane`, whose
  two sine tables it infers as 1,024 x 41 bits each. All of these are
  constant tables that map to logic.
- Gate-level. `make gls-top-reset` and `make gls-top-chain` run the RD
  block synthesized at `LOG2_N = 9` with the five largest datapath units
  (`lip_fft` twice, `lip_rcmc`, `lip_phgen`, `lip_out`) kept at RTL,
  because the whole netlist does not fit in memory in either simulator
  here. On the RTL of this tree `make gls-top-reset` passes (294 checks,
  commit `69f56ea`) and `make gls-top-chain` passes the `preload` job
  through every pass at 512 x 512 (22 checks, SQNR 131.71 dB, 601,425
  cycles in 1,007 s, commit `3634d08`). The five units kept at RTL pass
  their own unit tests on their own netlists, each on a tree whose RTL of
  that unit is that of this tree (`make gls-unit-fft`, 84 checks at `LOG2_N = 12`, `make
  gls-unit-rcmc`, 278,036 checks, `make gls-unit-phgen`, 249,181 checks,
  `make gls-unit-phgen-cs`, 1,155,441 checks, `make gls-unit-out`, 517
  checks). The Yosys `read_slang` front end sign-extends a part-select of a
  variable of a signed typedef inside a cast, so the RTL avoids that form
  (the wide adder of `lip_phgen_cs_seed` zero-extends by concatenation),
  see "Gate-level results" in `doc/physical.rst`.
- CI time. The two-core `.ci/run` of this tree took 69 minutes on a
  shared machine (see "CI time"). It is inside the 120-minute limit but
  misses the half-hour aim.
- Coverage. Four rows of `dv/coverage/exclusions.tsv` stand for lines that
  do run but that Verilator 5.052 counts as zero, because they return from
  a function inside a `case` arm or an `if` (`next_pass` of `lip_seq`, lines
  55 to 63, whose `default` arm returns the `PASS_NONE` that ends every job,
  and `rows_ahead` of `lip_out`, among them), so a fault in those arms shows
  only in the tests and assertions, not in the report. The other rows are
  unreachable `default` arms and constant functions run at elaboration.
  Each row names the first line of its range, and the report stops when that
  line has moved.
- Coverage in CI counts the unit tests and one instrumented top-level test
  (`test-top-abort_reads`). The other top-level tests run plain, because an
  instrumented top-level testbench runs about four times slower. With every
  top-level test instrumented (`COV_TOP_ALL=1`) the suite took 110 minutes on
  the shared machine without the 2,048 x 2,048 runs.
- Formal. The queue order proof of `lip_seq` is bounded at 16 cycles, which
  reaches the first pass of a job and the load of its second, but neither a
  full queue nor a job's later passes. A full queue meeting a job end is
  covered by the unbounded record proof and shown reached in simulation by
  `test-top-job_end`. The record and
  interlock proofs are unbounded but run with two slot rows and free RAM
  contents, so the contents of the active bank are checked in simulation
  only (by `lip_seq_chk` at every pass start). Only the RD sequencer is
  proved. The memory port proofs of `lip_axi` are unbounded, with resets in
  mid-traffic and the error event, but run on queues of two bursts with flop
  trackers, where the product has 16 AW orders and trackers of 128 and 256
  bursts on RAM. The launch-spacing rule that the
  accumulator proof of `lip_out` assumes is checked by an assertion in every
  power pass, not proved. The corner-turn proofs hold sample data at zero, so
  no proof checks that data passes through intact (simulation does).
- `test-top-cs_update_grant` reaches the grant cycle of the S3 load only
  because its tries aimed at that cycle run S2 on the same memory timing,
  restarted from one seed in the same cycle after RESUME (`timing_restart`
  of `tb_axi_mem`). The end of S2 is set by its pipeline, whose last line
  still passes its cells past the valid ones after these are written, so on
  fresh random timing the gap from the last memory response of S2 to the
  load moved from 6 to 29 cycles and eight tries missed (seed 76). Those
  tries, in both builds, therefore see one pattern of stalls and latencies,
  not a new one each. The test also aims from internal `lip_seq` signals,
  not from the ports alone.
- A pass start costs 29 cycles after its load grant, since the parameter
  set is read from the slot RAM a row per cycle. An accepted SUBMIT in the
  first cycle after reset cannot be made at the ports, because reset clears
  the staging bank. That cycle is therefore tested at unit level
  (`test-seq`), and at the ports `test-top-submit_empty` checks that such a
  SUBMIT is rejected.
- The soak tests (`test-top-soak`, `test-top-cs_soak`) send ABORT and
  UPDATE only where no job can end before the request takes effect, so that
  the record order is fixed, and never ABORT a job in its last pass or
  UPDATE a running job that is not held. ABORT in a last pass is aimed at by
  `test-top-cs_abort_passes` (S3) and `test-top-abort_output` (pass D, RD
  build only), and ABORT of a first load with jobs of
  the channel queued by `test-top-abort_queue` and `test-top-cs_abort_queue`.
  The soak tests reach few clean job ends (5 and 1), because most of their
  jobs are aborted inside the time CI allows. A version of the soak that
  also aimed at those two cases cut its clean, image-checked jobs to one in
  each build, and was not kept.
- With both digitizers streaming without pause at one sample per cycle
  (`make test-top-collect`, outside `make test`), the whole 1,024 x 1,024
  RD job takes 2.573 cycles per pixel against 2.280 with ingest idle, and
  in the CS build (`make test-top-cs_collect`) S1 takes 0.583 against
  0.504. A page-long ingest burst holds the shared W channel in front of
  the corner-turn writer. Shorter RD ingest bursts (eight beats) brought
  the RD job to 2.304 cycles per pixel on a copy of the RTL, but they change
  the number of error responses that `WRITE_ERRORS` counts for one failing
  page, and `test-top-ingest` expects the count of the page-long bursts
  that the ingest notes describe, so the change was not taken. At the sample rate of
  collection the timed 2,048 x 2,048
  jobs stay at 2.415 (RD) and 1.995 (CS) cycles per pixel, within the 2.8
  required.
- SUBMIT does not check that the channel's ring holds the whole segment
  (2^`LOG2_SLOTS` at least N_p). `doc/interface.rst` makes this a rule for
  firmware, and no test runs a job on a shorter ring.
- `make test-top-large` (a 16,384 x 512 job after a 1,024 x 512 one) runs
  outside `make test` because it is too long for CI. It passes bit-exact
  at every pass of both jobs (34 checks) and took 3,588 s on the shared
  machine, on commit `b7c61ef`. Both
  size tests change the size along range only, with 512 pulses, because the
  scene's aperture needs N_p of at least 512 and 16,384 x 16,384 would take
  hours.
- Simulation speed. About 94 % of a top-level cycle is the verilated RTL and
  its checkers, so the testbench offers little more to gain. Removing the
  checkers' whole-array sampling gave 4 to 5 % more cycles per wall second.
- `test-top-abort_reads` sees exactly 128 reads in flight at the abort in
  pass B and `test-top-cs_abort` 129 in S1, so the corner turn meets the
  requirement with a margin of at most one read.
- The CS write error tests put errors only on group writes that are made in
  one part. Where a pending job's last pulse allows an early write, the
  number of error responses depends on the split, which the specification
  leaves free.
- The CS range window table has N_r entries in frequency order, and the test
  scenes set it to a Taylor window over the chirp band. The scaling widens
  the band by up to 1/D, so the window edges cut a little of it.
- At the top level the power formats run with the looks 1 x 1, 8 x 1,
  1 x 8, 3 x 5 and 8 x 8 on one scene size. Every other look count is
  covered at unit level (`test-out`).
- `test-top-stop_power` reaches a stop that meets a sample on its way into
  the power path through ABORT0 and read error responses. In the RD build
  none of the ten write error stops in runs on seven seeds met one, so
  the flush after a write error is checked only where no sample meets it.
- Each ingest channel carries the ring geometry (about 90 bits) with every
  beat of its skid buffer, with each header and with each pulse or group,
  which costs about 370 flip-flops per RD channel and 590 per CS channel.
  Carrying `LOG2_SLOTS` in place of the decoded slot mask would save about
  75 per channel.
- Size: `lip_rcmc` keeps its window buffers in flip-flops (about 52,000),
  `lip_fft` keeps its short delay lines and twiddle ROMs in logic, and the CS
  build's geometry engine is about 120,000 cells. `lip_out` is
  about 110,000 cells with the power path.
- Planted bugs: M56 is killed by a white-box assertion of the clear rule in
  `lip_rcmc_chk`, because the fault is otherwise equivalent after reset.
- Per-block write tracking in `lip_ct_chk` runs only where `LOG2_N` is 9 or
  less (the unit test). At the top level only the untracked corner-turn
  assertions run.
