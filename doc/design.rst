Design
======

Lippe-IFP runs every job as a program of memory passes. In each pass
``lip_ct`` reads one buffer, ``lip_route`` connects the datapath units for the
pass type, and the results go back to memory through ``lip_ct`` or
``lip_out``. ``lip_seq`` starts a pass only when every unit of the previous
one reports idle and every write has its B response, so a pass can rely on
everything the pass before it wrote.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``lip_csr``
     - APB registers, staging bank, completion records, interrupts
   * - ``lip_seq``
     - job queue, validation, pass program, release points, stops
   * - ``lip_ingest``
     - both digitizer channels into the raw rings
   * - ``lip_axi``
     - the memory port: write arbitration, ID map, error attribution, QUIESCE
   * - ``lip_ct``
     - every processing read, and the writes of passes A, B, C, S1 and S2
   * - ``lip_route``
     - stream multiplexers for the active pass
   * - ``lip_fft`` (two)
     - radix-2^2 SDF FFT, one sample per cycle
   * - ``lip_phgen``
     - chirp, geometry engine and phasors
   * - ``lip_spmul``
     - spectrum store and the complex multiplies
   * - ``lip_out``
     - output formatting and writes
   * - ``lip_dce``
     - lag-one azimuth correlation of the raw data during pass A or S1
   * - ``lip_rcmc``
     - 8-tap interpolation along range for migration correction in pass C,
       RD build only

Pass control
------------

``lip_seq`` drives ``pass_ctl_t`` on ``lip_pass_if`` from a register. ``start``
is a one-cycle pulse at the beginning of a pass, with ``pass``, ``slot``,
``prm`` (the job's active parameters) and ``ring`` (the channel's ring
configuration) valid from that cycle until the next start. ``stop`` is a
one-cycle pulse that ends the active job early. Each unit reports ``busy``
from the cycle after ``start`` until it has finished its share of the pass,
including the B responses of its writes. After ``stop`` each unit drops its
work, drains what it owes to the memory port and clears ``busy``.

``lip_seq`` registers ``busy`` and the ``lip_evt_if`` events once, and ends a
pass when the registered ``busy`` is low in the second cycle after ``start`` or
later. An error response must therefore reach ``lip_evt_if`` no later than the
cycle in which the unit that issued the transfer drops ``busy``, so that it is
charged to the right job. ``prm`` is the active parameter bank. It is loaded
from the job's queue slot row by row in the gap before ``start`` (see Job
queue and slot RAM) and stays unchanged for the whole pass.

Job queue and slot RAM
----------------------

``lip_seq`` keeps eight queue slots. The fields that every slot is compared
on in one cycle stay in flip-flops: valid, channel, tag, P0, N_p and the mode,
the age matrix and the raw-pass-done flags. They give the head of the queue,
the release points, the records of removed jobs and the pending last pulses
for ``lip_ingest``. The rest of a parameter set, about 1,400 bits with the 32
geometry words, lives in ``lip_seq_slots``, a 1R1W RAM of 256 rows of 64 bits
behind ``lip_ram_1r1w`` (two 128 x 64 register-file macros on ASAP7, flops in
simulation). Slot s owns rows 32s to 32s + 25. We keep the sets in a RAM
because eight sets in flip-flops would take some 11,500 flops and a
1,440-bit eight-way multiplexer in front of ``prm``.

.. list-table:: Rows of a slot (``prm_row`` in ``lip_pkg``)
   :header-rows: 1

   * - Row
     - Fields
   * - 0
     - TAG, CHANNEL, MODE, HOLD, P0, LOG2_NP, LOG2_NR
   * - 1
     - AZ_START
   * - 2 to 17
     - JOB_GEO0 to JOB_GEO31, two words a row
   * - 18
     - REPLICA, FORMAT, looks, L_sa, N_c
   * - 19
     - OUT_SCALE, OUT_STRIDE
   * - 20 to 25
     - work, output, range table, azimuth table, DCE and aux bases

Row 0 carries everything the sequencer itself reads from ``prm`` (raw-pass
wait, hold, release floor), and rows 1 to 17 are exactly what UPDATE copies,
so an UPDATE copy never touches a field it must keep.

One engine does every copy and every load, one at a time. A copy steps the
row index ``job.copy_row``. ``lip_csr`` answers in the next cycle with that row
of its staging bank in ``job.copy_data``, from a registered 26-way row
multiplexer, and the engine writes it into the slot. A load reads the slot's
rows and writes each one into ``prm`` two cycles later, with a write enable per
row, and the pass starts with the last row. No wide multiplexer sits between
a register and ``prm``. For a SUBMIT into an idle queue (cycle 0 is the CMD
write's access phase) the timing is:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 1
     - ``job.submit`` reaches ``lip_seq``, checks and result
   * - 2
     - copy granted
   * - 4 to 29
     - rows 0 to 25 written
   * - 30
     - APB access after the CMD write completes, first load granted, job active
   * - 31 to 56
     - rows read
   * - 33 to 58
     - rows written into ``prm``
   * - 59
     - ``start`` of pass R or T

The interlocks are few because the engine is shared. A job's first load is
granted only once its slot's bit in ``copy_pend`` has cleared, which happens
with the last row of its SUBMIT copy. The job becomes active with that grant,
so ABORT after it stops the job rather than removing it from the queue. A
copy that waits goes ahead of a load that waits, so an UPDATE that arrives
before the grant reaches the pass, and one that arrives at or after the grant
waits for the load and reaches the pass after. The bank never holds a mix of
two sets, and a copy never writes a row that a load is about to read. A copy
cannot starve loads: the next copy needs another CMD write, and that write
only completes after the copy, while the load takes the free cycle in
between. ``lip_csr`` holds PREADY low in the cycle after a CMD write with
SUBMIT or UPDATE and then for as long as ``job.copy_busy`` (copy waiting or
running) is high, so the staging bank cannot change under a copy. ABORT or
an error response during a load raises ``load_cancel``, which stops the reads
and drops the read data still in the RAM pipeline, and the job then ends
through the normal stop. The interface specification gives the bounds that
follow (at most 73 wait states, a pass start 29 to 76 cycles after the load
is asked for).

Completion records go into ``lip_seq_rec``, 16 entries written up to nine at
a time (the ending active job first, then removed jobs in submission order).
It has no overwrite path. SUBMIT is refused with RECORD_FULL while queued and
active jobs plus waiting records reach 16, and that sum does not change when
a job ends, so every accepted job has an entry waiting for it.

The parameters ``SUBMIT_ROWS``, ``UPDATE_FIRST``, ``UPDATE_ROWS`` and
``LOAD_ROWS`` of ``lip_seq`` shorten the copies and loads for the formal
harness only. With N rows a copy takes N + 2 cycles from its grant to the
next grant and a load N + 1, and ``start`` follows a load grant by N + 3.

After the flow's synthesis step (``make pnr-synth PNR_UNIT=seq`` and
``make pnr-synth PNR_UNIT=csr``, ASAP7, ``LOG2_N`` = 14, commit
``7def1a6``) ``lip_seq`` has 34,925 cells besides its two macros and
``lip_csr`` 16,401 cells.

Streams between units
---------------------

Streams are ``lip_stream_if`` with one or two lanes of complex binary32.
``last`` is asserted with the last beat of a line, and ``eop`` with the last
beat of the pass. ``tag`` carries the low bits of the line number. Every
stream has the usual valid and ready rules: valid is held with stable payload
until ready.

.. list-table:: Stream content per pass
   :header-rows: 1

   * - Pass
     - ``lip_ct`` read stream
     - Path
   * - R
     - N_c window values (lane 0, real part, imaginary 0), or N_c replica
       samples, one line
     - ct to phgen, phgen chirp (N_r samples) to FFT0, FFT0 to spmul
   * - A
     - range lines of the segment in pulse order, N_r samples each, raw
       samples converted to complex, lane 0
     - ct to FFT0, FFT0 to spmul, spmul to FFT1 (inverse), FFT1 to ct
   * - W
     - N_p window values, lane 0, real part
     - ct to spmul
   * - B
     - pairs of azimuth lines, lane 0 cell 2cp and lane 1 cell 2cp+1, N_p
       samples each, in cell-pair order
     - lane 0 to FFT0, lane 1 to FFT1, both back to ct as two lanes
   * - C
     - groups of four Doppler-bin lines, see below
     - ct to rcmc, rcmc to spmul, spmul to ct
   * - D
     - as B
     - lane 0 to FFT0 (inverse), lane 1 to FFT1 (inverse), both to out
   * - T
     - N_r range window values as line 0 (tag 0), then N_p azimuth window
       values as line 1 (tag 1), lane 0, real part, imaginary +0
     - ct to spmul ``in``
   * - S1
     - pairs of azimuth lines of the raw ring, lane 0 cell 2cp and lane 1
       cell 2cp+1, N_p samples each (pulses P0 to P0 + N_p - 1), raw
       samples converted to complex, in cell-pair order
     - lane 0 to FFT0, lane 1 to FFT1 (both forward, N_p points), both back
       to ct as two lanes
   * - S2
     - one auxiliary line per Doppler bin, bins 0 to N_p - 1, N_r samples
       each, lane 0
     - ct to spmul ``in``, ``out`` to FFT0 (forward, N_r), FFT0 to spmul
       ``in2``, ``out2`` to FFT1 (inverse, N_r), FFT1 to spmul ``in3``,
       ``out3`` to ct
   * - S3
     - as B
     - as D

In passes A and S2 the write stream into ``lip_ct`` is one lane, one range
line per pulse or Doppler bin with N_r samples, of which ``lip_ct`` keeps the
valid cells. In passes B and S1 it is two lanes in the order of the read
stream: Doppler bins 0 to N_p - 1 of cell 2cp on lane 0 and cell 2cp+1 on
lane 1. ``tag`` is the low bits of the cell pair in passes B, D, S1 and S3,
of the pulse in pass A and of the Doppler bin in pass S2.

In the RD build ``lip_spmul`` runs each lane of a pass A or C beat through its
own ``lip_spmul_lane``, which holds the window multiply, the complex multiply
and an output FIFO. The spectrum store and the pass control are shared, and
both lanes see the same valids and readies, so they take the same beats and
their FIFOs fill and drain together. A pass C beat waits for its phasor beat
and a pass A beat does not. A pass A beat carries one sample, and the second
lane then writes zeros.

The CS build has three multiplier lanes in ``lip_spmul``, each with its own
stream pair, because S2 multiplies one range line three times on its way
through the two FFTs. ``spmul_in``/``spmul_out`` carry the Φ1 multiply,
``spmul_in2``/``spmul_out2`` the Φ2 multiply with the range window and
``spmul_in3``/``spmul_out3`` the Φ3 multiply with the azimuth window, all
one lane at one sample per cycle. Each goes through its own
``lip_spmul_lane``, the module of the RD lanes, which joins the data with the
lane's phasor stream. The Φ1 lane is built without the window multiply. The
RD build leaves the second and third pairs idle. The CS build in turn has no pass R, A, W or C logic in
``lip_spmul`` and ``lip_phgen`` and ties their RD ports idle. In pass T ``lip_spmul`` writes entry i of the store from line 0
(low word) and line 1 (high word).

Raw tap. ``lip_ct`` copies the raw int16 samples that the datapath takes in
the raw pass onto ``lip_raw_if``, one cycle after they are taken, for
``lip_dce``. The tap has no ready, and it carries exactly the samples of the
segment, pulses P0 to P0 + N_p - 1.

.. list-table:: Raw tap per raw pass
   :header-rows: 1

   * - Pass
     - ``data``
     - ``data_odd``
     - Order
     - ``last``
   * - A
     - cell r of the pulse
     - unused
     - range lines in pulse order, cells 0 to N_r - 1
     - last cell of each pulse
   * - S1
     - cell 2cp
     - cell 2cp + 1
     - pairs of azimuth lines, cp from 0 to N_r/2 - 1, pulses in order
     - pulse N_p - 1 of each cell pair

``eop`` is set with the last beat of the pass. In S1 the lanes of a block
that lie outside the segment (the first and last blocks when P0 is not a
multiple of 4) are not tapped.

In pass A ``lip_dce`` keeps the previous pulse in a line RAM and adds each
block's sum into an accumulator RAM once per pulse. In S1 the previous pulse
of each lane is the beat before, and the 32 cell pairs of a 64-cell block
arrive one after the other, so ``lip_dce_pair`` keeps one running pair and
writes it once per block. The CS build has no line RAM.

Pass C group order. Group g covers Doppler bins 4g to 4g+3 over the valid
range cells. Each beat carries two adjacent cells of one bin, lane 0 cell 2cp
and lane 1 cell 2cp+1, and the beats run bin 4g, 4g+1, 4g+2, 4g+3 for cell
pair 0, then the same four bins for cell pair 1, and so on. That is exactly
the order of the work buffer block (cp, g), so one two-beat read gives four
stream beats. ``tag[1:0]`` is the bin within the group and ``tag[7:2]`` the low
bits of g. ``last`` marks the final beat of the group. The write stream of
pass C has the same order.

``lip_phgen`` delivers pass C phasors on ``lip_phasor_if`` in the same order
as the data, with the window table index of each beat's bin, and ``lip_spmul``
joins the two streams beat by beat. The phasors of the next group are loaded
with the last beat of the current one, so a pass C runs one beat per cycle
across group boundaries as long as the geometry engine is a group ahead. It
also sends ``lip_rcmc`` one shift word per line on ``lip_shift_if``, with the
line's tag, in line order, as the RCMC unit note describes.

In the CS build ``lip_phgen`` has three more ``lip_phasor_if`` ports, one
for each multiply of pass S2, and ``lip_spmul`` joins each with its own data
stream. Each carries one phasor per sample in lane 0, N_r per Doppler bin and
bins 0 to N_p - 1 in order, with ``last`` on the final sample of a bin and the
low bits of the bin in ``tag``. The Φ2 stream gives the range window entry of
each FFT bin in ``win_idx``, and the Φ3 stream the azimuth window entry of the
Doppler bin. The three streams run independently, and a queue of six bins'
seeds for each lets the geometry engine work ahead of the slowest one.

The CS engine (``lip_phgen_cs_geo``) is built from three parts, so that each
can be laid out alone. ``lip_phgen_geo`` finds x, D and S of the bin as in the
RD build. ``lip_phgen_cs_seed`` runs the seed program, that is the operand
selection, the 150-bit adds, the division for P1 and the seed sums.
``lip_phgen_cs_mul`` is the program's multiplier, itself split into its tile
products (``lip_phgen_cs_tiles``) and its carry-save tree and final add
(``lip_phgen_cs_reduce``). Every cut is at a register. The seed program
registers the multiplier operands, the tiles register their rows and the
final add registers the product.

Every geometry engine loads its bin number and the job's size and geometry
words into registers of its own in the cycle after ``start``. That is the
cycle in which ``lip_phgen_cs`` presents the bin, and the engine reads none of
these ports again until the next ``start``. In the CS engine ``lip_phgen_geo``
and ``lip_phgen_cs_seed`` each load the words they use. The centroid rounding,
the bin arithmetic and the job operands of the seed program therefore start
from registers, and no path from a port of the engine or of one of its parts
needs a timing exception. The one port of a part that still feeds arithmetic is the product input of ``lip_phgen_cs_seed``, which
passes only the product shift on its way to a register. The load costs one
cycle, and an engine takes 214 cycles from ``start`` to ``done`` for every bin
(``make test-phgen`` prints the figure). A bin whose S saturates runs the division
to its end as well, so every bin costs the same and the rate bounds below
hold for any scene.
``lip_phgen_geo_chk`` asserts that every engine raises ``done`` exactly 214
cycles after ``start``.

.. list-table:: Pass S2 phasor streams
   :header-rows: 1

   * - ``lip_phgen`` port
     - ``lip_spmul`` join
     - ``win_idx``
   * - ``phasor1`` (Φ1, range samples)
     - ``in`` to ``out``
     - 0
   * - ``phasor2`` (Φ2, FFT bins in natural order)
     - ``in2`` to ``out2``
     - (m + N_r/2) mod N_r
   * - ``phasor3`` (Φ3, range cells)
     - ``in3`` to ``out3``
     - the bin's azimuth window entry

Pass S2 in ``lip_spmul`` ends when all three outputs have passed their last
beat, and in ``lip_phgen`` when all three phasor streams have.

Geometry engines. Each build has a single geometry engine, which takes the
Doppler bins of a pass one at a time and in order. One engine keeps pass C and
pass S2 at full rate for every job of 1,024 range samples or more, which is
every segment size of the requirements. The bound comes from the shortest
line the interface accepts at that size:

* In pass C a group of four bins streams at one beat of two cells per cycle,
  so it lasts 2 N_v cycles, where N_v = N_r - N_c is the number of valid
  cells. SUBMIT accepts N_c up to N_r/2, so at N_r = 1,024 a group lasts at
  least 1,024 cycles and the engine must deliver a bin every 256 cycles.
  ``lip_phgen_geo`` takes 214 cycles from start to done. The running flag
  clears with done and the next bin starts a cycle later, so a group of
  geometry takes 860 cycles.
* In pass S2 each phase stream takes N_r phasors per bin, so at N_r = 1,024
  the engine has 1,024 cycles per bin. ``lip_phgen_cs_geo`` takes 504.

The 214, 860 and 504 cycles are the worst cases that ``make test-phgen`` prints.

The engine writes each bin into the bank of its group as it finishes, and the
bank counts as full with the fourth bin, for the phasor side and for
``lip_phgen_shift`` alike. With two banks the engine works on group g + 1
while group g streams, and at the bound it gains 164 cycles a group until it
is two groups ahead. In S2 the seeds wait in a one-bin slot until all three
seed queues have room. The Φ3 stream runs about two ``lip_fft`` latencies
behind Φ1 (about 4,300 cycles at N_r = 1,024), and the six-bin queues cover
that. The unit never counts engine cycles. It takes the latency from the
start and done handshake, and the bin number it drives moves only on done.
The margin at the bound is 41 cycles a bin in pass C and about 520 in S2, so
a register stage or two added to the engines does not cost rate.

Jobs below 1,024 range samples are legal and bit-exact, but pass C and S2 may
wait on geometry there. At N_r = 256 with N_c = 128 a pass-C group lasts 256
cycles against 860 of geometry, and an S2 line lasts 256 cycles against about
500, so those passes run at roughly a third and a half of full rate. Such sizes
serve short tests, and each extra CS engine would cost about 120,000 cells.

``make test-phgen`` measures the waits. From the first phasor of a pass to its
last, it counts the cycles in which the sink would take a phasor and none is
taken (in pass C this includes a first beat held for its line's shift word).
The wait for the first group or bin, before the first phasor, is not counted.
The count must be zero in pass C at N_r = 1,024 with N_c = 512 and in S2 at
N_r = 1,024, where the Φ2 and Φ3 sinks open 2,150 and 4,300 cycles after the
first Φ1 phasor. The counts at N_r = 256 are printed without a limit.

Memory sources
--------------

Every memory source talks to ``lip_axi`` through ``lip_wr_if`` or
``lip_rd_if``. A source never crosses a 4 KB boundary in a burst and always
accepts B (and R for the reader). The reader reserves return buffer space
before it issues an AR, so the R channel never stalls.
