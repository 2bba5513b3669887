Host interface
==============

The host interface has two blocks. ``jsh_host_regs`` is the AXI4-Lite
register slave with the interrupt controller, and it forwards every window but
its own to the unit that owns it over the internal register bus.
``jsh_axi_master`` shares the AXI4 master port between the three write
sources and the snapshot readback.

Register slave
--------------

The slave holds one write (address and data, which may arrive in any order)
and one read. A single engine serves them one at a time. When a complete write
and a read are both waiting, the write goes first. A new write is not started
while the previous write response is still waiting for ``BREADY``, and the same
holds for reads, so at most one write and one read are in flight. Byte strobes
and address bits 1:0 are ignored, and every write is a full-word write.

The engine decodes the address and either answers at once (host window, hole
or missing band) or raises ``valid`` on the request of one unit and waits for
its response. The units see the full 16-bit byte address, so the scheduler can
tell its own window from the channel window.

==================  ===========  ==========================================
Address             Goes to      Notes
==================  ===========  ==========================================
0x0000 - 0x03FF     host window  Unmapped offsets answer SLVERR
0x0400 - 0x04FF     RU_INPUT0
0x0500 - 0x05FF     RU_INPUT1    SLVERR on the small build
0x0800 - 0x09FF     RU_NCO       Band 0
0x0A00 - 0x0BFF     RU_NCO       Band 1, SLVERR on the small build
0x1000 - 0x17FF     RU_SCHED
0x1800 - 0x1BFF     RU_LOOP
0x1C00 - 0x1FFF     RU_MEAS
0x2400 - 0x27FF     RU_ACQ
0x4000 + 0x20 x ch  RU_SCHED     Channels below NUM_CHANNELS only
anything else       SLVERR       Reserved windows 0x2000, 0x2800 too
==================  ===========  ==========================================

An answer of SLVERR returns read data 0.

Register bus
~~~~~~~~~~~~

The bus is ``reg_req_t`` and ``reg_rsp_t`` of the package, one pair per unit.

* A request is valid for exactly one unit at a time and stays valid, with
  stable contents, up to and including the cycle of its response.
* The unit answers with a single response pulse, in the cycle after it first
  sees the request or later. It must carry out a write once only, although
  the request is still valid in the cycle of the response.
* After a response the request is low for at least one cycle, so a unit can
  tell two back-to-back requests apart.
* ``error`` answers SLVERR with read data 0. ``refused`` (writes only) answers
  SLVERR, and ``rdata[3:0]`` is the result code of the refusal.

The measurement unit, for example, registers the request, answers two cycles
after it first appears and then ignores it until ``valid`` drops. The loop, scheduler
and meander windows do the same, while the sample input and the NCO bank take
a request whenever no response of theirs is showing. Both kinds rely on the low
cycle. Without it the first kind never answers the next request and the
second takes a request that is held on twice. Every unit asserts the low cycle
(``a_request_gap``), and the register slave never leaves it out, also when the
host holds ``AWVALID``, ``WVALID`` or ``ARVALID`` from one request into the
next.

Host window and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers of the host window are those of the interface chapter. Writes
to the read-only registers (``ID``, ``BUILD``, ``REFUSAL``) are ignored and
answered OKAY.

Each ``i_irq_set`` bit is a one-cycle pulse from the unit that owns the
interrupt, and sets its bit of ``IRQ_STATUS``. A write of ones to
``IRQ_STATUS`` clears those bits, except any bit that is set in the same cycle,
which stays set. A refused write sets ``IRQ_CMD_REFUSED`` in the cycle its
response comes back, and ``REFUSAL`` takes its address (bits 31:16) and its
result code (bits 3:0). ``o_irq`` is a register, one cycle behind
``IRQ_STATUS`` AND ``IRQ_ENABLE``.

AXI master
----------

Write addresses are granted one burst at a time by fixed priority: capture
(ID 0), then records (ID 1), then acquisition results (ID 2). A grant loads the
address into the output register and puts the source and the burst length
into an order queue of four entries. Write data is taken only from the source
at the head of that queue, through a one-entry output register, and the master
makes ``WLAST`` itself from the burst length. A source must also mark its own
last beat, which an assertion checks.

A burst leaves the order queue when its last beat enters the output register,
so a fifth address can be granted and accepted while that beat still waits
there for ``WREADY``. Up to five bursts can therefore have their address
accepted before their last beat, and an interconnect that tracks write bursts
from address to last beat needs room for five.

Write responses are routed by ``BID`` to the source with that ID and are
always accepted. Reads come from the readback source only, with ID 3, through
an address register, and read data is passed straight through. Every burst is
INCR with 8-byte beats and all strobes set. The sources make sure that no
burst crosses a 4 KB boundary, and the master asserts it.

The master presents no valid and no ready from the first clock edge at which
``i_rst_n`` is sampled low until the first edge at which it is sampled high,
and the register slave does the same on the AXI4-Lite side. Both take their
valids and readies from flops on the synchronous reset without gating them
with ``i_rst_n``, so that no combinational path runs from the reset port to an
output. Between the fall of ``i_rst_n`` and the next edge the outputs keep
their last values, and a handshake that completes at that edge is lost with
the rest of the traffic in flight.

==========================  ====  ====================================================
Port                        Dir   Meaning
==========================  ====  ====================================================
``i_aw_valid[s]``           in    Source s has a burst address
``i_aw[s]``                 in    Address and length (``axi_req_t``)
``o_aw_ready[s]``           out   Address taken (combinational on ``i_aw_valid``)
``i_w_valid[s]``            in    Source s has a data beat
``i_w_data[s]``             in    The beat
``i_w_last[s]``             in    Last beat of the burst
``o_w_ready[s]``            out   Beat taken
``o_b_valid[s]``            out   Write response for source s
``o_b_resp[s]``             out   Its BRESP
``i_ar_valid``, ``i_ar``    in    Readback burst address
``o_ar_ready``              out   Address taken
``o_r_valid``, ``o_r_*``    out   Read data, passed through
``i_r_ready``               in    Read data taken
``o_axi_*``, ``i_axi_*``    both  AXI4 master ports of ``jsh_top``
==========================  ====  ====================================================

Source index s is 0 for capture, 1 for records and 2 for results
(``WR_SRC_*`` in the package).

Verification
------------

``dv/unit/host`` holds two testbenches, run by ``make test`` as
``host_regs``, ``host_regs_small`` and ``host_axi_master``.

The register testbench drives 3000 random reads and writes over every window,
the holes and the reserved windows, with random delays on all five AXI4-Lite
channels. Stub units with random latency and special offsets that answer with
an error or a refusal check that each access reaches exactly the expected unit.
Directed parts check ``REFUSAL`` and ``IRQ_CMD_REFUSED``, interrupt enable and
write one to clear, a set held over a clear, the write served before a read
accepted in the same cycle, and two resets in mid-transfer, each followed by an
access offered in the first cycle after reset.

The AXI master testbench runs 300 bursts of 1 to 16 beats from each write
source and 100 reads, against a slave with random ready, write data that may
arrive before its address, some SLVERR responses and per-ID responses in random
order across IDs. It checks the grant priority every cycle, that each beat
belongs to the burst whose address came first, ``WLAST``, that every response
reaches its own source in order, and the read data.
