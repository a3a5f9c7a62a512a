RCMC unit
=========

``lip_rcmc`` sits at the head of the pass C chain in the RD build. It takes
the four interleaved Doppler-bin lines of a group from ``lip_ct``, resamples
each line at the positions of the RCMC shift with the 8-tap interpolator of
the arithmetic specification, and hands the result to ``lip_spmul``, which
multiplies it by the azimuth filter. The shift of every line comes from the
geometry engines of ``lip_phgen`` as one start value and one slope on
``lip_shift_if``. Both the input and the output run at one beat (two cells)
per cycle.

.. code-block:: text

   lip_ct ──► lip_route ──► lip_rcmc ──► lip_route ──► lip_spmul ──► lip_route ──► lip_ct
                               ▲                          ▲
                 lip_shift_if  │            lip_phasor_if │
                               └──────── lip_phgen ───────┘

Shift words
-----------

The geometry engine of ``lip_phgen`` computes the bins of a group one at a
time and stores the results in two banks, so the engine works on group g + 1
while group g streams. Each bank holds, per bin, the phase start and slope
for the phasor stream and the shift start H0 (Q32.64, 96 bits) and slope H1
(Q0.64) for ``lip_rcmc``. H0 is the product of CELL0 and S, formed on the
engine's shared three-stage multiplier like the two phase terms, so the
engine takes 214 cycles per bin and 860 per group.

``lip_phgen_shift`` sends the shift words of a bank one per line, in bin
order, through an output register. A bank is free for the engines again only
when the phasor side has loaded it and its fourth shift word has been taken.

.. list-table:: ``lip_shift_if``
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - one word per line, in line order
   * - ``start``
     - 96
     - H0, integer part in bits 95:64
   * - ``slope``
     - 64
     - H1
   * - ``tag``
     - 8
     - the line's tag as in the data stream, group in 7:2 and bin in 1:0

``lip_rcmc`` keeps one waiting word per bin and takes the word of a bin's
next line as soon as the first beat of its current line has been issued. The
word for group g + 1 is therefore in place about one group before it is
needed. At N_r = 1,024 with N_c = 512 a group is 1,024 beats against 860
cycles of geometry, so from that size up pass C never waits for a shift word
after the first group. Smaller groups may wait, as the design notes on the
geometry engines explain.

Window buffer
-------------

Input beats are written into a ring that keeps the newest 128 cells of each
of the four lines. The ring is 16 banks of ``lip_ram_1r1w``, banked by cell,
so that one read gives the ten cells under the taps of both lanes of a beat.
An output beat for cell pair cp needs input up to cell 2cp + 1 + 64 + 4, so
it is issued once the input is 35 pairs ahead of it (``LEAD``) or its line is
complete. The input may run at most 48 pairs ahead (``LIMIT``), which keeps
its writes clear of every cell that an issued beat can still read. The ring
runs on across group boundaries, so the next group fills in while the tail
of the current group is still being issued.

Cells outside the line are masked to +0 after the read, by comparing each of
the ten positions with 0 and N_v. Reads past the end of a line may land on
cells of the next group, and those are masked the same way.

Pipeline
--------

An issued beat runs through the shift stages, the address stage, the RAM read
and its output register, the tap selection and the FIR (one product stage and
three adder stages, both lanes). The shift stages add the slope to the
bin's own Q32.64 state in two steps, the 64-bit fraction and then the carry
into the 32-bit integer part, so no stage adds more than 64 bits. Lane 1 has
lane 0's shift plus H1, and the next beat of the bin adds 2 H1.

A shift of 64 cells or more is clipped to offset 64 and phase 0. A shift
above 64 cells raises ``evt.shift_sat`` for one cycle, once per line, and
``lip_seq`` sets SHIFT_SAT in the job's status. Because S is at least zero,
the shift never goes negative.

Every stage advances on a registered enable that asks for room for two more
beats in the 4-entry output FIFO, so backpressure from ``lip_spmul`` never
reaches through the pipeline combinationally.

Pass control
------------

``busy`` rises at the edge that takes ``start`` of a pass C and falls when
the last beat of the pass (``eop``) leaves the output FIFO. At the edge that
takes ``stop``, ``busy`` and both readies fall, and ``out.valid`` and
``shift_sat`` are low from the next cycle on. The CS build has no
``lip_rcmc``, and ``lip_top`` ties its ``busy`` and ``shift_sat`` low there.

Only ``busy``, the input enable and ``shift_sat`` see the raw ``start`` and
``stop``. The rest of the unit runs from registered copies. The pipeline,
the window ring pointers and the output FIFO clear one cycle after a
``stop`` and one cycle after the last beat of a pass, so they are already
clear when the next pass starts. The line and group counts load one cycle
after ``start``, which is early enough because no beat issues before its
line's shift word has been taken. A pass must therefore not start in the
cycle right after a ``stop`` or after the last output beat. ``lip_seq`` never does this, and ``lip_rcmc_chk``
asserts it.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test-rcmc``
     - every output sample bit for bit against an interpolator written from
       the arithmetic specification, shifts below, at and above 64 cells,
       taps off both ends, one ``shift_sat`` pulse per saturated line, random
       gaps and backpressure, stop and reset in mid-pass, 2.0 samples per
       cycle on back-to-back groups
   * - ``test-phgen``
     - every shift word and tag against the geometry of the specification,
       centroid near +PRF/2 and -PRF/2 with ambiguity numbers, shifts above
       64 cells, no wait for a shift word at full rate with the smallest
       groups, and no wait on geometry at all at N_r = 1,024 with N_c = 512
   * - ``test-route``
     - the pass C routing of ``lip_route`` from the ``lip_ct`` read stream
       to the ``lip_rcmc`` port, on to the ``lip_spmul`` port and back to
       ``lip_ct``, with stand-ins for the three units that apply
       independent backpressure
   * - ``test-top-chain``, ``test-top-preload``
     - every pass of a whole job bit for bit against the model, which
       includes RCMC in pass C
   * - ``test-top-edge``, ``test-top-saturate``
     - pass C bit for bit against the model with taps off both line ends
       (shifts up to 54 cells), and with shifts up to 96 cells on saturated
       lines and SHIFT_SAT in the job's record as in the model

The checker ``lip_rcmc_chk`` asserts the handshakes, the framing of both
streams, and that the shift words and the data lines carry the same tags in
the same order. It is part of the RD top-level build, so it runs in every
RD top-level test.

On the RTL of commit ``69cdf34``, whose ``lip_rcmc`` is that of the
release, ``make test-rcmc`` passed 278,036 checks and printed 2.0000
samples per cycle in and out on back-to-back groups. ``test-top-chain``,
``test-top-preload`` and ``test-top-edge`` passed on the same RTL, bit-exact
at every pass and with the shifts and SQNR that the README gives. Every test
in the table passed in the ``.ci/run`` of commit ``c45fb7c`` that the README
gives under "CI time".
