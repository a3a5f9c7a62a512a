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
`design.rst` (units, pass control and streams), one note per unit,
`physical.rst` and `design_review.rst`. The C register header is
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
  with MODE_ABSENT.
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
  mode for the CS aux buffer) and at least 128 reads in flight in every pass,
  and in-place passes B and C.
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

`make ci` first builds the two top-level testbenches and runs lint, then
runs test, elab, mutants and formal in one make, so that `-j` packs them onto
the cores. The 2,048 x 2,048 runs and `test-top-sizes` set the wall time, and
because their testbenches already exist they are the first jobs of the
second make. `JOBS` is the `-j` of each Verilator
C++ build. With `-k` every check runs to its verdict even after one has
failed.

Every unit test is split into a build step (`build-<unit>`) and a run step
(`test-<unit>`). Unit binaries are compiled at `UNIT_OPT` (`-O0`, `-O1`
for `lip_fft`), because for runs of a few seconds the compile time
dominates. The top-level testbench stays at `-O2`.
A change of the simulation flags, such as `COVERAGE=1`, rebuilds every
binary.

| Target | What it does |
| --- | --- |
| `make ci` | lint, test, elab, mutants and formal, the checks of CI |
| `make lint` | Verilator `-Wall` and slang on the RD and CS builds, waivers in `syn/lint_waivers.vlt` with reasons |
| `make test` | every unit test (`test-<unit>`, in both builds where the unit has a `BUILD` parameter), the model checks (`test-model`) and the top-level tests (`test-top-<name>`, the `test-top-cs_*` tests on a second testbench build with `BUILD = 1`) |
| `make elab` | Yosys with `read_slang` finds no latch, loop, undriven or multiply driven net, in both builds |
| `make mutants` | the planted-bug table `dv/mutants/mutants.tsv`, each row on a copy against its test (`make mutant-M07` for one row). A row whose unit test does not build is reported as such, never as killed |
| `make test-top-large` | a 16,384-point job after a 1,024-point one, compared at every pass, outside `make test` (`LARGE_LOG2=13` for 8,192 points) |
| `make synth`, `make synth-rd`, `make synth-cs` | both builds or one at full size, each unit synthesized alone and in parallel, timed alone and linked with OpenSTA at 3.0 ns, slow corner |
| `make synth-fft`, `make synth-ctl`, `make synth-phgen`, `make synth-phgen-cs`, `make synth-ctrcmc`, `make synth-ct-cs` | one unit alone at reduced size |
| `make pnr PNR_UNIT=<unit>` | one unit through the OpenROAD flow from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc` |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of `doc/verification.rst`, merged from the data of a `COVERAGE=1` build (`make COVERAGE=1 coverage` runs `make test` instrumented first), with the exclusions in `dv/coverage/exclusions.tsv`; fails under 90 % or on a cover point never hit. Not part of CI (see the known issues) |
| `make formal` | every SymbiYosys proof, one line each with its kind (unbounded, or bounded with its depth) and CPU time; `make formal-ct` and `make formal-ct-cs` run the corner-turn proofs of one build |

Tools: Verilator 5.052, Yosys with slang, slang, SymbiYosys, eqy, Icarus,
OpenROAD-flow-scripts with ASAP7, gcc, Python 3 with NumPy and mpmath.

## Measured results

Every figure below was printed by the make target named beside it, on the
tree this README describes. The simulations ran on an eight-core machine
shared with other builds, so the simulation speeds are low.

RD build, top level:

| Target | Measure | Result | Requirement |
| --- | --- | --- | --- |
| `test-top-point2k` | SQNR of the SLC against the float64 model, 2,048 x 2,048 point targets, -35 dB Taylor windows, RCMC shifts up to 18.31 cells in the Doppler band and 24.08 cells over all bins | 133.63 dB | at least 110 dB |
| `test-top-random2k` | SQNR, 2,048 x 2,048 random scene, shifts up to 24.08 cells | 130.89 dB | at least 110 dB |
| `test-top-point2k` | peak position, range and azimuth | 512.0167 and 600.0000, equal to float64 | within 0.02 cell |
| `test-top-point2k` | PSLR, range and azimuth | -29.698 and -33.075 dB, equal to float64 | within 0.05 dB, at most -16 dB |
| `test-top-point2k` | ISLR, range and azimuth | -27.118 and -28.087 dB, equal to float64 | within 0.05 dB, at most -13 dB |
| `test-top-rate` | cycles per pixel, whole RD job on the scene of `test-top-point2k` (same run), read latency 100 to 250 | 2.389 | at most 2.8 |
| `test-top-point2k` | every pass of the timed job against the bit-true model, A and B from copies of the work buffer that the memory model takes at the first read of passes B and C | bit-exact at A, B, C and D | |
| `test-top-chain` | 1,024 x 1,024 point targets through the stream ports, shifts up to 24.05 cells, every pass compared | bit-exact at R, A, W, B, C, D; SQNR 135.38 dB | |
| `test-top-preload` | 512 x 512 random scene, every pass compared | bit-exact; SQNR 131.71 dB | |
| `test-top-edge` | 512 x 512 random scene, shifts up to 54.07 cells, taps off the line start on 289 output cells and off its end on 11,036 | bit-exact at every pass | |
| `test-top-centroid-high` | 512 x 512 point targets through the stream ports, centroid 1.47 PRF (ambiguity 1). At the hold after pass A the firmware model sums the block's DCE results, takes the centroid from their phase with the scene's ambiguity number and sets it by UPDATE with its `AZ_START` | DCE sums equal to the model; estimate 1.47008 PRF, the same words as the model's estimate from its own sums; bit-exact at every pass; target where `AZ_START` puts it, equal to float64; SQNR 134.63 dB | |
| `test-top-centroid-low` | the same with centroid -1.47 PRF (ambiguity -1) | estimate -1.47008 PRF; bit-exact at every pass; SQNR 134.40 dB | |
| `test-top-saturate` | 512 x 512 random scene, shifts up to 96.13 cells, 95 lines saturated | bit-exact at every pass; DONE_STATUS.SHIFT_SAT set as in the model | |
| `test-top-power3x5` | 512 x 512 random scene, power binary32 with 3 x 5 looks and a scale of 1/15, every pass compared | bit-exact, 117 rows of 59 pixels, nothing written outside them | |
| `test-top-power8x8` | 512 x 512 random scene, power uint16 with 8 x 8 looks, every pass compared | bit-exact, 309 of 1,628 pixels saturated, OUT_SAT set | |
| `test-top-power1x1` | 512 x 512 random scene, a power binary32 job and then a power uint16 job on the same segment with 1 x 1 looks, `AZ_START` 411 and 475 of 512 so that both trim windows wrap, every pass of both jobs compared | bit-exact, 352 rows of 296 pixels, 30,079 saturated in uint16 | |
| `test-top-power8x1` | the same with 8 x 1 looks | bit-exact, 44 rows of 296 pixels, 3,619 saturated in uint16 | |
| `test-top-power1x8` | the same with 1 x 8 looks | bit-exact, 352 rows of 37 pixels, 3,145 saturated in uint16 | |
| `test-top-update_pass` | 512 x 512 random scene: UPDATE and RESUME in one CMD write at the hold after pass B, an UPDATE of the centroid and `AZ_START` inside pass C, then SUBMIT and ABORT0 in one CMD write | bit-exact at every pass, with the second set in pass C and the third from pass D; the job just submitted removed with an ABORTED record | |
| `test-top-stats` | ingest counters, mean and power sums and rings of both channels after gaps, duplicates, resyncs, overflow, short, long and empty pulses, stalls, W backpressure, disable and reset | every counter and ring word equal to the C ingest model | |
| `test-top-sizes` | 1,024 x 512 job, then `CH0_CFG` changed by its rule and a 4,096 x 512 job | bit-exact at every pass of both jobs | |
| `test-top-large` | 1,024 x 512 job, then a 16,384 x 512 job | bit-exact at every pass of both jobs; 23.4 million cycles in 50 minutes | |
| `test-top-read_error` | channel 1 job after a read error stopped the channel 0 job | bit-exact at every pass | |
| `test-top-abort_reads` | reads outstanding (AR minus last R beats) when ABORT0 lands in pass B while channel 1 ingests | 128; the channel 1 job bit-exact at every pass | at least 128 |
| top tests | reads in flight at most, 2,048 x 2,048 runs | 229 | at least 128 |

CS build, top level:

| Target | Measure | Result | Requirement |
| --- | --- | --- | --- |
| `test-top-cs_point2k` | SQNR of the CS SLC against the float64 model, 2,048 x 2,048 squinted point targets (centroid 0.3 PRF), -35 dB Taylor windows | 133.32 dB | at least 110 dB |
| `test-top-cs_random2k` | SQNR, 2,048 x 2,048 random scene | 131.73 dB | at least 110 dB |
| `test-top-cs_point2k` | peak position, range and azimuth | 512.0010 and 770.0009, equal to float64 | within 0.02 cell |
| `test-top-cs_point2k` | PSLR, range and azimuth | -31.019 and -33.612 dB, equal to float64 | within 0.05 dB, at most -16 dB |
| `test-top-cs_point2k` | ISLR, range and azimuth | -24.359 and -28.224 dB, equal to float64 | within 0.05 dB, at most -13 dB |
| `test-top-cs_point2k` | cycles per pixel, whole CS job, read latency 100 to 250 (T, S1, S2, S3) | 1.991 (0.001, 0.502, 1.002, 0.485) | at most 2.8 |
| `test-top-cs_random2k` | cycles per pixel, whole CS job | 1.991 | at most 2.8 |
| `test-top-cs_chain` | 1,024 x 1,024 squinted point targets through the stream ports, every pass compared | bit-exact at T, S1 (aux buffer and Doppler centroid sums), S2 and S3; SQNR 135.51 dB | |
| `test-top-cs_preload` | 512 x 512 random scene, centroid 1.45 PRF, every pass compared | bit-exact | |
| `test-top-cs_update` | 512 x 512 CS job (scene centroid 2,900 Hz, 1.45 PRF) held after S1; firmware estimates the centroid from the job's Doppler centroid results with ambiguity number 1 and gives it to UPDATE, and the model makes the same estimate from its own sums | estimate 2,906.4 Hz; bit-exact at T, S1, S2 and S3; SQNR 133.72 dB | |
| `test-top-cs_ingest` | both channels into CS rings with gaps, duplicates, stalls, a short and a long pulse, P0 of 5,942 and an overflow inside a four-pulse block | rings, status words and every counter equal to the model | |
| `test-top-cs_write_error` | SLVERR on one ring block beat, one status beat and one cell pair over three groups of channel 1, while a 256 x 256 channel 0 CS job runs | channel 1 ring, status words and counters equal to the model (5 write errors, WRERR1 only); channel 0 job bit-exact; the channel 1 job that reads the segment counts the 20 flagged slots | |
| `test-top-cs_reset` | block and memory reset during S1, then QUIESCE and a block reset during S2 (60 and 33 reads in flight when the pass was reached), each with channel 1 inside a pulse group | APB access and stream beat taken in the first cycle; open group lost and counters cleared as in the model; channel 1 ring exact before and after it resumes; the channel 0 job after each reset bit-exact | |
| `test-top-cs_disable` | channel 1 disabled in four places inside pulse groups (lanes 1 and 3 cut mid-pulse, lane 0 cut after its header, between pulses), then a gap fill and a resynchronization to counts past the ring | ring, status words and counters equal to the model after each step; channel 0 CS job beside it bit-exact | |
| `test-top-cs_abort_passes` | ABORT0 in T, S1, S2 and S3, each with a channel 1 CS job queued behind | every channel 0 job aborted; every channel 1 job bit-exact | |
| `test-top-cs_submit_group` | channel 1 job submitted while lane 2 of the group holding its last pulse (lane 1) is arriving, the group's lane 3 held back until the job ends | the job runs to its end with a clean record, so the group was written early; ring, status words and counters equal to the model after lane 3 | |
| `test-top-cs_queue` | eight CS jobs of both channels, a ninth from each channel, then ABORT0 and ABORT1 | QUEUE_FULL with the queue unchanged; removed jobs' records in submission order ahead of the active one; freed slots taken by new jobs | |
| `test-top-cs_abort` | ABORT0 in S1 while channel 1 streams in, then a read error in S2 of the next job | 128 reads in flight at the abort; channel 1 ring exact; READ_ERR record with the burst address; the job behind it bit-exact | at least 128 reads in flight |
| `test-top-cs_mode` | RD submission on the CS build, then a CS job | RD rejected with MODE_ABSENT; CS image bit-exact | |

Units and model:

| Target | Measure | Result | Requirement |
| --- | --- | --- | --- |
| `test-fft` | 16,384-point forward FFT against float64 | 137.3 dB | at least 120 dB |
| `test-fft` | forward then inverse, every size | 134.4 to 137.3 dB | at least 120 dB |
| `test-fft` | throughput, back-to-back lines of 16,384 and 2,048 points | 1 sample per cycle | 1 sample per cycle |
| `test-ct` | samples per cycle at 250-cycle read latency, passes A, B, C, D | 0.995, 1.981, 1.981, 1.982 | 1, 2, 2, 2 |
| `test-ct` | samples per cycle at 250-cycle read latency, passes S1, S2, S3, and reads in flight | 1.957, 0.996, 1.982; 251, 128, 128 | 2, 1, 2; at least 128 |
| `test-rcmc` | samples per cycle, back-to-back groups | 2.0 | 2 |
| `test-ingest` | beats taken per cycle, both channels at one sample per cycle, W ready 40 % of cycles | RD 1.000, CS 0.999 | 1 |
| `test-out` | samples per cycle into the output pass, every format | 8,192 beats in 8,205 cycles, setup after the start included | 2 |
| `test-phgen` | sincos error against libm | 0.50 ulp | within 1 ulp |
| `test-phgen` | pass C at N_r = 1,024, N_c = 512: cycles waited for a shift word | 0 | |
| `test-phgen` | pass S2 phasors per cycle on each phase, N_r = 256 | 1.0000 | 1 |
| `test-spmul` | pass S2 samples per cycle on each lane | 1.000 | 1 |
| `test-model` | float64 RD model against NumPy's own chain with its own interpolation, shifts up to 12.01 cells | relative error at most 7.9e-16 at every pass | |
| `test-model` | L-band point target with 12.01 cells of migration, NumPy chain without and with RCMC | azimuth PSLR -17.89 and -32.71 dB, ISLR -17.56 and -27.87 dB | |
| `test-model` | CS float64 image against the NumPy chain with its own phases, two scenes | 191.9 and 173.6 dB | |
| top tests | simulation speed | 17,000 to 29,000 cycles per second (CS 2,048 x 2,048 runs about 14,000) | |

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
timed alone with its ports budgeted by `syn/pnr/constraint.sdc`
(`make synth-rd`, `make synth-cs`):

| Unit | RD cells | RD worst setup slack | CS cells | CS worst setup slack |
| --- | --- | --- | --- | --- |
| `lip_fft` (each of two) | 303,343 | +1,065.8 ps | 303,013 | +1,058.2 ps |
| `lip_phgen` | 316,317 | +351.7 ps | 960,715 | +92.4 ps |
| `lip_rcmc` | 371,339 | +756.8 ps | | |
| `lip_spmul` | 60,167 | +1,029.0 ps | 111,501 | +1,027.4 ps |
| `lip_out` | 110,030 | +552.9 ps | 109,823 | +408.2 ps |
| `lip_ingest` | 64,878 | +1,026.8 ps | 82,516 | +873.2 ps |
| `lip_seq` | 72,279 | +341.6 ps | 72,219 | +330.7 ps |
| `lip_ct` | 42,395 | +448.6 ps | 45,215 | +785.3 ps |
| `lip_dce` | 20,337 | +1,094.8 ps | 19,396 | +1,079.1 ps |
| `lip_csr` | 12,493 | +533.8 ps | 12,292 | +512.1 ps |
| `lip_axi` | 11,778 | +746.5 ps | 11,782 | +738.2 ps |
| `lip_route` | 1,381 | +991.2 ps | 1,377 | +989.8 ps |
| whole block, linked | 1,690,101 cells, 509 macros | +351.7 ps | 2,032,883 cells, 429 macros | +92.4 ps |
| worst path into any unit from another unit or a port | | +533.8 ps (ports into `lip_csr`) | | +512.1 ps (ports into `lip_csr`) |

The linked block times every path between units, and the worst path into
each unit is printed unit by unit. Yosys took 11 minutes for the RD build and
38 for the CS build with three or four units at a time, and OpenSTA about 20
minutes on each linked netlist. The first full-size run found `lip_out` at -199.9 ps, a power sum register
driving the scale multiplier's whole partial-product array. The sums are now
registered once more before the multiply, and the figures above are from
after that change.

Three RTL changes came after these runs, and a full-size `make synth-rd` or
`make synth-cs` has not been run since. The CS build no longer carries the
pass R, A, W and C logic of `lip_phgen` and `lip_spmul`, which it never ran,
`lip_rcmc` clears its pipeline from registered controls, and the CS geometry
engine registers its shifts by log2(N_r) ahead of the subtracts that used
them in the same cycle. The CS rows of `lip_phgen`, `lip_spmul` and the
linked block above are therefore from before those changes. The whole CS
`lip_phgen` at `LOG2_N = 10`, run by hand through the unit scripts of
`make synth` between the first and the third change, had 645,894 cells
(960,183 before the first) and missed 3.0 ns by 69.8 ps on that shift and
subtract stage. One geometry engine alone (`make synth-phgen-cs`) went from
+4.6 ps to +164.9 ps with the third change (118,918 and 119,297 cells). `make pnr PNR_UNIT=csr` routed `lip_csr` with 0 router
violations, +132.0 ps worst setup and +26.9 ps worst hold slack over both
corners (see the known issues for the register map it used).

Mutants: the table holds 46 rows (deliberate test bugs) drawn over every
unit, 30 from the first draw, 9 from the new files of the CS build and the
power output, and 8 from the lines that the CS build added inside the older
files of `lip_ct`, `lip_route`, `lip_seq` and `lip_dce`
(`tools/mutants.py since`), less M28 and M35, which left the table (see
`dv/mutants/README.rst`). M15 and M48 are proved equivalent by eqy
(`make eqy-M15` and `make eqy-M48`, not part of CI), and M17 and M38 are
waived as equivalent, with the reasons in `dv/mutants/eqy/README.rst`. In the
last `make mutants` run (inside `.ci/run` on six cores) every other row but
M27 was caught by its test. M27 was still running when that run was stopped
(see the known issues), and alone it is now killed (`make mutant-M27`).

## Known issues

- `make test-top-large` (a 16,384 x 512 job after a 1,024 x 512 one) runs
  outside `make test` because it is too long for CI. It passes bit-exact
  at every pass of both jobs and took 50 minutes on the shared machine. Both
  size tests change the size along range only, with 512 pulses, because the
  scene's aperture needs N_p of at least 512 and 16,384 x 16,384 would take
  hours.
- `make pnr` has completed one unit, `lip_csr`, with 0 router violations and
  no negative setup or hold slack at either corner (+132.0 ps setup and
  +56.7 ps hold at WC, +26.9 ps hold at BC), in 142 minutes. That run used
  the register map with 16 geometry words and no auxiliary base, so the
  current `lip_csr` (32 words and the auxiliary base) has not been laid out
  to the end. A run of `make pnr PNR_UNIT=csr` on it (20,711 cells) passed
  global routing with +32.8 ps setup and +31.0 ps hold slack and was stopped
  in the second iteration of detailed routing (5,210 violations after the
  first) after 151 minutes, to free the machine for the CI measurements.
  No other unit has a layout, and the gate-level run of a top-level test on a
  synthesized netlist has not been done (only `make gls-csr`).
- `make coverage` is not in CI. An instrumented build of the top-level
  testbench did not finish compiling within 40 minutes on the shared machine
  (one `-Os` file of Verilator's slow code alone), instrumented unit builds
  took about twice as long as plain ones, and CI is already over its
  two-core aim without coverage. Its figures come from the unit tests alone,
  run on the coverage branch before the RTL clean-up was merged (the phgen
  compressor move and the geometry engine split came later): 4,318 of 4,321
  lines (99.9 %) and 1,763 of 1,766 branches (99.8 %), with 55 of the 57
  cover points hit. The two top-level cover points (an abort with 128 reads
  in flight, and the other channel's job completing after it) and the lines
  of `lip_top.sv` need the top-level tests, which have not run instrumented,
  so `make coverage` on unit data fails on those points. Three holes are
  open: the geometry engine's divide step with a saturated quotient, an
  infinity or NaN through the inverse FFT scaling, and one `else` branch of
  `lip_ingest_slot`.
- In `make formal` the corner-turn proofs of pass A (40 cycles) and passes S1
  and S2 (36 cycles) are bounded short of a whole pass to fit the CI budget
  (A ends at cycle 59 at the proof sizes), so the check that every block is
  written by the end of those passes is not reached. Passes B, C, D and S3
  are bounded just past a whole pass. No corner-turn property is proved
  unbounded, because PDR did not converge on them. `lip_seq` and `lip_axi`
  have no formal proof.
- CI time misses both aims, and no run on eight free cores was made. On the
  final tree, `.ci/run` on six cores (`taskset -c 2-7`, while a two-core run
  used the other two) finished every check but one planted bug within 45
  minutes: lint, both testbench builds, all top-level tests (the four
  2,048 x 2,048 runs first, done after 13 minutes), elab, 45 of the 46
  mutant rows, every unit test and `make formal`. The last row, M27 (an
  extra generate loop in the phgen compressor tree), was still running its
  unit test after 22 minutes, because the mutant makes Verilator evaluate
  multiply driven logic very slowly and the test goes on through every case
  after its first failures; it was stopped there, so that run has no
  end-to-end time. The phgen unit test now ends after 1,000 failed checks,
  and `make mutant-M27` then kills M27 in under a minute. The two-core run (`taskset -c 0,1`) of the same tree had
  finished lint, elab, both testbench builds and all top-level tests after
  49 minutes, with the unit tests, the 46 mutant rows and `make formal`
  still to run, when it was stopped for lack of time. By
  the six-core run, the mutant rows alone take about two hours of one core,
  so two cores need about two hours in all, over the 100 minutes aimed at
  and at CI's limit of 120. An earlier two-core run, before the long runs
  were started first and before the corner-turn and phgen unit tests ended
  on a hung pass, had done 34 of 39 rows and none of the long runs after 81
  minutes. The mutant rows are the cost to cut next (each rebuilds its unit
  test in both builds at `-O0`, and a killed row still runs its whole test).
  One failure of that run, `test-top-cs_abort` (the output handshake check
  of `lip_spmul` fired after a stop in the CS build), was fixed afterwards;
  the check had been paused by logic the CS build no longer contains, and
  the fixed test passes (`make test-top-cs_abort`, 44 passed, 0 failed).
- `test-top-abort_reads` and `test-top-cs_abort` see exactly 128 reads in
  flight at the abort, so the corner turn meets the requirement with no
  margin in passes B and S1.
- `test-top-stats` disables a channel only between packets, so in the RD
  build a pulse cut by ENABLE falling is not compared with the model at the
  top level (`test-top-cs_disable` does this in the CS build).
- The interface specification now says when a `CHn_CTRL.ENABLE` write
  applies to the stream (from the second cycle after its access phase), but
  no test sends a packet exactly at that boundary. The ingest tests leave 32
  cycles between an ENABLE write and the next packet.
- The CS write error tests put errors only on group writes that are made in
  one part. Where a pending job's last pulse allows an early write, the
  number of error responses depends on the split, which the specification
  leaves free.
- The CS range window table has N_r entries in frequency order, and the test
  scenes set it to a Taylor window over the chirp band. The scaling widens
  the band by up to 1/D, so the window edges cut a little of it.
- At the top level the power formats run with the looks 1 x 1, 8 x 1,
  1 x 8, 3 x 5 and 8 x 8 on one scene size. Every other look count is
  covered at unit level (`test-out`). The power path's ready margin of 12
  blocks and the rule that a line is at least 256 beats long, which keeps the
  range-look accumulator reads and writes apart, are argued by reasoning and
  checked by assertions, not proved.
- The meeting points of the interface specification that need two requests
  in one cycle (UPDATE at a pass start, SUBMIT or ABORT in the cycle a job
  ends, a CHn_RELEASE write as a raw pass completes) are not aimed at by any
  top-level test. The order of the commands within one CMD write is checked
  by `test-top-update_pass`.
- Size: `lip_rcmc` keeps its window buffers in flip-flops (about 52,000),
  `lip_fft` keeps its short delay lines and twiddle ROMs in logic, and the CS
  build's three geometry engines are about 119,000 cells each. `lip_out` grew
  to about 110,000 cells with the power path.
- Planted bugs: M28 left the table because its line was rewritten, and no
  new draw was made for the lines that replaced it. M27 was last run alone
  (`make mutant-M27`, killed), not inside a whole `make mutants` run.
- Logic written twice that could become one piece: the memory helpers in
  `dv/model/lip_cs.c` and `dv/model/lip_model.c`, and the two corner-turn
  formal harnesses.
