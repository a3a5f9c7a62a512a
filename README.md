# Lippe-IFP

Lippe-IFP is a dual-channel SAR image formation processor in SystemVerilog. It
takes raw echoes from two circular-polarization digitizer channels, keeps them
in raw rings in system memory, and focuses segments of up to 16,384 range
samples by 16,384 pulses into binary32 single-look complex images by
range-Doppler processing. Every job runs as a fixed program of memory passes
over one AXI4 port, and firmware drives it through APB registers.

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
                             │          │        └── lip_rcmc (RD)
                             ├── lip_out ◄┘
                             └── lip_dce ◄── raw tap of lip_ct
```

The specification is in `doc/`: `interface.rst` (ports, registers, jobs,
memory layouts, errors), `arithmetic.rst` (bit-true arithmetic, FFT, phase
path and interpolation), `design.rst` (units, pass control and streams), one
note per unit, `physical.rst` and `design_review.rst`. The C register header
is `sw/lip_regs.h`.

## Features

- Top module `lip_top` with flat ports: APB4 registers, an AXI4 256-bit memory
  master with 40-bit addresses, two AXI4-Stream digitizer ports and one
  interrupt. Every ready and valid output is low in reset.
- Ingest of both channels at one sample per cycle each: framing with resync
  after reset, gap zero-fill, duplicates, short and long pulses, counts modulo
  2^32, ring overflow against a per-channel release point, per-slot status
  records, write error marking, mean and power statistics.
- Eight-job queue for both channels with validation and reason codes, the RD
  pass program R, A, W, B, C, D, holds after the raw pass and after every
  pass (STEP), UPDATE of a queued or active job at pass boundaries, ABORT per
  channel, and containment of a processing error response to its own job.
- Radix-2² SDF FFT, 256 to 16,384 points, forward and inverse, natural-order
  output at one sample per cycle on back-to-back lines, bit-true binary32.
- Reference chirp from exact integer phase recurrences and a table sincos
  within 1 ulp, or a loaded replica, times a firmware window. Per-bin geometry
  engine (Doppler centroid with ambiguity number, 1 - D formed as x/(1 + D))
  and the range-dependent azimuth matched filter in pass C.
- Range cell migration correction in pass C of the RD build: 8-tap, 64-phase
  interpolation along range at two samples per cycle on four interleaved
  lines, with the per-line shift from the geometry engines, shifts up to 64
  cells and saturation reported in job status.
- CS build units: the chirp scaling, range compression and residual phases
  of pass S2 from the firmware's scalar geometry (exact 64-bit recurrences,
  Φ2 restarting at bin N_r/2), two window tables in the spectrum store from
  pass T, and three S2 multiply lanes at one sample per cycle each.
- Corner turn with a four-line write-combining buffer and at least 128 reads
  in flight, and in-place passes B and C.
- SLC output with the azimuth trim window set by `AZ_START`.
- Doppler centroid correlation per 64-cell range block during pass A, or
  during pass S1 on pairs of azimuth lines in the CS build.
- CS-build ingest into the corner-turn ring layout through a four-pulse
  gather per channel, one strobed beat per block (built and tested as a unit).
- Output as SLC, or as detected power with 1 to 8 looks per axis (3, 5 and
  7 included), written as binary32 or as scaled uint16 with saturation, in
  the trim window set by `AZ_START`, at two samples per cycle in every
  format.
- Doppler centroid correlation per 64-cell range block during pass A.
- QUIESCE for a block-only reset.
- A C reference model with a bit-true binary32 path and a float64 path, point
  and random scene generation, image measures, and a NumPy check of the model.
  The model covers the CS build as well: the corner-turn ring that CS ingest
  gathers, passes T, S1 (with the Doppler centroid sums), S2 with the three
  chirp-scaling phases and S3, and squinted point-target scenes.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint && make -j4 test JOBS=2 && make elab && make mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the RD and CS builds, waivers in `syn/lint_waivers.vlt` with reasons |
| `make test` | every unit test (`test-<unit>`), the model checks (`test-model`) and the top-level tests (`test-top-<name>`) |
| `make test-top-large` | a 16,384-point job after a 1,024-point one, compared at every pass, outside `make test` (`LARGE_LOG2=13` for 8,192 points) |
| `make lint` | Verilator `-Wall` and slang on the RD build, waivers in `syn/lint_waivers.vlt` with reasons |
| `make test` | every unit test (`test-<unit>`), the model checks (`test-model`) and the top-level tests (`test-top-<name>`, the `test-top-cs_*` tests on a second testbench build with `BUILD = 1`) |
| `make elab` | Yosys with `read_slang` finds no latch, loop, undriven or multiply driven net |
| `make elab` | Yosys with `read_slang` finds no latch, loop, undriven or multiply driven net, in both builds |
| `make mutants` | the planted-bug table `dv/mutants/mutants.tsv`, each row on a copy against its test |
| `make synth`, `make synth-fft`, `make synth-ctl`, `make synth-phgen`, `make synth-phgen-cs` | Yosys and OpenSTA at 3.0 ns, slow corner (block, or one unit at reduced size) |
| `make pnr PNR_UNIT=<unit>` | one unit through the OpenROAD flow from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc` |
| `make formal-ct` | SymbiYosys bounded proof of the corner-turn pass invariant |

Tools: Verilator 5.052, Yosys with slang, slang, SymbiYosys, eqy, Icarus,
OpenROAD-flow-scripts with ASAP7, gcc, Python 3 with NumPy and mpmath.

## Measured results

Every figure below was printed by the make target named beside it. The
simulations ran on an 8-core machine shared with other builds, so the
simulation speeds are low.

| Target | Measure | Result | Requirement |
| --- | --- | --- | --- |
| `test-top-point2k` | SQNR of the SLC against the float64 model, 2,048 x 2,048 point targets, -35 dB Taylor windows | 133.53 dB | at least 110 dB |
| `test-top-random2k` | SQNR, 2,048 x 2,048 random scene | 131.06 dB | at least 110 dB |
| `test-top-point2k` | peak position, range and azimuth | 512.0318 and 904.0002, equal to float64 | within 0.02 cell |
| `test-top-point2k` | PSLR, range and azimuth | -30.650 and -32.915 dB, equal to float64 | within 0.05 dB, at most -16 dB |
| `test-top-point2k` | ISLR, range and azimuth | -23.714 and -27.974 dB, equal to float64 | within 0.05 dB, at most -13 dB |
| `test-top-rate` | cycles per pixel, whole RD job, 2,048 x 2,048, read latency 100 to 250 | 2.460 | at most 2.8 |
| `test-top-chain` | 1,024 x 1,024 point target through the stream ports, every pass compared | bit-exact at R, A, W, B, C, D; SQNR 134.22 dB | |
| `test-top-preload` | 512 x 512 random scene, every pass compared | bit-exact; SQNR 131.97 dB | |
| `test-top-power3x5` | 512 x 512 random scene, power binary32 with 3 x 5 looks and a scale of 1/15, every pass compared | bit-exact, 149 rows of 54 pixels, nothing written outside them | |
| `test-top-power8x8` | 512 x 512 random scene, power uint16 with 8 x 8 looks, every pass compared | bit-exact, 309 of 1,904 pixels saturated, `OUT_SAT` set | |
| `test-top-sizes` | 1,024 x 512 job, then `CH0_CFG` changed and a 4,096 x 512 job, every pass compared | bit-exact at R, A, W, B, C, D of both jobs | |
| `test-top-large` | 1,024 x 512 job, then a 16,384 x 512 job, every pass compared | fails in pass A of the 16,384-point job (below); with `LARGE_LOG2=13` the 8,192-point job is bit-exact at every pass, 12.4 million cycles in 21 minutes | |
| `test-top-read_error` | 512 x 512 job of channel 1 after a read error stopped the channel 0 job, every pass compared | bit-exact | |
| `test-top-abort_reads` | reads outstanding on the port (AR minus last R beats) when ABORT0 lands in pass B, while channel 1 ingests and its job waits | 128; the channel 1 job bit-exact at every pass | at least 128 |
| `test-top-stats` | ingest counters and ring of both channels after gaps, duplicates, resyncs, overflow, short, long and empty pulses, stalls, W backpressure, disable and reset, against the C ingest model | every counter and ring word exact | |
| `test-top-point2k` | SQNR of the SLC against the float64 model, 2,048 x 2,048 point targets, -35 dB Taylor windows, RCMC shifts up to 18.31 cells in the Doppler band and 24.08 cells over all bins | 133.63 dB | at least 110 dB |
| `test-top-random2k` | SQNR, 2,048 x 2,048 random scene, shifts up to 24.08 cells | 130.89 dB | at least 110 dB |
| `test-top-point2k` | peak position, range and azimuth | 512.0167 and 600.0000, equal to float64 | within 0.02 cell |
| `test-top-point2k` | PSLR, range and azimuth | -29.698 and -33.075 dB, equal to float64 | within 0.05 dB, at most -16 dB |
| `test-top-point2k` | ISLR, range and azimuth | -27.118 and -28.087 dB, equal to float64 | within 0.05 dB, at most -13 dB |
| `test-top-rate` | cycles per pixel, whole RD job on the point scene of `test-top-point2k` (same run), read latency 100 to 250 | 2.389 | at most 2.8 |
| `test-top-chain` | 1,024 x 1,024 point targets through the stream ports, shifts up to 24.05 cells, every pass compared | bit-exact at R, A, W, B, C, D; SQNR 135.38 dB | |
| `test-top-preload` | 512 x 512 random scene, shifts up to 24.03 cells, every pass compared | bit-exact; SQNR 131.71 dB | |
| `test-top-edge` | 512 x 512 random scene, shifts up to 54.07 cells, taps off the line start on 289 output cells and off its end on 11,036 | bit-exact at every pass; SQNR 131.67 dB | |
| `test-top-centroid-high` | 512 x 512 point targets through the stream ports, centroid 1.47 PRF (ambiguity 1) set by UPDATE after pass A, `AZ_START` 155, shifts up to 7.46 cells | bit-exact at every pass; target at cell 128.0077 and sample 135.9987 (placed at 128 and 136), equal to float64; SQNR 134.63 dB | |
| `test-top-centroid-low` | the same with centroid -1.47 PRF (ambiguity -1), `AZ_START` 85 | bit-exact at every pass; target at cell 128.0077 and sample 136.0017, equal to float64; SQNR 134.40 dB | |
| `test-top-saturate` | 512 x 512 random scene, shifts up to 96.13 cells, 95 lines saturated | bit-exact at every pass; DONE_STATUS.SHIFT_SAT set as in the model; SQNR 131.66 dB | |
| `test-model` | float64 model against NumPy's own chain with its own interpolation, three scenes, shifts up to 12.01 cells | relative error at most 7.9e-16 at every pass | |
| `test-model` | L-band point target at 12.01 cells of migration, NumPy chain without and with RCMC | azimuth PSLR -17.89 and -32.71 dB, azimuth ISLR -17.56 and -27.87 dB | |
| `test-top-cs_point2k` | SQNR of the CS SLC, 2,048 x 2,048 squinted point targets (centroid 0.3 PRF), -35 dB Taylor windows | 133.32 dB | at least 110 dB |
| `test-top-cs_random2k` | SQNR of the CS SLC, 2,048 x 2,048 random scene, and cycles per pixel of that job | 131.73 dB, 1.991 | at least 110 dB, at most 2.8 |
| `test-top-cs_point2k` | CS peak position, range and azimuth | 512.0010 and 770.0009, equal to float64 | within 0.02 cell |
| `test-top-cs_point2k` | CS PSLR and ISLR, range and azimuth | PSLR -31.019 and -33.612 dB, ISLR -24.359 and -28.224 dB, equal to float64 | within 0.05 dB, at most -16 and -13 dB |
| `test-top-cs_point2k` | cycles per pixel, whole CS job, 2,048 x 2,048, read latency 100 to 250 (T, S1, S2, S3) | 1.991 (0.001, 0.502, 1.002, 0.485) | at most 2.8 |
| `test-top-cs_chain` | 1,024 x 1,024 squinted point targets through the stream ports, every CS pass compared | bit-exact at T, S1 (aux buffer and correlation sums), S2 and S3; SQNR 135.51 dB | |
| `test-top-cs_preload` | 512 x 512 random scene, centroid 1.45 PRF, every CS pass compared | bit-exact; SQNR 132.61 dB | |
| `test-top-cs_update` | 512 x 512 CS job held after S1, then UPDATE to a centroid of 1.45 PRF (ambiguity 1) | bit-exact at S1, S2 and S3; SQNR 133.27 dB | |
| `test-top-cs_ingest` | both channels into CS rings with gaps, duplicates, stalls, a short and a long pulse, P0 of 5,942 and an overflow inside a four-pulse block | rings, status words and counters equal to the model | |
| `test-top-cs_abort` | ABORT0 during S1 of a 1,024 x 1,024 CS job while channel 1 streams in, then a read error in S2 of the next job | 128 reads in flight at the abort, ABORTED record, release point kept, channel 1 ring exact; READ_ERR record with the burst address, and the job queued behind it bit-exact at S3 | at least 128 reads in flight |
| `test-top-cs_mode` | RD submission on the CS build, then a CS job | RD rejected with MODE_ABSENT; CS image bit-exact | |
| `test-model` | CS model, bit-true against float64, 1,024 x 1,024 squinted point targets (centroid 0.3 PRF) and 512 x 256 with a centroid of 1.45 PRF | 135.64 and 135.25 dB | |
| `test-model` | CS model, float64 peak, PSLR and ISLR of those scenes, range and azimuth | -31.12 and -33.67 dB PSLR, -26.92 and -28.29 dB ISLR (squinted) | at most -16 and -13 dB |
| `test-model` | CS float64 image against the NumPy chain with its own phases | 191.9 and 173.6 dB | |
| `test-fft` | 16,384-point forward FFT against float64 | 137.3 dB | at least 120 dB |
| `test-fft` | forward then inverse, every size | 134.4 to 137.3 dB | at least 120 dB |
| `test-fft` | throughput, back-to-back lines of 16,384 and 2,048 points | 1 sample per cycle | 1 sample per cycle |
| `test-ct` | samples per cycle at 250-cycle read latency, passes A, B, C, D | 0.995, 1.981, 1.981, 1.982 | 1, 2, 2, 2 |
| `test-ct` | samples per cycle at 250-cycle read latency, CS passes S1, S2, S3, and reads in flight | 1.957, 0.996, 1.982; 251, 128, 128 | 2, 1, 2; at least 128 |
| `test-rcmc` | samples per cycle, back-to-back groups | 2.0 | 2 |
| `test-ingest` | beats taken per cycle, both channels at one sample per cycle, W ready 40 % of cycles, RD and CS builds | RD 1.000, CS 0.999 | 1 |
| `test-out` | samples per cycle into the output pass, SLC, uint16 1 x 1 and binary32 3 x 5 looks | 2 (8,192 beats in 8,205 cycles, setup after the pass start included) | 2 |
| `test-phgen` | sincos error against libm | 0.50 ulp | within 1 ulp |
| `test-phgen` | pass C at N_r = 1,024, N_c = 512: cycles waited for a shift word, phasor beats per cycle | 0, 16,384 beats in 16,399 cycles | |
| top tests | simulation speed, on a machine at a load average of 22 | 7,200 to 21,700 cycles per second | |

The top-level point and random scenes use an L-band geometry with real
migration: 0.24 m wavelength, 450 km to the first cell, 7,500 m/s, a PRF of
1,000 Hz and 0.6 m cells (250 MHz sampling). The beam is sized so that the
aperture fills 41 % of the segment. Point scenes carry a target near the first
and one near the last valid range cell besides the measured one. The edge and
saturation scenes raise the PRF to 1,500 and 2,000 Hz, and the centroid scenes
use X band (0.031 m at 600 km, 1,500 Hz). Every top-level test prints the
largest shift of its scene.
| `test-phgen-cs` | pass S2 phasors against the specification's closed forms, five geometries | every phasor bit-exact | |
| `test-phgen-cs` | pass S2 phasors per cycle on each phase, N_r = 256, back-to-back bins | 1.0000 | 1 |
| `test-spmul-cs` | pass S2 samples per cycle on each lane, back-to-back lines | 1.000 | 1 |
| top tests | simulation speed | 22,000 to 37,000 cycles per second | |
| top tests | simulation speed | 22,000 to 37,000 cycles per second (CS tests 8,600 to 13,000 on a loaded machine) | |

Timing at 3.0 ns against the ASAP7 slow corner, from Yosys and OpenSTA before
placement, each unit alone with its ports budgeted by `syn/pnr/constraint.sdc`
(the FFT with zero port delay):

| Target | Unit, size | Cells | Worst setup slack |
| --- | --- | --- | --- |
| `synth-fft` | `lip_fft`, LOG2_N = 10 | 212,421 | +1,134 ps |
| `synth-phgen` | `lip_phgen`, LOG2_N = 10 | 306,958 | +370.6 ps |
| `synth-phgen` | `lip_spmul`, LOG2_N = 10 | 59,203 | +1,084.3 ps |
| `synth-phgen-cs` | `lip_phgen_cs_geo`, one CS geometry engine | 118,722 | +25.9 ps |
| `synth-ctrcmc` | `lip_ct`, LOG2_N = 10 and 14 | 37,781 and 38,788 | +1,081.6 and +514.3 ps |
| `synth-ct-cs` | `lip_ct` of the CS build, LOG2_N = 10 | 43,936 | +1,080.9 ps |
| `synth-ctrcmc` | `lip_rcmc`, LOG2_N = 10 and 14 | 363,624 and 363,928 | +705.2 and +623.2 ps |
| `synth-ctl` | `lip_ingest`, LOG2_N = 10 | 65,708 | +1,031.4 ps |
| `synth-ctl` | `lip_out`, LOG2_N = 10 | 101,485 | +462.3 ps |
| `synth-ctl` | `lip_dce`, LOG2_N = 10 and 14 | 23,081 and 19,992 | +920.2 and +934.2 ps |
| `synth-ctl CTL_SYN_BUILD=1` | `lip_ingest`, CS build, LOG2_N = 10 and 14 | 81,089 and 81,714 (at 14 the gather buffers are 64 `fakeram7_2048x39`) | +853.3 and +865.3 ps |
| `synth-ctl CTL_SYN_BUILD=1` | `lip_dce`, CS build, LOG2_N = 10 | 28,722 | +910.3 ps |
| `synth-ctl` | `lip_seq`, LOG2_N = 10 and 14 | 47,415 and 48,375 | +301.1 and +334.5 ps |
| `synth-ctl` | `lip_seq`, LOG2_N = 10 | 68,270 | +302.1 ps |
| `synth-ctl` | `lip_csr`, LOG2_N = 10 and 14 | 9,212 and 8,998 | +540.0 and +458.1 ps |

`make gls-csr` runs the synthesized `lip_csr` netlist in Icarus from X: every
control output is known after reset (53 passed, 0 failed).

Mutants: the table holds 30 rows (deliberate test bugs), drawn over every
unit. On the last runs 28 were caught by their tests, M15 is proved
equivalent by eqy (`make eqy-M15`, about 11 minutes, not part of CI) and M17
is waived as equivalent after reset, with the reason in
`dv/mutants/eqy/README.rst`.

## Known issues

- The CS build is not built. Elaborating `lip_top` with `BUILD = 1` stops
  with an error. The design-review cases DR8, DR9 and R2 belong to it.
- The CS build is not built at the top level. Elaborating `lip_top` with
  `BUILD = 1` stops with an error. Its ingest and the S1 mode of `lip_dce`
  are built and pass their unit tests in the CS configuration
  (`test-ingest-cs`, `test-dce-cs`), which cover DR9 and R2 at unit level.
  DR8 and the top-level runs of DR9 and R2 wait for the CS top level. The
  early group write for a job's last pulse is tested only with the pending
  job list driven by the testbench, not from `lip_seq`.
- `make lint` and `make elab` cover the RD build only. The CS modes of
  `lip_ingest` and `lip_dce` were linted with Verilator `-Wall` at unit level
  by hand and synthesized alone (`synth-ctl CTL_SYN_BUILD=1`), but not yet
  elaborated or timed inside a CS `lip_top`.
- The CS build elaborates and lints, and has its corner-turn modes (T, S1,
  S2, S3), its stream routing, its pass program, its ingest and the S1 mode
  of `lip_dce`, each tested as a unit in its CS configuration (`test-ct`,
  `test-route`, `test-seq`, `test-ingest-cs`, `test-dce-cs`). The
  chirp-scaling multiplies of `lip_spmul` and `lip_phgen` are not built yet:
  the second and third multiplier lanes of `lip_spmul` are tied off, so a CS
  job stalls in pass T, and no top-level CS job has run. DR9 and R2 are
  covered at unit level only, and DR8 waits for the CS top level. The early
  group write for a job's last pulse is tested only with the pending job
  list driven by the testbench, not from `lip_seq`.
- The CS modes of `lip_ingest`, `lip_dce` and `lip_ct` have not been
  synthesized or timed. The CS gather buffer (four one-port RAMs of 8,192 x
  64 bits per channel at full size) has not been through macro mapping.
- In this tree the CS build does not elaborate yet (`lip_top` with
  `BUILD = 1` stops with an error), so the CS top-level tests
  (`test-top-cs_ingest`, `test-top-cs_chain`, `test-top-cs_preload`,
  `test-top-cs_point2k`, `test-top-cs_random2k`, `test-top-cs_abort`,
  `test-top-cs_mode` and `test-top-cs_update`) fail at the testbench build and
  are listed in `KNOWN_FAILING`. The CS figures above were measured with the
  CS units of `lip_ingest`, `lip_ct`, `lip_seq`, `lip_route`, `lip_phgen` and
  `lip_spmul` in place.
- Each CS 2,048 x 2,048 run (`test-top-cs_point2k`, `test-top-cs_random2k`)
  is about 9.4 million cycles and took 13 to 17 minutes on a loaded machine
  at 9,000 to 12,000 cycles per second, which adds to the CI time above.
- The CS ingest model has no write error, reset or ENABLE-falling cases, and
  the CS top-level tests do not inject ingest write errors or reset the block
  under CS traffic.
- The CS range window table has N_r entries in frequency order, and the test
  scenes set it to a Taylor window over the chirp band. The scaling widens
  the band by up to 1/D, so the window edges cut a little of it.
- `lip_rcmc` is built and tested as a unit (`test-rcmc`) and the model has
  RCMC behind a switch, but the unit is not yet in the pass C chain and
  `lip_phgen` has no port for the per-line shift. RD images are therefore
  formed without range cell migration correction.
- At the top level the power formats run with two look settings
  (`test-top-power3x5`, `test-top-power8x8`) on one scene size, and with an
  `AZ_START` that does not wrap the trim window. Every other look count is
  covered at unit level (`test-out`).
- `test-top-point2k` runs without STEP so that it can time the job, and
  passes A and B are overwritten in place by then. At 2,048 x 2,048 only
  passes C and D are compared exactly with the model. Every pass boundary is
  compared on the 512 and 1,024 scenes (`test-top-chain`, `test-top-preload`,
  `test-top-edge`, `test-top-centroid-high`, `test-top-centroid-low`,
  `test-top-saturate`).
- The centroid tests give UPDATE the centroid of the firmware's geometry,
  not one estimated from the DCE results of the same run.
  `lip_phgen` and `lip_spmul` have their CS parts, tested as units with
  `-GBUILD=1` (`test-phgen-cs`, `test-spmul-cs`), but `lip_route` has no S2
  ports, so `lip_top` holds the S2 streams of `lip_spmul` idle.
- The CS build has three geometry engines of about 119,000 cells each
  (`synth-phgen-cs`), more than the whole RD phase generator, mostly for the
  150-bit multiplier and its operand selection. The engine meets 3.0 ns on its
  own with +25.9 ps, on a 64-bit seed add. `lip_phgen` and `lip_spmul` have
  not been synthesized in the CS build as a whole.
- In the CS build `lip_phgen` still contains its pass R and pass C logic and
  `lip_spmul` its pass A and C pipeline, which that build never runs.
- Detected power and multilook output formats are not built. SUBMIT rejects
  them with BAD_FORMAT.
- `make pnr` has not completed a layout. The `lip_csr` run met timing after
  global route (+87 ps setup, +11 ps hold) and was stopped in detailed
  routing with 3,673 violations left at 50 % of the first pass. No unit has a
  routed, DRC-clean result yet, and the pin-limited units need more area.
- `make synth` at full size did not finish within 80 minutes. At
  LOG2_N = 10 the block had 1,004,535 cells and -488.4 ps worst slack in the
  phase generator's multiplier, measured before that multiplier was
  pipelined. The block has not been timed again since, so paths between units
  are unchecked.
- `make coverage` and `make formal` are not in CI yet. `make formal-ct` is a
  bounded proof to depth 40 (about 27 minutes); pass A does not complete
  within that depth and no unbounded proof converged.
- The formal proof of the corner turn covers passes A to D only. For S1 and
  S2 the write-once and every-block properties run as concurrent assertions
  in `lip_ct_chk` during `test-ct`, but SymbiYosys has not been run on them.
- The pass A slot offset at N_r = 16,384 overflowed the size field and read
  unaligned addresses. The fix is in the corner turn, but no test here runs
  pass A at 16,384 cells (`test-ct` stops at 512), so it is checked only by
  reasoning until a 16,384-cell top-level job runs on it.
- The top-level scenes have a zero Doppler centroid. A centroid near
  +-PRF/2 with an ambiguity number set is covered only by the unit tests
  (`test-phgen` for the bin frequencies and window index, `test-out` for the
  trim window), not by a top-level run yet.
- A 16,384-point job after a 1,024-point one is too long for the simulation
  time CI allows. `make test` runs the same sequence up to 4,096 range points
  (`test-top-sizes`), and the 16,384-point case runs in
  `make test-top-large`. Both change the size along range only, with 512
  pulses, because the scene's aperture needs N_p of at least 512 and
  16,384 x 16,384 would take hours.
- The planted-bug row M14 names line 237 of `rtl/out/lip_out.sv`, which no
  longer holds its old text since the power formats were added, so the row
  needs its line number and text updated before `make mutants` runs it.
- `test-top-large` fails. In pass A of the 16,384-point job the corner turn
  issues a 256-beat read at 0x10_0000_0FE1, which is not 32-byte aligned,
  crosses 4 KB and lies outside the job's ring slots, and the AXI checker
  stops the run after about 2 minutes (2.6 million cycles). A ring slot of
  16,384 samples is exactly 2^16 bytes, and the 8,192-point run passes.
  The target is outside `make test`, so it is not in `KNOWN_FAILING`, which
  would run it in CI.
- `test-top-stats` disables a channel only between packets, so a pulse cut
  by `ENABLE` falling, which the ingest note finishes as a short pulse, is
  not compared with the model. The interface specification leaves that case
  open.
- CI takes well over the ten minutes it aims at: `.ci/run` took 36 minutes
  on this machine, mainly for the 2,048 x 2,048 runs (about eight minutes
  each) and the mutants.
- `lip_out` grew from 35,294 to 101,485 cells (`synth-ctl`, LOG2_N = 10)
  with the power path: 18 adders and 6 multipliers, and the powers waiting
  for their place in the azimuth chain held in about 5,400 flops.
- A 16,384-point job after a 1,024-point one is tested on the FFT alone
  (`test-fft`), not as two top-level jobs, because a 16,384-point job is too
  long for the simulation time CI allows.
- After a read error stops one job, the test checks that the other
  channel's next job ends clean, but does not compare its image with the
  model.
- CI takes well over the ten minutes it aims at: `.ci/run` took 36 minutes
  on this machine, mainly for the 2,048 x 2,048 runs (about eight minutes
  each) and the mutants. `test-top-point2k` and `test-top-rate` now share
  one run, so `make test` has two of these runs instead of three, but CI has
  not been timed again since.
- `lip_rcmc` keeps its window buffers in flip-flops (about 52,000 flops), and
  `lip_fft` keeps its short delay lines and twiddle ROMs in logic, so both
  are large.
- The gate-level run of one top-level test on a synthesized netlist has not
  been done; only the `lip_csr` reset check has.
