Interface
=========

Lippe-IFP is one synchronous block. Firmware configures the two digitizer
channels, which then stream pulses into raw rings in memory, and queues jobs
that each focus one segment of one channel. A job runs as a fixed program of
memory passes, and the block raises ``irq`` when a job ends, when it holds for
firmware, and on ingest events. This page gives everything that is seen at the
ports, the registers and in memory.

Ports
-----

All ports are synchronous to ``clk``. The top module is ``lip_top``.

.. list-table::
   :header-rows: 1

   * - Port group
     - Protocol
     - Notes
   * - ``clk``, ``rst_n``
     - clock, synchronous active-low reset
     - one clock domain, 333 MHz
   * - ``s_apb_*``
     - APB4 slave, 16-bit byte address, 32-bit data
     - registers, ``pslverr`` on unmapped addresses, wait states only
       after SUBMIT and UPDATE (see Queue slots)
   * - ``m_axi_*``
     - AXI4 master, 256-bit data, 40-bit address, 4-bit ID
     - INCR bursts of 32-byte beats, no 4 KB crossing
   * - ``s0_axis_*``, ``s1_axis_*``
     - AXI4-Stream slave, 32-bit ``tdata``
     - digitizer channels 0 and 1
   * - ``irq``
     - level, active high
     - OR of the enabled bits of ``IRQ_STATUS``

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``BUILD``
     - 0
     - 0 for the RD build, 1 for the CS build
   * - ``LOG2_N``
     - 14
     - log2 of the largest line, range or azimuth

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low,
``s_apb_pready``, ``s0_axis_tready``, ``s1_axis_tready``, every
``m_axi_*valid``, ``m_axi_bready`` and ``m_axi_rready`` are low, so no port
accepts or offers a transfer. Reset returns every control register (the job
staging bank included) to its reset value, which is 0 unless the register
tables give another, and clears every counter and status bit, the queue and
the completion records. Registers that show state read that state from
the first cycle after reset (``STATUS`` reads IDLE 1, ``BUILD`` the build and
its ``LOG2_N``, ``CHn_RELEASE`` 0). Memory contents, the spectrum store and the
parameter rows of the queue slots are not cleared. In the first cycle after
``rst_n`` rises the block accepts an APB access and a stream beat.

The memory port cannot abandon a transfer, so ``rst_n`` must be asserted
together with the reset of the AXI interconnect and memory behind ``m_axi_*``.
To reset the block alone, firmware first sets ``CTRL.QUIESCE`` and waits for
``STATUS.QUIESCED``. While QUIESCE is set the block issues no new AR or AW,
sends every W beat it owes for an AW already issued, and collects every R and
B. ``STATUS.QUIESCED`` is set once nothing is outstanding on any channel. A job
that is running when QUIESCE is set stalls, and resumes if QUIESCE is cleared
without a reset. Its stop by ABORT may wait for QUIESCE to be cleared before
its record is written.

After reset each digitizer channel discards beats up to and including the next
``tlast`` before it takes a header, because the digitizer may be in the middle
of a pulse.

Digitizer streams
-----------------

A pulse is one packet. Its first beat is the 32-bit pulse count, each further
beat is one sample (I in bits 15:0, Q in bits 31:16, both two's complement),
and ``tlast`` marks the last sample. A packet with ``tlast`` on its header beat
is a pulse of zero samples. A channel accepts one beat per cycle while it is
enabled and ring space allows.

A channel whose ``CHn_CTRL.ENABLE`` is 0 accepts and discards every beat once
it has finished the pulses it holds, so ``tready`` can stay low for a while
after ENABLE falls. On enable it discards through the next ``tlast`` as after
reset. The fall of ENABLE cuts the pulse that is open, however long the
channel's input is stalled, and that pulse ends with the samples accepted
before the fall applies. A cut pulse is flagged and counted as if ``tlast`` had
come with its last accepted sample (PADDED and ``SHORT`` below N_r samples). A
write of ``CHn_CTRL.ENABLE`` applies to
the beats the channel accepts from the second cycle after the write's access
phase. A beat accepted in the cycle right after the access phase is still
handled with the old setting, so a header there is taken (or discarded) before
the change. A write of ``CHn_GAP_LIMIT`` or ``CHn_DUP_WINDOW`` applies to the
headers the channel accepts from the second cycle after the write's access
phase, and an earlier header may meet either value.

Pulse counts are compared modulo 2^32. Let E be the count the channel expects
next (the last accepted count plus one) and d = (count - E) mod 2^32.

.. list-table:: Header outcome
   :header-rows: 1

   * - Case
     - Outcome
   * - no count accepted yet since reset, enable or resynchronization
     - the pulse is taken as is and sets E
   * - d = 0
     - the pulse is written to its slot
   * - 0 < d <= ``CHn_GAP_LIMIT``
     - a gap: the d missing pulses are written as zeros with the ZERO_FILLED
       flag, ``GAP_EVENTS`` counts one, ``GAP_PULSES`` counts d,
       ``GAP_FIRST`` captures E, then the pulse is written
   * - ``CHn_GAP_LIMIT`` < d < 2^31
     - a resynchronization: nothing is filled, ``RESYNCS`` counts one and the
       pulse is written
   * - 2^32 - d <= ``CHn_DUP_WINDOW``
     - a duplicate: the pulse is discarded and ``DUPLICATES`` counts one
   * - any other d
     - a resynchronization: ``RESYNCS`` counts one and the pulse is written

A pulse with fewer samples than N_r (the channel's ``CHn_CFG.LOG2_NR``) is
padded with zeros and flagged PADDED, and ``SHORT`` counts one. Samples beyond
N_r are discarded, the pulse is flagged TRUNCATED and ``LONG`` counts one.
SAMPLES and the mean and power sums cover the samples written to the ring
from received pulses, so neither padding nor samples beyond N_r count.
``PULSES``, ``SAMPLES``, ``SHORT``, ``LONG`` and the sums count a pulse when
its header outcome writes it and the overflow check lets it into the ring,
whatever the write responses. A duplicate, a pulse dropped for overflow and
a packet discarded after reset or enable count in none of them, and a
zero-filled pulse is counted in ``GAP_PULSES`` instead.

Ring and slot status
--------------------

Each channel writes a raw ring of 2^``LOG2_SLOTS`` slots at
``CHn_RING_BASE``. Pulse count c goes to slot s = c mod 2^``LOG2_SLOTS``.
Firmware must choose a ring that holds a whole segment, 2^``LOG2_SLOTS`` at
least N_p, because SUBMIT does not compare the two. ``CHn_CFG`` stores
whatever is written to its fields, and ingest behaviour is not specified
for a ``LOG2_NR`` outside 8 to ``LOG2_N`` or a ``LOG2_SLOTS`` above 20. In
the RD build the slot is at ``CHn_RING_BASE + s * N_r * 4``, one 32-bit raw
sample per cell (the CS layout follows below). After every
write of the slot's samples has its B response, the channel writes the slot's
status, two 32-bit words at ``CHn_STATUS_BASE + s * 8``:

.. list-table:: Slot status
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0 (at s * 8)
     - 31:0
     - pulse count held in the slot
   * - 1 (at s * 8 + 4)
     - 3:0
     - flags: 0 ZERO_FILLED, 1 PADDED, 2 TRUNCATED, 3 WRITE_ERROR

The other flag bits are 0. The status area must not overlap the ring. A raw
pass counts a slot as bad when its count word is not the expected pulse count
or its flags word is not 0.

Release point and overflow
--------------------------

Each channel has a release point RP. A slot is free to overwrite once the
pulse it holds is before RP. A pulse with count c is written only if
(c - RP) mod 2^32 < 2^``LOG2_SLOTS`` or (c - RP) mod 2^32 >= 2^31. Otherwise it
would overwrite a pulse that a job still needs, so it is dropped,
``OVERFLOWS`` counts one and ``IRQ_STATUS.OVERFLOWn`` is set. Its slot keeps
its old samples and status word, so a job that reads the slot flags it. A
dropped pulse still moves E past its count, so the next pulse is not seen as
a gap.

RP is the smallest P0 among the channel's jobs whose raw pass has not
completed. When there is none, RP is the floor. Submission rejects a P0 behind
RP, so every pending P0 lies less than 2^31 at or ahead of RP, and two of them
are ordered by the sign of their difference modulo 2^32. The floor can pass a
pending P0 (a firmware write, or the raw pass of an overlapping job), and that
job keeps its pulses protected all the same. The floor is 0 after reset. It
moves to P0 + N_p - L_sa of each job whose raw pass completes, and firmware
can move it by writing ``CHn_RELEASE``. Every move of the floor is forward
only: a value v is taken when (v - floor) mod 2^32 < 2^31 and ignored
otherwise. The new value reaches the overflow check a few cycles after the APB
write completes, so a pulse header that arrives just after the write can still
be checked against the old value. Firmware that must order a release against a
pulse reads ``CHn_RELEASE`` back first, because a read that returns the new
value means the check uses it too.

Ingest reports to the sequencer the last count it has finished (written with
its status word, or dropped). A job's raw pass starts only when that count has
reached P0 + N_p - 1 of the job's segment.

Changing a channel's ring geometry (``CHn_CFG``, ring and status bases) is
accepted only while ``CHn_CTRL.ENABLE`` is 0 and no job of that channel is
queued or active. Otherwise the write is ignored and ``IRQ_STATUS.CFG_REJECT``
is set. A job whose N_r differs from its channel's ``LOG2_NR`` is rejected.

A pulse that the channel is still finishing keeps the geometry under which
its header was taken: its N_r, slot count and bases hold for its samples,
padding and gap fills, its status word and, in the CS build, its group write.
A new geometry applies from the first pulse taken after the next enable, so
firmware may write it as soon as ENABLE is 0 (for example right after the
disable that cuts a pulse) without waiting for the cut pulse to be written.

CS ring layout
^^^^^^^^^^^^^^

The CS build keeps the same slots, slot status records and release rules, but
lays the ring out in the corner-turn order that pass S1 reads. With
L = 2^``LOG2_SLOTS`` and s = c mod L, raw sample (cell r, count c) is at

.. code-block:: text

   CHn_RING_BASE + (r >> 1) * L * 8 + s * 8 + (r & 1) * 4

The ring therefore takes N_r * L * 4 bytes, as in the RD build, and is made of
32-byte blocks. Block (cp, g) is at ``CHn_RING_BASE + (cp * L/4 + g) * 32`` and
holds cells 2cp and 2cp + 1 of slots 4g to 4g + 3, so the blocks of one cell
pair follow each other along the pulses. Inside the block the sample of cell
2cp + a and slot 4g + b is at byte (2b + a) * 4, which puts lane b of the
block (one pulse) in bytes 8b to 8b + 7. ``LOG2_SLOTS`` must be at least 2.

The four counts 4k to 4k + 3 (the same c >> 2) share every block of their
slots, and we call them a group, with count c in lane b = c mod 4. Ingest
gathers the pulses of a group on chip and then writes the group out: for
every cell pair cp from 0 to N_r/2 - 1 in order, one single-beat burst
(``awlen`` 0) to block (cp, g). The strobes of that beat cover the 8 bytes of
every lane that is written (a received pulse or a zero fill). A lane whose
pulse was dropped for overflow, and a lane the channel has not seen, have no
strobe, so their bytes in memory keep whatever they held. A group write with
no written lane sends nothing at all.

After every block beat of a group write has its B response, the channel
writes the status records of its written lanes in one beat at
``CHn_STATUS_BASE + 4g * 8``, with the strobes on bytes 8b to 8b + 7 of each
written lane. The records are those of the RD build (count in the low word,
flags in the high word). WRITE_ERROR is set in every record of the group
write when any of its block beats got SLVERR or DECERR.

A group is normally written out once the pulse of lane 3 has been gathered
(received, filled or dropped). It is written out early, with the lanes it has
so far, in three cases:

* before the pulse of a resynchronization is gathered;
* when ``CHn_CTRL.ENABLE`` falls (after the cut pulse is finished);
* when it holds the last pulse P0 + N_p - 1 of a queued or active job of the
  channel whose raw pass has not completed.

The lanes that arrive after an early write are gathered again and written by a
second group write of the same blocks, whose strobes cover only the new lanes.
When exactly the early write is made is free (a pulse that is already being
gathered can join it), so a block may be written in one or two parts. The
bytes and status records that end up in memory do not depend on the split,
but an error response counts once per beat that gets it, and only the lanes
of that part are marked.

.. list-table:: CS events in the ring
   :header-rows: 1

   * - Event
     - Lane bytes
     - Status record
   * - pulse received, N_r samples
     - written
     - count, flags 0
   * - gap fill
     - written, zero
     - count, ZERO_FILLED
   * - short pulse
     - written, zero beyond the last sample
     - count, PADDED
   * - long pulse
     - written, first N_r samples
     - count, TRUNCATED
   * - duplicate
     - not part of any group
     - unchanged
   * - overflow drop
     - no strobe, old bytes kept
     - unchanged
   * - write error on a block beat
     - as written by memory
     - count, WRITE_ERROR added
   * - error on the status beat
     - written
     - whatever memory kept

Every group write finishes in order. ``LAST_COUNT`` moves to the highest count
of a group write (written or dropped lane) when its status beat has its B
response, or, for a group write with no written lane, when every earlier
group write has finished. The pulses of a group that is still being gathered
are therefore not finished, which is why the last pulse of a pending job
forces an early write. A reset discards the group being gathered, and its
slots keep their old bytes and status records.

A job's P0 need not be a multiple of 4. With P0 = 5,942, for example, the
first group of the segment is counts 5,940 to 5,943, whose lanes 0 and 1
belong to the segment before. Its last group, counts 5,940 + N_p to
5,943 + N_p, holds the job's last two pulses in lanes 0 and 1, so the group
write of those two lanes is made early if the job is pending, and lanes 2 and
3 follow in a second write. Pass S1 reads whole blocks and uses only the lanes
of its segment, and only the status records of the segment's slots are
checked.

Memory port
-----------

Every burst is INCR with ``awsize``/``arsize`` 5 (32-byte beats), at most 256
beats, and never crosses a 4 KB boundary. ``awcache``/``arcache`` are 4'b0011,
lock, prot and qos are 0. Write IDs name the source and read ID 0 is the
corner-turn reader. B and R must be returned in order per ID, and the block
accepts B and R in every cycle outside reset.

.. list-table:: AXI IDs
   :header-rows: 1

   * - ID
     - Direction
     - Source
   * - 0
     - write
     - ingest channel 0
   * - 1
     - write
     - ingest channel 1
   * - 2
     - write
     - processing passes A, B, C, S1 and S2 (corner turn)
   * - 3
     - write
     - output pass
   * - 4
     - write
     - Doppler centroid results
   * - 0
     - read
     - every processing read

Ingest wins every write arbitration. W beats follow AW order. A SLVERR or
DECERR on an ingest write is counted in ``WRITE_ERRORS``, marks the slot's
status word WRITE_ERROR and sets ``IRQ_STATUS.WRERRn``, and ingest goes on. An
error on any processing read or write stops the active job (see Jobs).

Registers
---------

Registers are 32 bits wide at word-aligned addresses. Reserved bits read as 0
and ignore writes. A write-only register (WO) reads as 0. A write honours
``pstrb``, so a write with every strobe low changes nothing and sends no
command. An access to an address not listed,
including one that is not word-aligned, completes with ``pslverr`` and has no
effect, and reads return 0. ``pprot`` is ignored.

Global registers:

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C495046
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - BUILD
     - RO
     - 0 BUILD (0 RD, 1 CS), 11:8 LOG2_N
   * - 0x00C
     - CTRL
     - RW
     - 0 QUIESCE, 1 STEP
   * - 0x010
     - CMD
     - WO
     - 0 SUBMIT, 1 UPDATE, 2 RESUME, 4 ABORT0, 5 ABORT1
   * - 0x014
     - STATUS
     - RO
     - 0 IDLE, 1 ACTIVE, 2 HELD, 3 QUIESCED, 7:4 QUEUE_COUNT, 11:8 PASS,
       14:12 SLOT, 20:16 DONE_COUNT
   * - 0x018
     - SUBMIT_RESULT
     - RO
     - 0 DONE, 1 OK, 7:4 REASON, 10:8 SLOT
   * - 0x01C
     - UPDATE_SLOT
     - RW
     - 2:0 queue slot that UPDATE targets
   * - 0x020
     - UPDATE_RESULT
     - RO
     - 0 DONE, 1 OK, 7:4 REASON
   * - 0x024
     - IRQ_STATUS
     - W1C
     - see below
   * - 0x028
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
   * - 0x030
     - CH0_RELEASE
     - RW
     - read: release point RP; write: move the floor forward (bytes without
       strobe are taken from RP)
   * - 0x034
     - CH1_RELEASE
     - RW
     - as CH0_RELEASE

CMD bits are pulses. Writing several at once acts in the order SUBMIT, UPDATE,
RESUME, ABORT. A SUBMIT or UPDATE result is in place two cycles after the
APB write completes, which is in time for the next access. ``DONE`` of each
result is cleared by the next request of its kind and set again with its
result. The access that follows an accepted SUBMIT or UPDATE waits for the
copy into the queue slot (see Queue slots).

``STATUS.IDLE`` is 1 when nothing is outstanding on the memory port.
``STATUS.QUIESCED`` is ``CTRL.QUIESCE`` and IDLE. QUEUE_COUNT counts queued
and active jobs. PASS is the active pass (0 none, 1 R, 2 A, 3 W, 4 B, 5 C, 6 D,
7 T, 8 S1, 9 S2, 10 S3) and SLOT its job's slot. A pass that waits to start
(the raw pass waiting for ingest, for example) is shown already, and during a
hold PASS shows the pass that has just finished. DONE_COUNT is the number of
completion records waiting.

.. list-table:: IRQ_STATUS bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - JOB_DONE
     - a job ends without error or abort
   * - 1
     - JOB_ERROR
     - a job ends with an error response or by ABORT
   * - 2
     - HOLD
     - the sequencer holds at a pass boundary
   * - 4, 5
     - OVERFLOW0, OVERFLOW1
     - a pulse is dropped for ring overflow
   * - 6, 7
     - RESYNC0, RESYNC1
     - a channel resynchronizes
   * - 8, 9
     - GAP0, GAP1
     - a gap is zero-filled
   * - 10, 11
     - WRERR0, WRERR1
     - an ingest write gets an error response
   * - 12
     - QUIESCED
     - STATUS.QUIESCED rises
   * - 13
     - CFG_REJECT
     - a channel configuration write is ignored

A bit that is set in the same cycle as firmware clears it stays set.

Channel registers, at 0x040 for channel 0 and 0x060 for channel 1:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - CHn_CTRL
     - RW
     - 0 ENABLE
   * - 0x04
     - CHn_CFG
     - RW
     - 3:0 LOG2_NR (8 to ``LOG2_N``), 12:8 LOG2_SLOTS (at most 20)
   * - 0x08, 0x0C
     - CHn_RING_BASE_LO, _HI
     - RW
     - byte address, HI holds bits 39:32, bits 5:0 read as 0
   * - 0x10, 0x14
     - CHn_STATUS_BASE_LO, _HI
     - RW
     - byte address, as the ring base
   * - 0x18
     - CHn_GAP_LIMIT
     - RW
     - largest gap that is zero-filled, reset value 64
   * - 0x1C
     - CHn_DUP_WINDOW
     - RW
     - how far behind a duplicate may be, reset value 16

Completion records, one per ended job, oldest first, up to 16:

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x080
     - DONE_TAG
     - RO
     - 15:0 TAG, 18:16 SLOT, 20 CHANNEL, 31 VALID
   * - 0x084
     - DONE_STATUS
     - RO
     - 0 ABORTED, 1 READ_ERR, 2 WRITE_ERR, 3 SLOT_BAD, 4 SHIFT_SAT,
       5 NONFINITE, 7:6 ERR_RESP, 8 OUT_SAT
   * - 0x088, 0x08C
     - DONE_ERR_ADDR_LO, _HI
     - RO
     - start address of the burst that got the error response
   * - 0x090
     - DONE_SLOT_BAD
     - RO
     - ring slots of the segment whose status word was wrong
   * - 0x094
     - DONE_NONFINITE
     - RO
     - non-finite samples reaching the output pass (see Errors and stops)
   * - 0x098
     - DONE_POP
     - WO
     - any write removes the oldest record

The record registers show the oldest record while DONE_TAG.VALID is 1. A
DONE_POP with no record waiting has no effect. ``DONE_ERR_ADDR`` is 0 in a
record without an error response, and ``DONE_SLOT_BAD`` and
``DONE_NONFINITE`` are 0 for a job removed before it started. Records are
never overwritten, because SUBMIT keeps room for the record of every job it
accepts (see Jobs).

Job staging bank, written by firmware before SUBMIT:

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Fields
   * - 0x100
     - JOB_CTRL
     - 15:0 TAG, 16 CHANNEL, 17 MODE (0 RD, 1 CS),
       18 REPLICA (RD build, ignored by the CS build), 19 HOLD,
       21:20 FORMAT (0 SLC, 1 power binary32, 2 power uint16),
       26:24 LOOKS_RG - 1, 30:28 LOOKS_AZ - 1
   * - 0x104
     - JOB_SIZE
     - 3:0 LOG2_NR, 7:4 LOG2_NP
   * - 0x108
     - JOB_CHIRP_LEN
     - 14:0 N_c, chirp or replica length in samples
   * - 0x10C
     - JOB_APERTURE
     - 14:0 L_sa, azimuth overlap in pulses
   * - 0x110
     - JOB_AZ_START
     - 13:0 first valid azimuth output sample
   * - 0x114
     - JOB_P0
     - pulse count of the segment's first pulse
   * - 0x118, 0x11C
     - JOB_WORK_BASE_LO, _HI
     - work buffer
   * - 0x120, 0x124
     - JOB_OUT_BASE_LO, _HI
     - output image
   * - 0x128
     - JOB_OUT_STRIDE
     - bytes from one range cell's output line to the next
   * - 0x12C, 0x130
     - JOB_RTABLE_BASE_LO, _HI
     - range window table, or replica
   * - 0x134, 0x138
     - JOB_ATABLE_BASE_LO, _HI
     - azimuth window table
   * - 0x13C, 0x140
     - JOB_DCE_BASE_LO, _HI
     - Doppler centroid results
   * - 0x144
     - JOB_OUT_SCALE
     - binary32 factor of both power formats, applied once per pixel
   * - 0x148, 0x14C
     - JOB_AUX_BASE_LO, _HI
     - auxiliary buffer of the CS program
   * - 0x180 to 0x1FC
     - JOB_GEO0 to JOB_GEO31
     - geometry words, defined in the arithmetic specification

Every base is a 40-bit byte address, bits 31:0 in LO and bits 39:32 in
bits 7:0 of HI, whose bits 31:8 read as 0. ``DONE_ERR_ADDR_HI`` has the same
layout. ``JOB_P0``, ``JOB_OUT_STRIDE``, ``JOB_OUT_SCALE``, ``JOB_GEO0`` to
``JOB_GEO31``, ``CHn_GAP_LIMIT`` and ``CHn_DUP_WINDOW`` hold all 32 bits. A
field narrower than its register keeps only its own bits, and the other bits
read as 0.

The staging bank is read-write and keeps its values after SUBMIT, so firmware
only rewrites what changes from one job to the next. Ingest statistics, at
0x200 for channel 0 and 0x280 for channel 1, are read-only:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Meaning
   * - 0x00, 0x04
     - PULSES_LO, _HI
     - received pulses written to the ring (zero-filled ones are in
       GAP_PULSES)
   * - 0x08, 0x0C
     - SAMPLES_LO, _HI
     - received samples written to the ring
   * - 0x10
     - GAP_EVENTS
     - gaps filled
   * - 0x14
     - GAP_PULSES
     - pulses zero-filled
   * - 0x18
     - GAP_FIRST
     - first missing count of the latest gap
   * - 0x1C
     - DUPLICATES
     - pulses dropped as duplicates
   * - 0x20
     - RESYNCS
     - resynchronizations
   * - 0x24
     - SHORT
     - pulses padded
   * - 0x28
     - LONG
     - pulses truncated
   * - 0x2C
     - OVERFLOWS
     - pulses dropped for ring overflow
   * - 0x30
     - WRITE_ERRORS
     - ingest write error responses
   * - 0x34
     - LAST_COUNT
     - last count finished
   * - 0x38
     - LAST_VALID
     - 0 LAST_COUNT is valid
   * - 0x40, 0x44
     - SUM_I_LO, _HI
     - sum of I over received samples, two's complement
   * - 0x48, 0x4C
     - SUM_Q_LO, _HI
     - sum of Q
   * - 0x50, 0x54
     - POWER_LO, _HI
     - sum of I*I + Q*Q

Counters wrap and are cleared only by reset. A 64-bit value is read LO first.
The read of LO captures the HI word of the same counter, and that HI word
always returns the value captured by the latest read of its own LO word, so the
pair is atomic even with reads of other counters in between.

Jobs
----

A job focuses pulses P0 to P0 + N_p - 1 of one channel. Its valid range cells
are 0 to N_r - N_c - 1, and its output covers N_p - L_sa azimuth samples,
starting at the IFFT output sample ``AZ_START`` and continuing modulo N_p.
Firmware chooses ``AZ_START`` from the geometry. For a zero centroid it is
L_sa/2. A centroid f_dc moves every target's focused position against its
beam centre by f_dc/K_a seconds (K_a the Doppler rate), so firmware adds that
offset in pulses, and L_sa must cover the aperture plus the variation of that
offset across the swath. The next segment of the channel starts at
P0 + N_p - L_sa.

SUBMIT validates the staging bank and copies it into a free queue slot. The
first failing check gives the reason:

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Check
   * - MODE_ABSENT
     - 7
     - MODE is a mode of this build
   * - BAD_SIZE
     - 2
     - LOG2_NR and LOG2_NP are 8 to LOG2_N
   * - NR_MISMATCH
     - 9
     - LOG2_NR equals the channel's CHn_CFG.LOG2_NR
   * - BAD_CHIRP
     - 3
     - N_c is a multiple of 4 from 4 to N_r/2
   * - BAD_APERTURE
     - 4
     - L_sa is a multiple of 8 below N_p/2
   * - BAD_TRIM
     - 10
     - AZ_START is below N_p
   * - BAD_FORMAT
     - 11
     - FORMAT is 0, 1 or 2 (both builds write every format)
   * - BAD_LOOKS
     - 6
     - LOOKS_RG and LOOKS_AZ are both 1 when FORMAT is SLC (the power
       formats take any looks from 1 to 8 per axis)
   * - BAD_ALIGN
     - 5
     - every base of the job, including one that its mode does not use, is
       64-byte aligned, OUT_STRIDE is a multiple of 64 and at
       least floor((N_p - L_sa) / LOOKS_AZ) * e, with e = 8 for SLC, 4 for
       power binary32 and 2 for power uint16
   * - RELEASED
     - 8
     - (P0 - RP) mod 2^32 < 2^31 for the job's channel
   * - QUEUE_FULL
     - 1
     - fewer than eight jobs are queued or active
   * - RECORD_FULL
     - 13
     - the jobs queued or active plus the records waiting are fewer than 16

Jobs below 1,024 range samples are legal and bit-exact, and may run pass C or
S2 below full rate.

An accepted SUBMIT or UPDATE reads REASON 0.

The checks see the queue as it stands in the request cycle, which is the
cycle after the access phase of the CMD write. A job that ends in the request
cycle (its completion record is written in that cycle) has left the queue, so
its slot is free for the SUBMIT and it counts once, as a record. Jobs that an
ABORT of the same write removes still count for its SUBMIT, which acts first,
so with eight jobs queued or active the SUBMIT is rejected with QUEUE_FULL.
RECORD_FULL compares ``QUEUE_COUNT`` + ``DONE_COUNT`` with 16, and a
DONE_POP whose write completed before the CMD write has removed its record
already. Every accepted job thus has room for its record, and firmware may
leave up to eight records unread with eight jobs queued.

An accepted job gets the queue slot number in ``SUBMIT_RESULT.SLOT``. Jobs run
one at a time in submission order, whatever their channel. A job's raw pass
waits until ingest has finished its whole segment, and the jobs behind it wait
too.

UPDATE copies the staging geometry words (``JOB_GEO0`` to ``JOB_GEO31``) and
``JOB_AZ_START`` into the queued or active job in slot ``UPDATE_SLOT``. The new
values are used from the pass start that the cut-off under Queue slots gives,
never inside a pass. UPDATE to a slot that holds no
job fails with NO_JOB (12), and one whose AZ_START is not below the job's N_p
fails with BAD_TRIM (10). A failed UPDATE changes nothing.

A job with ``JOB_CTRL.HOLD`` holds after its raw pass, and with ``CTRL.STEP``
set the sequencer holds after every pass but the last, whose end is the end of
the job. At a hold ``STATUS.HELD`` and
``IRQ_STATUS.HOLD`` are set, every write of the finished pass has its B
response, and memory reflects the pass exactly. RESUME continues with the next
pass. RESUME while not held has no effect. A held job is still the active job
of its channel, so ABORT of that channel stops it at the hold without a
RESUME, and it ends with one ABORTED record.

Queue slots
^^^^^^^^^^^

Each queue slot keeps its job's parameter set in a RAM, 26 rows of 64 bits.
An accepted SUBMIT copies the staging bank into the slot's 26 rows, and an
accepted UPDATE copies the geometry words and ``AZ_START``, which fill 17 of
them, one row per cycle. Every pass start loads the slot's 26 rows into the
active parameter bank the same way, and a pass uses that bank only. One
engine makes the copies and the loads, one at a time, so the bank never holds
a mix of two sets and no load reads a row that a copy is writing.

Cycles below are counted from the access phase of the CMD write, cycle 0
(PSEL, PENABLE and PREADY high). The request cycle is cycle 1. The copy of an
accepted request is granted in cycle 2 if no load runs then, and it writes
its rows in cycles 4 to 29 for SUBMIT and 4 to 20 for UPDATE. When SUBMIT
and UPDATE are written together, the UPDATE copy is granted in cycle 30,
right after the SUBMIT copy. A load granted in cycle G reads the rows in
cycles G + 1 to G + 26 and its pass starts in cycle G + 29. The engine takes
a waiting copy ahead of a waiting load. It grants the next request 28 cycles
after the grant of a SUBMIT copy, 19 after an UPDATE copy and 27 after a
load, or in the cycle after a load is cancelled.

The APB access that follows a CMD write with an accepted SUBMIT or UPDATE,
whatever its address, is held with PREADY low until the cycle after the last
row of the copy is written. It completes in cycle 30 after a SUBMIT, 21 after
an UPDATE and 49 after both, at the earliest. A load granted in cycle 1 or
before delays the copies by up to 26 cycles, so the access completes by
cycle 75, and an access phase that begins in cycle 2 sees PREADY low for at
most 73 cycles. The staging bank therefore cannot change under a copy, and
the access that waited already sees the result. After a rejected request
there is no wait.

The sequencer asks for the load of a job's first pass once the job is the
oldest in the queue, its SUBMIT copy is written and no job is active. It asks
for the load of a later pass in the cycle after the previous pass completes,
or after the request cycle of RESUME at a hold, and for the raw pass not
before ingest has finished the segment. The load is granted in the cycle it is
asked for unless a copy runs or waits then, and 47 cycles later at most (a
SUBMIT copy and an UPDATE copy from one CMD write). The pass therefore starts
29 to 76 cycles after its load was asked for. A job is active from the grant
of its first load, and ``STATUS`` shows it as active from the next cycle.

The cut-off for UPDATE is the load grant. An UPDATE reaches the first pass
start of its job whose load is granted after the UPDATE's request cycle. A
load granted in the request cycle or before it runs with the old values, and
the copy waits for it. For example, an UPDATE in the held pass boundary
reaches the next pass, and so does an UPDATE whose request cycle is G - 1 for
a load that would be granted in G, because the copy is granted first and the
load waits for it. An UPDATE whose request cycle is G or G + 1 reaches only
the pass after.

ABORT of the active job's channel whose request cycle falls in a load, from
its grant G to G + 28, cancels the load. The pass does not start, and the job
ends with ABORTED and one record, as a stop at a pass boundary. When that is
the job's first load, the job has made no memory traffic. An ABORT whose
request cycle is the cycle a first load would be granted removes the job
while it is still queued, with the same record. Queued jobs of the channel
that the same ABORT removes end in its request cycle, while the cancelled job
ends when its stop completes, so their records come ahead of its own, as for
any stop (see "Errors and stops").

Jobs that end in the same cycle write their records in this order: the
active job, then the queued jobs that ABORT removes in submission order, a
job submitted in that cycle last. With eight jobs queued, one CMD write with
SUBMIT, ABORT0 and ABORT1 whose request cycle is the cycle the active job
ends gives nine records in one cycle: the active job's, the seven queued
jobs' and the new job's, all but the first with ABORTED. The new job takes
the ended job's slot, so two of these records name the same slot. A copy
whose job is removed still runs, and the next access waits for it.

A reset abandons a copy or a load. The queue and the record store are empty
after reset, and an access that was held completes in the first cycle after
``rst_n`` rises, like any access in that cycle. Rows written before the reset
stay in the RAM, and no job reads a slot's rows before its own SUBMIT copy is
written.

Pass program
------------

An RD job runs the passes R, A, W, B, C, D in that order.

.. list-table::
   :header-rows: 1

   * - Pass
     - Reads
     - Writes
   * - R
     - range window table (N_c binary32), or replica (N_c complex)
     - spectrum store (on chip)
   * - A
     - ring slots of the segment and their status words
     - work buffer, valid range cells
   * - W
     - azimuth window table (N_p binary32)
     - spectrum store
   * - B
     - work buffer
     - work buffer, azimuth spectra in place
   * - C
     - work buffer
     - work buffer, filtered in place
   * - D
     - work buffer
     - output image

A CS job runs the passes T, S1, S2, S3 in that order.

.. list-table::
   :header-rows: 1

   * - Pass
     - Reads
     - Writes
   * - T
     - range window table (N_r binary32), then azimuth window table (N_p
       binary32)
     - spectrum store, range window in the low word and azimuth window in
       the high word of each entry
   * - S1
     - slot status words of the segment, then the CS ring, one cell pair at
       a time
     - auxiliary buffer (every range cell) and the Doppler centroid results
   * - S2
     - auxiliary buffer, one Doppler bin line at a time
     - work buffer, valid range cells
   * - S3
     - work buffer
     - output image

S1 is the raw pass of the CS program. It starts only when ingest has
finished the segment, it checks every slot status word of the segment and
writes the Doppler centroid results exactly as pass A does, and a job with
``JOB_CTRL.HOLD`` holds after it. S2 reads every cell of an auxiliary line but
writes only the valid range cells 0 to N_r - N_c - 1, and S3 writes the same
output image as pass D.

The arithmetic of each pass is in the arithmetic specification. The azimuth
window table is indexed relative to the Doppler centroid, as that
specification describes, and it also gives the entry of the CS range window
table that each range frequency bin uses.

Memory layouts
--------------

Every base address is 64-byte aligned. A complex binary32 sample is 8 bytes,
real part at the lower address.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Layout
   * - raw ring, RD build
     - slot s at ring base + s * N_r * 4, cell r at + r * 4
   * - raw ring, CS build
     - cell r of slot s at ring base + (r >> 1) * L * 8 + s * 8 + (r & 1) * 4,
       L the ring length in slots
   * - slot status
     - two words per slot at status base + s * 8
   * - range window table
     - N_c binary32 values in the RD build and N_r in the CS build, entry i at
       base + i * 4
   * - replica
     - N_c complex binary32 samples, sample i at base + i * 8
   * - azimuth window table
     - N_p binary32 values at base + i * 4
   * - work buffer
     - blocks of 2 range cells by 4 pulses (or Doppler bins); block (cp, pq)
       at work base + (cp * N_p/4 + pq) * 64; sample (cell 2cp + a,
       pulse 4pq + b) at block + (2b + a) * 8
   * - output image
     - row R at out base + R * OUT_STRIDE, pixel J at + J * e, with the
       rows, pixels and element size e of the job's format (see Output
       formats)
   * - auxiliary buffer (CS)
     - one line per Doppler bin k, all N_r range cells; sample (cell r,
       bin k) at aux base + (k * N_r + r) * 8

The work buffer takes (N_r - N_c) * N_p * 8 bytes. Only cell pairs below
(N_r - N_c)/2 are written. In the CS build the second index of a work block
always counts Doppler bins, because S2 writes it from the range lines of
Doppler bins 4pq to 4pq + 3.

The auxiliary buffer takes N_r * N_p * 8 bytes, so 2 MB at 512 by 512. Every
line is written in full, because S2 needs the whole range line for its range
FFT. A segment of the CS ring occupies the same slots as in the RD ring, and a
cell pair's N_p pulses lie in N_p/4 consecutive 32-byte blocks (cp, g), plus
one more when P0 is not a multiple of 4, wrapping from g = L/4 - 1 to 0. For
example, with P0 = 5,942 and 2^13 slots the first pulse is in slot 5,942,
which is lane 2 of block (cp, 1,485), and the last pulse of a segment of
1,024 is in slot 6,965, which is lane 1 of block (cp, 1,741).

The auxiliary buffer, the work buffer, the Doppler centroid results and the
output image must not overlap each other or the ring, because S2 reads the
auxiliary buffer while it writes the work buffer.

Output formats
--------------

Pass D (and S3 in the CS build) writes the output image in the format that
``JOB_CTRL.FORMAT`` selects. In every format a row holds one range cell, or one
group of range looks, along azimuth. With N_v = N_r - N_c valid range cells,
N_k = N_p - L_sa kept azimuth samples and L_r, L_a the looks:

.. list-table::
   :header-rows: 1

   * - FORMAT
     - Pixel
     - e (bytes)
     - Rows
     - Pixels per row
   * - 0 SLC
     - complex binary32, real part at the lower address
     - 8
     - N_v
     - N_k
   * - 1 power binary32
     - binary32 detected power
     - 4
     - floor(N_v / L_r)
     - floor(N_k / L_a)
   * - 2 power uint16
     - unsigned 16-bit detected power, scaled
     - 2
     - floor(N_v / L_r)
     - floor(N_k / L_a)

Pixel J of row R is at ``OUT_BASE + R * OUT_STRIDE + J * e``, little-endian.
Azimuth index j of a range cell is the IFFT output sample (j + AZ_START) mod
N_p, so the trim by ``AZ_START`` and the overlap L_sa act in the power formats
exactly as in SLC. Power pixel (R, J) sums cells L_r R to L_r R + L_r - 1 and
azimuth indices L_a J to L_a J + L_a - 1, and the range cells and azimuth
samples left over past the last whole group are dropped. The power
arithmetic, its order, the scaling by ``JOB_OUT_SCALE``, the rounding and
saturation of the uint16 format and the handling of NaN and infinity are
given bit-true in the arithmetic specification under Detected power. SLC
takes one look per axis.

``OUT_BASE`` is 64-byte aligned, and ``OUT_STRIDE`` must be a multiple of 64
and at least the row length, pixels per row times e. SUBMIT checks both (see
Jobs), so every row starts on a 64-byte boundary and rows never overlap.

Each row is written with INCR bursts of whole 64-byte blocks (two beats) of
ID 3, up to 16 beats each, never across a 4 KB boundary. Every byte of every
row is written exactly once, and no byte outside the rows is written. When
a row's length is not a multiple of 64 bytes, its final block carries the
last pixels with their strobes set and every byte past the row end with its
strobe low, and a beat of that block may have no strobe set at all. For
example, with N_k = 248 and a start that does not wrap the row, a uint16 row
of 49 pixels (L_a = 5) takes 98 bytes. Its first block is written whole, and
in its second block the first beat has every strobe set and the second beat
only strobes 0 and 1 (pixel 48). With L_a = 6 the row has 41 pixels and 82
bytes, so the second block has strobes 0 to 17 set in its first beat and
none in its second. The cut of a row into bursts and the order of the
bursts are free. When ``AZ_START`` wraps a row it is written in two runs,
and the block where they meet is written twice, each time with the strobes
of its own run only.

The output pass takes two samples per cycle in every format and with any
looks. A power format adds no stall on the stream that the SLC format does
not have.

A uint16 pixel that saturates sets ``DONE_STATUS.OUT_SAT`` for the job. The
SLC and power binary32 formats never set it.

Doppler centroid results
------------------------

During the raw pass (A in the RD build, S1 in the CS build) the block
correlates every raw sample with the sample of the same range cell one pulse
earlier, so that firmware can estimate the Doppler centroid at the hold after
that pass. The range line is cut into blocks of 64 cells, block b holding
cells 64b to 64b + 63, which gives N_r/64 blocks per job. With x_p[r] = I + jQ
the raw sample of pulse p and cell r, as read from the ring (zero-filled
pulses included), each block gets the lag-one sum

.. code-block:: text

   C_b = sum over p = 1 .. N_p - 1 and r = 64b .. 64b + 63 of x_p[r] * conj(x_{p-1}[r])

so Re C_b adds I_p I_{p-1} + Q_p Q_{p-1} and Im C_b adds
Q_p I_{p-1} - I_p Q_{p-1} for every cell of the block and every pulse after
the first. The products and sums are exact integer arithmetic on the int16
values. Each part is held as a 64-bit two's complement number and wraps modulo
2^64, although at the largest segment no sum can exceed 2^51 in magnitude.
The centroid follows from the phase of C_b, as f_dc = PRF arg(C_b) / 2 pi up
to the ambiguity number.

.. list-table:: Results of block b at ``JOB_DCE_BASE``
   :header-rows: 1

   * - Offset
     - Bytes
     - Content
   * - 16b
     - 8
     - Re C_b, little-endian
   * - 16b + 8
     - 8
     - Im C_b, little-endian

The results take N_r/4 bytes (64 bytes at N_r = 256, 4 KB at N_r = 16,384).
Every job writes them after the last sample of its raw pass, with write ID
4, in INCR bursts of whole beats with every strobe set, split at 4 KB
boundaries. The raw pass ends only after each of these bursts has its B
response, so the results are in memory at the hold. The result area must not
overlap the ring or the buffer that the raw pass writes (work or aux), because
the order of these writes against the other writes of the same pass is free.
The sums do not depend on the order in which the raw pass reads the ring, so
both builds give the same results for the same raw data.

A job stopped during its raw pass leaves the result area undefined. Bursts
whose address was already issued are completed, and no further burst follows.

Errors and stops
----------------

An error response on a processing read or write, or ABORT of the active job's
channel, stops the active job. The block issues no new reads or writes for it,
discards the data of reads in flight, completes the writes it owes, flushes
the datapath, and then writes the job's completion record with ABORTED or
READ_ERR/WRITE_ERR, the response and the burst address of the first error, and
sets ``IRQ_STATUS.JOB_ERROR``. The next queued job then starts. ABORTn also
removes every queued job of channel n, each with a completion record marked
ABORTED. The other channel's jobs and both ingest channels go on.

The removed jobs end at once, in submission order, so their records come ahead
of the record of an active job that the same ABORT stops. READ_ERR and
WRITE_ERR are set for every kind of error response the job received up to its
record, and ERR_RESP (the AXI response code as received, 2 for SLVERR or 3 for DECERR)
and the address belong to the first. A read error response in the same
cycle as a write error response sets only WRITE_ERR. ABORTED is set when
ABORT stopped the job, also when an error response arrived in the same
cycle.

A non-finite sample reaching the output pass is counted in
``DONE_NONFINITE``, once per complex sample whose real or imaginary part is an
infinity or a NaN, and the first such sample sets NONFINITE. The count
covers every valid range cell at every kept
azimuth index (below N_p - L_sa), whatever the format and the looks. The SLC
format writes such a sample as it is, and the power formats take it into the
sum as the arithmetic specification describes. A uint16 pixel that saturates
sets OUT_SAT. A slot whose status word does not show the expected count with
no flags is counted in ``DONE_SLOT_BAD`` and sets SLOT_BAD. None of these
stops the job.

Meeting points
--------------

Where requests can meet on one resource, the outcome is:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - UPDATE whose request cycle is the cycle a load of its job is granted
     - the load and its pass use the old values; the update reaches the next
       pass start (see Queue slots)
   * - UPDATE one cycle before a load would be granted
     - the copy goes first, and the load waits and uses the new values
   * - ABORT during a load of the channel's active job
     - the load is cancelled and the job ends with one ABORTED record
   * - SUBMIT with eight jobs queued or active
     - rejected with QUEUE_FULL, queue unchanged
   * - SUBMIT with QUEUE_COUNT + DONE_COUNT at 16
     - rejected with RECORD_FULL, queue unchanged
   * - SUBMIT in the cycle a job ends
     - the ended job's slot is free for that SUBMIT, and the ended job counts
       as a record for RECORD_FULL
   * - several jobs end in one cycle
     - their records are written in the order given under Queue slots
   * - ABORT in the cycle the active job ends normally
     - the job's record shows a normal end; ABORT then removes the channel's
       queued jobs only
   * - ABORT of a channel with no active job
     - removes its queued jobs
   * - ingest and processing writes in the same cycle
     - ingest wins the AW; W beats follow AW order
   * - CHn_RELEASE write in the cycle a job's raw pass completes
     - the floor takes the further of the two values
   * - ingest pulse in the cycle RP moves
     - when a raw pass completes, the pulse is checked against RP before
       the move; when a CHn_RELEASE write moves RP, either order is allowed
   * - two SUBMITs in one CMD write
     - not possible, SUBMIT is one bit
   * - DONE_POP with no record waiting, in the cycle a record is written
     - no effect; the new record stays
   * - CTRL.STEP written within a few cycles of a pass completing
     - the order is free: the job holds at this boundary or runs on to the
       next one. Firmware that needs a hold sets STEP before the pass
       completes
   * - RESUME in the cycle a hold begins, or before it
     - no effect, since the job is not yet held. Firmware writes RESUME
       after it has seen STATUS.HELD or IRQ_STATUS.HOLD
   * - CS build: a job is submitted, or its last pulse is gathered, while the
       next pulse of the same group arrives
     - the next pulse joins either the early group write or the one after
       it; the ring and status records end the same
