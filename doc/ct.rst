Corner turn
===========

``lip_ct`` is the only unit that reads memory for processing, and it writes
the results of passes A, B and C, and in the CS build of S1 and S2. It has
three parts that run independently
once a pass has started: a reader that issues bursts and collects the data in
a return buffer, an emitter that turns the returned beats into the read
stream, and a writer that packs the returning stream into work buffer blocks.
The pass parameters are registered on ``start``, the parts begin one cycle
later, and ``busy`` stays high until all three are idle.

Reader
------

The reader walks the addresses of the pass as bursts. Before an AR goes out,
the reader takes room for all of its beats from the 256-entry return buffer
(8 KB, one ``lip_ram_1r1w`` of 256 x 256 bits). The room comes back when the
emitter takes the beat out. Because of that reservation an R beat can always
be written, so ``lip_rd_if`` has no R ready, and a slow consumer only holds up
new ARs. Reads use the single ID 0, so beats return in issue order and need no
tags.

.. list-table:: Reads per pass
   :header-rows: 1

   * - Pass
     - Bursts
   * - R
     - range window table (N_c x 4 bytes) or replica (N_c x 8 bytes), up to 16
       beats
   * - W
     - azimuth window table (N_p x 4 bytes), up to 16 beats
   * - A
     - first the slot status words of the segment, one beat of four slots per
       read, then each ring slot in pulse order, up to 16 beats
   * - B, D
     - every block of the work buffer in address order, one 2-beat burst each
   * - C
     - blocks (cp, g) with g outer and cp inner, one 2-beat burst each

   * - T
     - range window table (N_r x 4 bytes), then azimuth window table
       (N_p x 4 bytes), 2-beat bursts
   * - S1
     - first the slot status words as in pass A, then for each cell pair in
       order the blocks of the segment in pulse order, one beat per read
   * - S2
     - the auxiliary buffer in address order, one 2-beat burst per eight
       samples
   * - S3
     - as D

Every burst is split at 4 KB boundaries. With 2-beat reads the 256 entries
allow up to 128 reads in flight, and at 250 cycles of latency a stream of two
samples per cycle needs about 63 of them.

Emitter
-------

The emitter moves beats from the return buffer into a 4-beat FIFO and splits
the head beat into stream samples, one per cycle. A sample is launched only
when the 8-entry output FIFO has room for it, counting the samples still in
the pipeline, so the pipeline never stalls and backpressure never reaches
through it. Every sample passes through three pipeline stages: a register
after the beat select, then the two stages of ``lip_i2f`` in pass A or a plain
delay in the other passes.

.. list-table:: Read stream
   :header-rows: 1

   * - Pass
     - Samples per beat
     - ``last``
     - ``tag``
   * - R
     - 8 window values or 4 replica samples on lane 0
     - end of the table
     - 0
   * - W
     - 8 window values on lane 0
     - end of the table
     - 0
   * - A
     - 8 raw samples, converted, on lane 0
     - end of each pulse
     - pulse number
   * - B, D
     - 2 beats of (cell 2cp, cell 2cp+1)
     - end of each cell pair
     - cp
   * - C
     - 2 beats of (cell 2cp, cell 2cp+1)
     - end of each group
     - g in 7:2, bin in 1:0
   * - T
     - 8 window values on lane 0
     - end of each table
     - 0 for the range table, 1 for the azimuth table
   * - S1
     - up to 4 pulses of (cell 2cp, cell 2cp+1), converted
     - end of each cell pair
     - cp
   * - S2
     - 4 samples on lane 0
     - end of each Doppler bin line
     - bin
   * - S3
     - as D
     - as D
     - as D

``eop`` is asserted with the last sample of the pass. In passes A and S1
each accepted sample is also sent on ``raw`` one cycle later, so ``lip_dce``
sees exactly the samples the datapath took. Note that ``raw`` has no ready.
In pass A ``raw.data`` is the sample of the pulse line. In S1 ``raw.data`` is
cell 2cp and ``raw.data_odd`` cell 2cp+1 of one pulse, in the order of the
read stream (cell pair outer, pulses P0 to P0 + N_p - 1 inner), with
``raw.last`` on the last pulse of each cell pair. ``raw.data_odd`` is 0 in
pass A.

The status beats of pass A are checked here as they arrive. Slot s of the
segment is good when its first word holds P0 + j and bits 3:0 of its second
word are zero. Up to four slots are checked per beat, and
``evt.slot_bad`` is then pulsed once per bad slot, one pulse per cycle. The
status words of slots outside the segment that share a beat with it are
ignored. The ring must have at least four slots.

Writer
------

The writer collects complete blocks as pairs of 256-bit W beats in an 8-beat
FIFO. An AW is issued only for a block whose two beats are both in the FIFO,
and the W beats are sent only for AWs already accepted. The W beats owed to
the memory port are therefore always at the head of the FIFO, which is what
makes a stop safe. Passes B and C pack two stream beats into one W beat in
the order they arrive, and B writes blocks in address order while C writes
them in group order, both in place. Up to 256 writes may wait for their B
response.

Write-combining buffer
^^^^^^^^^^^^^^^^^^^^^^

Pass A receives one range line per pulse and keeps cells 0 to N_r - N_c - 1.
The buffer holds four lines, one per pulse of a group, each in its own
one-port ``lip_ram_sp`` of 2^(LOG2_N-1) words of two cells (128 bits). A
sample pair is written as one word when its odd cell arrives. Block (cp, pq)
is read out as two beats: beat 0 from lines 0 and 1 and beat 1 from lines 2
and 3, both at word cp.

The buffer behaves as a FIFO per cell pair. A block can be drained as soon as
pulse 4pq + 3 has written cell pair cp, so the drain runs alongside the
fourth pulse instead of after it. The next group may write cell pair cp of a
line only after block (cp, pq) has been read out. For example, with
N_r = 2,048 and N_c = 128 the drain of group pq has about 2,000 cycles of
lead before the first pulse of group pq + 1 catches up with it, and only a W
channel that is slower than that for a whole group stalls the input. The
drain stalls on a full W FIFO and never overwrites a block.

One port per line is enough because neither side uses it often. A line is
written at most every other cycle, since a word needs an even and an odd
cell, and read at most every other cycle, since the drain alternates between
lines 0 and 1 and lines 2 and 3. When a drain read and a write meet on one
line, the read takes the port and the write waits in a holding register. It
is written in the next cycle, when its line cannot be read and no other write
can arrive, so one register serves all four lines and the input never waits
for it. The rates are therefore those of a two-port buffer, cycle for cycle.
The checker asserts that a held write never meets a read of its line or a
second write.

At full size the buffer is four lines of 8,192 words. The one-port layout
tiles them into 64 ``fakeram7_2048x39`` macros, where two-port RAMs took 512
``fakeregfile_128x64`` macros of about the same total area.

CS modes
--------

The CS build reuses the three parts with four more pass types. Pass T is a
table pass like W, with two lines. S3 is pass D in every respect. S1 and S2
are described below.

S1 reads the CS ring, whose blocks hold 2 cells by 4 slots (32 bytes, one
beat). After the status beats, which are read and checked exactly as in pass
A, the reader walks the cell pairs cp = 0 to N_r/2 - 1. For each it reads
N_p/4 blocks starting at block g0 = (P0 mod L)/4, plus one more when P0 is not
a multiple of 4, and wraps from block L/4 - 1 to block 0 of the same cell
pair. Each read is one beat, so up to 256 reads are in flight. The emitter
skips the first P0 mod 4 pulses of the first beat of a line and stops after
the last pulse of the line, which is in the middle of the last beat when P0
is not a multiple of 4. For P0 = 5,942 and N_p = 1,024 each line is 257
beats, of which the first gives pulses 2 and 3 and the last pulses 0 and 1. Both lanes of a pulse
are converted by their own ``lip_i2f``, exactly as in pass A.

The S1 write stream is two lanes of Doppler bins, and the write-combining
buffer runs in its transposing mode to turn them into range lines. One W beat
holds four cells of one bin, so two cell pairs are combined: the buffer keeps
cell pair 2q in lines 0 and 1 and cell pair 2q + 1 in lines 2 and 3, bin k in
line k mod 2 (or 2 + k mod 2) at word k/2. Beat (q, k) is lines k mod 2 and
2 + k mod 2 at word k/2, with cells 4q to 4q + 3 in address order, and is
written as a one-beat burst to aux base + (k * N_r + 4q) * 8. Beats leave in
the order q outer, k inner. Bin k of pair 2q + 2 may be written only after
beat (q, k) has been read out, and beat (q, k) only after pair 2q + 1 has
written bin k, so the buffer is again a FIFO per word. The drain reads two
lines at most every other cycle, which is the rate of the input (one word per
cycle makes half a beat per cycle). A write that meets a drain read waits
in the holding register as in pass A, and the next write always goes to the
other line of the pair or to the other pair, so it never meets the held one.

S2 reads the auxiliary buffer as one linear stream of 2-beat bursts, four
samples per beat, and its write stream is pass A's: one lane, one line of
N_r cells per Doppler bin, of which the valid cells are packed by the
write-combining buffer in its pass A mode into work blocks (cp, pq), pq
counting bin groups.

.. list-table:: Writes per pass
   :header-rows: 1

   * - Pass
     - Blocks
     - Order
   * - A, S2
     - (cp, pq) of the valid cell pairs, 2-beat bursts
     - pq outer, cp inner
   * - B
     - every work block, 2-beat bursts
     - address order
   * - C
     - every work block, 2-beat bursts
     - group order (g outer, cp inner)
   * - S1
     - auxiliary beats (q, k), one-beat bursts
     - q outer, k inner

Every block or beat of a pass is written exactly once, and in S1 and S2 the
pass reads one buffer and writes another, so no write can overtake a read.
A stop in S1 or S2 behaves as in pass A.

Stop
----

On ``stop`` the reader issues nothing new. An AR or AW whose valid is already
high is completed, because AXI does not allow it to be withdrawn. Returning
beats are taken out and dropped, the read stream goes quiet from the next
cycle, and the write stream is accepted and dropped. The writer still sends
every W beat it owes for accepted AWs and waits for their B responses. The
unit then drops ``busy``. A stop in the cycle of ``start`` cancels the pass
before anything is issued, and a stop in the cycle after it is presented
again one cycle later, when the parts are running.

Timing
------

``make synth-ctrcmc`` synthesizes ``lip_ct`` alone with the ASAP7 macros
(``LIP_ASAP7``) at ``CTRCMC_SYN_LOG2_N = 10`` and times it with OpenSTA at
3.0 ns against the slow corner (RVT, SS). ``make synth-ct-cs`` does the same
for the CS build. The timing run reads the SDC of the unit layout flow, so
every port carries 900 ps of external delay from the clock pin of the first
flip-flop and the clock 50 ps of uncertainty. Only data pins are timed,
because the reset net is buffered in layout. Both targets fail on negative
slack, and a run of ``lip_ct`` takes about a minute.

.. list-table:: ``lip_ct`` at ``LOG2_N = 10``, commit ``7def1a6``
   :header-rows: 1

   * - Item
     - RD, ``make synth-ctrcmc``
     - CS, ``make synth-ct-cs``
   * - cells, macros included
     - 40,795 (7,414 flops)
     - 43,853 (7,897 flops)
   * - macros
     - 32 ``fakeram7_128x64``, 8 ``fakeregfile_128x64``
     - the same
   * - worst setup slack
     - +1,044.9 ps
     - +1,084.0 ps
   * - worst path
     - ``aw_ready`` into the count of ready WCB blocks (``blocks_ready`` in
       ``lip_ct_wr``)
     - ``pass_ctl`` into the same count

At full size both builds of ``lip_ct`` are synthesized and timed with the
whole block by ``make synth-rd`` and ``make synth-cs``, whose figures are in
the README.

Note that ABC does not count macro pins as loads, so a net that ends on many
macros is left unbuffered in this netlist and looks slower than it will be
after layout. We keep such fanout small in the RTL. With two-port line RAMs,
for example, one write address bit drove 512 register-file macros at full
size and failed by more than 4 ns.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LOG2_N``
     - 14
     - log2 of the longest line, sets the WCB and counter widths
   * - ``RBUF_LOG2``
     - 8
     - log2 of the return buffer depth in beats, reduced only for the formal
       proof

Verification
------------

The unit testbench (``make test-ct``) drives ``pass.ctl`` directly. A memory
model returns reads after 100 to 250 cycles and stalls AR, R, AW, W and B at
random, and a datapath stand-in loops the read stream back into the write
stream with random latency and backpressure, applying a multiplication by -j
to every sample. Expected streams and memory images are built in the
testbench from the layouts of the interface specification, with its own
int16 conversion. The bound checker ``lip_ct_chk`` holds the handshake,
reservation and WCB assertions, and tracks every block of the work buffer
for sizes up to 2^16 blocks.

.. list-table:: Unit test cases
   :header-rows: 1

   * - Case
     - What it checks
   * - R window, R replica, W window
     - table reads, a partial last beat, stream content
   * - A ring wrap, bad slots
     - ring and status wrap, P0 not a multiple of 4, slot_bad count, raw tap,
       CT placement
   * - A count wrap
     - pulse counts crossing 2^32
   * - B, C, D random
     - block reads, stream order and tags, in-place write-back
   * - A slow W channel
     - WCB with W stalled 85 % and AW 60 % of cycles
   * - A, B, C, D throughput
     - rate at 250 cycles of latency without backpressure, fails below 0.95
       of the target, and 128 reads in flight for B, C and D
   * - B stop at 128 reads, B, C and A stop mid-pass
     - no request after stop, owed W beats sent, all R and B collected, then
       a clean pass B
   * - S1 absent in the RD build
     - a CS pass start issues nothing and drops ``busy``

The CS build (``BUILD = 1``) runs its own list in the same testbench, which
``make test-ct`` builds a second time.

.. list-table:: Unit test cases of the CS build
   :header-rows: 1

   * - Case
     - What it checks
   * - T windows
     - both tables, tags 0 and 1, 2-beat reads
   * - S1 ring wrap, bad slots; S1 P0 5,942; S1 count wrap, full ring
     - CS ring walk with wrap inside the column, a line starting and ending
       mid-block, a ring of exactly N_p slots, status check, both raw lanes,
       one-beat reads, the auxiliary image written in one-beat bursts
   * - S2 random, S3 random, S1 and S2 random geometry
     - linear auxiliary read, valid cells into CT blocks, pass D behaviour
       of S3, random sizes, chirp lengths, P0 and ring lengths
   * - S1 slow W channel
     - the transposing buffer stalls its input and loses nothing
   * - S1, S2, S3 throughput
     - rate at 250 cycles of latency, fails below 0.95 of the target, and
       128 reads in flight
   * - S1 and S3 stop at 128 reads, S1 and S2 stop mid-pass, S1 and S2 read
       error, S1 and S2 reset in mid-pass
     - stop at the cycle an error response is seen, reset of the unit and
       the memory model with reads and writes in flight, quiet ports in and
       right after reset, then a clean pass

``make test-ct`` prints the rate of every throughput case. The figures below
were printed on the RTL of commit ``c71fa66``, whose ``rtl/ct`` and
``dv/unit/ct`` are those of this tree.

.. list-table:: Measured rates (N_r = N_p = 256, N_c = 32)
   :header-rows: 1

   * - Pass
     - Samples per cycle
     - Target
   * - A
     - 0.995
     - 1
   * - B
     - 1.981
     - 2
   * - C
     - 1.981
     - 2
   * - D
     - 1.982
     - 2

The CS build measures S1 at 1.957, S2 at 0.996 and S3 at 1.982 samples per
cycle against targets of 2, 1 and 2 (N_r = N_p = 256), with at most 251, 128
and 128 reads in flight. S1 reads one beat at a time, so its limit is the
256 entries of the return buffer rather than 128.

The rates include the first 250 cycles of latency and the drain at the end of
the pass.

Formal proof
^^^^^^^^^^^^

The pass invariant (every block written exactly once per pass, none read
before its write has completed) is proved with SymbiYosys on ``lip_ct`` at
N_r = 8 (S1 and S2 at N_r = 4) by N_p = 4, in both builds. Each pass type
has a bounded proof that reaches past a whole pass, and the rule that an
idle unit has no read outstanding is proved unbounded. The harness, its
assumptions and the depth of each proof are described in the formal proofs
document. ``lip_ct_chk`` checks the same rules as concurrent
assertions in every simulation.

