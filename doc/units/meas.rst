Measurement unit
================

The measurement unit (``jsh_meas``) sits at the end of the event chain. It
keeps the TIC sequence of each band, turns latch, dump, start and stop events
into records, and copies the records into the record ring in system memory
through the AXI master. It has three parts below ``jsh_meas``, which itself
holds the register window and the drop count:

* ``jsh_tic_gen``, one per band, which follows the band's sample index and
  tells when the writer passes a TIC sample,
* ``jsh_rec_former``, which parks the TIC headers and builds one record at a
  time,
* ``jsh_rec_writer``, which holds the record FIFO and writes the ring.

The chain is only held while a record is being built, which takes 12 cycles
for a measurement record and 8 for a TIC header. Nothing the memory does can
hold the chain.
A stalled or failing memory costs records, never tracking.

TIC sequence
------------

TIC k of band b lies on sample ``TIC_BASE`` + k x ``TIC_PERIOD``. We keep the
sample of the next TIC that the sequence has not counted and add the period
each time we count one, so there is no multiplier. The sequence passes TIC k
when the band's sample index (the next sample to be written) is above its
sample in a cycle in which ``TIC_CTRL`` is 1. ``TIC_COUNT`` then counts it,
within four core cycles unless a header or a restart of the band is still
waiting (below). The generator keeps a copy of the period taken at the enable,
so a write of ``TIC_PERIOD`` after a clear does not move the TICs still to be
counted.

Enabling a TIC (writing 1 to ``TIC_CTRL`` while it is off) restarts the count
at TIC 0. Writing 0 stops the sequence from passing more TICs. We freeze a
copy of the sample index at its value in the last enabled cycle, and the
sequence goes on counting every TIC below that index, each with its header.
``TIC_COUNT`` keeps its value once they are all counted. The frozen index and
the copy of the period take 80 flip-flops per band. A TIC that waits to be
counted at the clear is one that the index passed less than four cycles
before, one whose header slot is still taken by the TIC before it, one of a
new sequence whose restart still waits at the tap (below), or one of several
passed at once by a jump of the index. Neither write takes anything from the
TICs already passed. Each still gets its header, and every channel active at
its sample its measurement record.

The lanes need the TIC of the blocks they still have to run, which lie between
block W - 16 and W. Because the period is at least 4352 samples (17 blocks),
at most one TIC of a sequence falls in that range. The current entry of
``o_tic_next`` therefore shows the last passed TIC while its block is at or
above the block of the band's sample index less 16, and otherwise the next
TIC, while the sequence is enabled or has passed it. A passed TIC stays there
after ``TIC_CTRL`` is cleared, because a lane that lags may still have to run
its block. We register the block of the sample index before the compare and
the view after it, so the view follows the index two cycles late. The index
leads W by at most 32 samples, so the view can leave a TIC up to 32 samples
before W is 16 blocks past it, when no lane will latch it again (Correlator
lane, TIC latch). For example, with a period of 4663 and TIC 3 on sample
13989 (block 54), the lanes see TIC 3 until the band's sample index reaches
block 71 and TIC 4 (sample 18652, block 72) two cycles after that.

After a restart the lanes can need two TICs at once: the last TIC of the old
sequence for the blocks they still have to run, and TIC 0 of the new one for
blocks at or past its base. A restart therefore moves the last passed TIC to
the earlier entry of ``o_tic_next``, which shows it while its block is at or
above the block of the sample index less 16 as the current entry would have,
and the current entry goes on with the new sequence. Each entry has its own
valid, number and sample, and a lane latches the one whose sample lies in the
block it runs. For example, TIC 2 on sample 11300 (block 44) is passed, and
with the sample index in block 47 software restarts with a base of 12300
(block 48). The lanes see TIC 2 in the earlier entry until the band's sample
index reaches block 61, and the new TIC 0 in the current entry two cycles
after the write of ``TIC_CTRL``.

The earlier entry holds one TIC, and a lane latches one TIC in a block, so
two restarts are refused. A restart is refused with BUSY while the earlier
entry still shows a TIC and the stopped sequence has passed one as well,
because moving that TIC aside would take the older one from lanes that lag.
It can be written again once the older TIC's block is below the block of the
sample index less 16. A restart is also refused with BUSY while the stopped
sequence still has a passed TIC to count, because the new sequence takes over
the registers that count it. That lasts until the TIC's header has its slot,
a few cycles after the clear in most cases. A base in or below the block of
the band's last passed TIC is refused with START_LATE, whether that TIC has
been counted or not; while TICs passed by one jump are still to count, the
first of them stands for it (Registers). That block can still be W, because
the writer passes a TIC up to 32 samples before W leaves its block. These
checks take the band's W, sample index and TICs in the cycle in which the
request appears on the register bus, and are registered ahead of the decode.

When the writer passes a TIC, both bands' sample indices and time-base
generations are taken in that same cycle and parked in the band's TIC slot
until the former builds the TIC header record. The former builds it only once
the band's blanked count up to the TIC sample has been taken from the tap
(Pulse blanker, Counters and status). The index of the TIC's own band
in the header is therefore above the TIC sample by at most a few samples (at
most 8 in the unit test at one sample every three core cycles), or above the
index at the enable by as much for a TIC 0 enabled below the index. A jump of the
index after an overrun can pass several TICs at once. They are then taken one
by one, each once the header of the one before has been built, and their
headers hold the indices of the cycle in which each was taken.

The blanked counts come from a second TIC sequence in ``jsh_tic_gen`` that
follows the band's tap (``i_tap_*``) and steps once a cycle. It also takes
the notch flag of each TIC. We add up the blank flags of the tapped samples
modulo 2^32, and at each step write the difference from the sum at the step
before into a table of 16 entries, by the low four bits of the TIC number.
One overrun drops at most 65,535 samples, so it can pass no more than 16 TICs
of the shortest period before their headers are built. The step count
(``o_blank_steps``, full width) tells the former that TIC n is counted once it
is above n. After ``TIC_CTRL`` is cleared the sequence runs on until it has
counted every TIC passed, so no header is left waiting. A restart takes
effect at the tap only once every TIC passed before it has been counted and
its header built, because the header takes its count from the step count and
the restart sets the step count back to 0. Until then the generator takes no
TIC of the new sequence, so a new TIC 0 that the writer passes within the
tap's lag of the restart is counted and parked that much later. The restart
keeps the sum, so the first TIC after it counts from the last TIC before it.
For example, with TIC 7 on sample 32641 and the tap
32 samples behind the index, the former parks TIC 7's header when the index
reaches 32642 and builds it once the tap delivers sample 32641, with the sum
before that sample minus the sum taken for TIC 6 in word 5.

The notch flags are kept by the low two bits of the TIC number and the
blanked counts by the low four, and a new sequence numbers its TICs from 0
again. The blanked counts need no more care, because every header of the old
sequence is built before the restart. The notch flag of the old sequence's
last TIC, though, may still be wanted by a lane that lags after the new
sequence has written its entry. When a restart takes effect at the tap, the
generator therefore keeps that flag aside (``o_earlier_*``), and the former
takes it for a latch whose sample is that TIC's sample. In the records a TIC
is named by its number only. The two sequences can share a number in time
only when the old one had passed no more than TIC 0, and a channel's record
of the old TIC 0 then comes before its record of the new one, because the
records of one channel are in sample order.

Bases behind the tap
~~~~~~~~~~~~~~~~~~~~

The tap runs ahead of W, so a base in block W can lie below the tap already
when the TIC is enabled. Up to 38 samples lie between the tapped sample and
the next one written (seven in the ring's word buffer and four words in its
write queue), so a base at the start of block W is at most 293 samples behind
the tap when the write is checked, and 295 when the generator reads its
history two cycles later at one tapped sample a cycle. We keep the blank and
notch flags of the last 320 tapped samples in two shift registers for this,
and ``a_history_depth`` checks the margin at every enable.

The count and notch flag of a new base are found from the enable on, not
from the cycle the restart takes effect at the tap, so a restart that waits
for the old headers loses nothing. When the tap is below the base, we watch
for the first tapped sample at or above it, as for any TIC. When the tap has
passed the base, the flagged history entries from the base up to the tap are
counted in groups of 32 in the first cycle, the group counts are added in the
second and the total is taken off the running sum in the third. The notch
flag is read from the entry of the base. TIC 0 then takes both when the
restart takes effect. For example, with the tap holding sample 8150 and a
base of 7937, entries 0 to 212 (samples 8149 down to 7937, 109 of them
flagged) are counted. Word 5 of TIC 0 is then the sum before sample 8150
less those 109, less the sum taken for the last TIC before the restart.

The history holds consecutive samples only back to the latest jump of the
index. An overrun moves the index past the dropped samples in one step, so
the window keeps, per band, the index right after its latest jump (a step of
more than one in the low 17 bits of the index), and an enable with a base
below it is refused with START_LATE. The tap crosses a jump at least 32
samples after the index does, so every jump that could lie between a base
and the tap when the history is read was seen when the write was checked.
For example, after an overrun moves the index from 20000 to 21001, bases up
to 21000 are refused, and a base of 21001 is served from the samples tapped
after the jump.

This costs 790 flip-flops per band in the generator (640 of them the
history) and 65 in the window, so 1,710 in the large build and 855 in the
small one, counted from the RTL.

Record former
-------------

The former takes a parked TIC header first (band 0 before band 1), and
otherwise the event offered by the chain. An event that makes no record (a
dump with dump records off that ends no time mark, a start or stop with status
records off, anything while the writer is disabled) is taken in one cycle and
the chain goes on.

========  ==========================================  ================================
Event     Record                                      Condition
========  ==========================================  ================================
latch     measurement record (type 2, 8 words)        writer enabled
dump      dump record (type 3, 8 words)               ``MEAS_CTRL`` bit 1
dump      string epoch record (type 4, 2 words)       ``string_epoch`` annotation set
start     status record (type 5, 2 words), flag 2     ``MEAS_CTRL`` bit 2
stop      status record (type 5, 2 words)             ``MEAS_CTRL`` bit 2
TIC pass  TIC header (type 1, 6 words)                writer enabled
========  ==========================================  ================================

Every stop event also raises ``o_released_valid`` with its channel one cycle
after it is taken, whether or not it makes a record. The scheduler frees the
channel for a new start on that pulse.

For a latch the former sends the band, slot and TIC number on ``o_bias_req``
and takes ``i_bias_rsp`` one cycle later. The corrected phases follow the
rules of the interface chapter. The carrier bias is subtracted as a 64-bit
number, and the code bias is subtracted from the chip fraction with at most
one borrow or carry into the chip index, which wraps through chip 510 into the
epoch count. For example, chip 0 with fraction 0x00001000 and a code bias of
+1 (0x00010000 in fraction units) gives chip 510, fraction 0xFFFF1000 and the
epoch one lower, modulo 2^23.

A few details that the interface chapter leaves open:

* The latch payload (``latch_payload_t``) sits in the low bits of the event
  payload, and the dump payload is ``corr_acc_t`` as a whole.
* Flag 1 (coasted) is copied from the loop processor's annotation for
  measurement and dump records only, and flag 2 (blanked) from its
  ``blanked`` annotation for the same records. Status and TIC records carry 0
  in both, but for the start bit of a status record.
* Word 5 of a TIC header is the band's blanked count of that TIC, taken from
  the flags of the tapped samples (Pulse blanker, Counters and status).
* The header's tbgen is the band's time-base generation when the record is
  built. For a TIC header it is the generation of the TIC's band.
* Word 1 of a status record for a start holds reason 0.
* A dump that ends a time mark can make two records. The dump record comes
  first and the string epoch record follows without releasing the chain in
  between. The string epoch record carries flag 0 (band) only.

Before the first word is pushed the former decides, in one cycle, whether the
record is kept. It is kept when the writer is running and the FIFO has room for
all its words. Otherwise it is dropped, ``REC_DROPPED`` counts it and
``IRQ_REC_DROP`` is raised. The sequence number advances for every record
that reaches this decision, kept or dropped.

Record FIFO and ring writer
---------------------------

The record FIFO holds 512 words, enough for a TIC burst of every channel of
the large build (48 measurement records and a header, 390 words) with the
memory stalled. A second queue holds the length of every record in the FIFO.

The writer admits one record at a time when the ring has room for it with one
word left free. The longest record has 8 words, so the smallest ring that the
window accepts is 128 bytes. In a smaller ring, or with none, the first long
record would wait in the FIFO for good. Admitted words are sent in INCR bursts
of up to 16 beats. A
burst ends at the next 4 KB boundary and at the ring end, so a record can be
split over two bursts, and one burst can carry several records when they have
queued up. ``RING_WR`` moves past a record only when every burst holding any
of its words has an OKAY response.

An error response (SLVERR or DECERR) stops the writer. ``REC_STATUS`` bit 0
is set with the response in bits 3:2, and ``IRQ_REC_AXI_ERROR`` is raised. The
writer finishes the bursts already issued, as AXI requires, and then discards
every record it still holds. These are the records admitted but not yet past
``RING_WR``, the records still in the FIFO and any record that arrives while
the writer is stopped. Each one counts as dropped. ``RING_WR`` stays at the
end of the last record that was fully acknowledged before the error.

A write of 1 to ``REC_STATUS`` bit 0 asks the writer to resume. It resumes once
it has emptied itself, a few cycles later, and bit 0 reads 1 until then. It
writes the next record at ``RING_WR``, over whatever the failed bursts left.

The threshold interrupt is checked two cycles after each move of ``RING_WR``:
``IRQ_REC_THRESHOLD`` is raised when the fill (``RING_WR`` - ``RING_RD``
modulo the ring size) is at or above ``RING_THRESHOLD`` and the threshold is
not 0.

Registers
---------

The window is at 0x1C00. Offsets, fields and lock rules are those of the
interface chapter. The window registers each request before it decodes it,
because decode, checks and write in the cycle the request arrives came too
close to the clock, so it answers two cycles after the request appears. Write
checks are made in this order, and a refused write answers with the result
code in ``rdata[3:0]``.

==================  ===============  ============================================================
Register            Result           Rule
==================  ===============  ============================================================
``MEAS_CTRL``       BAD_ARG          Bit 0 set with ``RING_SIZE`` below 128 (never written)
``RING_SIZE``       BAD_ARG          Value below 128 or above 2^24
``RING_BASE_LO``    WRITE_LOCKED     Writer enabled, or still holding records or bursts
``RING_BASE_HI``    WRITE_LOCKED     Same as ``RING_BASE_LO``
``RING_SIZE``       WRITE_LOCKED     Same as ``RING_BASE_LO``
``RING_RD``         BAD_ARG          Offset at or above the ring size
``TIC_PERIOD``      BAD_ARG          Below 4352
``TIC_PERIOD``      WRITE_LOCKED     That band's TIC is enabled
``TIC_BASE_LO``     WRITE_LOCKED     That band's TIC is enabled
``TIC_BASE_HI``     WRITE_LOCKED     That band's TIC is enabled
``TIC_CTRL``        BAD_ARG          Enable with ``TIC_PERIOD`` below 4352 (never written)
``TIC_CTRL``        START_LATE       Enable with the base sample in a block below the band's W,
                                     in or below the block of the band's last passed TIC (while
                                     TICs passed by one jump are still to count, of the first of
                                     them), or below the index right after the band's latest jump
``TIC_CTRL``        BUSY             Enable while the stopped sequence has a passed TIC to count,
                                     or while the earlier entry shows a TIC and the stopped
                                     sequence has passed one
==================  ===============  ============================================================

A write of ``RING_SIZE`` also sets ``RING_WR`` and ``RING_RD`` to 0. The new
size and the zeroed pointers take effect together, one cycle after the
response. A request can't arrive in that cycle, because the window takes a new
request only after the bus has dropped the last one. The low
bits of ``RING_BASE_LO`` (5:0), ``RING_SIZE`` (5:0) and ``RING_RD`` (2:0)
read 0. Registers of band 1 on the small build and unmapped offsets answer
with an error.

Ports
-----

=======================  ====  ======================================================
Port                     Dir   Meaning
=======================  ====  ======================================================
``i_reg_req``            in    Measurement window of the register bus
``o_reg_rsp``            out   Response, one cycle after the request is first seen
``i_cev_valid``          in    Event from the end of the chain
``i_cev``                in    The event (``chain_event_t``)
``o_cev_ready``          out   Low only while a record is being built
``o_released_valid``     out   A stop event has left the chain
``o_released_ch``        out   Its channel
``i_sample_index[b]``    in    Next sample to be written by band b
``i_writer_block[b]``    in    Writer block W of band b, for the ``TIC_CTRL`` check
``i_timebase_gen[b]``    in    Time-base generation of band b
``i_tap_valid[b]``       in    A sample of band b leaves its cascade at the tap
``i_tap_index[b]``       in    Its index
``i_tap_notched[b]``     in    Its notch flag
``i_tap_flag[b]``        in    Its blank flag
``o_tic_next[b]``        out   TICs of band b from block W - 16 on (two entries)
``o_tic_count[b]``       out   ``TIC_COUNT`` of band b
``o_tic_enabled[b]``     out   ``TIC_CTRL`` bit 0 of band b
``o_bias_req``           out   Bias lookup
``i_bias_rsp``           in    Its answer, one cycle later
``o_aw_valid``           out   Record burst address to the AXI master (ID 1)
``o_aw``                 out   Its address and length
``o_w_*``                out   Record write data
``i_aw_ready``           in    Address taken
``i_w_ready``            in    Data beat taken
``i_b_valid``            in    Write response of ID 1, always accepted
``i_b_resp``             in    Its BRESP
``o_irq_rec_drop``       out   Pulse: a record was dropped
``o_irq_rec_axi_error``  out   Pulse: the writer stopped on an error response
``o_irq_rec_threshold``  out   Pulse: ``RING_WR`` moved with the fill at the threshold
=======================  ====  ======================================================

Verification
------------

The unit testbench (``dv/unit/meas``, run by ``make test`` as ``meas`` and
``meas_small``) drives random chain events, two sample indices, a bias table
stand-in and a memory slave with random ready and response delay, and reads
the ring as software would. A tap stand-in delivers every sample written
33 samples (band 0) or 40 samples (band 1) behind the index, with a random
blank flag for one sample in three, and word 5 of every TIC header is
compared with the flagged tapped samples from the TIC sample before up to
this one. The first 16 samples after a jump of the index over TICs are all
flagged, so that the word 5 of a jumped TIC that takes any of them fails.
Every record read is compared word for word with
a model written from the interface chapter. It runs through normal traffic on
a 3264-byte ring that is not 4 KB aligned (so bursts wrap and split), a TIC
burst of every channel with the memory stalled (no drop), an 8000-cycle
address stall under heavy traffic, a full ring, an error response with
recovery, a jump of the sample index over three TICs, a threshold hit exactly
and an 8-word record that must wait while the ring has only 8 free words and
go out once ``RING_RD`` leaves it 9. It then clears ``TIC_CTRL`` of each band
at a random time after a pass, restarts each band three times a few blocks
after a pass with the new TIC 0 in block W + 1 or W + 2, and four times 0 to
60 cycles after a pass with a new period and base, while the chain keeps the
former busy. Each band then holds the index right after a pass, so that W is
the passed TIC's block B, and a base in that block must get START_LATE. A
second restart after the new sequence's first pass must get BUSY with the
index held in block B + 16, and must be taken with the index held 8 samples
into block B + 17, where W is still in block B + 16.

Three phases then leave a passed TIC waiting to be counted at a clear. The tap
stand-in is held from a pass until the next TIC has passed, so that the header
of the first waits and the second can't be counted. ``TIC_CTRL`` is cleared, a
restart must get START_LATE with a base in the waiting TIC's block and BUSY
with one above it, and ``TIC_COUNT`` must not move. Once the tap is let go (one
sample a cycle until it is back at its lag) the TIC must be counted and both
headers read. The second phase does the same with a restart whose TIC 0 is
passed while the restart waits at the held tap, and the third jumps the index
over three TICs and clears ``TIC_CTRL`` and writes another ``TIC_PERIOD`` right
after. The three TICs must then be counted after the clear, with their samples
on the old period and word 5 as above. At the end the records missing from the
ring, the gaps in the sequence numbers and ``REC_DROPPED`` must all agree.

The testbench also checks ``TIC_COUNT``, ``o_tic_enabled`` and ``o_tic_next``
every cycle and the release pulses. Its model passes a TIC when the index is
above the TIC sample in a cycle in which ``o_tic_enabled`` is 1, and
``o_tic_enabled`` must follow each ``TIC_CTRL`` write within four cycles.
``TIC_COUNT`` must never be above the TICs passed, and must count a TIC within
five cycles of its pass, or of 40 cycles after the TIC before it was counted
and tapped, whichever is later. Every passed TIC whose block is at or above
the block of the index less 16 must be in one entry of ``o_tic_next`` from two
cycles after its pass, counted or not and whatever sequence it belongs to. The
next TIC of the enabled sequence must be in one when no TIC of that sequence
is in that range. An entry may show only a TIC that its sequence has passed,
or the next TIC of the latest sequence up to three cycles after ``TIC_CTRL``
was last 1. The index is taken from two edges before, as the generator
registers it, so a view one cycle early or late fails the test. The own index
in a TIC header must lie within 8 samples of the index in the cycle in which
``TIC_COUNT`` showed the TIC. On seed 1 (``meas``) the chain was held for at
most 20 cycles (limit 40 in the testbench and in an assertion).

The register checks come before and after the traffic. Ring sizes of 64, 127
and 0 bytes and the writer enabled on the reset size must be refused with
BAD_ARG, and eight records must then pass through a 128-byte ring with none
dropped. At the end the index is held 13 samples into block k + 1, with the
writer block stand-in 32 samples behind it in block k, and a TIC base in block
k must be accepted and one in block k - 1 refused with START_LATE.

Bases behind the tap have a phase of their own, on each band. The writer
block stand-in is put 38 samples below the tap, and the tap stand-in gives
the notch flag a change between the base and the tap. Sequences are enabled
with the base 0, 1, 2, 255, 290 and 293 samples and two random counts behind
the tap, with the index held through the writes or moving on during the
enable. Word 5 of TIC 0 and TIC 1 is checked as above, and a latch of TIC 0
one block after the enable must carry the notch flag of the first tapped
sample at or above the base. A jump of the index by 1000 then ends 100
samples into a block: a base one below its end must get START_LATE, and a
base at its end, 50 samples behind the tap, is checked in the same way.
