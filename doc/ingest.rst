lip_ingest
==========

``lip_ingest`` takes the two digitizer streams and writes each pulse into its
channel's raw ring, one slot per pulse count, followed by the slot's status
words. The two channels are identical copies of ``lip_ingest_chan`` and share
nothing. Each channel keeps up with one beat per cycle, header beats
included, while memory answers with latency and backpressure. The
``BUILD`` parameter selects the ring layout. The RD build writes each pulse
into its slot as it arrives, and the CS build gathers four pulses and writes
the corner-turn layout (see CS build below).

In the RD build a channel is a chain of three blocks:

.. list-table::
   :header-rows: 1

   * - Block
     - Job
   * - ``lip_ingest_hdr``
     - input skid buffer, framing, header classification
   * - ``lip_ingest_slot``
     - gap fills, packing eight samples a beat, padding, truncation, counters
   * - ``lip_ingest_wr``
     - beat buffer, AW and W, write responses, status words, last finished count

``lip_ingest_slot`` and its CS counterpart ``lip_ingest_gather`` each pass
their header, pulse, drop, short and long events to a ``lip_ingest_count``,
which holds the channel's counters and raises the gap, resync and overflow
events.

Framing and headers
-------------------

The header pipeline has two stages behind the skid buffer. Stage 1 spots the
header (the first beat after ``tlast``) and forms three differences against it:
the count minus the expected count E, E minus the count, and the count minus
the release point. It also shifts the slot index into a byte offset. Stage 2
compares these with ``CHn_GAP_LIMIT`` and ``CHn_DUP_WINDOW`` in the order of the
header outcome table of the interface specification, tests the release point,
adds the ring and status bases, and updates E. Samples behind a header keep
moving through both stages while it is decided, so a header costs one beat and
nothing more. Only a header right behind a pulse of zero samples waits a
cycle, because E is not updated yet.

After reset the framing discards beats through the next ``tlast``. When
``ENABLE`` falls, a cut marker goes down the pipeline in order with the beats.
It ends a pulse in progress and makes the next header be taken as is. The
fall is kept in a flag until its marker is issued, because the slot writer
can stall stage 1 for the whole time ``ENABLE`` is 0 while it pads a short
pulse. Each beat also takes the ring geometry of its acceptance cycle into
the skid buffer, and a header passes it on to every stage behind it, so a
pulse that is still being finished after a geometry write keeps its own.
Beats taken while ``ENABLE`` is 0 carry that state through the skid buffer
and are dropped at its output, behind the cut marker, and after ``ENABLE``
rises the framing discards through the next ``tlast`` again. A
resynchronization does not discard anything, since its header was a real one.

Slots
-----

``lip_ingest_slot`` turns every classified header into slot writes. For a gap
of d pulses it first writes d slots of zeros at one beat per cycle and holds
the incoming pulse back with ``tready``. Each filled count is checked against
the release point on its own, over two cycles, so a fill can be dropped for
overflow like a real pulse. The incoming pulse is then packed eight samples to
a 32-byte beat. A short pulse is padded with zero beats at one beat per cycle.
Samples beyond N_r are discarded. Every beat goes out with its address, and a
burst descriptor leaves with the last beat of each burst.

Bursts end at the slot end and before every 4 KB boundary, so they are up to
128 beats long. A slot does not start on a page boundary in general (ring
bases are only 64-byte aligned), which is why a slot of 1 KB can take two
bursts.

Every pulse ends with one record for the writer, in pulse order. A written
pulse or fill carries its count, its flags and its status address. A pulse
dropped for overflow carries only its count.

Writes and status words
-----------------------

``lip_ingest_wr`` buffers 256 beats per channel (8 KB, so two full bursts) and
issues an AW only when every beat of the burst is already in the buffer. Its
W beats then follow at full rate, and a slow digitizer never holds the shared
W channel. Each AW enters a tracker of 16 entries, and the B responses, which
come back in order, are matched against it. When the B of a slot's last burst
arrives, the slot is finished and its status word can go out, with
WRITE_ERROR set if any of its bursts got SLVERR or DECERR. The status word is
one beat with 8 strobed bytes (count in the low word, flags in the high word).
Status words have priority over sample bursts.

The last finished count (``LAST_COUNT`` and ``done_count``) moves when the B of
a status word arrives, or when a dropped pulse reaches the head of the record
queue with no status word in flight. Both happen in pulse order, so when the
sequencer sees count c, every earlier pulse is finished too.

Choices not fixed by the interface
----------------------------------

The interface specification leaves a few details open. We settled them as
follows, and the testbench checks each one.

* A filled pulse is checked against the release point like a real pulse. A
  fill with no room is dropped, counted in ``OVERFLOWS`` and raises the
  overflow event, and it is still counted in ``GAP_PULSES``.
* ``PULSES`` counts received pulses written to the ring, not fills.
  ``SAMPLES``, ``SUM_I``, ``SUM_Q`` and ``POWER`` cover the samples written to
  the ring, so padding and samples beyond N_r are left out.
* A duplicate does not move ``LAST_COUNT``, because it is older than counts
  already reported. ``LAST_VALID`` is set by the first finished pulse after
  reset and stays set.
* An error response to a status word write is counted in ``WRITE_ERRORS``.
  That slot's status words are then whatever memory kept.
* The configuration and the release point are registered on entry, so a
  header is checked against a release point up to two cycles old. This is
  safe because the release point only moves forward.

CS build
--------

The CS build keeps ``lip_ingest_hdr`` and replaces the slot filler and the
writer with three blocks. They write the ring in the CS layout of the
interface specification, one group of four pulses at a time.

.. list-table::
   :header-rows: 1

   * - Block
     - Job
   * - ``lip_ingest_gather``
     - lane decisions, gap fills, overflow drops, padding, truncation,
       counters, writes into the gather buffer, group hand-over
   * - ``lip_ingest_buf``
     - gather buffer, and the drain that reads a group out as block beats
   * - ``lip_ingest_cs_wr``
     - one single-beat AW per block, W in AW order, B tracking, status beats,
       last finished count

Gather buffer
^^^^^^^^^^^^^

The buffer has one lane per pulse of a group. Each lane is a one-port
``lip_ram_sp`` of 2^(LOG2_N - 1) words of 64 bits, one word per cell pair, so
at full size a channel holds 4 x 16,384 x 32 bits. A word is written when the
odd cell of its pair arrives, or at the end of a pulse that stops on an even
cell. The drain reads word cp of all four lanes in one cycle and builds block
(cp, g) from them.

Neither side needs the port often. The gather writes a lane at most every
other cycle, and the drain reads at most every other cycle. When the two meet
on one lane, the read takes the port and the write waits one cycle in a
holding register, as in the write-combining buffer of the corner turn. The
drain decides a read one cycle before it reaches the RAMs, so the enables and
addresses of the macros come from registers. An odd-length pulse whose last
word would follow a write in the next cycle waits one cycle at its last
sample, so writes never come back to back. A pulse cut by ``ENABLE`` after an
even cell writes that cell alone.

The buffer holds only the sample data. Everything else about a lane lives in
registers: whether it is written, whether it is a zero fill, its sample count
and its flags. The drain forces a zero-filled lane to zero and every cell at
or beyond a lane's sample count to zero, so fills and padding never touch the
RAM. A fill costs one cycle and the room check in front of it.

Groups
^^^^^^

The gather keeps one open group: its base count (the count with bits 1:0
cleared) and the highest lane decided so far. A pulse or fill with count c goes
to lane c mod 4. The open group is handed to the drain first when c is in
another group, when its lane is not above the open lane, or when the pulse is
a resynchronization. After the pulse, the group is handed over when the lane
was 3, and also when it holds the last count of a pending job (the lane of
that count is not above the open lane and its bits 31:2 match the base). The
last case is checked only between pulses. ``ENABLE`` falling hands the group
over once the cut pulse is finished.

A received pulse on lane 3 is handed over at its header, before its samples.
The drain then follows the pulse, reading cell pair cp once the gather has
written cell pair cp + 1 or the pulse has ended. The drain therefore starts
about N_r cycles ahead of the first pulse of the next group, instead of
level with it, and W backpressure is absorbed without stopping the stream.

A hand-over waits until the drain has finished the group before. A write into
the buffer of cell pair cp of the next group waits while the drain has not yet
read cell pair cp, so the buffer acts as a FIFO per cell pair.

Drain and writes
^^^^^^^^^^^^^^^^

The drain walks cell pairs 0 to N_r/2 - 1 and issues a buffer read only when
the beat FIFO has room for it, counting the reads in flight. Each beat leaves
with its block address and the strobes of the written lanes. A group with no
written lane skips the walk. After the last cell pair the group's record
(counts, flags, written lanes and the highest count) goes to the writer.

``lip_ingest_cs_wr`` issues one AW per beat and queues the W beat when its
AW is accepted, so W beats follow AW order. A status beat is issued once the
record at the head of the queue has its block beats answered, and it has
priority over block beats. Up to 64 writes wait for their B responses, which
covers 250 cycles of latency at 0.25 beats per cycle. ``LAST_COUNT`` follows
the status beat responses, and a record without a written lane finishes when
it reaches the head with no status beat in flight.

Rates
^^^^^

A group of four pulses of N_r samples takes 4 (N_r + 1) cycles at the peak
and is written as N_r/2 beats, which is 1/8 beat and 1/8 AW per cycle per
channel, and 0.25 for both channels. The drain can read one beat every other
cycle, four times the average, so it catches up after W stalls. Between the
lane-3 header and the lane-0 writes of the next group reaching cell pair cp,
the drain has N_r + 1 cycles of lead at the peak, and the stream stops only
when the writes of a group fall further behind than that.

Pending jobs
^^^^^^^^^^^^

``lip_seq`` drives three arrays on ``lip_ingest_if`` for every queue slot:
``pend_valid`` (the slot holds a job whose raw pass has not completed),
``pend_channel`` and ``pend_last`` (P0 + N_p - 1). They come from registers,
and each channel registers them again on entry. The RD build does not use
them.

Verification
------------

``make test-ingest`` runs ``dv/unit/ingest`` twice, once on each build
(``test-ingest-rd`` and ``test-ingest-cs``). Both channels stream at the same
time with random stalls on the stream and on every AXI channel, against a
write slave with 20 to 120 cycles of response latency. A model of the
interface rules (``tb_ingest_model_pkg``) follows every beat that is taken and
predicts the ring, the status words and every counter. At each settle point
the testbench waits until the channel has finished, then compares all
counters and every sample and status word of every slot the model knows. The
slave also flags any byte written outside the ring and status areas, and a
separate monitor checks that no status word is sent while a sample burst of
its slot in the same ring geometry waits for its response. The monitor also
takes the count from each status beat it sees, and the last finished count
must never move to a count whose status write still waits for its response.

.. list-table::
   :header-rows: 1

   * - Case
     - Channel 0 (N_r 256, 16 slots)
     - Channel 1 (N_r 1,024, 8 slots)
   * - two laps in order, pages crossed inside slots
     - pass
     - pass
   * - gaps of 1, 2 and the limit less one
     - pass
     - pass, fills overflow the ring
   * - gap above the limit, duplicates, count far behind
     - pass
     - pass
   * - pulses of 0, 1, 7, 9, N_r - 1, N_r + 1 and N_r + 21 samples
     - pass
     - pass
   * - ring overflow, then a gap whose fills overflow
     - pass
     - pass
   * - SLVERR on a sample burst and on a status word
     - pass
     - pass
   * - disable mid-pulse, beats while disabled, enable mid-pulse
     - pass
     - pass
   * - counts across 0xFFFFFFFF with a gap over the wrap
     - pass
     - pass
   * - reset mid-pulse on both channels, then streaming
     - pass
     - pass
   * - rates, see below
     - pass
     - pass
   * - random ENABLE lows and ring geometry writes over random pulse lengths,
       stream stalls and W stalls, see below
     - not run
     - pass

The last phase runs random rounds on channel 1. Each round sends two to four
pulses whose lengths are drawn around the pulse ends (0, 1, 3, 4, N_r - 1,
N_r and N_r + 2 samples) or anywhere up to 300, and takes ``ENABLE`` low one to
three times, for 1 to 4 cycles each, at a random point in them. A third of
the rounds write a new ring geometry in the first low, alternating between
N_r 512 and N_r 256 rings, and the old ring is then compared as well. The W
channel runs at 70 % or 10 % or is held through the lows, so the cuts also
meet a stalled pipeline. A run has 16 rounds, and ``+cut_rounds=N`` sets
another number, with the cycle watchdog raised by 10,000 cycles for each
round above 16.

The bound checkers ``lip_ingest_chk`` and ``lip_ingest_wr_chk`` hold the
stream and write handshake rules, W beats per burst, no 4 KB crossing, full
buffering before an AW, room in the response tracker, and counters that only
step forward together with their events. ``lip_ingest_chk`` also queues the
ring geometry of every header that the framing takes, in the cycle the header
is accepted, and checks that the slot stage (the gather in the CS build)
receives each header with exactly that geometry. The queue holds the four
headers that can be between the input and that stage (two in the skid, one
in each pipeline stage), and an assertion checks that it never overflows.
``lip_ingest_hdr_chk`` follows the framing of the accepted beats and checks
that every fall of ``ENABLE`` that meets a header or an open pulse is
followed by exactly one cut marker, in the first cycle that stage 1 can take
it behind the beats accepted before the fall, and that no other cut marker
is issued.

In the CS build the model gathers the lanes of each group as the interface
specification describes and commits a group write when lane 3 is decided, at
a resynchronization, when ``ENABLE`` falls, and when the group holds a pending
job's last count. The testbench drives the pending-job arrays of
``lip_ingest_if`` itself. Memory is compared sample by sample at the CS
addresses, so a lane written without its strobe, or a dropped pulse that
overwrites its neighbours in a block, fails the comparison. The order monitor
checks strobed lanes instead of slots: no status beat is sent while a block
beat of one of its lanes in the same ring geometry waits for its response. Every case of the table
above passes on the CS build too, and these cases are added:

.. list-table::
   :header-rows: 1

   * - Case (CS build)
     - Result
   * - overflow where lanes 0 and 1 of a group are written and lanes 2 and 3
       are dropped over unreleased pulses of the same blocks
     - pass
   * - segment starting at 2 mod 4 (as P0 = 5,942): a pending entry of the
       other channel for one of its counts, which must not act
     - pass
   * - job pending before its last pulse (lane 1) arrives, then the rest of
       the group in a second write
     - pass
   * - job pending after its last pulse (lane 0) was gathered, then lane 1
       alone
     - pass
   * - random mix with pending jobs whose last pulse is two or three counts
       ahead (the early writes are counted and must occur)
     - pass

The bound checkers ``lip_ingest_buf_chk`` and ``lip_ingest_cs_wr_chk`` hold
the one-port rules of the gather buffer (reads and writes never in two
cycles in a row, a held write alone), that no write of the next group passes
the drain at its cell pair, that the drain reads a followed pulse only behind
its landed writes, and the single-beat write rules (whole lanes strobed, W
only after its AW, room for every response).

``make test-ingest`` prints the rates below. These were printed on the RTL of
commit ``c71fa66``, whose ``rtl/ingest`` and ``dv/unit/ingest`` are those of
the release.

.. list-table:: Measured rates, both channels at once, 16 pulses each
   :header-rows: 1

   * - Build, memory
     - Channel 0 (N_r 256)
     - Channel 1 (N_r 1,024)
   * - RD, no stalls
     - 4,112 beats in 4,112 cycles
     - 16,400 beats in 16,400 cycles
   * - RD, W ready 40 %, AW ready 60 %
     - 4,112 beats in 4,112 cycles
     - 16,400 beats in 16,400 cycles
   * - CS, no stalls
     - 4,112 beats in 4,116 cycles
     - 16,400 beats in 16,404 cycles
   * - CS, W ready 40 %, AW ready 60 %
     - 4,112 beats in 4,116 cycles
     - 16,400 beats in 16,404 cycles

The test fails below 0.99 beats per cycle. Each channel has a write slave of
its own in this test, so with W ready 40 % of cycles a channel has about 0.4
W beats per cycle against the 1/8 it needs. At the top level both channels
share the W channel with the passes. ``test-top-collect`` and
``test-top-cs_collect`` (outside ``make test``) time a whole job while both
digitizers stream without pause, and the README gives their pass rates and
the slowdown of the passes beside full-rate ingest.
