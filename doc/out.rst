lip_out
=======

``lip_out`` writes the output image in pass D (S3 in the CS build). It takes
the two inverse-FFT lines of a cell pair at two samples per cycle, lane 0 for
cell 2cp and lane 1 for cell 2cp + 1, keeps the azimuth samples of the trim
window, and writes them as SLC or as detected power with looks. The formats
themselves are specified in the interface specification (Output formats) and
the power arithmetic in the arithmetic specification (Detected power).

Trim and rows
-------------

Azimuth sample k of a line is kept when j = (k - AZ_START) mod N_p is below
N_k = N_p - L_sa. For example, with N_p = 256, L_sa = 40 and AZ_START = 100,
samples 0 to 59 of each line land at j = 156 to 215, samples 60 to 99 are
dropped, and samples 100 to 255 land at j = 0 to 155. A row therefore arrives
as two runs, j = 156 to 215 first and j = 0 to 155 at the end of the line.

SLC samples go straight from the input register to the row packers. Each
lane packs its row into 64-byte blocks of 16-bit units with one strobe bit
per unit, so a run that starts or ends inside a block writes only its own
bytes. A lane cuts its blocks into bursts at the end of a run, before a 4 KB
boundary, and after eight blocks (512 bytes). The writer issues an AW only
when the whole burst is queued, takes the lanes in turn, and sends W beats in
the order of its AWs. Power pixels use the same packers at 4 or 2 bytes.

Power path
----------

``lip_out_power`` is a fixed pipeline of 54 cycles that never stalls:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Work
   * - power
     - 8
     - re * re and im * im, then their sum, per lane
   * - collect
     - 1
     - each power is stored at its place in the azimuth group (0 to L_a - 1),
       and the group's last sample launches the group
   * - azimuth chain
     - 28
     - seven adders per lane add the group's powers in order, positions past
       L_a add +0
   * - range
     - 10
     - read of the partial sum, then lane 0 and lane 1 added in turn
   * - scale and format
     - 7
     - a register, the multiply by ``JOB_OUT_SCALE``, then the uint16
       conversion

Adding +0 instead of bypassing an adder keeps the latency the same for every
look count. It is exact here because a power is never -0 and a NaN is already
the quiet NaN.

The path is split into three modules so that each part can be laid out on
its own. Two ``lip_out_power_lane`` instances, one per lane, hold the power,
collect and azimuth chain steps (the squares and their sum, the collection
banks and the seven adders). A lane has no control of its own. It takes the
valid bit, position, hold and launch of each sample at the power stage from
``lip_out_power_range``, together with two masks that mark the positions
past L_a and the held positions. ``lip_out_power_range`` holds the rest of
the path. The valid and group fields of every sample run through its delay
lines to meet the lane sums, and it contains the range-look accumulator, the
range adders, the scale multiplies, the uint16 conversion and ``busy``.
``lip_out_power_chk`` is bound to this module, because every signal that the
checker reads is there.

The range looks span lines, so the partial sum of a range group that goes on
into the next line waits in the range-look accumulator, a ``lip_ram_1r1w`` of
2^LOG2_N words of 32 bits (16,384 at full size, a macro in synthesis)
addressed by the azimuth group J. A cell that starts its group adds its sum
to +0 instead of the RAM word, so nothing is read before it is written and
the RAM needs no clearing. Every group of a line launches at the same beat of
each line, so a word is read again N_p beats after its read, and its write
lands 10 cycles after that read. Lines are at least 256 beats, so the two
never meet. A stalled input only delays the next launch, so the ready margin
plays no part here. The formal proof of this rule is described in the formal
proofs note (Range-look accumulator).

With L_r = 3, for example, line 0 holds cells 0 and 1 and writes cell 1's
running sum, line 1 reads it, adds cell 2 and emits row 0 from lane 0, then
starts row 1 with cell 3 and writes it, and line 2 adds cells 4 and 5 and
emits row 1 from lane 1. A lane emits when its cell is the last of a whole
group. The cells past the last whole group never emit.

AZ_START splits one azimuth group across the line start when L_a does not
divide the start index. Its upper samples arrive first and wait in a second
bank of registers, and its lower samples arrive at the end of the line, where
the two are merged and launched. During setup, in the 15 cycles after the
pass start, a restoring division splits the start index into its group and
position, one quotient bit per cycle, so the unit has no divider.

Flow control
------------

The stream is taken at two samples per cycle while the lane queues have
room. Queues hold 24 blocks and 16 burst descriptors per lane. Because the
power path cannot stall, ready falls while a queue holds more than 12
entries, which covers the 56 cycles of pixels in flight and the blocks that
run starts and ends can cut short, and still leaves room for a whole
eight-block burst. SLC keeps a margin of three.

``busy`` is raised in the cycle after the start and falls once the last line
has been taken, the power path is empty and every burst has its B response.
On a stop the bursts already issued are completed with their W beats, the
power path and queued blocks are dropped, and the input is taken and
discarded until the next start. ``evt.nonfinite`` counts, per cycle, the kept
samples whose real or imaginary exponent is all ones, in every format.
``evt.out_sat`` pulses in every cycle in which a uint16 pixel saturates, and
the sequencer keeps it in the job's OUT_SAT bit.

Verification
------------

``make test-out`` runs ``dv/unit/out``. For each pass the testbench builds the
expected image and compares every byte in memory with it, in both
directions, so a missing byte and a stray byte both fail. The power pixels
come from ``out_ref.c``, a C implementation of the binary32 operators and the
uint16 conversion written from the arithmetic specification, and the sums are
formed in the specified order in the testbench. ``lip_out_power_chk`` checks
in every power pass that no group is launched again within 10 cycles of its
last launch and that no accumulator read meets a write in flight.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - another pass type leaves the unit idle
     - pass
   * - SLC: no overlap, start past the overlap, start inside the overlap,
       AZ_START of 1 and of N_p - 1, rows near a 4 KB boundary, 4,096-point
       lines, random trims
     - pass
   * - power on small integers with scale 0.5 (uint16 ties), and binary32
     - pass
   * - every look count, 1 to 8 on both axes, formats in turn, random trims,
       strides and scales, with zeros, flushed squares, overflow, infinities
       and NaNs
     - pass
   * - random power passes on 256- to 1,024-point lines
     - pass
   * - uint16 saturation reported exactly when a pixel saturates
     - pass
   * - AW and W ready 15 % of cycles, SLC, uint16 and binary32, so the lane
       queues fill to their margins
     - pass
   * - error responses on some bursts, power and SLC
     - pass
   * - stop mid-pass, then a whole pass (SLC and binary32)
     - pass
   * - reset mid-pass (ready and the write port low in reset), then a whole
       pass started in the first cycle after reset (SLC and uint16)
     - pass
   * - no stalls, measured rate, SLC, uint16 1 x 1 and binary32 3 x 5
     - 8,192 beats in 8,205 cycles each

``make test-out`` on the RTL of commit ``69cdf34``, whose ``lip_out`` is
that of this tree (its power checker is older), passed every case with 517 checks and
printed the rates above. The test also passed in the ``.ci/run`` of commit
``c45fb7c`` that the README gives under "CI time".
