Verification plan
=================

We verify the block with a testbench for each unit and with one top-level
testbench that is built for both builds. Every testbench is self-checking SystemVerilog. Expected values come
from the C reference model over DPI (its bit-true binary32 path and its
float64 path), from the C ingest model, or from a small reference written in
the testbench from the specification, never from the RTL. The checkers in
``rtl/*/*_chk.sv`` are bound into the units in every simulation, so their
concurrent assertions run in every test. All runs use fixed seeds and
random initial state (``+verilator+rand+reset+2``). Tests drive random
backpressure and random memory latency, and the unit cases that measure a
peak rate run without backpressure, as their tables say.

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
   * - ``test-model``
     - the C reference model itself, its bit-true and float64 paths in both
       builds and the scene generator
     - worked examples of the specification, and NumPy's own float64 chains
       with their own interpolation and phases
   * - ``test-top-*``
     - ``lip_top`` with memory, digitizer and firmware models
     - C model at every pass boundary (step flag), float64 path for SQNR and
       image measures

Every unit testbench closes with a line of the form ``N passed, N failed``
and has a cycle watchdog at about four times the cycles of its plain run, so
a hung run ends as a failed check. ``+watchdog=N`` sets another limit, and
the slow options raise it with the length of the run. ``+stop_on_fail`` ends
the run at the first failed check. The checks are the same as in the plain
run, and the planted-bug rows use it so that a killed row costs only the
cycles up to its first failure.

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
   * - Pass rates while both digitizers collect, or stream without pause
     - ``point2k``, ``rate``, ``cs_point2k``, ``collect`` and ``cs_collect``
       (outside ``make test``)
   * - FFT sizes 256 to 16,384, both directions, back-to-back lines
     - ``test-fft``, ``sizes``, ``large`` (outside ``make test``)
   * - C reference model against NumPy's float64 chains, worked examples of
       the specification, scene generation
     - ``test-model``
   * - Reference chirp generated from the geometry words and the window
       table (REPLICA 0)
     - ``test-phgen``, ``chain_generated``
   * - Loaded replica, and the windows of both builds
     - ``test-phgen``, ``chain``, ``preload``, ``cs_chain``
   * - RCMC shifts, taps off the line ends, saturation
     - ``test-rcmc``, ``edge``, ``saturate``
   * - Doppler centroid with an ambiguity number, UPDATE after the hold
     - ``test-phgen``, ``centroid-high``, ``centroid-low``, ``cs_update``
   * - Doppler centroid correlation
     - ``test-dce``, ``chain``, ``cs_chain``
   * - Ingest framing, gaps, duplicates, resynchronization, short and long
       pulses, overflow, statistics, counts across the 32-bit wrap
     - ``test-ingest``, ``ingest``, ``stats``, ``cs_ingest``
   * - Channel enable and disable at packet edges and inside pulses or
       pulse groups, early CS group writes
     - ``test-ingest``, ``enable_edge``, ``cs_enable_edge``,
       ``disable_pulse``, ``cs_disable``, ``cs_submit_group``
   * - Ring geometry written while a cut pulse is finished, ENABLE written 0
       and 1 while the channel's input is stalled
     - ``cut_geometry``, ``cs_cut_geometry``, ``enable_toggle``,
       ``cs_enable_toggle``, ``cut_random``, ``cs_cut_random``
   * - Job queue, validation, release point, holds and STEP
     - ``test-seq``, ``queue``, ``cs_queue``, ``regs``, ``release_raw_end``,
       ``cs_release_raw_end``, ``job_end``, ``cs_job_end``, ``soak``,
       ``cs_soak``
   * - UPDATE at a hold, inside a pass and around a pass start
     - ``test-seq``, ``update_pass``, ``update_start``,
       ``cs_update_start``, ``update_grant``, ``cs_update_grant``
   * - Queue slots in RAM, completion records of one cycle, RECORD_FULL,
       DONE_POP at a job end, held APB accesses, ABORT during a load
     - ``nine_records``, ``cs_nine_records``, ``record_full``,
       ``cs_record_full``, ``pop_end``, ``submit_empty``, ``cs_submit_empty``,
       ``abort_load``, ``cs_abort_load``, ``abort_queue``,
       ``cs_abort_queue``, ``copy_wait``, ``cs_copy_wait``, ``reset_copy``,
       ``cs_reset_copy``
   * - ABORT and error containment
     - ``test-seq``, ``abort_reads``, ``read_error``, ``cs_abort``,
       ``cs_abort_passes``, ``abort_output``, ``stop_power``,
       ``cs_stop_power``, ``test-axi``, ``test-out``
   * - Memory port: ingest first in every write arbitration, ingest write
       errors, error attribution
     - ``test-axi``, ``write_meet``, ``cs_write_error``
   * - Error response on a pass's own writes (work, auxiliary buffer,
       centroid results, output), with WRITE_ERR, ERR_RESP and
       DONE_ERR_ADDR
     - ``pass_write_error``, ``cs_pass_write_error``
   * - A job reading slots that ingest flagged: pulses dropped for
       overflow, write errors, slots left from the previous lap
     - ``flagged_slots``, ``cs_flagged_slots``, ``ingest``,
       ``cs_write_error``
   * - Non-finite output samples, DONE_NONFINITE and NONFINITE
     - ``nonfinite``, ``cs_nonfinite``
   * - Output formats, trims, strides, 1 to 8 looks per axis
     - ``test-out``, ``power3x5``, ``power8x8``, ``power1x1``, ``power8x1``,
       ``power1x8``
   * - Registers, interrupts, QUIESCE, the register header
     - ``test-csr``, ``regs``, ``regmap``, ``cs_regmap``, ``reset``,
       ``quiesce_passes``
   * - Reset under traffic and an access in the first cycle after it
     - ``reset``, ``cs_reset``, ``reset_copy``, ``cs_reset_copy``,
       ``reset_counters``, ``cs_reset_counters``, and the
       reset cases of ``test-common``, ``test-csr``,
       ``test-seq``, ``test-ingest``, ``test-ct``, ``test-fft``,
       ``test-rcmc``, ``test-dce`` and ``test-out``
   * - Mode absent in the build
     - ``cs_mode``, ``test-seq``

Collection during a job
-----------------------

In service a job runs while both digitizers stream, and ingest wins every
write arbitration on the memory port. The timed jobs of ``point2k`` and
``cs_point2k`` therefore run beside the collection rate of the requirements,
an 8,192-sample pulse per channel at 4,000 Hz, which is one pulse every
83,333 cycles at 333 MHz. Within a pulse each channel sends one beat per
cycle.

.. list-table::
   :header-rows: 1

   * - Channel
     - Pulse length
     - Period
     - Ring
   * - 0, the job's channel
     - 2,048 samples (N_r of the job)
     - 20,833 cycles
     - the job's ring of 4,096 slots, from the pulse after the segment on
   * - 1
     - 8,192 samples
     - 83,333 cycles
     - 512 slots of its own, with ``CH1_RELEASE`` at its first count

Both channels start before SUBMIT and stop after the completion interrupt.
Channel 0 writes only the slots ahead of the segment in use. Its stream stops
short of P0 plus the ring length, the first count that the release rules
could drop while the raw pass runs, and reaching that count fails the test.
Channel 1 has no job, so its ring holds every pulse of the run and its
release point never moves. In the CS build both channels stop at the end of a
four-pulse group, so every group is written out.

After the job we wait until both channels have finished their last pulse.
Every counter, the whole ring and every slot status word of each channel are
then compared with the C ingest model, which takes the same packets and the
same preload of the segment. ``OVERFLOWS`` and both overflow interrupt bits
must be zero. As with ingest idle, the image must match the bit-true model at
every pass and the job must stay within 2.8 cycles per pixel.
``cs_random2k`` runs with ingest idle.

``collect`` (RD) and ``cs_collect`` (CS) run a 1,024 x 1,024 point scene
while both channels stream without pause, at one sample per cycle apart from
the header beat, with two pulses queued at each port. They print the cycles
of each pass and of the whole job, and the beats per cycle that each port
took, with no rate limit. Their images and rings are checked as above.
Channel 0 gets 8,192 slots in these runs, because it takes about a thousand
pulses during the raw pass, while the segment is still protected. They run
outside ``make test`` (``make test-top-collect`` and
``make test-top-cs_collect``).

Pass cycles come from ``STATUS.PASS``, which the testbench reads every 64
cycles, so each boundary is known to within about 70 cycles. Reading back to
back made a 2,048 x 2,048 run about a sixth slower. The job's total is exact
to a few cycles, because the first pass start is found by reads back to back
and the end by the interrupt pin. The plusarg ``+collect=0`` runs any of these
jobs with the digitizers idle, and ``+collect=2`` with both streaming without
pause.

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
``lip_ct_chk`` do. This keeps the sampled state of the RD testbench at about
5 KB a time step. Indexed inside the properties, the ingest beat FIFOs alone
would copy 16 KB.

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
   * - Geometry two pass-C groups ahead of the phasor stream, and CS seeds
       waiting for room in the seed queues
     - ``phgen_geo_two_groups_ahead``, ``phgen_cs_seeds_wait_for_room``
     - ``test-phgen``
   * - A 16,384-point line after a 1,024-point one
     - ``fft_16k_after_1k``
     - ``test-fft``
   * - ABORT with 128 reads in flight while the other channel has a job
       queued, and that job then ends normally
     - ``top_abort_128_reads``, ``top_abort_other_job_done``
     - ``test-top-abort_reads``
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
   * - Nine records in one cycle: SUBMIT in the cycle a job ends with eight
       jobs queued, together with ABORT of both channels
     - ``seq_nine_records``
     - ``test-seq``
   * - SUBMIT refused for record space, and SUBMIT into an empty queue
     - ``seq_submit_record_full``, ``seq_submit_empty_queue``
     - ``test-seq``
   * - UPDATE of a job one cycle before its load is asked for, and in the
       cycle of the load grant
     - ``seq_update_before_load``, ``seq_update_at_grant``
     - ``test-seq``
   * - ABORT of the channel in the cycle a first load would be granted, and
       in each cycle after the grant G up to G + 28
     - ``seq_abort_first_load_request``, ``seq_abort_first_load_01`` to
       ``seq_abort_first_load_28``
     - ``test-seq``
   * - APB read and write held during a slot copy, and the held access
       completing
     - ``csr_read_held``, ``csr_write_held``, ``csr_held_access_done``
     - ``test-csr``
   * - SUBMIT as the first access after reset, UPDATE one cycle after a load
       grant, and a block reset during a slot copy
     - ``seq_submit_after_reset``, ``seq_update_after_grant``,
       ``seq_reset_in_copy``
     - ``test-seq``

Meeting points
--------------

The interface specification states an outcome wherever two requests meet on
one resource. The tests below aim a request, or the first beat of a packet,
at the exact cycle of the other event. The testbench finds that cycle from
what it sees at the ports: the B response that completes the write beats a
pass must make (the work buffer of passes A to C, the auxiliary buffer of S1,
the output image of D and S3), or the access phase of its own APB write. A
port monitor in ``tb_top`` counts the beats of every write ID and their B
responses, the APB write access cycles and the first beat of every packet.

The bound checkers show that the cycle was hit. ``lip_seq_chk`` counts each
request that meets its event in the same cycle (an UPDATE also one cycle
before and one cycle after a pass start) and keeps the cycle of the latest
request and event of each kind. ``lip_ingest_chk`` keeps a table of the
headers taken near a change of the channel's ENABLE input, by their distance
from it, and ``lip_axi_chk`` counts the cycles in which an ingest burst and a
pass burst wait together, with and without a read error response on R, and
the pass bursts taken while an ingest burst waits. Each test reads the count
before and after its request and fails if the count it aimed at did not
move. Where a try misses, the test moves its request by the distance the
cycle stamps show and tries again on the next job, a few times at most. For
these counts a job ends in the cycle its record is written, and a raw pass
completes in the cycle before ``lip_seq`` drops the job's pending flag on
``lip_ingest_if``. ``rtl/seq/chk.f`` is therefore compiled into both
top-level testbenches.

.. list-table::
   :header-rows: 1

   * - Test
     - Request and event
     - Outcome checked
   * - ``update_start``, ``cs_update_start``
     - UPDATE of AZ_START one cycle before, in and one cycle after the start
       of pass C (S2) and of pass D (S3), one job per offset
     - pass C (S2) equals the model; pass D (S3) equals the model with the
       first AZ_START in all three cycles, because the cut-off is the load
       grant 29 cycles before the start
   * - ``release_raw_end``, ``cs_release_raw_end``
     - ``CH0_RELEASE`` write in the cycle the raw pass of a held job completes,
       once behind and once beyond P0 + N_p - L_sa
     - ``CH0_RELEASE`` reads the further of the two values
   * - ``job_end``, ``cs_job_end``
     - SUBMIT with eight jobs queued or active, SUBMIT into the last free
       slot, and ABORT0, each in the cycle a channel 0 job ends
     - SUBMIT accepted (with the full queue, into the ended job's slot); the
       ended job's record shows a normal end, and ABORT0 removes only the
       queued channel 0 job
   * - ``enable_edge``, ``cs_enable_edge``
     - first beat of a packet one and two cycles after the access phase of a
       ``CHn_CTRL.ENABLE`` write, for ENABLE falling (a full pulse) and rising
       (a pulse of zero samples)
     - ring, slot status and statistics against the C ingest model: falling,
       the earlier header is taken and its pulse cut after no samples, the
       later one is discarded; rising, the earlier empty packet is discarded
       while disabled so the next packet is discarded too, and the later one
       ends the discard itself
   * - ``disable_pulse``
     - RD build, ENABLE falling after 100, 1 and 255 samples of a pulse
     - the cut pulse is a short pulse of the samples taken, against the C
       ingest model
   * - ``write_meet``
     - RD build, ingest bursts of both channels waiting together with
       corner-turn bursts while reads of the channel 0 job get SLVERR, with
       the AW channel stalled, and held low from the first erroring read's
       AR until its first R beat
     - no pass burst is taken while an ingest burst waits, the job ends with
       READ_ERR, the channel 0 ring against the C ingest model, and the
       channel 1 job against the model at every pass boundary
   * - ``regmap``, ``cs_regmap``
     - every register of the interface specification
     - header address, field positions, whole field masks, SHIFT macros and
       constants against the specification's tables, reset value through the
       APB port (also against the reset value the header gives, from its
       reset constants, ``LIP_BUILD_RD``/``LIP_BUILD_CS`` and
       ``STATUS.IDLE``), write-only registers reading 0, read-only registers
       unchanged by writes, read-write
       registers keep exactly their field bits, and every word address up to
       0x3FC, a few beyond and the unaligned addresses inside each register
       answer with ``pslverr`` and read 0 exactly when the tables do not list
       them

A test that misses a cycle it aims at fails, and every test in the table
passed in the ``.ci/run`` of commit ``c45fb7c`` that the README gives under
"CI time". In
``write_meet`` the memory model holds AW low from the AR of the first read
that gets SLVERR until that read's first R beat is taken. Both digitizers
stream at one sample per cycle, so ingest and corner-turn bursts are queued
when the error arrives (2 such cycles with seed 46 on the RTL of commit
``c71fa66``). If the hold runs out after 2,000 cycles without an error
response, the test fails.

The ``CH0_RELEASE`` write reaches ``lip_seq`` a few cycles after its APB
access phase, and the hit counter moves two cycles after that, while STATUS
can already read HELD. ``release_raw_end`` therefore reads the counter only
after the held job has ended. A trace of the RD run shows the write on
``release_wr`` in the cycle before the pending flag drops, which is the raw
pass completion. Both builds hit it on the second try and again on the
third (``release_raw_end`` and ``cs_release_raw_end`` on the RTL of commit
``c71fa66``).

Cut pulses
----------

``cut_geometry``, ``cs_cut_geometry``, ``enable_toggle`` and
``cs_enable_toggle`` check what a fall of ``CHn_CTRL.ENABLE`` does to the
pulse in progress. The samples that a cut pulse keeps depend on the cycle in
which each beat was taken, so these tests feed the C ingest models from the
port monitor of ``tb_top``. It logs every beat a channel takes and every APB
write, each with its cycle, and the testbench replays the log by the framing
rules of the interface specification. A ``CHn_CTRL`` write whose access
phase is cycle a applies to the beats taken from cycle a + 2. The fall ends
the open pulse with the samples taken before it, and the rise discards
through the next ``tlast`` and brings in the ring geometry that the
registers hold at that point.

Each phase ends with the channel finished and compared. Every counter is
compared with the model, and so are the rings and status areas of the old
and of the new geometry, with 4 KB around each, which both memories preset
with the same words. Every W beat since the previous comparison must also
strobe only bytes that the model wrote in that phase, so a write anywhere
else in memory fails too.

.. list-table::
   :header-rows: 1

   * - Test
     - Input
     - Outcome checked
   * - ``cut_geometry``, ``cs_cut_geometry``
     - channel 0, N_r 1,024 (CS: 512) and 4 slots: pulses 34 and 35, then
       after a pause pulse 36, cut after 126 samples (CS: 114). Firmware
       reads STATUS until IDLE (the first read), waits 2 cycles and writes
       ``CH0_CFG`` with N_r 256 (CS: ring base 0xB5_FFFE_0000 and status
       base 0xFF_FC00_0000), then pulses 40 to 43 after the next enable.
       Then 24 rounds from reset, each in a memory region of its own: N_r of
       256 to 1,024 made shorter, longer or kept, 4 to 16 slots, bases
       moved or kept, cut while the pulse streams or while its input is
       stalled, with or without STATUS polling, 0 to 250 cycles before the
       writes
     - the cut pulse padded to its own N_r in its own slot of the old ring,
       its status word (CS: its group's block beats and status beat) at the
       old bases, CFG_REJECT 0, nothing written elsewhere, and the pulses
       after the enable in the new ring
   * - ``enable_toggle``, ``cs_enable_toggle``
     - channel 1, N_r 256: pulse 10 of 4 samples, then pulse 11 of 303.
       Once 3 samples of pulse 11 are taken and tready is low,
       ``CH1_CTRL`` is written 0 and, in the next access, 1. Pulses 20 and
       21 follow in the same stream. Then 24 rounds with N_r of 256 to
       1,024, a short pulse of random length, the toggle after 0 to 4
       samples of the next pulse, with or without waiting for tready low, 0
       to 40 cycles between the two writes and a count jump of 1 to 40, and
       12 rounds in which the memory refuses AW until tready has been low
       inside a packet for 1 to 40 cycles, the toggle is written, and AW
       stays refused for up to 600 cycles more
     - pulse 11 padded, flagged PADDED and counted in ``SHORT``, the rest of
       its packet discarded and pulse 20 taken as is; in every round the
       cut pulse, counters, rings and W beats equal to the model. The CS
       channel takes beats while it pads, so its pulse 11 keeps the samples
       taken before the fall, and the held rounds stall its input

   * - ``cut_random``, ``cs_cut_random``
     - one reset, then trials on a random channel, each with: pulses of
       short, exact or long length around N_r with random valid gaps, count
       gaps and repeats; a cut after the header, around N_r, before the
       ``tlast`` beat or anywhere, while the pulse streams or while its
       input is stalled; the memory refusing AW or W or withholding B from
       just before or after the fall; ENABLE low for at least 1 cycle; in
       half the trials a new geometry (LOG2_NR from 8 to the build's
       LOG2_N, 4 to 64 slots, bases in four regions with different high
       words) written with or without STATUS polling, 0 to 250 cycles after
       IDLE; pulses after the enable, some behind the counts before the cut;
       a closing pulse of a count not used before, whose LAST_COUNT marks
       the end of the trial. In some trials the other channel streams
       meanwhile, the floor is set so that pulses overflow, or a geometry
       register is written while ENABLE is 1
     - per trial, every counter of both channels, both rings, all preset
       areas and the W beats equal to the model, the registers read back,
       CFG_REJECT set and cleared by the write while enabled, and a pulse
       stalled at the fall cut with exactly the samples taken

``+cut_rounds``, ``+toggle_rounds`` and ``+held_rounds`` set the number of
random rounds, ``+cut_trials`` the number of trials of ``cut_random``, and
``+cut_debug`` lists the W beats of each phase as runs of consecutive beats.
``+cut_trace`` lists, for each trial, the packets the channel took and the
register writes between them, by cycle. ``make test`` runs 100 trials of
``cut_random`` and 30 of ``cs_cut_random``, and longer runs of 300 trials on
other seeds go outside it.

Faults inside a job
-------------------

These tests run 256 x 256 jobs in both builds and take the expected values
from the model. Each job that the model follows is compared at every pass
boundary with STEP set.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``pass_write_error``, ``cs_pass_write_error``
     - four channel 1 jobs, each with an error response on one area that
       only that job writes: the buffer of its raw pass (work in RD,
       auxiliary in CS, SLVERR), the work buffer armed at the hold after the
       raw pass so that pass B or S2 meets it (DECERR), the centroid results
       (DECERR) and the output image (SLVERR); then a channel 0 model job
     - WRITE_ERR alone among the error bits, ERR_RESP as sent,
       DONE_ERR_ADDR equal to the first burst that got the error and inside
       the area, JOB_ERROR without JOB_DONE, no output burst from a job
       stopped before its output pass, STATUS.IDLE after the record, and the
       model job bit-exact
   * - ``flagged_slots``, ``cs_flagged_slots``
     - channel 0 ring of 256 slots: a whole lap before P0, the first 16
       pulses of the segment dropped for overflow with the floor a lap
       behind, a write error on pulse P0 + 40 (its slot in RD, its group in
       CS), and a jump from P0 + 99 to P0 + 200 that leaves 100 slots of the
       previous lap
     - ring, status words and counters against the ingest model; the job
       then reads the ring as it stands, bit-exact at every pass, with
       SLOT_BAD and DONE_SLOT_BAD of 117 (RD) and 120 (CS), which the model
       gives too
   * - ``nonfinite``, ``cs_nonfinite``
     - two model jobs on one segment, the first with +infinity in entry
       N_p/2 of the azimuth window table, the second with a finite entry of
       2^(128 - e), where 2^e is the median exponent of the first job's
       Doppler spectra, so that only part of the image overflows
     - every pass bit-exact, NaN words included; DONE_NONFINITE and the
       NONFINITE bit against the model, whose count must be above zero and,
       for the second job, below the whole image
   * - ``abort_output`` (RD)
     - a channel 0 power job (binary32, 3 x 5 looks) with a channel 0
       filler queued behind it and a channel 1 job of the same format behind
       both; ABORT0 once 20 to 60 % of the output beats have their B, with
       an output burst open
     - the filler's record, then the stopped job's, both with ABORTED alone
       and with their slot and channel; no pass or output burst without its
       B when the stopped job's record is seen; CH0_RELEASE at the filler's
       P0 before the stop and at the floor after it; no byte of the stopped
       job's area outside its rows changed; JOB_ERROR without JOB_DONE; no
       output burst until the channel 1 job's own pass D; the channel 1 job
       bit-exact at every pass and over its whole output area
   * - ``quiesce_passes`` (RD)
     - a channel 0 model job whose segment streams in after SUBMIT, with
       QUIESCE set right after SUBMIT, at random times while the segment
       streams in and in every pass, and after or before the RESUME at each
       hold (RESUME written while quiesced at three of them)
     - at each QUIESCED nothing outstanding and IRQ_STATUS.QUIESCED set; no
       AR or AW until QUIESCE is cleared; every pass bit-exact, the record
       status and DONE_SLOT_BAD those of the model; at least one episode in
       each of R, A, W, B, C, D and during ingest; the ingest counters show
       every pulse written and none dropped
   * - ``pop_end`` (RD)
     - fifteen records of aborted channel 1 fillers waiting while a channel
       0 job ends, so that its record fills the store; DONE_POP with its
       access phase from 3 cycles before to 1 cycle after the rise of the
       completion interrupt, one cycle further in each of five tries
     - DONE_COUNT 15 and QUEUE_COUNT 0 after each pop; the 15 records in the
       order of the queue rules (in each ABORT1 round the queued fillers in
       submission order, then the active one), the oldest filler gone and
       the job's record last with status 0, its slot and channel 0; VALID 0
       once they are read
   * - ``stop_power``, ``cs_stop_power``
     - eight channel 0 power jobs (binary32 and uint16, 1 to 8 looks per
       axis), each stopped in pass D or S3 by ABORT0 at a random cycle of
       the pass, by a write error on a random output row or by a read error
       on a random cell pair of its work buffer; each stop is followed on
       channel 0 by a job of the same format on the next segment
     - the stopped job's ABORTED, WRITE_ERR or READ_ERR with ERR_RESP and
       DONE_ERR_ADDR, its slot, channel and DONE_SLOT_BAD, STATUS.IDLE and
       nothing outstanding after its record, no byte of its area outside its
       rows changed; the following job bit-exact at every pass and over its
       whole output area, with its record status, DONE_SLOT_BAD and
       DONE_NONFINITE from the model; at least one ABORT0 and one error
       response land in a cycle in which ``lip_out`` takes a sample, as the
       count in ``lip_out_power_chk`` shows
   * - ``reset_counters`` (RD)
     - ``rst_n`` low at exactly one clock edge while GAP_EVENTS, RESYNCS,
       OVERFLOWS and WRITE_ERRORS of both channels are non-zero, with a
       pulse stalled on the channel 0 port and one streaming on channel 1;
       then traffic with gaps, short and long pulses on both channels
     - counters, rings and status words against the ingest model before the
       reset; the APB access and the stream beats of the first cycle after
       it; every statistics value of both channels 0 after it; counters,
       rings and status words against the ingest model again afterwards
   * - ``cs_reset_counters`` (CS)
     - the same reset, with DUPLICATES, SHORT and LONG of both channels
       non-zero as well, and an open pulse group on each channel at the
       reset (lanes 0 and 1 of counts 228 to 231 on channel 0, lane 0 of
       0x2_0104 to 0x2_0107 on channel 1), whose slots hold earlier pulses
     - as ``reset_counters``, against the C ingest model, which loses the
       open groups and clears its counters at the reset, so the slots under
       the open groups keep their bytes and status records

With the seeds of ``dv/top/top.mk``, each target run alone,
``pass_write_error`` passed 68 checks, ``cs_pass_write_error`` 65,
``flagged_slots`` 38 and ``cs_flagged_slots`` 39, each in 7 to 22 s of CPU
time. DONE_NONFINITE read 25,344 (the whole image) and 21,744 in
``nonfinite`` and 36,864 and 6,528 in ``cs_nonfinite``, equal to the
model's counts.

A stop that lands in a cycle in which ``lip_out`` takes a sample sends that
sample into the power path together with the flush, which drops it. With
the seeds of ``dv/top/top.mk`` this happened at 4 of the 8 stops of
``stop_power`` (two ABORT0 and two read errors) and at 6 of the 8 of
``cs_stop_power`` (three ABORT0, two write errors and a read error). The
two tests passed 297 and 258 checks, ``reset_counters`` 110 and
``cs_reset_counters`` 161.

``abort_output``, ``quiesce_passes`` and ``pop_end`` run on the RD build
only. With the seeds of ``dv/top/top.mk`` they passed 57, 349 and
401 checks in 20, 16 and 80 s of CPU time. The ABORT0 of
``abort_output`` landed after 120 of the 232 output beats with one output
burst open, and ``quiesce_passes`` made 61 QUIESCE episodes.

Job queue
---------

Every SUBMIT and UPDATE copies the staging bank into the queue slot's rows
in the RAM, and every pass start loads the slot's rows into the active
parameter bank, at the cycles that the interface specification gives under
Queue slots. The tests below aim requests at those cycles in both builds,
the CS tests under the same name with ``cs_`` in front. A test takes the
request cycle at the port, one cycle after the access phase of its CMD
write, and a process of the test samples ``load_req``, ``load_grant``,
``load_cancel``, ``copy_grant`` and ``copy_last`` of ``lip_seq`` every
cycle to place the request against the copy or load. The wait of a held
access is counted at the APB port and compared with the exact wait that the
cycle numbers of the specification give (28 cycles after SUBMIT, 19 after
UPDATE, 47 after both), and with the bound of 73. A job whose data is
checked is 256 x 256 and is compared with the C model at every pass
boundary under STEP, and after the job for a pass that runs without a hold.

.. list-table::
   :header-rows: 1

   * - Test
     - Request and event
     - Outcome checked
     - Cover points
   * - ``nine_records``
     - SUBMIT, ABORT0 and ABORT1 in one CMD write whose request cycle is the
       cycle a channel 0 job ends, with seven jobs of both channels queued
       behind it
     - SUBMIT accepted into the ended job's slot; nine records, the ended
       job's with a normal end first, then the seven queued jobs in
       submission order and the new job, all with ABORTED; a try that
       misses the cycle still gives one record per job
     - ``seq_nine_records``
   * - ``record_full``
     - SUBMIT with nine records waiting and seven jobs queued, and again with
       16 records and no job; DONE_POP and the same SUBMIT without new
       staging writes
     - RECORD_FULL (13) with QUEUE_COUNT and DONE_COUNT unchanged; the
       SUBMIT after one DONE_POP accepted into the free slot; QUEUE_FULL
       ahead of RECORD_FULL with eight jobs and eight records; the 16
       records in the order their jobs ended
     - ``seq_submit_record_full``
   * - ``submit_empty``
     - SUBMIT into an empty queue, and the first SUBMIT after a block reset,
       with a decoy set in every slot's rows from earlier jobs
     - access after SUBMIT held until cycle 30 and first load granted in
       cycle 30; every pass equal to the model, so no pass ran on a decoy
       set; a SUBMIT in the first cycle after the reset rejected (the reset
       clears the staging bank) with no wait and no job
     - ``seq_submit_empty_queue``
   * - ``update_grant``
     - UPDATE of AZ_START whose request cycle is one before, at and one
       after the cycle the load of the output pass (D or S3) is asked,
       followed at once by the staging writes of another job. From the hold
       before the output pass, UPDATE and RESUME in one CMD write give one
       cycle before and UPDATE right after RESUME one cycle after; the
       load's own cycle is aimed from the last memory response of the pass
       before, which runs without a hold, and retried with the delay
       corrected by the offset measured. Each of these tries runs that pass
       on the memory model's timing restarted from one seed in the same
       cycle after RESUME, so they are alike and the offset of one holds
       for the next
     - passes before it equal to the model at their holds; the output pass
       equal to the model with the new AZ_START when the request came before
       the load, else with the old one; the first staging write waits 19,
       45 or 44 cycles; the staging writes land, and the other job is
       accepted as staged
     - ``seq_update_before_load``, ``seq_update_at_grant``,
       ``seq_update_after_grant``
   * - ``abort_load``
     - ABORT0 whose request cycle is each cycle from one before the first
       load of a channel 0 job to 28 after it, the load asked when ABORT1
       has stopped a channel 1 job ahead of it
     - one ABORTED record per job and no AR or AW for either, QUEUE_COUNT
       0 after each try, then a normal job that ends without error
     - ``seq_abort_first_load_request``, ``seq_abort_first_load_01`` to
       ``seq_abort_first_load_28``
   * - ``abort_queue``
     - ABORT0 whose request cycle is G - 1, G, G + 1, G + 2, G + 13, G + 27
       and G + 28 for the first load of a channel 0 job J0, granted in G
       when the channel 1 job A ahead of it ends, with channel 0 jobs J1
       and J2 and channel 1 job B queued behind it. B is the next try's A,
       and the output pass of A runs on memory timing restarted from one
       seed
     - records with tag, slot, channel and status in the order A, J0, J1,
       J2 at G - 1 and G, and A, J1, J2, J0 from G + 1, all but A's with
       ABORTED; the removed jobs' records already waiting at the first
       STATUS read after ABORT0; no processing AR or AW from the last
       response of A until the first pass of B starts; A and B equal to the
       model at every pass
     -
   * - ``copy_wait``
     - APB reads and writes right after SUBMIT, after SUBMIT and UPDATE in
       one write, after UPDATE, after rejected requests, and after an UPDATE
       granted behind the load of a pass start
     - waits of 28, 47, 19, 0 and 44 cycles; ID, STATUS and the results
       read correctly and the staging writes land; the write after the
       model job's SUBMIT does not reach its set, and the UPDATE behind the
       load reaches the pass after, so every pass equals the model
     - ``seq_update_after_grant``
   * - ``reset_copy``
     - reset in the middle of a SUBMIT copy with the access after it held,
       first block and memory together during a pass, then the block alone
       after QUIESCE
     - the held access completes in the first cycle after reset with the
       right data; STATUS, DONE_TAG and SUBMIT_RESULT at their reset values
       and no memory traffic; the next job equals the model at every pass
     - ``seq_reset_in_copy``
   * - ``soak``
     - 256 x 256 jobs on both channels, each on a segment of its own, under
       SUBMIT, UPDATE (accepted, NO_JOB and BAD_TRIM), RESUME, ABORT0,
       ABORT1, STEP changes and DONE_POP at random times from a fixed seed.
       Records are left unread for spells, and bursts of SUBMIT run into
       the full queue and the full record store
     - QUEUE_COUNT + DONE_COUNT equal to the jobs accepted and not popped at
       every STATUS read; every SUBMIT and UPDATE result as the queue rules
       give it; every record in the order the rules give, with its tag,
       slot, channel and status; the output image of every clean job
       bit-exact with the model under the AZ_START of its last accepted
       UPDATE; a hold after the raw pass of every clean job with
       JOB_CTRL.HOLD; at the end an empty queue and exactly one record per
       accepted job
     -
   * - ``cs_soak``
     - the same on the CS build
     - as ``soak``
     -

The soak tests keep a firmware view of the queue and predict every result
from the rules of the interface specification. QUEUE_COUNT + DONE_COUNT
changes only with an accepted SUBMIT or a DONE_POP, so the test checks it at
every STATUS read and knows RECORD_FULL exactly. A job can end at any time,
so the test aims ABORT and UPDATE only at a state in which no job can end
before the request: an empty queue, a hold, or an active job short of its
last pass, which cannot end before it has run that pass. ABORT
then places the records of the jobs ahead of the active one, then the
removed jobs in submission order, then the active job once it has stopped.
A SUBMIT outside such a state reads STATUS again after its result, and only
when a record appeared in between may the reason be the one after the job
end. Every job reads the same scene rows, so a clean image must equal one of
two images of the model, the second with AZ_START eight samples later, which
an accepted UPDATE of a queued or held job selects. Only the output image is
compared, not the buffers of the earlier passes. The pulses of aborted jobs
still waiting in the digitizer are dropped, so the next live segment of the
channel follows as a gap or a resynchronization, and firmware moves the
floor up to that segment when aborted jobs have left it too far behind for
the ring. With the seed of ``dv/top/top.mk`` the RD run prints 0 floor
writes, so it does not reach that recovery, and the count of the CS run has
not been checked. The run lasts ``+soak_cycles`` cycles of random requests, with no
new SUBMIT in the last third, and then every job is run to its end and every
record read. The test fails if its seed did not reach QUEUE_FULL,
RECORD_FULL, each kind of UPDATE result, ABORT of both channels, a hold, and
a clean, a removed and a stopped job.

With the seeds and the 2,000,000 cycles of ``dv/top/top.mk``, ``soak``
accepted 75 of 157 SUBMIT (45 refused with QUEUE_FULL and 37 with
RECORD_FULL) and read 75 records: 5 clean jobs whose images matched, 61
removed and 9 stopped by 23 ABORTs, with up to 10 records waiting. It passed
7,029 checks in 2,002,716 cycles and 58 s of CPU time. ``cs_soak`` accepted
126 of 278 SUBMIT (70 QUEUE_FULL, 82 RECORD_FULL) and read 126 records: 1
clean with a matching image, 107 removed and 18 stopped by 35 ABORTs, with
up to 16 records waiting. It passed 8,192 checks in 2,003,033 cycles and
54 s of CPU time. No SUBMIT met a job end in either run.

Pass C of a 256 x 256 job waits on geometry (see Streams between units in
the design notes), so these jobs end slowly and records pile up slowly. A lazy
spell, in which records are left unread, therefore always submits in bursts
up to the full queue, because longer lazy spells alone do not reach
RECORD_FULL. The bursts leave few clean jobs (5 in ``soak`` and 1 in
``cs_soak``), so the image checks of clean jobs rest on the other top-level
tests more than on the soak.

Every one of these tests passed in both builds in the ``.ci/run`` of commit
``c45fb7c``, and the tries and check counts below are those that it printed,
with the seeds in ``dv/top/top.mk``, for every RD test of the table and for
``cs_update_grant``, ``cs_nine_records`` and ``cs_abort_load``.

The tries of ``update_grant`` and ``cs_update_grant`` that are aimed at the
load's own cycle run the pass before it on restarted memory timing. The end
of S2 is set by its pipeline, whose last line still passes its cells past
the valid ones after these are written. On free-running timing the distance
from the last memory response of S2 to the load of S3 follows the memory's
random timing (6 to 29 cycles in eight tries with seed 76), while the
distance from the load grant of S2 to the cycle the load of S3 is asked for
stays at 67,289 cycles, and eight such tries landed between 27 cycles before
and 16 after the load. ``cs_update_grant`` measures 20 cycles early on its
first try aimed at the load and hits the load's own cycle on the second
(113 checks). ``nine_records`` and ``cs_nine_records`` reach the job end on
the third try, ``update_grant`` the load's own cycle on the fourth (the
second aimed at it, after 2 cycles early; 125 checks), and ``abort_load``
and ``cs_abort_load`` every offset from -1 to 28 on the first try after one
calibration try.

``abort_queue`` and ``cs_abort_queue`` take their aim from the last memory
response of A on restarted memory timing, because on free-running timing the
end of A moves by at least 13 cycles between tries. The load of J0 is
granted 23 cycles after that response in ``abort_queue`` and 4 cycles after
it in ``cs_abort_queue``. The first try of each lands inside the load (8 and
27 cycles after G), and every later try hits the cycle it aims at.
``make test-top-abort_queue`` on the RTL of commit ``69cdf34`` took 8 tries
and 310 checks in 1,628,201 cycles. ``cs_abort_queue`` took 7 tries and 242
checks when run alone on an RTL older than ``69cdf34``, and its figures
were not printed again.

No top-level test hits ``seq_submit_after_reset``, an accepted SUBMIT whose
access phase is the first cycle after reset. Reset clears the staging bank
and ``CHn_CFG``, so a SUBMIT that early fails BAD_SIZE (MODE_ABSENT in the
CS build), as ``submit_empty`` checks, and the first job after a reset is
accepted only after its channel and staging writes. The ``test-seq``
testbench drives the staging bank into ``lip_seq`` directly, so it can hit
the point. Its SUBMIT, whose access phase is the first cycle after reset,
must be accepted, and every pass of that job must start with the submitted
set. The same test aims an UPDATE at G + 1, G + 28 (the cycle in which the
pass start is decided) and G + 29 from the load grant G of a job's second
pass. Each must leave the old set in that pass and give the new one to the
third pass. It also resets the block 2 and 16 cycles into a SUBMIT copy,
after which the queue and the record store must be empty and the next job
must run every pass on its own set. These cases pass in both builds, and a
``COVERAGE=1`` run of ``test-seq`` hits ``seq_submit_after_reset``,
``seq_update_after_grant``, ``seq_update_at_start`` and
``seq_reset_in_copy`` in each build.

Extra seeds
-----------

Outside CI, the top-level tests whose stimulus follows the seed were run on
seeds other than those of ``dv/top/top.mk`` (1001 upwards), each with
``+seed`` and ``+verilator+seed`` set alike and the plusargs of its make
target, on the testbenches of ``make tb tb-cs`` built from commit
``e1b1079``. ``ingest``, ``cs_ingest``, ``cs_queue``, ``abort_reads`` and
``cs_abort`` ran on 20 seeds each, ``soak``, ``cs_soak``, ``queue``,
``abort_queue`` and ``cs_abort_queue`` on 12, and ``read_error``,
``write_meet``, ``stats``, ``reset``, ``regs``, ``cs_write_error``,
``cs_abort_passes``, ``cs_submit_group`` and ``cs_reset`` on 6. No run showed
data corruption, a lost completion record or a hang. The soak runs read 750
records in the RD build (55 clean jobs with their images compared) and 919 in
the CS build (46 clean), but none of them met a SUBMIT with a job end or
wrote the floor. The one failure was ``cs_reset`` with seed 1002, which
failed its own stimulus check in cycle 27,207. S1 had reached its reads while
channel 1 was still in one of the short pulses ahead of the held pulse, so
the reset did not fall inside that pulse, and the other 122 checks of the run
passed. ``cs_reset`` as shipped waits for the held pulse to reach the port
before it resets, and it passes on seed 30 and on seeds 1001 to 1010. The
chain, size, power and
2,048 x 2,048 tests were not run on extra seeds.

Code coverage
-------------

Line and branch coverage is taken from Verilator (``--coverage-line`` and
``--coverage-user``) over the suite in both builds. ``make ci`` runs the
suite once with ``COVERAGE=1`` and then makes the report from the data of
that run, so the coverage figures come from the simulations whose checks
count for ``make test``. With ``COVERAGE=1`` every unit test is built with
coverage. The top-level tests stay on the plain testbenches, because the
instrumented testbench simulates about four times slower, which the
2,048 x 2,048 runs cannot afford in CI. Only the tests in ``COV_TOP_TESTS``
(``test-top-abort_reads``, which hits the two top-level cover points) run on
an instrumented RD testbench in ``build/tb-cov``, in place of their plain
run. ``COV_TOP_ALL=1`` instruments both top-level testbenches and every
top-level test. By hand the same is

.. code-block:: sh

   make COVERAGE=1 test
   make COVERAGE=1 coverage-report

and ``make COVERAGE=1 coverage`` runs both steps. Every simulation leaves one
data file in ``build/coverage``. The report merges them with
``verilator_coverage``, keeps the sources under ``rtl/``, applies
``dv/coverage/exclusions.tsv`` and prints line and branch coverage per unit
and in total. It fails if either total is under 90 %, if any cover point was
never hit, if an exclusion matches nothing, or if there is no data. The
uncovered lines and branches are listed in ``build/coverage/holes.txt``.
``make ci`` removes the old data files before it starts. The report itself
never does, so by hand the build directory must be cleaned before a new
measurement.

Instrumented builds compile Verilator's slow code (construction, initial
settling and the coverage table) at ``-O0``, set by ``COV_OPT_SLOW``, and the
per-cycle code at the level of the plain build. The one exception is the
instrumented RD testbench of ``COV_TOP_TESTS``, whose per-cycle code is
compiled at ``-O1`` (``COV_TB_OPT``), because its build costs more CPU time
than its one test. The coverage table of the
top-level testbench is one function of about 33,000 entries, and gcc did not
finish it at ``-O1`` within three minutes, while ``-O0`` takes 36 s. The
slow code runs once per simulation, so its level does not matter for run
time.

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
* constant functions that size the multipliers (the adder tree of
  ``lip_phgen_compress`` and the two tile groups of ``lip_phgen_cs_mul``),
  which run at elaboration only;
* the FFT branch for a pass whose first sample also ends its line, which
  needs a line shorter than 256 points;
* three functions whose counters Verilator 5.052 leaves at zero although
  they run, which happens to a function that returns from inside a ``case``
  arm or an ``if``.

The ``default`` arm of ``next_pass`` in ``lip_seq`` is excluded with the
function's other arms, not as an unreachable arm. It runs at the end of
every job's last pass, because it returns the ``PASS_NONE`` that ends the
job. The job-end line below the call (``end_now = 1'b1`` in ``ST_RUN``),
which runs only when the arm has returned, counted 499 job ends in the
data of the instrumented run with every top-level test.

The logic of the other build is not excluded, because the suite runs both
builds.

Results
-------

Instrumentation costs little in the unit testbenches, which are built at
``-O0`` (``test-ct`` simulated in 93 s of CPU time instrumented and 84 s
plain), and most in the top-level testbench at ``-O2``
(``test-top-abort_reads`` took 180 s of CPU time instrumented and 44 s
plain, ``test-top-read_error`` 159 s and 42 s). At the 4,700 cycles per CPU
second of the instrumented ``test-top-abort_reads``, a 2,048 x 2,048 run of
about eleven million cycles would take some 40 minutes of CPU time, which is
why CI keeps the top-level testbenches plain. These times come from one run
with every simulation instrumented (``COV_TOP_ALL=1``) on a tree older than
the release, on a machine whose load average stayed between 24 and 32.

The figures below were printed by the coverage report of the ``.ci/run`` of
commit ``c45fb7c`` that the README gives under "CI time". Every unit test in both builds and
``test-top-cov-abort_reads`` ran instrumented with ``make COVERAGE=1`` and
passed, and the report passed on their data. The plain top-level tests leave
no coverage data and were not part of this run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``axi``
     - 84 of 84 (100.0 %)
     - 58 of 58 (100.0 %)
   * - ``common``
     - 187 of 187 (100.0 %)
     - 138 of 138 (100.0 %)
   * - ``csr``
     - 265 of 265 (100.0 %)
     - 52 of 52 (100.0 %)
   * - ``ct``
     - 561 of 561 (100.0 %)
     - 231 of 231 (100.0 %)
   * - ``dce``
     - 250 of 250 (100.0 %)
     - 99 of 99 (100.0 %)
   * - ``fft``
     - 197 of 197 (100.0 %)
     - 128 of 128 (100.0 %)
   * - ``ingest``
     - 751 of 751 (100.0 %)
     - 343 of 343 (100.0 %)
   * - ``out``
     - 304 of 304 (100.0 %)
     - 149 of 149 (100.0 %)
   * - ``phgen``
     - 757 of 757 (100.0 %)
     - 221 of 221 (100.0 %)
   * - ``rcmc``
     - 235 of 235 (100.0 %)
     - 93 of 93 (100.0 %)
   * - ``route``
     - 228 of 228 (100.0 %)
     - 14 of 14 (100.0 %)
   * - ``seq``
     - 453 of 453 (100.0 %)
     - 188 of 188 (100.0 %)
   * - ``spmul``
     - 96 of 96 (100.0 %)
     - 47 of 47 (100.0 %)
   * - Total
     - 4,368 of 4,368 (100.0 %)
     - 1,761 of 1,761 (100.0 %)

All 99 cover points were hit, and ``build/coverage/holes.txt`` was empty.
The two top-level points are hit by ``test-top-abort_reads`` alone.
``test-top-cs_abort`` also aborts channel 0 with 128 reads in flight, but
channel 1 has no job queued at that moment. ``lip_top`` has no procedural
code, so it has no line or branch points.
