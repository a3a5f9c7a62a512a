lip_fft
=======

``lip_fft`` is the streaming FFT of Lippe-IFP. It takes one complex binary32
sample per cycle and returns the transformed line in natural order at the same
rate, for any power of two from 256 points to ``2^LOG2_N`` points, forward or
inverse. The arithmetic is the bit-true radix-2^2 decimation-in-frequency FFT of
the Arithmetic page (sections "Twiddle table" and "FFT"), so every output word
matches the C model exactly. Two instances sit in the chip, and ``LOG2_N``
(8 to 14) lets us synthesize a smaller one.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``cfg``
     - in
     - ``log2_n`` (8 to ``LOG2_N``) and ``inverse`` for the pass. It must be
       stable from before the first sample of a pass until the last output
       of that pass has left.
   * - ``flush``
     - in
     - one-cycle pulse that abandons the pass
   * - ``busy``
     - out
     - high from the first accepted sample of a pass until its last output
       beat has been taken
   * - ``in``
     - ``lip_stream_if.snk``
     - one lane, ``last`` on the last sample of each line, ``eop`` on the
       last sample of the pass
   * - ``out``
     - ``lip_stream_if.src``
     - one lane, natural order, with the ``tag`` of the input line and
       ``last`` and ``eop`` on the matching output samples

Pipeline
--------

The datapath is a chain of ``LOG2_N`` butterfly stages followed by the
natural-order buffer. Stage ``m`` works on pairs that are ``h = 2^m`` samples
apart, so the first stage in the chain has the longest delay line. Stages with
odd ``m`` are BF2I, stages with even ``m`` are BF2II, and every BF2II stage from
``m = 2`` up is followed by a complex multiplier. For a line of ``2^n`` points
the stages with ``m >= n`` are bypassed by a multiplexer. With odd ``n`` the
first active stage (``m = n - 1``) is the plain radix-2 stage of the
specification. We do not need a separate R2 stage for it, because its rotation
bit and its twiddle index both reduce to the BF2II ones once the position
counter is masked to ``n`` bits.

Every stage keeps its own position counter. It is loaded when the first sample
of a pass is accepted, with minus the number of ticks between the pipeline
input and that stage for the chosen size, and it counts on every tick. Bit
``m`` of the position selects the butterfly phase, bit ``m + 1`` the
rotation by ``-j`` (``+j`` for the inverse) in BF2II stages, and the low bits
feed the twiddle index.

Butterfly stage
~~~~~~~~~~~~~~~

A stage has four binary32 adders (sum and difference, real and imaginary),
each ``FP_ADD_LAT`` ticks long. In the feedback form the delay line is
``h - FP_ADD_LAT`` long and closes the loop through the difference adder. We
let the adders carry the pass-through traffic as well. In the first half of
each ``2h`` block the difference adder computes ``x + (-0)``, which returns
every operand unchanged, and feeds the delay line with the new samples. In
the second half it computes ``a - b``. The sum adder computes ``a + b`` in the
second half and ``a + (-0)`` in the first half, where ``a`` is the difference
coming back out of the delay line. The stage output is therefore always the
sum adder, and no multiplexer or extra register sits behind the adders.

Stages with ``h`` shorter than the adder (``m = 0`` and ``m = 1``) cannot close
the loop, so they use a feed-forward form with flop delays of ``h`` on the
input and on the difference. Every stage delays each element by exactly
``h + FP_ADD_LAT`` ticks, plus ``CMUL_LAT`` where a multiplier follows.

Twiddles
~~~~~~~~

The twiddle unit of stage ``m`` computes the exponent ``e = q * (k1 + 2*k2)``
of ``W_4h`` from the position, splits it into a quadrant and an octant, and
reads two ROMs of ``h/2 + 1`` entries that hold ``cos`` and ``sin`` up to an
eighth of the wave. The ROM entries are taken from the quarter-wave table in
``lip_twiddle_pkg``, which ``tools/gen_tables.py`` writes together with the
full tables of the C model. Symmetry gives the other octants and quadrants
exactly. A negated zero would differ from the table (which holds +0 at
multiples of pi/2), so the sign is flipped only for nonzero residues. The
forward twiddle then flips the sign of the sine word, also for zero, as the
specification does. The unit is ``TWIDDLE_LAT`` (4) ticks long and runs ahead
of the data by that amount.

Natural-order buffer
~~~~~~~~~~~~~~~~~~~~

The last stage delivers each line in bit-reversed order. The buffer holds one
line (``2^LOG2_N`` words of 64 bits) and works in place. On every tick it
reads the address of the next output of the previous line and writes the new
line's sample to the same address one tick later. The address order
therefore alternates by line. Even lines of a pass are written in natural
order and read back in bit-reversed order, and odd lines the other way round.
For example, at 256 points the first writes of an odd line go to 0, 128, 64
and 192 while the previous line is read from the same addresses. For an
inverse pass every word is scaled by ``2^-n`` on its way in, by decrementing
the exponent field.

Memories
--------

All memories outside the short delay lines go through ``lip_ram_sp`` and take
one read and one write per tick in every address order they use. The ASAP7
one-port macros cannot do both in one bank, so we bank every memory such that
the read and the write of a tick never meet.

* A long delay line has two banks, one for even and one for odd ticks. The
  read is issued ``RAM_RD_LAT`` ticks before its data is used, and the RAM
  part of the delay is made odd past the read latency, so the read and the
  write of one tick always fall in opposite banks. One flop after the RAM
  makes up an even delay.
* The natural-order buffer has four banks selected by the top and the bottom
  address bit of the line (``{a[n-1], a[0]}``). Consecutive addresses differ
  in the bottom bit in natural order and in the top bit in bit-reversed order,
  and the two orders meet at a line boundary at addresses that differ in
  both. The read and the one-tick-late write are therefore always in
  different banks, which ``lip_fft_reorder_chk`` asserts.

Delay lines of fewer than 32 ticks are flop shift registers. RAM read data is
held in a two-word buffer (``lip_fft_rdbuf``) until the pipeline takes it,
because a stalled pipeline takes it later than the fixed read latency.

.. list-table:: Memories at ``LOG2_N = 14``
   :header-rows: 1

   * - Memory
     - Banks
     - Words per bank
     - Total bits
   * - delay line, stage 13
     - 2
     - 4,096
     - 524,288
   * - delay line, stage 12
     - 2
     - 2,048
     - 262,144
   * - delay lines, stages 6 to 11
     - 2 each
     - 32 to 1,024
     - 258,048
   * - natural-order buffer
     - 4
     - 4,096
     - 1,048,576
   * - flop delays, stages 0 to 5
     -
     -
     - 3,200

Arrays of 4,096 bits or fewer (stages 6 and 7) stay flops inside the wrapper.

Flow control
------------

The whole pipeline advances on one registered enable. The enable is set for
the cycle after a sample is accepted, and during the drain of a pass. A
four-entry output FIFO (``lip_fifo``) takes each output beat. ``in.ready`` is
a register, set only when the FIFO has room for the beat of the tick under
way, the tick granted in this cycle and the tick that the new ready could
grant. It never depends on ``out.ready`` through the pipeline.

The input side keeps one record per line (tag and ``eop``) in a four-entry
FIFO, pushed with the last sample of the line. Output beats are emitted once
a countdown, loaded at the start of the pass with the total latency, has run
out and a record is present. The output position counter gives ``last``, and
the record gives ``tag`` and ``eop``.

.. list-table:: Latency in ticks from an input sample to the same position of the output line
   :header-rows: 1

   * - Points
     - Latency
   * - 256
     - 570
   * - 2,048
     - 4,182
   * - 16,384
     - 32,874

The latency is ``2N - 1`` plus ``FP_ADD_LAT`` per active stage, ``CMUL_LAT``
per active multiplier and 3 ticks in the buffer. A new line can follow the
previous one without a gap, so the throughput is one sample per cycle.

End of a pass and flush
-----------------------

After the sample with ``eop`` the unit stops accepting input and feeds zeros
into the pipeline until the last line has been emitted, then returns to idle.
The zeros never mix with real lines because each butterfly pairs samples of
the same line only. A pass of a different size can start as soon as the unit
is idle. ``busy`` stays high until the output FIFO is empty.

``flush`` is registered and then clears the state, the counters, both FIFOs
and the RAM read buffers in one cycle, so ``busy`` falls two cycles after the
pulse. The checker allows four. RAM contents and datapath registers are left
as they are, because the next pass reloads every counter and discards the
outputs of its first ticks.

Verification
------------

The testbench (``dv/unit/fft``) drives ``lip_fft`` at ``LOG2_N = 14`` and
compares every output word with ``lip_fft_bt`` of the C model through DPI. The
bound checkers assert the handshakes, the line framing (``last`` every ``N``
samples on both sides, ``eop`` only with ``last``), a stable ``cfg`` while
busy, no input during the drain, no overflow of the FIFOs and RAM read
buffers, the bank rule of the output buffer and the flush bound. Run it with
``make test-fft`` (``SLOW=1`` adds four more rounds of every size).

.. list-table:: Test cases
   :header-rows: 1

   * - Case
     - Check
   * - every size 256 to 16,384, forward and inverse, random, impulse and
       tone lines back to back, 20 % input gaps and 20 % output stalls
     - bit-exact against the model, tags and framing
   * - random line, forward, every size
     - SQNR against ``lip_fft_f64`` of at least 120 dB
   * - forward output fed back through an inverse pass, every size
     - SQNR against the input of at least 120 dB
   * - 3 lines of 16,384 points and 8 lines of 2,048 points, no gaps or stalls
     - input and output each take exactly one cycle per sample
   * - 1,024 points, then 16,384, then 1,024 inverse, each pass after the
       previous one has drained
     - bit-exact
   * - flush in mid-line (4,096 points, a third into the second line) and in
       mid-output (256 points), then a clean 2,048-point line
     - idle within 4 cycles, no output after the flush, clean line bit-exact
   * - reset in the middle of an inverse 4,096-point line, then a clean
       1,024-point line
     - idle after reset, clean line bit-exact

``make test-fft`` prints the SQNR of every size and the cycle counts of the
throughput case. The figures below were printed on the RTL of commit
``c71fa66``, whose ``rtl/fft`` and ``dv/unit/fft`` are those of the
release.

.. list-table:: Measured results
   :header-rows: 1

   * - Points
     - Forward SQNR (dB)
     - Round trip SQNR (dB)
   * - 256
     - 140.4
     - 137.3
   * - 512
     - 139.6
     - 136.6
   * - 1,024
     - 139.3
     - 136.2
   * - 2,048
     - 138.6
     - 135.7
   * - 4,096
     - 138.1
     - 135.1
   * - 8,192
     - 137.7
     - 134.6
   * - 16,384
     - 137.3
     - 134.4

Three lines of 16,384 points take 82,028 cycles from the first input to the
last output, which is 49,152 cycles of samples, the latency of 32,874 and two
cycles more. Eight lines of 2,048 points take 20,568 cycles, again the samples
and the latency and two cycles.

Timing
------

``make synth-fft`` synthesizes the unit alone with the ASAP7 macros
(``LIP_ASAP7``) at ``FFT_SYN_LOG2_N = 10`` and reports setup slack at 3.0 ns
against the slow corner (RVT, SS) with OpenSTA. The timing run reads the SDC
of the unit layout flow, so every port carries 900 ps of external delay from
the clock pin of the first flip-flop and the clock 50 ps of uncertainty.
Only data pins are timed, because the reset net is buffered in layout. The
ABC pass buffers the pipeline enable, which drives about 14,000 flops. It
takes about five minutes and 0.8 GB. At full size (``LOG2_N = 14``) the
unit is synthesized and timed only as part of the whole block by
``make synth-rd`` and ``make synth-cs``, whose figures are in the README.

.. list-table:: ``make synth-fft`` at ``LOG2_N = 10``, commit ``7def1a6``
   :header-rows: 1

   * - Item
     - Result
   * - cells, macros included
     - 212,421 (31,119 flops)
   * - macros
     - 14 ``fakeram7_128x64``
   * - worst setup slack
     - +1,084.3 ps
   * - worst path
     - 1.85 ns, from the butterfly counter of stage 6 into stage 1 of a
       binary32 multiplier in its twiddle multiply

