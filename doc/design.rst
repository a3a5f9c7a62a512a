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
charged to the right job. ``prm`` is copied from the job's queue slot at the
clock edge that raises ``start``, and an UPDATE writes the slot at an edge too.
An UPDATE that reaches ``lip_seq`` one cycle before ``start`` or later is
therefore used from the following pass.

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

The CS build has three multiplier lanes in ``lip_spmul``, each with its own
stream pair, because S2 multiplies one range line three times on its way
through the two FFTs. ``spmul_in``/``spmul_out`` carry the Φ1 multiply,
``spmul_in2``/``spmul_out2`` the Φ2 multiply with the range window and
``spmul_in3``/``spmul_out3`` the Φ3 multiply with the azimuth window, all
one lane at one sample per cycle. The RD build leaves the second and third
pairs idle. The CS build in turn has no pass R, A, W or C logic in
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
across group boundaries as long as the geometry engines are a group ahead. It also sends ``lip_rcmc`` one shift word
per line on ``lip_shift_if``, with the line's tag, in line order, as the
RCMC unit note describes.

In the CS build ``lip_phgen`` has three more ``lip_phasor_if`` ports, one
for each multiply of pass S2, and ``lip_spmul`` joins each with its own data
stream. Each carries one phasor per sample in lane 0, N_r per Doppler bin and
bins 0 to N_p - 1 in order, with ``last`` on the final sample of a bin and the
low bits of the bin in ``tag``. The Φ2 stream gives the range window entry of
each FFT bin in ``win_idx``, and the Φ3 stream the azimuth window entry of the
Doppler bin. The three streams run independently, and a queue of six bins'
seeds for each lets the geometry engines work ahead of the slowest one. Three
engines take the bins in turn, each with its own 150-bit multiplier, which
keeps up with lines of 256 samples (``test-phgen-cs`` measures one phasor per
cycle on every stream at N_r = 256).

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

Memory sources
--------------

Every memory source talks to ``lip_axi`` through ``lip_wr_if`` or
``lip_rd_if``. A source never crosses a 4 KB boundary in a burst and always
accepts B (and R for the reader). The reader reserves return buffer space
before it issues an AR, so the R channel never stalls.
