Design review
=============

Before design work the plan was read against the requirements by reviewers
who had no part in it. They worked concrete cases through it, one kind of
failure each (ordinary operation, limits and errors and mode changes, and
budgets), and kept only faults they could show with a failing case. A second
reading of the plan found three more cases (R1 to R3). The slot RAM for the
queue's parameter sets and the 16-record completion store were read the same
way, which gave DR14 to DR18, and a read of the whole tree against the
requirements and the interface specification gave DR19 to DR22.

Each row gives the failing case, its severity, the fix in the
specification, and the test or run that covers it. Tests are named by their
make target and are part of ``make ci`` unless the row says otherwise. A unit
target such as ``test-ingest`` runs both builds (``test-ingest-rd`` and
``test-ingest-cs``). Proofs are named as ``make formal`` prints them, and the
``seq_*`` proofs take the RD build of ``lip_seq`` with eight slots and
parameter sets cut to two rows. Assertions are named by their label in the
bound checker. ``lip_seq_chk``, ``lip_csr_chk`` and ``lip_phgen_geo_chk``
run in every simulation that builds their unit, every top-level test
included.

Every test and proof named in the table passed in the ``.ci/run`` of commit
``c45fb7c`` that the README gives under "CI time". The check of
``test-top-queue`` for a segment one pulse short (DR13) is part of that
run. The collection runs (``test-top-collect``
and ``test-top-cs_collect``) are outside CI and passed again on this tree.
The synthesis runs of DR19 and DR20 are also outside CI, and the README and
the physical notes give the runs behind their figures.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Reset lands mid-pulse, so a sample is taken as a header and every
       later pulse looks old and is dropped. A digitizer that restarts its
       count at 0 does the same.
     - critical
     - After reset and on enable a channel discards through the next
       ``tlast``. A count far behind is a reported resynchronization and only
       a repeated or slightly older count is a duplicate.
     - ``test-ingest``, ``test-top-ingest``, ``test-top-reset``,
       ``test-top-cs_reset`` and ``test-top-cs_disable`` (CS build, reset
       and disable inside a pulse group)
   * - DR2
     - A block reset with reads, a partial W burst and B responses
       outstanding lets stale beats complete the next job's transfers.
     - major
     - ``rst_n`` is asserted with the interconnect's reset. A block-only
       reset is preceded by QUIESCE, which sends owed W beats, collects R and
       B, and reports idle.
     - ``test-axi`` (QUIESCE with reads outstanding and a W burst half sent,
       then a block reset), ``test-top-reset`` (block and memory reset
       together in pass B with reads in flight, then QUIESCE and a block reset
       in pass B, each followed by a clean job), ``test-top-cs_reset`` (both
       resets during CS passes S1 and S2 with ingest in mid-group)
   * - DR3
     - Two jobs of one channel on the same segment with a job of the other
       channel between them. The first raw pass releases the ring past the
       second job's P0, and after ABORT the release point never moves.
     - major
     - The release point is the smallest pending P0, else a floor that
       moves with completed raw passes and with firmware writes. SUBMIT
       rejects a released P0.
     - ``test-seq`` (release points with interleaved jobs on one segment,
       then abort and recovery), ``test-top-queue`` (SUBMIT of a released P0
       refused, and two channel 0 jobs on one segment with a channel 1 job
       between, ingest running on past the segment, both ending clean with
       equal images)
   * - DR4
     - A write error, an overflow drop or a resynchronization leaves a slot
       with an old pulse that a later job reads as clean data.
     - major
     - Every slot has a status record (count and flags) written after its
       samples complete. The raw pass counts every wrong record into job
       status.
     - ``test-ingest``, ``test-ct``, ``test-top-ingest`` (overflow and write
       error flagged on the job that reads the slot),
       ``test-top-cs_write_error`` (CS block and status beat errors counted
       by the job that reads the slots, the other channel's job bit-exact)
   * - DR5
     - A ring length that is not a power of two aliases counts across the
       32-bit wrap.
     - major
     - The ring length is a power of two and every count comparison is
       modulo 2^32.
     - ``test-ingest``, ``test-seq``, ``test-top-ingest`` (ring writes
       across the wrap), ``test-top-chain`` (a job whose segment starts at
       pulse 0xFFFFFF00)
   * - DR6
     - An RCMC shift slope on a 2^-32 grid drifts from the float64 shift by
       about 1e-7 cell over a line, so some 30 samples of a 2,048 by 2,048
       frame take a different one of the 64 phases and SQNR falls to about
       84 dB.
     - critical
     - Shift state carries 64 fraction bits, and the float64 path takes the
       cell offset and phase index from the fixed-point geometry.
     - ``test-phgen`` (every shift word against the geometry),
       ``test-rcmc`` and ``test-model`` for the interpolation,
       ``test-top-chain`` and ``test-top-preload`` (pass C bit-exact),
       ``test-top-edge`` (pass C bit-exact, largest shift over 32 cells and
       taps off both ends of a line), ``test-top-random2k`` and
       ``test-top-point2k`` (SQNR with RCMC)
   * - DR7
     - Phase second differences on a 2^-32 grid grow an n^2 phase error
       along a line.
     - critical
     - All recurrence state carries 64 fraction bits and is truncated to 32
       only at the sincos input.
     - ``test-phgen`` (16,380-cell lines in pass C and 16,384-sample lines in
       S2, shift words with 64 fraction bits), ``test-top-chain``,
       ``test-top-random2k``, ``test-top-point2k``, ``test-top-cs_point2k``
       and ``test-top-cs_random2k`` (SQNR on 2,048 cells)
   * - DR8
     - The CS range phase runs over FFT bins in natural order, so one
       recurrence gives the upper half of the bins positive frequencies and
       splits every target.
     - major
     - The recurrence restarts at bin N_r/2 from seeds for -fs/2.
     - ``test-phgen-cs``, part of ``test-phgen`` (every Φ2 phasor against the
       closed form), ``test-model`` (the worked example of the specification,
       and squinted point targets against a NumPy chain with its own phases),
       ``test-top-cs_chain`` and ``test-top-cs_point2k`` (peak, PSLR and ISLR
       equal to float64)
   * - DR9
     - CS ingest with one strobed beat per two samples uses every AW and W
       slot at the digitizers' peak rate.
     - major
     - CS ingest gathers four pulses and writes each block as one beat.
     - ``test-ingest-cs``, part of ``test-ingest`` (both channels at one
       sample per cycle with W ready 40 % of cycles, no beat lost and at least
       0.99 beats per cycle taken) and ``test-top-cs_ingest`` (channel 1 at
       one sample per cycle and channel 0 with a few stalls, under random W
       backpressure, rings compared byte for byte). ``test-top-cs_point2k``
       times S1 while both channels collect at 4,000 Hz, and
       ``test-top-cs_collect``, which runs outside ``make ci``, times it while
       both stream without pause and W ready is held low on a random 10 % of
       cycles (figures in the README).
   * - DR10
     - A window table loaded before the centroid is known stays centred on
       the old estimate after UPDATE.
     - major
     - Window tables are indexed relative to the centroid by the geometry
       engine.
     - ``test-phgen`` (centroid near +PRF/2 with an ambiguity number, in
       passes C and S2), ``test-spmul`` (S2 windows at any entry),
       ``test-top-centroid-high`` and ``test-top-centroid-low`` (centroid set
       by UPDATE at the hold after pass A), ``test-model`` for the CS phases
       at 1.45 PRF, ``test-top-cs_update`` (CS job held after S1, UPDATE to
       the centroid that firmware estimates from the S1 results, S2 and S3
       bit-exact)
   * - DR11
     - The FFT output buffer on a one-port memory runs at two thirds of a
       sample per cycle in bit-reversed order.
     - major
     - Every FFT memory takes one read and one write per cycle in every
       address order.
     - ``test-fft`` (throughput at 16,384 and 2,048 points)
   * - DR12
     - Three 2,048 by 2,048 runs need over 100,000 simulated cycles per
       second to fit the test time.
     - major
     - Memory lives in C behind the SystemVerilog timing model, scenes are
       preloaded, and simulation speed is reported.
     - No test checks the speed. Every ``test-top-*`` target prints its
       cycles per second, and the README gives the speed of the 2,048 by
       2,048 runs and the CI time. The long runs stay far below 100,000
       cycles per second, so the case is met only in part. They start first
       and run in parallel, and the last two-core run of the suite took 66
       minutes, over the half hour that CI aims at.
   * - DR13
     - A job for a segment still being collected reads slots that ingest
       has not written yet.
     - major
     - A raw pass starts only when ingest has finished every pulse of the
       segment.
     - ``test-seq`` (ingest one pulse short of a job's segment),
       ``test-top-queue`` (three jobs submitted before their segments
       arrive, no ring read before the segment streams in nor while its
       last pulse is missing)
   * - R1
     - With a centroid of 1,900 Hz (V = 7,500 m/s, lambda = 0.03 m,
       R0 = 700 km, PRF = 4,000 Hz, N_p = 8,192, L_sa = 2,240), targets focus
       1,419 pulses away from their beam centres, so a trim that only knows
       the overlap keeps 1,419 bad samples and drops as many good ones.
     - major
     - The job carries ``AZ_START``, the first valid output sample, which
       firmware computes from the centroid offset. The output window wraps
       modulo N_p, and L_sa covers the offset's variation across the swath.
     - ``test-out`` (trim window), ``test-phgen`` (bin frequencies around the
       centroid), ``test-top-centroid-high`` and ``test-top-centroid-low``
       (centroid 1.47 and -1.47 PRF, ``AZ_START`` from the firmware's
       geometry, trimmed image compared exactly)
   * - R2
     - CS build: a dropped pulse that shares a four-pulse block with an
       unreleased pulse overwrites it with a full-beat write, and the status
       record still reads clean.
     - major
     - Write strobes cover only accepted pulses, and a partial block is
       written at a resynchronization and at a job's last pulse.
     - ``test-ingest`` (CS build: overflow drops in the lanes of a block
       whose other lanes hold unreleased pulses, early writes for pending
       jobs), ``test-model`` (gather with dropped lanes, P0 of 5,942, early
       group writes), ``test-top-cs_ingest`` (overflow drops inside a block
       whose other lanes hold unreleased pulses, ring byte for byte)
   * - R3
     - Changing N_r between jobs changes the slot size, so a released slot
       of the new size overlaps a waiting job's pulses without an overflow.
     - major
     - N_r is a per-channel ingest setting that can change only while the
       channel is disabled and has no queued or active job. A job whose N_r
       differs is rejected with NR_MISMATCH.
     - ``test-csr``, ``test-seq``, ``test-top-queue`` (NR_MISMATCH),
       ``test-top-sizes`` (a ``CH0_CFG`` write refused with CFG_REJECT while
       a job is queued, then NR_MISMATCH for a job of the old N_r)
   * - DR14
     - With eight jobs queued, a SUBMIT takes the slot of the job that ends
       in the same cycle while ABORT of both channels ends the others, so nine
       jobs end at once. The eight-record store overwrites the oldest record
       even when firmware reads every record at once, and that job's outcome
       is lost.
     - major
     - The record store holds 16 records. SUBMIT is accepted only while the
       jobs queued or active plus the records waiting stay within 16, and is
       otherwise rejected with RECORD_FULL.
     - ``test-top-nine_records`` and ``test-top-cs_nine_records`` (nine
       records in one cycle), ``test-top-record_full`` and
       ``test-top-cs_record_full`` (RECORD_FULL, then accepted after
       DONE_POP), ``test-seq``, and the ``seq_records`` proof of
       ``make formal`` (no record lost or duplicated, unbounded)
   * - DR15
     - SUBMIT into an empty queue is accepted, and in the next cycle the
       job's first pass-start load reads the slot before the copy has written
       it. Pass R then runs with the previous job's parameters, or after reset
       with random addresses.
     - critical
     - The first load of a job is granted only after its SUBMIT copy has
       written its last row.
     - ``test-top-submit_empty`` and ``test-top-cs_submit_empty`` (SUBMIT
       into an empty queue and after a block reset with stale rows in the
       slot RAM), ``test-seq`` (an accepted SUBMIT in the first cycle after
       reset), ``load_after_submit_copy`` in ``lip_seq_chk`` in every
       simulation, and the ``seq_interlock`` proof of ``make formal``
   * - DR16
     - An UPDATE arrives while a pass-start load runs, and its copy waits for
       the load. APB is not held, so firmware's next staging writes for
       another job are copied into the updated job's slot.
     - major
     - The APB access after an accepted SUBMIT or UPDATE is held until the
       copy has written its last row, including any wait for a load, within a
       stated bound.
     - ``test-top-update_grant`` (staging writes right after an UPDATE
       behind a load), ``test-top-copy_wait`` and ``test-top-cs_copy_wait``
       (every wait equal to the specified cycles and at most 73),
       ``copy_busy_while_owed`` and ``copy_busy_bounded`` in
       ``lip_seq_chk``, and ``wait_only_after_copy_request`` and
       ``copy_wait_bounded`` in ``lip_csr_chk``
   * - DR17
     - ABORT of a channel lands during its job's first load. The job is
       treated as queued, so its slot is freed and a record written, while
       the load finishes and the job runs on a released segment and writes a
       second record.
     - major
     - A job is active from the grant of its first load. ABORT of a loading
       job cancels the load, and the job ends with no memory traffic and one
       record.
     - ``test-top-abort_load`` and ``test-top-cs_abort_load`` (ABORT0 in
       every cycle from one before a first-load grant to G + 28),
       ``test-top-abort_queue`` and ``test-top-cs_abort_queue`` (ABORT0 at
       G - 1, G and five cycles of a first load granted as a job of the
       other channel ends, with two jobs of the channel queued behind it),
       ``test-seq``, and the ``seq_queue`` proof of ``make formal``
       (bounded, depth 16)
   * - DR18
     - An UPDATE accepted during a pass-start load waits and reaches only the
       pass after, while a model that applies it at the next pass start
       disagrees.
     - minor
     - The cut-off is the cycle a load is granted. The specification states
       it and the model follows it.
     - ``test-top-update_grant`` and ``test-top-cs_update_grant`` (UPDATE
       one cycle before, at and one cycle after the load grant of pass D or
       S3), ``test-seq`` in both builds (also G + 1, G + 28 and G + 29), and
       the ``seq_interlock`` proof of ``make formal``. The tries that aim
       at the grant cycle run the pass before it on memory timing restarted
       from one seed, which the README lists as a known issue.
   * - DR19
     - The geometry engines were replicated so that 256-sample lines run
       without a wait (four in the RD ``lip_phgen``, three of about 120,000
       cells in the CS one), far more than segments of 1,024 samples and up
       need.
     - minor
     - One engine per build, the fewest that keeps pass C and S2 at full rate
       from 1,024 range samples with the shortest valid-cell count. Smaller
       jobs stay bit-exact and may wait on geometry.
     - ``test-phgen`` (zero cycles waited at N_r = 1,024 in pass C with
       N_c = 512 and in S2, waits at 256 printed), and for the cells
       ``make synth-rd`` and ``make synth-cs`` with
       ``SYNTH_UNITS=phgen SYNTH_TIMING=units``, outside ``make ci``
   * - DR20
     - The CS engine's ``log2_np`` input ran through the centroid and bin
       arithmetic of ``lip_phgen_geo`` into its multiplier operand, 448.7 ps
       over 3.0 ns under the port budget.
     - major
     - The engines register the bin and job words in the cycle after
       ``start``, and every bin takes exactly 214 cycles.
     - ``make synth-phgen`` and ``make synth-phgen-cs`` outside ``make ci``
       (no negative slack, no exception), ``a_done_from_start`` in
       ``lip_phgen_geo_chk`` (done exactly 214 cycles after start in both
       builds), and ``test-phgen`` (a pass C whose groups mix bins with S
       saturated)
   * - DR21
     - Every rate figure was taken with ingest idle, although in service a
       job runs while both digitizers collect and ingest has priority on the
       memory port.
     - major
     - None needed in the RTL at the collection rate. At full-rate ingest
       passes B, C and S1 slow down, which the README lists.
     - ``test-top-rate`` and ``test-top-cs_point2k`` (both channels at the
       4,000 Hz collection rate, rings compared with the ingest model), and
       ``test-top-collect`` and ``test-top-cs_collect`` (both channels
       without pause, outside ``make ci``)
   * - DR22
     - No top-level test aimed ABORT at a first load while further jobs of
       the same channel were queued, whose record order the specification
       gives.
     - minor
     - A test of the case in each build. The design already matched the
       specification.
     - ``test-top-abort_queue`` and ``test-top-cs_abort_queue``

