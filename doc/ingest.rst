lip_ingest
==========

``lip_ingest`` takes the two digitizer streams and writes each pulse into its
channel's raw ring, one slot per pulse count, followed by the slot's status
words. The two channels are identical copies of ``lip_ingest_chan`` and share
nothing. Each channel keeps up with one beat per cycle indefinitely, including
the header beats, while memory answers with latency and backpressure. Only the
RD ring layout is built. The CS gather buffer is later work.

A channel is a chain of three blocks:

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
It ends a pulse in progress and makes the next header be taken as is. Beats
taken while ``ENABLE`` is 0 are dropped at the input, and after ``ENABLE``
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
* A pulse cut by ``ENABLE`` falling is finished as a short pulse (PADDED, and
  counted in ``SHORT``).
* An error response to a status word write is counted in ``WRITE_ERRORS``.
  That slot's status words are then whatever memory kept.
* The configuration and the release point are registered on entry, so a
  header is checked against a release point up to two cycles old. This is
  safe because the release point only moves forward.

Verification
------------

``make test-ingest`` runs ``dv/unit/ingest``. Both channels stream at the same
time with random stalls on the stream and on every AXI channel, against a
write slave with 20 to 120 cycles of response latency. A model of the
interface rules (``tb_ingest_model_pkg``) follows every beat that is taken and
predicts the ring, the status words and every counter. At each settle point
the testbench waits until the channel has finished, then compares all
counters and every sample and status word of every slot the model knows. The
slave also flags any byte written outside the ring and status areas, and a
separate monitor checks that no status word is sent while a sample burst of
its slot waits for its response, and that the last finished count never runs
ahead of its status word.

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
   * - no stalls, measured rate
     - 1,542 beats in 1,542 cycles
     - 6,150 beats in 6,150 cycles

The bound checkers ``lip_ingest_chk`` and ``lip_ingest_wr_chk`` hold the
stream and write handshake rules, W beats per burst, no 4 KB crossing, full
buffering before an AW, room in the response tracker, and counters that only
step forward together with their events.
