Formal proofs
=============

We prove with SymbiYosys the properties that simulation is most likely to
miss: that the corner turn writes every block exactly once per pass and never
reads a block while its write is open, that the FIFO and the skid buffer
never lose, repeat or reorder an entry, and that the range-look accumulator
of ``lip_out`` is never read while a write to the same word is on its way.
Each proof runs on a small harness
in ``dv/formal`` that drives the unit from free inputs and checks immediate
assertions, because SymbiYosys takes only those. The same properties are
written again as concurrent assertions in the bound checkers
(``lip_ct_chk``, ``lip_fifo_chk``, ``lip_skid_chk`` and
``lip_out_power_chk``), so Verilator checks
them in every unit and top-level test.

``make formal`` runs every proof and prints one line per proof with its
result, its kind and the CPU time it took, then ``N passed, N failed``. The
target fails if any proof fails, stays undecided, or runs past
``FORMAL_TIMEOUT`` (900 s of wall time by default). ``make formal-ct`` and
``make formal-ct-cs`` run the corner-turn proofs of one build only.

Results
-------

Measured with ``make -j3 formal`` on a shared machine. The ten proofs took
425 s of CPU time in all, and 11 minutes of wall time.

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
     - bounded, depth 40
     - 73 s
   * - ``ct_pass_b``
     - ``lip_ct`` RD build, pass B
     - bounded, depth 32
     - 65 s
   * - ``ct_pass_c``
     - ``lip_ct`` RD build, pass C
     - bounded, depth 32
     - 63 s
   * - ``ct_pass_d``
     - ``lip_ct`` RD build, pass D
     - bounded, depth 26
     - 10 s
   * - ``ct_pass_s1``
     - ``lip_ct`` CS build, pass S1
     - bounded, depth 36
     - 52 s
   * - ``ct_pass_s2``
     - ``lip_ct`` CS build, pass S2
     - bounded, depth 36
     - 73 s
   * - ``ct_pass_s3``
     - ``lip_ct`` CS build, pass S3
     - bounded, depth 26
     - 15 s
   * - ``out_power``
     - ``lip_out_power``, ``LOG2_N`` = 4
     - unbounded
     - 5 s

The queue proofs use PDR (``abc pdr``) and the corner-turn proofs use
``abc bmc3``. ``out_power`` is proved by k-induction (``smtbmc yices``, depth
60). Its time was measured alone, with ``make build/formal/out_power.result``
on the same shared machine at a load average near 25, and is not part of the
425 s above.

Corner turn
-----------

The harness instantiates ``lip_ct`` with ``LOG2_N`` = 3 and an 8-beat return
buffer, and runs passes on N_r = 8 range samples by N_p = 4 pulses with a
chirp of 4 samples. That leaves two cell pairs by one group of four pulses,
so two work blocks, the fewest at which one block can be written while the
other is read. Every flip-flop starts at zero and reset is asserted in the
first cycle only.

Each proof task fixes one pass type, and the environment starts that pass
again whenever the unit is idle. Otherwise it is free in every cycle. It may
stop a pass, stall AR, AW and W, return R beats and B responses at any time
(bursts in order, and a B only for a burst whose W beats are all in), and
take or return samples on the datapath streams at any rate, as long as it
never returns more samples than it was sent. Sample data and read data are
held at zero because no property depends on them. P0 and the watched block
are taken from free inputs in the reset cycle and then held, so the solver
chooses both.

For the watched block the harness asserts the following:

- every write goes to a block of the work buffer, and only passes A, B and C
  write;
- the block is written at most once per pass, and in passes B and C never
  before its own read has returned;
- passes B, C and D read only the work buffer, and never a block whose write
  still waits for its B response;
- a pass that was not stopped has written the block by the time ``busy``
  falls;
- when ``busy`` is low, no burst, B response, AR or AW is outstanding.

The last two rules carry the ordering across passes. Because a pass ends only
with every write answered, the next pass can never read a block before its
write has completed.

The CS build adds passes S1, S2 and S3. S1 writes single 32-byte beats, so
its harness counts both buffers in 32-byte units: the 8 beats of the
auxiliary buffer and the two halves of each work block. It asserts that S1
writes only one-beat bursts inside the auxiliary buffer, that S2 writes only
2-beat bursts on block boundaries and reads only the auxiliary buffer, that
S3 reads only the work buffer and writes nothing, and the write-once,
read-after-write, completion and idle rules above for the watched unit.

The cover task of each harness (``sby ct.sby cover``, outside
``make formal``) shows the shortest complete pass of each kind. At these
sizes pass A ends at cycle 59, because its 32 samples leave one per cycle and
every block waits for all four pulses. B and C end at cycle 30, and D and S3
at 24. S1 writes its first watched unit at cycle 29, and no complete S1 or S2
pass was found within 46 cycles.

Passes B, C, D and S3 are bounded just past their shortest whole pass, so
every check, including the one at the end of the pass, is reached. Pass A is
bounded at 40 cycles and S1 and S2 at 36 to keep ``make formal`` within the
CI budget (S1 and S2 at 40 cycles took 286 s and 295 s each). For them the
write-once, buffer and ordering checks hold over those cycles, but the
end-of-pass and idle checks after the pass are not reached. PDR did not
converge on any pass within 15 minutes, so no corner-turn property is proved
unbounded.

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

Range-look accumulator
----------------------

``lip_out_power`` sums the range looks of detected power across lines in a
1R1W RAM with one word per azimuth group (the interface note of ``lip_out``
describes the path). A launch whose cell does not start its range group reads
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
drops every launch in the path. A watch bound into the unit keeps the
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
the top-level tests checks the assumption that the proof relies on.

The spacing rule is not proved on ``lip_out``. We ran it as an assertion on a
harness of the whole unit at N_r = N_p = 16 (``LOG2_N`` = 6, the smallest
size at which ``lip_out`` builds), with ``room`` and ``writer_idle`` cut to
free inputs. PDR found no proof in 7 minutes, and ``abc bmc3`` slowed to over
30 s per cycle by depth 21, before the first line of a pass ends at cycle 26.
The rule therefore rests on ``a_launch_spacing`` in simulation.

Two runs show that the proof can fail. Both were made on copies and are
deliberate test bugs, never part of the design.

.. list-table::
   :header-rows: 1

   * - Change
     - Result
   * - ``u_sum_valid`` of ``lip_out_power`` one stage longer
       (``.LENGTH(2 * FP_ADD_LAT)`` to ``.LENGTH(2 * FP_ADD_LAT + 1)``), so the
       write lands 11 cycles after its read, where the next launch of the
       group may already read
     - fails at step 48 on the write-landing check, 7 s CPU
   * - harness window of 9 cycles (``-G WINDOW=9``), so a group may launch
       again 10 cycles after its last launch
     - fails at step 48 on the read check, 8 s CPU

Not covered
-----------

The eight-job queue of ``lip_seq`` (loss, duplication, order per channel and
abort) and the read-response routing and write ordering of ``lip_axi`` have
no formal proof yet. They rely on their unit and top-level tests and on the
concurrent assertions already in their checkers.
