Sample input
============

Each band has one sample input (``jsh_sample_in``, parameter ``BAND``). It
takes raw I and Q codes on the ADC clock, carries them into the core clock
through an async FIFO, gives every sample its 48-bit band sample index,
formats it to the canonical 4-bit code, passes it through the pulse blanker
and the CW notch cascade and writes it with its blank flag into the band's
ring of 4,096 samples, where the lanes read it. On the way it feeds the AGC
histograms, the acquisition tap and the calibration marker. It also owns the
band's time base: the sample index, the writer block W and the time-base
generation.

The unit is split into these modules:

=======================  ========================================================
Module                   Contents
=======================  ========================================================
``jsh_sample_in``        ADC side, FIFO, index, time base, ring reservation
``jsh_sample_in_regs``   Input window decode, own registers, blanker staging,
                         refusals
``jsh_sample_fmt``       Raw code to canonical code, one component
``jsh_agc``              Magnitude histograms of one band
``jsh_blanker``          Pulse blanker (Pulse blanker)
``jsh_notch*``           CW notch cascade, its sections and registers (CW notch)
``jsh_sample_ring``      Word assembly, write queue, access frame, two banks
=======================  ========================================================

Data path
---------

On the ADC side a sample with ``i_adc_valid`` goes into the FIFO together with
``i_cal_marker`` and a 16-bit drop count. When the FIFO is full the sample is
dropped and the count goes up (saturating at 65,535). The next sample that
gets in carries the count, and the count restarts at zero. A marker on a
dropped sample is lost.

On the core side we pop one sample every four cycles at most, the rate of the
CW notch sections. The first stage holds the raw word. The second stage
formats both components and stamps the sample with ``index + count``, while
the index moves on to ``index + count + 1``. The stamped sample goes to the
marker output in that cycle and enters the pulse blanker four cycles later,
when the calibration interval that the sequencer derives from the marker is
known. It leaves the blanker's delay line when the 32nd sample after it
enters, five cycles after that sample, with its blank flag. From there it
goes to the AGC (unflagged samples only) and through the CW notch cascade
(CW notch) to the tap (``o_tap_*``) and the ring. ``o_sample_index`` and
``IN_INDEX`` give the index of the next sample that leaves the FIFO, so they
run 32 samples and the pipeline ahead of the tap.

The reservation of ring queue entries counts every sample that will reach the
ring without a further pop. The delay line moves only when a popped sample
enters it, and then pushes out its oldest sample, so a pop reserves the
entries of the sample that it will push out: one for a gap and one for the
last sample of a word. The samples popped that have not yet entered the line
(at most two, since a sample enters 10 cycles after its pop) each push out
one more, so the blanker reports the needs of its three oldest entries.
Reserving the samples in the line themselves would need about eight times
the queue, because the line only drains as new samples arrive.

Ring
----

The ring holds ``RING_SAMPLES`` samples as words of eight. Sample 8k + j sits
in bits [8j+7:8j] of word k mod 512, with Q in the high nibble. Even words are
in bank 0 and odd words in bank 1, and each bank is a ``jsh_ram_sp`` of
256 x 64 (one ``fakeram_256x64``). Beside each bank sits a ``jsh_ram_sp`` of
256 x 8 (flops) with the blank flags of the word, bit j for sample 8k + j. It
takes the same enable, address and write as the data bank, so a lane gets
the flags on ``o_rd_flags`` with its word, and a merge keeps the old flags of
dropped positions as it keeps their old data. ``RING_SAMPLES`` and ``BLOCK_SAMPLES`` are
parameters of both ``jsh_sample_in`` and ``jsh_sample_ring`` so that a proof
can run on a small ring. A block must hold a whole number of words, and the
ring an even number of blocks.

Both banks follow one fixed 8-cycle frame. Every lane has one slot in each
bank, and the writer has a write slot and a merge slot. The slots of a lane in
the two banks are four cycles apart, so a lane that reads consecutive words
gets one every four cycles, twice what it needs at one sample per cycle. The
frame counter starts at 7 in reset, so frame position 0 is the first cycle in
which the ports are open.

=====  =========  =========
Cycle  Bank 0     Bank 1
=====  =========  =========
0      lane 0     write
1      lane 1
2      lane 2     merge
3      lane 3
4      write      lane 0
5                 lane 1
6      merge      lane 2
7                 lane 3
=====  =========  =========

A lane holds ``i_rd_valid`` and ``i_rd_addr`` until ``o_rd_ready``. Ready
depends only on the frame position and the requested bank, so every request
is taken within 8 cycles. The word comes back with ``o_rd_data_valid`` exactly
``RING_RD_LATENCY`` (2) cycles after acceptance. The small build keeps the
same frame and leaves the slots of lanes 1 to 3 idle.

Samples are packed into a word buffer, and a full word goes into a write queue
of four entries. A word can also leave the buffer early when a gap starts,
because its next sample lies in a later word. Such a word has positions that
were dropped, and the writer reads the old word in its merge slot and writes
back the merge, so dropped positions keep their old contents. Note that a
merge takes up to two frames. When the queue is too full to take everything
that may still arrive from the pipeline, we stop popping the FIFO, and the
ADC side then counts drops in the normal way.

The writer block ``o_writer_block`` is moved by the queue, in queue order.
Every queue entry carries the block that W becomes once the entry is in the
RAM. A full word moves W to the block of the following sample, and a word
left by a gap moves it to the block of the sample after the gap. A gap that
starts with an empty buffer queues an entry without data, so W still moves
past the gap in order. As a result every RAM write lands in block W itself,
so blocks below W are complete and a block B is overwritten only once W has
reached B + 16. W can trail the sample index by a few words.

Formatter
---------

``IN_CTRL`` gives the width n (1 to 4) and the encoding. Bits above n - 1 of
the raw code are ignored. The canonical code c is the one of the interface
specification (v = 2c + 1), and the logic is short:

==================  ====================================================
Encoding            Code c
==================  ====================================================
sign-magnitude      m for sign 0, the bitwise complement of m for sign 1
two's complement    the n-bit field, sign-extended to 4 bits
offset binary       the same with the top bit of the field inverted
3 (reserved)        two's complement
==================  ====================================================

For example a 2-bit offset-binary code 01 (x = -1) gives c = 1111, so v = -1,
and a 3-bit sign-magnitude code 110 (v = -5) gives c = 1101. A write of
``IN_CTRL`` applies from the next sample formatted.

AGC
---

The AGC counts every sample that leaves the pulse blanker unflagged, in four
bins of the canonical magnitude per component. A window closes on the sample
that brings it to ``IN_AGC_WINDOW`` counted samples (or beyond, if the register was lowered in
mid-window). The bins of that window, this sample included, are copied to
``IN_AGC_I0..3`` and ``IN_AGC_Q0..3``, and the next window starts from zero.
A write of ``IN_AGC_WINDOW`` below 256 stores 256.

Time base
---------

A sample that arrives with a nonzero drop count is an overrun event. It sets
the sticky overrun flag and adds the count to ``IN_DROPPED`` (saturating).
An ADC reset is seen on the core side as the start of a FIFO flush, which
happens for a reset of any length. Each event gives a one-cycle pulse on
``o_input_lost``, which comes out at least one cycle before W first moves past
the dropped samples, so the scheduler stops the band's channels before a lane
can be given a block that holds a dropped sample.

The generation counts breaks, not events. A run counter ``clean_run_r`` counts
the samples delivered since the last event and stops at ``RING_SAMPLES``. An
event that finds the counter full starts a break. It adds one to the
generation and pulses ``o_timebase_irq`` in the same cycle as
``o_input_lost``. Every event clears the counter. The counter is full after a
core reset, so the first event after it always steps. In a long overrun nearly
every sample that gets through carries a report. Stepping on each of them, as
we did at first, wrapped the 8-bit generation after 256 reports, so two
breaks could show one value while records of the first were still on their
way to the host. Now a value can only come back after 256 breaks, which lie
at least 2^20 samples apart.

``o_adc_in_reset`` and ``IN_STATUS`` bit 1 show the ADC reset level itself,
synchronized into the core clock, and not the flush that follows a core
reset.

Registers
---------

The unit decodes the whole address and answers one cycle after it takes a
request. ``error`` is set for an offset that is not in the table of the
interface specification and for an address outside the unit's own band
window. A write to a read-only register is ignored without an error. A
request is taken only when no response is showing, so a request held through
its response is not taken twice.

Resets
------

Both sides use the FIFO's reset handshake. A reset of either side holds both
sides of the FIFO until both pointers are back at zero, which empties it, and
the write side reports that state (``o_wflush``). A sample refused while the
write side is held is dropped without being counted, and the drop count is
cleared, so neither reset shows up as an overrun.

The ADC side keeps a copy of ``i_adc_rst_n`` registered once on the ADC
clock. The FIFO's write side is reset and held by the port and the copy
together, so it is held from the first ADC edge at which the port reads low,
even after a power-up without ADC clock edges, when the copy still has its
power-up value. The write side's synchronizers take their reset from the copy
alone, and the copy is the ADC live level behind ``o_adc_in_reset``, so the
port reaches no synchronizer flop (Synthesis, Clock crossings). The drop count
is cleared whenever the write side is held. After an ADC reset the copy holds
the write side for one ADC edge more than the port.

The live level follows the port one ADC edge late. Before the first ADC edge
after a power-up it shows the copy's power-up value, because nothing on the
ADC side moves without the clock.

* Core reset alone: all core logic is reset, including the index, W, the
  generation, the queue and the registers. The ring RAM keeps its contents,
  but W restarts at 0, so nothing old is read as complete. The ADC side drops
  samples uncounted until the FIFO is released after the handshake.
* ADC reset alone: the FIFO is flushed and the samples in it are lost. The
  index goes on by one from the last sample delivered, a partly filled word
  stays in the buffer, and the generation steps once if the reset starts a
  break.
* No port takes a transfer in reset or in the cycle after. The ring ports and
  the register port open in the second cycle after a core reset, and the FIFO
  write side stays held for a few ADC cycles after either reset (interface
  specification, Resets).

Verification
------------

The testbench ``dv/unit/sample_in/tb_sample_in.sv`` runs one scenario per
``make -C dv/unit/sample_in NAME`` target (``NAME_small`` for the small build),
each with a cycle watchdog. A reference formatter is written from the encoding
table of the interface specification. The stream check finds, for every tapped
sample, the ADC sample it came from, and requires that between ADC resets the
index advances by exactly the ADC sample count. Up to four lanes read random
complete blocks at full rate. They check the latency, the bound of 7 waiting
cycles and every known position of each word against the tapped history.

===============  ============================================================================
Target           Checks
===============  ============================================================================
``format``       Every width, encoding (3 included) and raw code against the reference
``regs``         Reset values, unmapped offsets, other window, clamps, read-only writes
``ratio``        Four ADC rates from 8 to 40 MS/s: stream, ring contents, no overrun
``overrun``      ADC at 500 MHz: index gaps equal the drops, ``IN_DROPPED``, INPUT_LOST
                 count, sticky flag and its clear, dropped positions keep old data. Three
                 overruns, the second after a ring of clean samples: two generation steps
``adc_reset``    Three ADC resets in traffic: INPUT_LOST each, one generation step (the
                 later resets come within a ring of samples), no index jump, and the first
                 sample taken after each reset is the first one offered after the dropped
                 edges that the interface specification gives (Resets)
``core_reset``   Core reset in traffic: index from 0, registers reset, no INPUT_LOST,
                 lane and register requests waiting in the first cycle after reset
``lanes``        Four lanes at full rate: at least one word per frame, latency 2
``agc``          Four windows of random length, random format, all eight bins
===============  ============================================================================

With seed 1 the ``lanes`` target gave each of the four lanes about 10,580
words in 42,867 cycles (one word every 4.05 cycles), and the longest wait was
7 cycles.

The following are not checked by these tests. The saturation of the 16-bit
drop count needs 65,536 drops between two samples that get through, which the
core never allows while it runs. ``IN_INDEX_HI`` is only seen at 0, since the
index cannot pass 2^32 in simulation.

Under continuous overrun nearly every word needs a merge, and the queue then
limits how fast the FIFO is read. In the ``overrun`` target (seed 1, ADC clock
at 500 MHz) the core took 6,000 samples while about 77,000 were dropped, about
one sample every 9 core cycles. This is correct, since every drop is counted,
but a band that overruns loses more samples than the core rate alone would
explain.
