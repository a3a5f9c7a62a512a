lip_axi
=======

``lip_axi`` is the memory port of Lippe-IFP. It merges the write requests of
five sources (both ingest channels, ``lip_ct``, ``lip_out`` and ``lip_dce``)
and the reads of ``lip_ct`` onto one AXI4 master with 256-bit data. Every
``m_axi`` output comes from a register: AW, W and AR each leave through a
two-entry skid buffer, so no ready input reaches a valid output in the same
cycle. ``m_axi_bready`` and ``m_axi_rready`` are high in every cycle outside
reset, and B and R reach their source one cycle after they are on the bus.

Arbitration
-----------

One AW is accepted from the sources per cycle. Both ingest channels rank above
the processing sources, so ingest wins every arbitration it enters. The two
ingest channels share by round robin, and so do ``lip_ct``, ``lip_out`` and
``lip_dce``. A source's ``aw_ready`` is its grant, which depends on its
``aw_valid`` in the same cycle. A source takes part only when the AW skid
buffer and the W order queue have room, its outstanding count is below its
limit (table below) and QUIESCE is low.

Each accepted burst pushes its source and length onto the W order queue (16
bursts deep). Only the source of the burst at the head may hand over W beats,
so W leaves in AW order, one beat per cycle with no gap between bursts.
``m_axi_wlast`` comes from our own beat count, and an assertion checks that the
source's ``w_last`` agrees. A W beat can reach the bus before its AW, which
AXI4 allows, so the interconnect must accept W ahead of AW.

IDs and outstanding bursts
--------------------------

.. list-table::
   :header-rows: 1

   * - ID
     - Channel
     - Source
     - Outstanding bursts
     - Non-OKAY response
   * - 0
     - write
     - ingest channel 0
     - 256
     - B only
   * - 1
     - write
     - ingest channel 1
     - 256
     - B only
   * - 2
     - write
     - ``lip_ct``
     - 128
     - B and error event
   * - 3
     - write
     - ``lip_out``
     - 128
     - B and error event
   * - 4
     - write
     - ``lip_dce``
     - 128
     - B and error event
   * - 0
     - read
     - ``lip_ct``
     - 256
     - R and error event

A burst counts as outstanding from the cycle its AW or AR is accepted until
its B or last R beat is on the bus. The limits are parameters of ``lip_axi``.

Error attribution
-----------------

For each processing write ID and for the read ID we keep a FIFO of the start
addresses of the outstanding bursts. Responses of one ID come back in order,
so every B or R beat belongs to the burst at the head of its FIFO. When a
response to a processing source is not OKAY, ``evt.axi_err`` pulses for one
cycle with ``axi_err_write``, ``axi_err_resp`` and the burst's start address
in ``axi_err_addr``. The pulse comes in the same cycle as the B or R reaches
the source, so the source can never drop ``busy`` before ``lip_seq`` has seen
the error. Every failing R beat pulses, so a read burst with several failing
beats reports the same address several times. If a write and a read fail in
the same cycle, only the write is reported. Both belong to the active job,
which stops on either.

An ingest write error goes back to its channel on B and is not reported as
an event, because it belongs to no job.

The address FIFOs are large enough to sit in register-file macros, and they
pass an entry straight to the head when they are empty, so the head is ready
by the time the earliest response to a burst can arrive.

QUIESCE, idle and reset
-----------------------

While ``quiesce`` is high no source gets ``aw_ready`` or ``ar_ready``. AWs and
ARs already accepted still go out, every W beat owed for them is taken and
sent, and every R and B is collected. ``idle`` rises once the response of the
last outstanding burst has been passed to its source and no request is being
accepted. Because
a burst counts as outstanding from acceptance, this covers AWs and ARs still
in the skid buffers and W beats still owed. ``idle`` follows the same rule
whether or not ``quiesce`` is set, and a source that keeps ``aw_valid`` high
under QUIESCE does not hold it low.

While ``rst_n`` is low every valid and ready output, and ``evt.axi_err``, is
low. Reset empties the queues and the address FIFOs, so it may only come with
the interconnect's reset, or after QUIESCE has brought ``idle`` high.

Verification
------------

``make test-axi`` runs ``lip_axi`` with all five write sources and the read
source against an AXI slave model with random latency, backpressure and
error responses. Each source writes its own region from a burst plan, so
every expected beat, response and error event follows from the plans and
from the responses the slave chose. The test runs these phases in turn:

.. list-table::
   :header-rows: 1

   * - Phase
     - What it checks
   * - random traffic, then a slow slave with fast sources
     - every beat and response reaches its own source in order, with its data
   * - every source requesting on a fast slave
     - ingest wins every arbitration it enters, round robin inside each group
   * - QUIESCE with reads outstanding and a W burst half sent, then a block
       reset and more traffic
     - no new AW or AR under QUIESCE, owed beats sent, ``idle`` raised, and
       clean traffic after the reset
   * - error storm, including single beats that all fail
     - one error event per failed processing write and per failed read beat,
       the write alone when both fail in one cycle
   * - AW starved while W flows
     - W beats ahead of their AW keep AW order
   * - sparse traffic, then the drain
     - requests taken from an idle port, and ``idle`` without QUIESCE

The bound checker ``lip_axi_chk`` holds the handshake rules on every
``m_axi`` channel, the known IDs, no burst across a 4 KB page, the W beat
count of every burst, ``wlast`` against the source's ``w_last``, no request
under QUIESCE, quiet outputs in reset and requests taken in the first cycle
after it, and the same reference queues as the formal harness without its
size limits. From these queues it also checks the error event (response and
burst address) and that the skid buffers, the order queue and the trackers
hold exactly what is still owed. It runs in this test and in every top-level
test. The
``axi_route`` and ``axi_order`` proofs are described under Memory port in the
formal proofs note.

On the RTL of commit ``69cdf34`` ``make test-axi`` passed 32,796 checks in
96,353 cycles, with 7,600 write bursts, 2,280 reads and 1,006 write and 999
read error responses. This tree adds the error event, reset and queue
occupancy assertions of ``lip_axi_chk`` to that RTL, and with them the test
passed in the ``.ci/run`` of commit ``c45fb7c`` that the README gives under
"CI time".
