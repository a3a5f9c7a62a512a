Formal proofs
=============

We prove with SymbiYosys the properties that simulation is most likely to
miss: that the corner turn writes every block exactly once per pass and never
reads a block while its write is open, that the FIFO and the skid buffer
never lose, repeat or reorder an entry, and that the range-look accumulator
of ``lip_out`` is never read while a write to the same word is on its way.
The job queue of ``lip_seq`` is proved to lose no completion record and to
keep its slot copies and pass-start loads apart. ``lip_axi`` is proved to
route every response to its own source, to keep W beats in AW order, to
report idle only with nothing owed, and to raise the error event for exactly
the failed processing responses, with resets in mid-traffic. Each proof runs
on a small harness in ``dv/formal`` that drives the unit from free inputs and checks immediate assertions, because SymbiYosys
takes only those. The same properties are written again as concurrent
assertions in the bound checkers (``lip_ct_chk``, ``lip_fifo_chk``,
``lip_skid_chk``, ``lip_seq_chk``, ``lip_axi_chk`` and
``lip_out_power_chk``), so Verilator checks them in every unit and top-level
test.

``make formal`` runs every proof and prints one line per proof with its
result, its kind and the CPU time it took, then ``N passed, N failed``. The
target fails if any proof fails, stays undecided, or runs past
``FORMAL_TIMEOUT`` (900 s of wall time by default). ``make formal-ct`` and
``make formal-ct-cs`` run the corner-turn proofs of one build only.

Results
-------

The table gives the lines that ``make -j2 formal`` printed on commit
``c9baa0e``, on two cores of a machine whose other cores ran layouts and
simulations (load average about 35 on eight cores). All 19 proofs passed in
1129 s of wall time and 459 s of CPU time, 327 s of it for the ten
corner-turn proofs. Wall times depend on the load, so the CPU times are the
better guide. The proved units differ from the RTL of this tree only in one line
of ``lip_seq`` (the non-finite count), and all 19 proofs passed again in the
``.ci/run`` of commit ``c45fb7c`` that the README gives under "CI time".

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Kind
     - CPU time
   * - ``fifo_flops``
     - ``lip_fifo``, 4 entries of 2 bits in flops
     - unbounded
     - 1 s
   * - ``fifo_ram``
     - ``lip_fifo``, 8 entries of 2 bits on a RAM
     - unbounded
     - 43 s
   * - ``skid``
     - ``lip_skid``, 2 bits
     - unbounded
     - 1 s
   * - ``ct_pass_a``
     - ``lip_ct`` RD build, pass A
     - bounded, depth 61
     - 116 s
   * - ``ct_pass_b``
     - ``lip_ct`` RD build, pass B
     - bounded, depth 32
     - 33 s
   * - ``ct_pass_c``
     - ``lip_ct`` RD build, pass C
     - bounded, depth 32
     - 48 s
   * - ``ct_pass_d``
     - ``lip_ct`` RD build, pass D
     - bounded, depth 26
     - 7 s
   * - ``ct_idle_rd``
     - ``lip_ct`` RD build, read side of the idle rule, any pass
     - unbounded
     - 4 s
   * - ``ct_pass_s1``
     - ``lip_ct`` CS build, pass S1 at N_r = 4
     - bounded, depth 41
     - 74 s
   * - ``ct_pass_s1_wide``
     - ``lip_ct`` CS build, pass S1 at N_r = 8
     - bounded, depth 36
     - 17 s
   * - ``ct_pass_s2``
     - ``lip_ct`` CS build, pass S2 at N_r = 4
     - bounded, depth 41
     - 16 s
   * - ``ct_pass_s3``
     - ``lip_ct`` CS build, pass S3
     - bounded, depth 26
     - 8 s
   * - ``ct_idle_cs``
     - ``lip_ct`` CS build, read side of the idle rule, any pass
     - unbounded
     - 4 s
   * - ``seq_queue``
     - ``lip_seq`` RD build, 8 slots, 256 by 256, two slot rows
     - bounded, depth 16
     - 27 s
   * - ``seq_records``
     - ``lip_seq`` RD build, 8 slots, 16 records, two slot rows
     - unbounded
     - 13 s
   * - ``seq_interlock``
     - ``lip_seq`` RD build, 8 slots, two slot rows
     - unbounded
     - 19 s
   * - ``axi_route``
     - ``lip_axi``, queues and trackers of 2 bursts
     - unbounded
     - 8 s
   * - ``axi_order``
     - ``lip_axi``, queues and trackers of 2 bursts
     - unbounded
     - 17 s
   * - ``out_power``
     - ``lip_out_power``, ``LOG2_N`` = 4
     - unbounded
     - 3 s

The FIFO and skid buffer proofs use PDR (``abc pdr``), the bounded corner-turn proofs
``abc bmc3``, and the two idle proofs k-induction with yices. Both memory
port proofs use k-induction with bitwuzla (``smtbmc bitwuzla``) at depths 6
and 7. The three job queue
proofs use ``abc bmc3`` (``seq_queue``), k-induction with yices
(``seq_records``) and PDR (``seq_interlock``). ``out_power`` is proved by
k-induction (``smtbmc yices``, depth 60).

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

The cover tasks (``sby ct.sby cover_rd`` and ``cover_cs``, run by hand
outside ``make formal``, 170 s and 109 s of CPU time, recorded with commit
``66af1ab``) find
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
writes of a pass begin. At N_r = 8, S1 and S2 end at cycles 50 and 54. S1
took 134 s of CPU time to reach cycle 39, and S2,
even with the write side of the idle check left out, 112 s to reach cycle
48, each further step costing more than the last. At N_r = 4 both end
by cycle 40. S1 at N_r = 4 has a single group of its transposing mode, so
the WCB never refills a word there. ``pass_s1_wide`` therefore keeps S1 at
N_r = 8, where the second group refills the words of the first, bounded at
36 cycles. Its write, refill and ordering checks hold over those
cycles, but its end-of-pass check is not reached.

We also ran PDR (``abc pdr``) by hand on the whole property set of pass A. Within
about 8 minutes it proved the write-pass and read-after-write checks and
left the others open when it was stopped, so only the read side of the
idle rule is unbounded.

Deliberate test bugs
^^^^^^^^^^^^^^^^^^^^

Each row below is a bug planted on purpose to show that a proof can fail.
``make formal-faults`` copies ``rtl/`` and ``dv/formal/`` for each row of
``dv/formal/faults.tsv``, changes the one line there and runs the named
proof, which must fail. The product RTL is never changed. Rows F1 to F10
are the corner-turn faults below. F11 to F27 belong to the job queue, memory
port and accumulator proofs and are listed in their own sections.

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

The full planted text is in ``faults.tsv``. Every row was caught at the cycle
given by a run of ``make formal-faults`` on the RTL of commit ``c71fa66``.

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

Job queue
---------

The sequencer harness runs ``lip_seq`` with all eight queue slots and both
channels, so a full queue can hold jobs of either channel in any mix. Jobs
are 256 by 256 samples (``LOG2_N`` = 8). The slot RAM runs at a small size:
a SUBMIT copy writes two rows (the row with the fields that steer the queue
and the row with AZ_START), an UPDATE copy writes the AZ_START row, and a
load reads the two rows back (``SUBMIT_ROWS`` = 2, ``UPDATE_ROWS`` = 1,
``LOAD_ROWS`` = 2). A copy then ends 3 cycles after its grant and a pass
starts 5 cycles after its load grant, where the product takes 27 and 29. The
other rows only carry fields that the harness holds constant and that
``lip_seq`` never reads.

Firmware requests (SUBMIT, UPDATE, ABORT of either channel, RESUME, STEP,
release writes and DONE_POP), unit ``busy``, ingest progress and the error
and status events are free in every cycle, within the rules the interface
gives them:

- a unit raises ``busy`` only in the cycle after ``start``;
- every request is an APB access, so no request follows another in the next
  cycle, and none comes while the access after an accepted SUBMIT or UPDATE
  is held (``copy_busy`` high in the cycle before);
- the staging bank does not change in the cycle before a SUBMIT, and the
  copy reads it as the staging rows of ``lip_csr`` do, one cycle after the
  row index.

Records are read whenever firmware chooses, so they can pile up to the full
store. Only the staging fields that steer the queue are free: channel, mode,
hold, P0, AZ_START and a 2-bit tag. The others hold one valid job, because
they only decide whether SUBMIT accepts, and RELEASED, QUEUE_FULL and
RECORD_FULL still reject. P0 is kept below 16, and release values and
ingest counts below 512, which keeps RELEASED rejections and the raw-pass
wait reachable. The modular compares at larger counts are left to the unit
test.

One harness serves three proofs, each with its own group of properties
(``SEQ_CHECKS``).

``seq_records`` proves, for every reachable state, that no completion record
is ever lost or duplicated:

- at most eight jobs are queued or active, at most 16 records wait, and the
  two together never exceed 16;
- in every cycle DONE_COUNT equals its value in the cycle before, less a
  DONE_POP, plus the jobs that left the queue (seen from QUEUE_COUNT and the
  accepted SUBMIT), so every job that leaves adds exactly one record and no
  record is overwritten;
- SUBMIT is refused when QUEUE_COUNT plus DONE_COUNT is 16 or more in its
  request cycle, and RECORD_FULL is given only then.

Since the proof covers every reachable state, it includes nine endings in
one cycle: eight jobs queued, SUBMIT in the cycle the active job ends and
ABORT of both channels. It also
covers a full queue with eight records left unread. The proof is by
k-induction at depth 10 (``smtbmc yices``). Two further assertions make the
induction go through, and they are proved with the rest: the active job's
slot stays valid until its record is written, and of two queued jobs exactly
one is older than the other.

``seq_interlock`` proves the copy and load rules of the slot RAM for every
reachable state (PDR, ``abc pdr``):

- a load is never granted for a slot whose SUBMIT copy has not written its
  last row, nor for a slot with an UPDATE copy asked for before the grant
  (the cut-off);
- no row is written to the RAM while a load reads, every RAM read belongs to
  the running load and reads its own slot, and every RAM write belongs to
  the running copy and writes its slot;
- a copy ends exactly at its last row (3 cycles after its grant for SUBMIT,
  2 for UPDATE at this size);
- the bank takes the load's rows in order, and the pass starts exactly
  ``LOAD_ROWS`` + 3 cycles after the load grant on the full set, unless the
  load is cancelled.

The RAM contents are cut to free values in both unbounded proofs (yosys
``cutpoint``), which only adds behaviour, so the proofs hold for any data.
The active bank therefore gets no data check here. ``lip_seq_chk`` compares
the bank with the slot's rows at every pass start in simulation.

``seq_queue`` is a watched-job proof, bounded at 16 cycles
(``abc bmc3``). Two jobs are watched, the one with tag 1 and a later one
with tag 2. Every other job carries tag 0 or 3. The design never reads a
tag, so this loses nothing. The harness asserts:

- a watched job's record is read once, with its own slot and channel, and
  only after the job was accepted;
- a watched job's passes start in program order (R, A, W, B, C, D) and
  never after a stop or an ABORT of its channel;
- the second watched job starts only after the first has started, or was
  removed by ABORT or stopped by an error response, whatever their channels;
- a record is clean only after the last pass, ABORTED only after an ABORT of
  the job's own channel, and READ_ERR or WRITE_ERR only after an error while
  the job was active. A job never activated always ends ABORTED, and so does
  a job whose channel is aborted before its last pass started, unless an
  error had already stopped it;
- once every unit is idle and a job waits, its next load is asked for within
  4 cycles, unless STEP, a hold, ABORT, a raw pass whose segment ingest has
  not finished, or the oldest job's SUBMIT copy holds it.

A start is matched to its job by slot, because the bank contents are cut
here as well. The load wait after the request and the fixed delay from the
grant to the start are the interlock proof's. The pass bound counts from
the first cycle in which every ``busy`` is low. The sequencer sees the low
``busy`` one cycle later and ends the pass, and it asks for the next load in
the cycle after, so two cycles pass. With reset in cycle 0 and the first
SUBMIT in cycle 1, the first pass starts in cycle 11 at this size, and the
load of the second pass is asked for and granted in cycle 14. The depth of
16 therefore reaches the first pass of a job, its end and the next load,
and the second pass would start in cycle 19. One run by hand at depth 20,
which reaches that second start, passed as well, but ``bmc3`` took 20 minutes of
wall time for it at a load average near 30, most of it on the last three
steps, so CI keeps depth 16.

``lip_seq_chk`` holds the same rules as concurrent assertions, at the
product's row counts, so every unit and top-level test checks them:
``record_never_lost``, ``record_count_exact``, ``accept_with_record_room``,
``record_full_when_short`` and ``record_full_only_when_short`` for the
records, ``load_after_submit_copy``, ``load_after_update_copy``,
``no_copy_during_load``, ``copy_rows_in_order``, ``copy_length``,
``bank_rows_in_order`` and ``start_after_load`` for the interlock, and
``next_pass_within_bound`` and ``load_wait_bounded`` for the pass start.
The pass gap of the proof and of ``next_pass_within_bound`` comes from one
counter, ``lip_seq_gap_chk``, which both instantiate, and the order of passes
that both expect comes from one package, ``lip_seq_program_chk``. Only the
oldest job is found differently. The proof takes it from the queue order in ``lip_seq``,
and the checker from its own job model. Beyond the proofs, ``lip_seq_chk``
keeps its own copy of every row written to the slot RAM and compares the
active bank with the slot's rows at every pass start
(``bank_holds_one_set``), and compares the record shown to firmware with its
own copy of the record store (``record_shown_oldest``). The APB hold is
checked in simulation only, on the ``lip_seq`` side by ``copy_busy_while_owed``
(the hold lasts from the cycle after the request to the last row of its
copies) and ``copy_busy_bounded`` (73 cycles at most), and at the port by
``lip_csr_chk``.

Memory port
-----------

The memory port harness runs ``lip_axi`` with an order queue, write trackers
and read tracker of two bursts each, and the ingest limit at two bursts, the
smallest sizes at which a queue fills behind a stalled channel. The five
write sources, the corner-turn reader and the memory are free in every
cycle. Burst lengths are free, 1 to 256 beats. The memory keeps only the
AXI4 rules: a B only for an ID with a burst whose AW and last W beat are
both in (W may come ahead of its AW), and R beats with ID 0 in AR order, with
``rlast`` on the last beat of each burst. Every B and R beat carries OKAY or
an error response, as the solver chooses. ``lip_axi`` never looks at data or
addresses, so each source's W data is one bit, its strobe one bit, and each
address two bits.

Reset is asserted in the first cycle and again in any later cycle the solver
picks, so it can fall in the middle of a burst, with beats held in the skid
buffers and responses owed. The memory is reset together with the block, as
the interface specification requires under Reset, so the harness drops whatever the memory owed and
starts its reference queues again. No flip-flop of ``lip_axi`` has an
initial value in the proof, so even the first reset starts from an arbitrary
state.

Both proofs are unbounded, by k-induction (``smtbmc bitwuzla``).
``axi_route`` asserts:

- while ``rst_n`` is low, every valid and ready output, the B and R valids
  towards the sources and ``evt.axi_err`` are low, and in the first cycle
  after reset an AW of any source and an AR are taken unless QUIESCE is set;
- AWs leave in the order they were accepted, with the issuer's ID, address
  and length, and ARs likewise with ID 0;
- at most one AW is accepted per cycle, W beats are taken only while an
  accepted burst is open, and no source has more than two beats in flight or
  a beat out before it was handed over;
- every B reaches, in the next cycle, exactly the source that its ID names,
  with its response, and every R beat reaches the reader in the next cycle
  with its data, ``rlast`` and response;
- ``evt.axi_err`` is high exactly in the cycles in which a failed B of
  ``lip_ct``, ``lip_out`` or ``lip_dce``, or a failed R beat, reaches its
  source. It carries that response and the start address of its burst, and
  the write when a write and a read fail in the same cycle. A failed ingest B
  raises nothing;
- ``bready`` and ``rready`` are high outside reset, and no AW or AR is
  accepted while QUIESCE is set.

``axi_order`` asserts all of these and the rest:

- W bursts leave in AW order, each with ``awlen`` + 1 beats and ``wlast`` on
  the last one;
- a W beat that the solver marks as it is handed over leaves as the next
  beat of its source, with data and strobe unchanged;
- ``idle`` is high only when no request, beat or response is owed;
- with QUIESCE set, every ready high, every source offering W beats and the
  memory returning owed B and R beats at once, a transfer takes place on
  ``m_axi`` at least every fourth cycle until ``idle``.

The last rule bounds QUIESCE. Once the environment answers, QUIESCED is
reached within 4 × (T + 1) cycles, where T counts the AWs, W beats, ARs, B
responses and R beats still owed.

The properties alone are not inductive. The induction step may start from
any state that satisfies them, such as one in which a reference queue of
the harness disagrees with the skid buffer that holds the same requests.
The harness therefore also asserts the following invariants, which tie each
reference queue to the state of ``lip_axi`` that holds it. They are proved
together with the properties:

- the AW and AR skid buffers hold exactly the requests accepted and not yet
  out, in order, and a skid buffer never holds its second entry without its
  first;
- the bursts whose W beats are not all out on ``m_axi`` are those whose last
  beat waits in the W skid buffer, followed by the entries of the order
  queue from its read pointer. The beat count at the order queue's head and
  the harness's count of beats out agree with the beats in the skid buffer,
  one case for each way the buffer can hold up to two beats with or without
  ``wlast``;
- the beats in flight of each source are the skid buffer entries of its
  bursts, and the marked beat sits where the harness expects it;
- the write pointer of every FIFO follows from its read pointer and count;
- each write tracker counts exactly the bursts of its source that the memory
  model holds (AW not yet out, AW out with W beats still owed, or both done
  with the B owed), and the read tracker the ARs not yet out plus the bursts
  whose R beats are owed. A W burst completed ahead of its AW and an AW
  waiting for its W beats never occur together;
- the address FIFOs of the trackers hold the harness's start addresses in
  order;
- ``idle`` is high only with every tracker empty.

Both proofs take every invariant, so they differ only in the W order,
marked beat, idle and QUIESCE checks. With the invariants, trial runs with
yices closed the induction at depth 2 for ``axi_route`` and at depth 6 for
``axi_order``, whose QUIESCE rule looks back over four cycles. We run them at
depths 6 and 7, because the base case must reach every planted fault below
as a real counterexample rather than a failed induction step. F12 and F22
fail at step 5 and F27 at step 6, counting the first reset cycle as step 0.
For ``axi_order`` bitwuzla took the base case to depth 8 in about a fifth of
the time that yices needed, so both proofs use it.

``lip_axi_chk`` holds the same rules as concurrent assertions, checked in
``make test-axi`` and in every top-level test. The error event is
``a_err_event`` and ``a_err_payload``, reset is ``a_reset_quiet`` and
``a_ready_after_reset``, and the invariants that can be written on the
ports and queue levels are ``a_aw_held``, ``a_ar_held``, ``a_w_held``,
``a_w_bursts_held``, ``a_wr_open`` and ``a_rd_open``. The checker keeps its
own reference queues without size limits, so it states these rules at the
product's depths. The position of each beat in the skid buffer and the
pointer relations stay in the harness.

Planted faults
--------------

Each of these proofs was run against a copy of the RTL with one deliberate
test bug (rows F11 to F13 and F15 to F27 of ``dv/formal/faults.tsv``, run by
``make formal-faults``). The bugs are never part of the product. The job
queue rows (F11 and F15 to F21) were caught, at the steps given, in a run of
``make formal-faults`` on commit ``c71fa66``. That harness kept its own pass
order, where the shipped one takes it from ``lip_seq_program_chk``, and
these rows have not been run on the shipped harness. PDR finds a
counterexample of its own length, so F18 and F19 may fail at another step
(F18 has also failed at step 23). The memory port rows (F12, F13 and F22 to
F27) were run on the unbounded harness of commit ``f377ebc``, which is the
shipped one, and every one was caught. The base case of k-induction finds
the shortest counterexample, so their steps are exact.

.. list-table::
   :header-rows: 1

   * - Proof
     - File
     - Old text
     - New text
     - Result
   * - ``seq_queue``
     - ``rtl/seq/lip_seq.sv``
     - ``remove[i] = valid_sub[i] && job.abort[chan_f[i]] &&``
     - ``remove[i] = valid_sub[i] && job.abort[!chan_f[i]] &&``
     - FAIL at step 8, a record marked ABORTED without an ABORT of its
       channel
   * - ``seq_records``
     - ``rtl/seq/lip_seq_rec.sv``
     - ``count <= count - rec_count_t'(popped) + rec_count_t'(write_count);``
     - ``count <= count + rec_count_t'(write_count);``
     - FAIL at step 9, DONE_COUNT not lowered by DONE_POP
   * - ``seq_records``
     - ``rtl/seq/lip_seq.sv``
     - ``5'($countones(slot_valid)) + job.rec_count``
     - ``5'($countones(slot_valid)) - job.rec_count``
     - FAIL at step 9, RECORD_FULL with room for the record
   * - ``seq_interlock``
     - ``rtl/seq/lip_seq_slots.sv``
     - ``row == copy_end_row + prm_row_idx_t'(1);``
     - ``row == copy_end_row;``
     - FAIL at step 5, a SUBMIT copy ends one row early
   * - ``seq_interlock``
     - ``rtl/seq/lip_seq_slots.sv``
     - ``engine == ENG_IDLE && !submit_wait && !update_wait``
     - ``engine == ENG_IDLE && !update_wait``
     - FAIL at step 22, a load granted while a SUBMIT copy waits, caught
       by the rule that the pass starts ``LOAD_ROWS`` + 3 cycles after its
       load grant
   * - ``seq_interlock``
     - ``rtl/seq/lip_seq_slots.sv``
     - ``engine == ENG_IDLE && !submit_wait && !update_wait``
     - ``engine == ENG_IDLE && !submit_wait``
     - FAIL at step 9, a load granted across an UPDATE copy asked for
       before it, caught as a RAM write while the load reads
   * - ``seq_interlock``
     - ``rtl/seq/lip_seq_slots.sv``
     - ``assign load_done = bank_we && bank_row == LAST_LOAD_ROW;``
     - ``assign load_done = bank_we;``
     - FAIL at step 11, a pass starts before the bank holds its rows
   * - ``seq_queue``
     - ``rtl/seq/lip_seq.sv``
     - ``load_req = |head && !(|(head & copy_pend));``
     - ``load_req = |head && (|(head & copy_pend));``
     - FAIL at step 12, no load asked for while the oldest job waits
   * - ``axi_route``
     - ``rtl/axi/lip_axi.sv``
     - ``assign wr_ct.b_valid = rst_n && src_b_valid[SRC_CT];``
     - ``assign wr_ct.b_valid = rst_n && src_b_valid[SRC_OUT];``
     - FAIL at step 5, a B routed to the wrong source
   * - ``axi_order``
     - ``rtl/axi/lip_axi_wdata.sv``
     - ``assign take_entry.strb = src_strb[order_head.src];``
     - ``assign take_entry.strb = src_strb[SRC_INGEST0];``
     - FAIL at step 3, the marked beat's strobe changed in the skid buffer
   * - ``axi_route``
     - ``rtl/axi/lip_axi_resp.sv``
     - ``if (wr_fail[s]) wr_fail_addr = wr_head[s];``
     - ``if (wr_fail[s]) wr_fail_addr = wr_head[SRC_CT];``
     - FAIL at step 5, the error event of a failed processing write carries
       the address of another source's burst
   * - ``axi_route``
     - ``rtl/axi/lip_axi_resp.sv``
     - ``assign rd_fail = r_hit && (rresp != RESP_OKAY);``
     - ``assign rd_fail = r_hit && rlast && (rresp != RESP_OKAY);``
     - FAIL at step 4, a failed R beat before the last raises no error event
   * - ``axi_route``
     - ``rtl/axi/lip_axi_resp.sv``
     - ``wr_count[s] <= '0;``
     - ``wr_count[s] <= wr_count[s];``
     - FAIL at step 1, reset keeps an ingest outstanding count, which then
       disagrees with the bursts the memory owes
   * - ``axi_order``
     - ``rtl/axi/lip_axi_wdata.sv``
     - ``beat_count <= '0;``
     - ``beat_count <= beat_count;``
     - FAIL at step 1, reset keeps the beat count of a half-sent burst
   * - ``axi_order``
     - ``rtl/axi/lip_axi.sv``
     - ``idle <= resp_idle && !aw_accept && !ar_accept;``
     - ``idle <= resp_idle && !aw_accept;``
     - FAIL at step 2, ``idle`` in the cycle after an AR was taken
   * - ``axi_order``
     - ``rtl/axi/lip_axi.sv``
     - ``idle <= resp_idle && !aw_accept && !ar_accept;``
     - ``idle <= resp_idle && !aw_accept && !ar_accept && !quiesce;``
     - FAIL at step 6, ``idle`` never rises under QUIESCE, caught by the
       progress bound

The reset faults (the ingest count and the beat count) fail at step 1
because the first reset already starts from an arbitrary state, so a reset
that leaves a register alone is found without any traffic before it.

The first two faults were also built into the unit tests. ``test-seq-rd``
then fails on ``record_per_job`` in ``lip_seq_chk`` and ``test-axi`` on
``a_b_route`` in ``lip_axi_chk``, so the concurrent forms of these rules
catch them in simulation too. The wrong error address (the first
``axi_route`` row after them) was built into ``test-axi`` the same way, with
``STOP_ON_FAIL=1``, and stops it on ``a_err_payload``.

F15 to F21 were built into ``test-seq-rd`` the same way, each in its own copy
with ``STOP_ON_FAIL=1``. F15, F17, F18, F19, F20 and F21 stop it on the
concurrent form of the rule (``record_count_exact``, ``copy_length``,
``no_copy_during_load``, ``load_after_update_copy``, ``start_after_load``
and ``next_pass_within_bound``), and F16 stops it on a check of the
testbench, the reason of a refused SUBMIT. F18 is caught only by the unit
test's case of a load asked for in the cycle after a SUBMIT's request
cycle.

Range-look accumulator
----------------------

``lip_out_power`` sums the range looks of detected power across lines in a
1R1W RAM with one word per azimuth group (the ``lip_out`` unit note
describes the path under Power path). A launch whose cell does not start its range group reads
the group's word at the azimuth stage, and a launch whose group goes on into
the next line writes the word at the sum stage, 10 cycles later
(``RAM_RD_LAT`` + 2 ``FP_ADD_LAT``). The RAM returns an undefined word when a
read and a write meet on one address, and a read between the two would return
the partial sum of an earlier line. Both are ruled out when ``lip_out`` never launches
a group again within 10 cycles of its last launch. It launches each group once
per line at the same beat, and a line has at least 256 beats, so the gap is at
least 256 cycles. Backpressure only stretches it. Note that the ready margin
of 12 blocks does not enter this argument, because the power path never
stalls and a stalled input only delays the next launch. The margin keeps the
lane queues from overflowing, which ``a_block_room`` in ``lip_out_wr_chk``
checks in simulation.

The harness ``dv/formal/out/power_formal.sv`` drives ``lip_out_power`` at
``LOG2_N`` = 4 (16 accumulator words) from free inputs in every cycle, flush
included, with sample data held at zero. It assumes the spacing rule above
with a window of 10 cycles that starts again after a flush, since a flush
drops every launch in the path. A watch bound into ``lip_out_power_range``,
which holds the control and the accumulator of the path, keeps the
launches that will write in a line of 10 stages and asserts the following:

- every accumulator write lands exactly 10 cycles after its launch, at the
  launch's group;
- no read hits a word whose write is in that line, the write that lands in the
  same cycle included.

Because the watch depends only on the last 10 cycles, the property is
inductive once the 47 cycles from the input to the accumulator write have
been covered, and k-induction at depth 60 proves it for every input
sequence. The cover task
(``sby power.sby cover``) reaches a read while other writes are in flight at
step 39 and a read and a write in one cycle at step 48.

``lip_out_power_chk`` holds the same properties as concurrent assertions
(``a_write_lands``, ``a_read_after_write``), together with the spacing rule
itself (``a_launch_spacing``), so every power pass in ``make test-out`` and
the top-level tests checks the assumption that the proof relies on. The
launch lines of both, for the writes in flight and for the spacing window,
are instances of one module, ``lip_out_power_line_chk``.

The spacing rule is not proved on ``lip_out``. We ran it by hand as an
assertion on a harness of the whole unit, which is not kept in the tree, at
N_r = N_p = 16 (``LOG2_N`` = 6, the smallest size at which ``lip_out``
builds), with ``room`` and ``writer_idle`` cut to
free inputs. PDR found no proof in 7 minutes, and ``abc bmc3`` slowed to over
30 s per cycle by depth 21, before the first line of a pass ends at cycle 26.
The rule therefore rests on ``a_launch_spacing`` in simulation.

Two runs show that the proof can fail. Both were made on copies and are
deliberate test bugs, never part of the design. The first is row F14 of
``dv/formal/faults.tsv``, which ``make formal-faults`` runs. The second
changes only a harness parameter and was run by hand. Both were run on a
form of the harness that kept its own launch line, where the shipped one
uses ``lip_out_power_line_chk``, and were not repeated on the shipped
harness.

.. list-table::
   :header-rows: 1

   * - Change
     - Result
   * - ``u_sum_valid`` of ``lip_out_power_range`` one stage longer
       (``.LENGTH(2 * FP_ADD_LAT)`` to ``.LENGTH(2 * FP_ADD_LAT + 1)``), so the
       write lands 11 cycles after its read, where the next launch of the
       group may already read
     - fails at step 48 on the write-landing check, 7 s CPU
   * - harness window of 9 cycles (``-G WINDOW=9``), so a group may launch
       again 10 cycles after its last launch
     - fails at step 48 on the read check, 8 s CPU

Not covered
-----------

The watched-job proof ``seq_queue`` is bounded at 16 cycles, which reaches
the first pass of a job and the load of its second, but neither a full queue
nor a job's later passes.
The order of the later passes, holds, RESUME and UPDATE at a pass start
therefore rest on the unit test and on ``lip_seq_chk``, which checks the same
rules in every simulation. The record and interlock proofs are unbounded,
but at two rows per copy and load, and with the RAM contents free, so the
data that reaches the active bank is checked in simulation only. A full queue
meeting the end of a normal job needs about 60 cycles at this size. A cover
run for it (``smtbmc bitwuzla``) reached only step 8 in its first minute and
was stopped, so that state is shown reachable by ``test-top-job_end`` in
simulation and not by a trace. Only the
RD build is proved. The CS program differs only in the pass list.

The memory port proofs are unbounded but use queues of two bursts, where the
product has 16 AW orders, 128 write and 256 read trackers on RAM and 256
ingest bursts. The trackers are flop FIFOs at this size, so the RAM kind that
the product uses rests on the ``fifo_ram`` proof, and the deeper queues on
``lip_axi_chk`` in simulation. Arbitration order (ingest first, round robin
within each group) is not a formal property and is checked by
``test-axi``.
