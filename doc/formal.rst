Formal proofs
=============

We prove with SymbiYosys the properties that simulation is most likely to
miss: that the corner turn writes every block exactly once per pass and never
reads a block while its write is open, and that the FIFO and the skid buffer
never lose, repeat or reorder an entry. Each proof runs on a small harness
in ``dv/formal`` that drives the unit from free inputs and checks immediate
assertions, because SymbiYosys takes only those. The same properties are
written again as concurrent assertions in the bound checkers
(``lip_ct_chk``, ``lip_fifo_chk`` and ``lip_skid_chk``), so Verilator checks
them in every unit and top-level test.

``make formal`` runs every proof and prints one line per proof with its
result, its kind and the CPU time it took, then ``N passed, N failed``. The
target fails if any proof fails, stays undecided, or runs past
``FORMAL_TIMEOUT`` (900 s of wall time by default). ``make formal-ct`` and
``make formal-ct-cs`` run the corner-turn proofs of one build only.

Results
-------

The queue rows were measured with ``make -j3 formal`` on a shared machine.
The corner-turn rows come from ``make formal-ct`` and ``make formal-ct-cs``
run side by side on the same machine, with a load average near 30 on its 8
cores. The ten corner-turn proofs took 493 s of CPU time in all.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Kind
     - CPU time
   * - ``fifo_flops``
     - ``lip_fifo``, 4 entries of 2 bits in flops
     - unbounded
     - 2 s
   * - ``fifo_ram``
     - ``lip_fifo``, 8 entries of 2 bits on a RAM
     - unbounded
     - 71 s
   * - ``skid``
     - ``lip_skid``, 2 bits
     - unbounded
     - 1 s
   * - ``ct_pass_a``
     - ``lip_ct`` RD build, pass A
     - bounded, depth 61
     - 155 s
   * - ``ct_pass_b``
     - ``lip_ct`` RD build, pass B
     - bounded, depth 32
     - 58 s
   * - ``ct_pass_c``
     - ``lip_ct`` RD build, pass C
     - bounded, depth 32
     - 62 s
   * - ``ct_pass_d``
     - ``lip_ct`` RD build, pass D
     - bounded, depth 26
     - 14 s
   * - ``ct_idle_rd``
     - ``lip_ct`` RD build, read side of the idle rule, any pass
     - unbounded
     - 9 s
   * - ``ct_pass_s1``
     - ``lip_ct`` CS build, pass S1 at N_r = 4
     - bounded, depth 41
     - 119 s
   * - ``ct_pass_s1_wide``
     - ``lip_ct`` CS build, pass S1 at N_r = 8
     - bounded, depth 36
     - 28 s
   * - ``ct_pass_s2``
     - ``lip_ct`` CS build, pass S2 at N_r = 4
     - bounded, depth 41
     - 27 s
   * - ``ct_pass_s3``
     - ``lip_ct`` CS build, pass S3
     - bounded, depth 26
     - 13 s
   * - ``ct_idle_cs``
     - ``lip_ct`` CS build, read side of the idle rule, any pass
     - unbounded
     - 8 s

The queue proofs use PDR (``abc pdr``), the bounded corner-turn proofs
``abc bmc3``, and the two idle proofs k-induction with yices.

Corner turn
-----------

One harness, ``ct_formal``, drives ``lip_ct`` of either build (``BUILD``).
The reader, emitter, writer and the four-line write-combining buffer are all
the RTL as built, with ``LOG2_N`` = 3 and an 8-beat return buffer. The RD
passes and S3 run on N_r = 8 range samples by N_p = 4 pulses with a chirp of
4 samples. That leaves two cell pairs by one group of four pulses, so two
work blocks, the fewest at which one block can be written while the other
is read. S1 and S2 run at N_r = 4 with a chirp of 2, for the reason given
under depths below. Every flip-flop starts at zero and reset is asserted in
the first cycle only.

Each bounded task fixes one pass type, and the environment starts that pass
again whenever the unit is idle. Otherwise it is free in every cycle. It
may stop a pass once (``lip_seq`` never sends a second stop), stall AR, AW
and W, return R beats and B responses at any time (bursts in order, and a B
only for a burst whose W beats are all in), and take or return samples on
the datapath streams at any rate, as long as it never returns more samples
than it was sent. Sample data and read data are held at zero because no
property depends on them. P0, the watched unit and the watched WCB entry are
taken from free inputs in the reset cycle and then held, so the solver
chooses them.

Both buffers are counted in 32-byte units, the size of an S1 write. The aux
buffer (CS build only) comes first, and work block b is units 2b and 2b + 1
after it. For the watched unit the harness asserts the following:

- only passes A, B, C, S1 and S2 write. S1 writes one-beat bursts inside
  the aux buffer, and every other pass writes whole work blocks as 2-beat
  bursts on block boundaries;
- the unit is written at most once per pass, and in passes B and C never
  before its own read has returned;
- S2 reads only the aux buffer, and B, C, D and S3 only the work buffer;
- no pass reads the unit while a write of it waits for its B response. The
  open writes are counted across passes;
- the watched WCB entry (one word of one of the four lines) is written only
  when empty and read out only when full;
- a pass that was not stopped has written every unit of its buffer by the
  time ``busy`` falls;
- when ``busy`` is low, no B response is owed and no AW is waiting.

The read side of the idle rule, no burst outstanding and no AR waiting
while ``busy`` is low, is proved on its own and unbounded (``idle_rd`` and
``idle_cs``), with any pass type of the build in any order. As a bounded
check it was the costliest one. k-induction proves it once three invariants
are added: the harness count of open bursts equals the reader's
``reads_in_flight``, the reader state is a legal encoding, and in
``ST_IDLE`` and ``ST_SETUP`` the reader has no AR waiting and no read in
flight. The induction would close at depth 4, but we run it at depth 12 so
that the base case is long enough to turn the planted bugs F9 and F10 below
into real counterexamples rather than a failed induction step.

The end-of-pass and idle rules carry the ordering across passes. Because a
pass ends only with every read returned and every write answered, the next
pass can never read a block before its write has completed.

Depths
^^^^^^

The cover tasks (``sby ct.sby cover_rd`` and ``cover_cs``, outside
``make formal``, 170 s and 109 s of CPU time on the final harness) find
the shortest complete pass of each kind. A pass whose P0 is not a multiple
of 4 reads one more status beat (and in S1 one more block per cell pair)
and ends one cycle later, which we took from a simulation of the harness
with every handshake ready. Every bounded task reaches past the
later of the two ends, so every check above is reached, the end-of-pass and
idle checks included.

.. list-table::
   :header-rows: 1

   * - Task
     - Size (N_r, chirp)
     - Whole pass ends at cycle
     - Depth
   * - ``pass_a``
     - 8, 4
     - 59, or 60 when P0 is not a multiple of 4
     - 61
   * - ``pass_b``, ``pass_c``
     - 8, 4
     - 30
     - 32
   * - ``pass_d``, ``pass_s3``
     - 8, 4
     - 24
     - 26
   * - ``pass_s1``
     - 4, 2
     - 39, or 40 when P0 is not a multiple of 4
     - 41
   * - ``pass_s2``
     - 4, 2
     - 40
     - 41
   * - ``pass_s1_wide``
     - 8, 4
     - 49, or 50 when P0 is not a multiple of 4
     - 36, short of the end

With a free environment the cost of each BMC step climbs steeply once the
writes of a pass begin. At N_r = 8, S1 and S2 end at cycles 50 and 54. On
the shared machine S1 took 134 s of CPU time to reach cycle 39, and S2,
even with the write side of the idle check left out, 112 s to reach cycle
48, each further step costing more than the last. At N_r = 4 both end
by cycle 40. S1 at N_r = 4 has a single group of its transposing mode, so
the WCB never refills a word there. ``pass_s1_wide`` therefore keeps S1 at
N_r = 8, where the second group refills the words of the first, bounded at
36 cycles as before. Its write, refill and ordering checks hold over those
cycles, but its end-of-pass check is not reached.

We also tried PDR (``abc pdr``) on the whole property set of pass A. Within
about 8 minutes it proved the write-pass and read-after-write checks and
left the others open when it was stopped, so only the read side of the
idle rule is unbounded.

Deliberate test bugs
^^^^^^^^^^^^^^^^^^^^

Each row below is a bug planted on purpose to show that a proof can fail.
``make formal-faults`` copies ``rtl/`` and ``dv/formal/`` for each row of
``dv/formal/ct/faults.tsv``, changes the one line there and runs the named
proof, which must fail. The product RTL is never changed.

.. list-table::
   :header-rows: 1

   * - Row
     - Proof
     - Line
     - Planted change
     - Caught by
   * - F1
     - ``ct_pass_a``
     - ``lip_ct_wcb.sv`` 195
     - a block drains once line 2 (not 3) has written its cell pair
     - WCB entry read while empty, cycle 40
   * - F2
     - ``ct_pass_b``
     - ``lip_ct_wr.sv`` 243
     - the pass B write address steps by a beat, not a block
     - write off a block boundary, cycle 25
   * - F3
     - ``ct_pass_c``
     - ``lip_ct_rd.sv`` 197
     - the pass C row stride is doubled
     - read outside the work buffer, cycle 7
   * - F4
     - ``ct_pass_d``
     - ``lip_ct_rd.sv`` 192
     - passes B and D read twice as many beats
     - read outside the work buffer, cycle 8
   * - F5
     - ``ct_pass_s1``
     - ``lip_ct_wr.sv`` 224
     - S1 writes half of its aux units
     - end-of-pass check, cycle 36
   * - F6
     - ``ct_pass_s1_wide``
     - ``lip_ct_wcb.sv`` 136
     - every transposing word counts as free
     - WCB entry written while full, cycle 31
   * - F7
     - ``ct_pass_s2``
     - ``lip_ct_wr.sv`` 231
     - one cell pair fewer of work blocks
     - end-of-pass check, cycle 36
   * - F8
     - ``ct_pass_s3``
     - ``lip_ct.sv`` 67
     - S3 runs as pass B
     - write in a pass that writes nothing, cycle 21
   * - F9
     - ``ct_idle_rd``
     - ``lip_ct_rd.sv`` 319
     - the reader leaves ``ST_DRAIN`` with an AR still waiting
     - reader in ``ST_IDLE`` with an AR waiting or a read in flight, cycle 8
   * - F10
     - ``ct_idle_cs``
     - ``lip_ct_rd.sv`` 325
     - a stop sends the reader straight to ``ST_IDLE``
     - reader in ``ST_IDLE`` with an AR waiting or a read in flight, cycle 7

The full planted text is in ``faults.tsv``. Each row was caught in the last run
of ``make formal-faults``.

FIFO and skid buffer
--------------------

The queue harness drives ``lip_fifo`` or ``lip_skid`` with free valid, data
and ready inputs. The solver marks one entry as it is pushed, and the harness
counts the entries ahead of it. It asserts that the marked entry leaves
exactly when that count reaches zero, with its data unchanged, which rules
out loss, duplication and reordering for every entry. It also asserts that
the occupancy seen at the ports never exceeds the depth, that ``in_ready``
is low exactly when the queue is full, that ``count`` matches the occupancy,
and that a stalled output holds.

The flop FIFO and the skid buffer show the head whenever they hold an entry.
The RAM FIFO may leave its head empty while a read is on its way, and the
proof bounds that wait at two cycles (a bound of one cycle fails). The RAM
kind uses the RAM only past its 4-entry output queue, so it is proved with 8
entries and ``RAM_BITS`` set below the array size.

In simulation ``lip_fifo_chk`` and ``lip_skid_chk`` keep a copy of every
entry pushed and check each popped entry against the oldest one, which is
the same property for all entries at once. ``lip_fifo_chk`` also checks the
two-cycle bound on the head of the RAM kind.

Not covered
-----------

The eight-job queue of ``lip_seq`` (loss, duplication, order per channel and
abort) and the read-response routing and write ordering of ``lip_axi`` have
no formal proof yet. They rely on their unit and top-level tests and on the
concurrent assertions already in their checkers.
