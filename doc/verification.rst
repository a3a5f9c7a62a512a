Verification plan
=================

We verify the block with unit testbenches for the units that are hardest to
reach from the ports and with one top-level testbench that runs in both
builds. Every testbench is self-checking SystemVerilog. Expected values come
from the C reference model over DPI (its bit-true binary32 path and its
float64 path), from the C ingest model, or from a small reference written in
the testbench from the specification, never from the RTL. The checkers in
``rtl/*/*_chk.sv`` are bound into the units in every simulation, so their
concurrent assertions run in every test. All runs use fixed seeds, random
initial state (``+verilator+rand+reset+2``), backpressure on every port and
random memory latency.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Make target
     - Device under test
     - Expected values from
   * - ``test-common``
     - binary32 operators, FIFOs, skid buffers, RAM wrappers (behavioural and
       macro tiling)
     - C model of the operators, plain arrays
   * - ``test-axi``
     - ``lip_axi`` against a slave model with latency, backpressure and error
       responses
     - payload and ordering rules of the testbench
   * - ``test-csr``
     - ``lip_csr`` from its APB port
     - register table typed in from the interface specification
   * - ``test-seq``
     - ``lip_seq`` with stand-ins for the units and ingest
     - queue and release-point rules of the testbench
   * - ``test-ingest``
     - ``lip_ingest``, both channels, against AXI write slaves
     - SystemVerilog ingest model
   * - ``test-ct``
     - ``lip_ct`` with a datapath stand-in, every pass type
     - memory images computed in the testbench
   * - ``test-fft``
     - ``lip_fft``, 256 to 16,384 points
     - C model, bit-exact, and its float64 path for SQNR
   * - ``test-phgen``
     - ``lip_phgen``, sincos, geometry engine, passes R and C (RD) and S2 (CS)
     - C reference of the phase path
   * - ``test-spmul``
     - ``lip_spmul``, both builds
     - C model of the multiplies
   * - ``test-rcmc``
     - ``lip_rcmc``
     - C model of the interpolation
   * - ``test-dce``
     - ``lip_dce``, pass A and pass S1
     - lag-one sums computed in C
   * - ``test-out``
     - ``lip_out``, every format and look count
     - C reference of the output formats
   * - ``test-route``
     - ``lip_route``, every pass type
     - lane and order rules of the testbench
   * - ``test-top-*``
     - ``lip_top`` with memory, digitizer and firmware models
     - C model at every pass boundary (step flag), float64 path for SQNR and
       image measures

Features and tests
------------------

The table maps the features of the requirements and of the interface
specification to the tests that exercise them. Unit tests are named by their
make target and top-level tests by ``test-top-<name>``.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - Range-Doppler chain, passes R, A, W, B, C, D, bit-exact at each boundary
     - ``chain``, ``preload``, ``point2k``, ``random2k``, ``test-ct``,
       ``test-route``
   * - Chirp-scaling chain, passes T, S1, S2, S3
     - ``cs_chain``, ``cs_preload``, ``cs_point2k``, ``cs_random2k``,
       ``test-phgen``, ``test-spmul``
   * - SQNR, peak position, PSLR, ISLR and cycles per pixel
     - ``point2k``, ``rate``, ``random2k``, ``cs_point2k``, ``cs_random2k``,
       ``test-fft``
   * - FFT sizes 256 to 16,384, both directions, back-to-back lines
     - ``test-fft``, ``sizes``, ``large`` (outside ``make test``)
   * - Reference chirp, replica and windows
     - ``test-phgen``, ``chain``, ``cs_chain``
   * - RCMC shifts, taps off the line ends, saturation
     - ``test-rcmc``, ``edge``, ``saturate``
   * - Doppler centroid with an ambiguity number, UPDATE after the hold
     - ``test-phgen``, ``centroid-high``, ``centroid-low``, ``cs_update``
   * - Doppler centroid correlation
     - ``test-dce``, ``chain``, ``cs_chain``
   * - Ingest framing, gaps, duplicates, resynchronization, short and long
       pulses, overflow, statistics, counts across the 32-bit wrap
     - ``test-ingest``, ``ingest``, ``stats``, ``cs_ingest``
   * - Job queue, validation, release point, holds and STEP
     - ``test-seq``, ``queue``, ``regs``
   * - ABORT and error containment
     - ``test-seq``, ``abort_reads``, ``read_error``, ``cs_abort``,
       ``test-axi``, ``test-out``
   * - Output formats, trims, strides, 1 to 8 looks per axis
     - ``test-out``, ``power3x5``, ``power8x8``
   * - Registers, interrupts, QUIESCE
     - ``test-csr``, ``regs``, ``reset``
   * - Reset under traffic and an access in the first cycle after it
     - ``reset``, and the reset cases of ``test-common``, ``test-csr``,
       ``test-seq``, ``test-ingest``, ``test-ct``, ``test-fft``,
       ``test-rcmc``, ``test-dce`` and ``test-out``
   * - Mode absent in the build
     - ``cs_mode``, ``test-seq``

Simulation speed
----------------

A 2,048 x 2,048 job runs for about eleven million cycles, so the cost of one
top-level cycle sets the time of the acceptance runs. Almost all of it is the
verilated RTL with its bound checkers. In a profile of the first seven million
cycles of ``point2k``, the memory, digitizer and APB models, their DPI calls,
the firmware tasks and Verilator's scheduler together took about 6 % of the
run, and no testbench function took more than 0.6 %. The largest single item
outside the RTL logic was the sampling for concurrent assertions, at about
10 %.

Verilator keeps a sampled copy of every variable that a concurrent assertion
reads and refreshes it in every time step, which is twice a clock cycle here.
An assertion that indexes an array therefore copies the whole array, even when
the index is selected in a separate ``assign``, because Verilator folds the
assign into the property. In the checkers we select the element into a signal
marked ``/* verilator public_flat_rd */`` and assert on that signal, as
``a_order`` in ``lip_fifo_chk`` and ``a_wcb_refill`` and ``a_wcb_drain`` in
``lip_ct_chk`` do. The ingest beat FIFOs alone used to copy 16 KB per time
step this way, and the sampled state of the RD testbench went from about
36 KB to about 5 KB. Over the first 1.5 million cycles of ``point2k`` and
``cs_point2k``, each run beside the earlier build on a heavily loaded machine,
this gave 4 to 5 % more cycles per second of wall time and 8 % more per second
of CPU time.

Plain builds of the top-level testbench compile Verilator's slow code (model
construction and the first settle) at ``-O0`` and the per-cycle code at
``-O2``. ``COVERAGE=1`` builds keep the common simulation flags.

Cover points
------------

The cover points are ``cover property`` statements in bound modules under
``dv/coverage/``. They are compiled only into builds made with
``COVERAGE=1``, so the RTL and the normal test builds are unchanged. A point
counts when any simulation of the suite hits it, in either build, and the
points of a unit with two instances (two ingest channels, two FFTs) count
over both. ``make coverage`` prints every point with its hit count and the
testbenches that hit it.

.. list-table::
   :header-rows: 1

   * - Corner case
     - Cover points
     - Hit by
   * - Pulse-count gaps and stalls mid-pulse
     - ``ingest_header_gap``, ``ingest_gap_filled``,
       ``ingest_stall_in_pulse``, ``ingest_backpressure_in_pulse``
     - ``test-ingest``
   * - Duplicates, resynchronization, short and long pulses, overflow
     - ``ingest_header_duplicate``, ``ingest_header_resync``,
       ``ingest_short_pulse``, ``ingest_long_pulse``, ``ingest_overflow_drop``
     - ``test-ingest``
   * - Interpolation window off either line end, saturated shift
     - ``rcmc_window_off_start``, ``rcmc_window_off_end``,
       ``rcmc_shift_saturated``
     - ``test-rcmc``
   * - Centroid within 0.05 PRF of +PRF/2 or -PRF/2 with a nonzero ambiguity
       number
     - ``phgen_centroid_high_ambiguous``, ``phgen_centroid_low_ambiguous``
     - ``test-phgen``
   * - A 16,384-point line after a 1,024-point one
     - ``fft_16k_after_1k``
     - ``test-fft``
   * - ABORT with 128 reads in flight while the other channel has a job
       queued, and that job then ends normally
     - ``top_abort_128_reads``, ``top_abort_other_job_done``
     - written for ``test-top-abort_reads`` and ``test-top-cs_abort``, not
       yet measured
   * - Stop with 128 reads in flight, ABORT with the other channel queued
     - ``ct_stop_128``, ``ct_reads_128``, ``seq_abort_other_queued``
     - ``test-ct``, ``test-seq``
   * - AXI error response contained in its job
     - ``axi_read_error``, ``axi_write_error``, ``axi_ingest_write_error``,
       ``seq_error_in_pass``, ``seq_error_next_job``
     - ``test-axi``, ``test-seq``
   * - Queue full
     - ``seq_queue_full``, ``seq_submit_queue_full``
     - ``test-seq``
   * - Reset in mid-traffic
     - ``ingest_reset_in_pulse``, ``ingest_discard_to_last``,
       ``ct_reset_with_reads``, ``seq_reset_in_pass``, ``fft_reset_busy``
     - ``test-ingest``, ``test-ct``, ``test-seq``, ``test-fft``
   * - Shadow switch at a pass boundary (UPDATE of the active job during a
       pass, in a hold, and in the cycle of a pass start)
     - ``seq_update_in_pass``, ``seq_update_in_hold``,
       ``seq_update_at_start``, ``seq_hold_after_raw``
     - ``test-seq``
   * - Every power look count on both axes, both power formats
     - ``out_range_looks_1`` to ``out_range_looks_8``,
       ``out_azimuth_looks_1`` to ``out_azimuth_looks_8``, ``out_power_fp32``,
       ``out_power_u16``
     - ``test-out``
   * - ABORT and stop of a running pass
     - ``seq_abort_in_pass``, ``seq_abort_removes_queued``,
       ``fft_flush_busy``
     - ``test-seq``, ``test-fft``

Code coverage
-------------

Line and branch coverage is taken from Verilator (``--coverage-line`` and
``--coverage-user``) over the whole suite in both builds. It is measured in
two steps:

.. code-block:: sh

   make COVERAGE=1 test
   make coverage

The first step builds every simulation with coverage and leaves one data file
per simulation in ``build/coverage``. ``make coverage`` merges them with
``verilator_coverage``, keeps the sources under ``rtl/``, applies
``dv/coverage/exclusions.tsv`` and prints line and branch coverage per unit
and in total. It fails if either total is under 90 %, if any cover point was
never hit, if an exclusion matches nothing, or if there is no data. The
uncovered lines and branches are listed in ``build/coverage/holes.txt``. The
report never removes data files, so the build directory must be cleaned
before a new measurement.

Verilator keeps separate counters for every instance and every parameter set
of a module, for example the RD and CS versions of ``lip_ct_emit``. We count a
source line or branch as covered when any of them ran it, so the report
merges the counters by source position before it converts them to lcov form.
A branch here is one of several coverage points on one source line, as
``verilator_coverage --write-info`` reports them.

Exclusions are kept for code that no stimulus can reach, each with its reason:

* the bound checkers and the simulation models of the PDK macros, as whole
  files;
* ``default`` arms of state registers whose other arms name every state that
  a transition can produce, and the default arm of the staging write decode;
* constant functions that size the multiplier trees, which run at
  elaboration only;
* the FFT branch for a pass whose first sample also ends its line, which
  needs a line shorter than 256 points;
* three functions whose counters Verilator 5.052 leaves at zero although
  they run, which happens to a function that returns from inside a ``case``
  arm or an ``if``.

The logic of the other build is not excluded, because the suite runs both
builds.

Results
-------

The figures below were printed by ``make coverage`` after every unit test ran
with ``COVERAGE=1`` in both builds. The top-level tests have not yet run with
coverage, so ``lip_top`` has no figures, the two top-level cover points are
unmeasured, and ``make coverage`` on this data fails on them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``axi``
     - 84 of 84 (100.0 %)
     - 58 of 58 (100.0 %)
   * - ``common``
     - 183 of 183 (100.0 %)
     - 136 of 136 (100.0 %)
   * - ``csr``
     - 262 of 262 (100.0 %)
     - 52 of 52 (100.0 %)
   * - ``ct``
     - 561 of 561 (100.0 %)
     - 231 of 231 (100.0 %)
   * - ``dce``
     - 250 of 250 (100.0 %)
     - 99 of 99 (100.0 %)
   * - ``fft``
     - 198 of 198 (100.0 %)
     - 129 of 130 (99.2 %)
   * - ``ingest``
     - 774 of 774 (100.0 %)
     - 350 of 351 (99.7 %)
   * - ``out``
     - 305 of 305 (100.0 %)
     - 151 of 151 (100.0 %)
   * - ``phgen``
     - 742 of 745 (99.6 %)
     - 232 of 233 (99.6 %)
   * - ``rcmc``
     - 223 of 223 (100.0 %)
     - 91 of 91 (100.0 %)
   * - ``route``
     - 228 of 228 (100.0 %)
     - 14 of 14 (100.0 %)
   * - ``seq``
     - 382 of 382 (100.0 %)
     - 150 of 150 (100.0 %)
   * - ``spmul``
     - 126 of 126 (100.0 %)
     - 70 of 70 (100.0 %)
   * - Total
     - 4,318 of 4,321 (99.9 %)
     - 1,763 of 1,766 (99.8 %)

The lines and branches still open are the divide step of the CS geometry
engine whose quotient saturates to all ones (``lip_phgen_cs_geo``), a
non-finite sample through the inverse FFT scale (``lip_fft_reorder``) and one
branch of the RD slot writer (``lip_ingest_slot``).
