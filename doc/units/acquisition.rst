Acquisition
===========

The acquisition front (``jsh_acq_front``) captures a snapshot of 1 to 20 ms of
one band's formatted samples into system memory, then reads it back slot by
slot, mixes each slot to baseband and resamples it to 1,024 samples per ms.
The FFT correlator (``jsh_fft_corr``) searches each slot over code phase and
Doppler and writes the four strongest peaks per slot to a result table in
system memory.

The front is built, and the correlator is not yet. The rules for the merge of
peaks below bind its design and tests. The registers of both units are in the
acquisition window of the interface specification.

Front modules
-------------

The front is split into these modules:

========================  ==========================================================
Module                    Contents
========================  ==========================================================
``jsh_acq_front``         Search sequencing, slot words, buffer halves, wiring
``jsh_acq_regs``          Register window, command checks, status, interrupts
``jsh_acq_capture``       Tap to capture buffer, write bursts on ID 0, aborts
``jsh_acq_readback``      Read bursts on ID 3, read buffer, groups of four samples
``jsh_acq_mixer``         Phase accumulator, sine table, complex mix
``jsh_acq_resampler``     Rate accumulator, tap table, four output accumulators
``jsh_acq_bb_ram``        Baseband RAM, block reads, half-bin rotation
========================  ==========================================================

The tables of the mixer, the resampler and the rotation are in
``jsh_acq_tables_pkg``, which ``rtl/gen/gen_acq_tables.py`` writes. The
acquisition types shared with the correlator are in ``jsh_acq_pkg``.

==========================  ====  ========================  ==============================================
Port                        Dir   Type                      Meaning
==========================  ====  ========================  ==============================================
``i_reg_req``               in    ``reg_req_t``             Acquisition window access
``o_reg_rsp``               out   ``reg_rsp_t``             One response pulse per access
``i_tap_valid[b]``          in    NUM_BANDS                 Snapshot tap of band b (``o_tap_*`` of the
``i_tap_sample[b]``         in    ``sample_t``              sample input)
``i_tap_index[b]``          in    ``sidx_t``
``i_sample_index[b]``       in    ``sidx_t``                Next sample index of band b
``i_timebase_gen[b]``       in    8                         Time-base generation of band b
``i_slot_cfg[b]``           in    ``slot_cfg_t``            Slot table of band b from the NCO bank
``o_aw_*``, ``o_w_*``,      both                            Capture write source (``WR_SRC_CAPTURE``)
``i_b_*``
``o_ar_*``, ``i_r_*``,      both                            Readback read port, ID 3
``o_r_ready``
``o_corr_start``            out   1                         Search start pulse to the correlator
``o_corr_cfg``              out   ``acq_search_cfg_t``      Search parameters, held for the whole search
``i_corr_done``             in    1                         Correlator finished (``o_done``)
``i_corr_error``            in    1                         Correlator stopped on a write error
``o_slot_valid``, ``o_slot``  out ``acq_slot_t``            Resampled slot offered to the correlator
``i_slot_ready``            in    1                         Slot taken
``i_slot_release``          in    1                         Half of the slot taken last is free
``i_bb_req_valid``,         in    ``acq_bb_req_t``          Block read request
``i_bb_req``
``o_bb_req_ready``          out   1                         Request taken
``o_bb_valid``,             out   ``bb_sample_t``           Block stream, 1,024 samples per request
``o_bb_sample``,
``o_bb_last``
``o_irq_done``              out   1                         ``IRQ_ACQ_DONE`` pulse
``o_irq_error``             out   1                         ``IRQ_ACQ_ERROR`` pulse
==========================  ====  ========================  ==============================================

Capture
-------

A capture is started by writing ``ACQ_CMD`` with op 1 after the capture
registers. It takes ``ACQ_CAP_MS`` (1 to 20) milliseconds of band
``ACQ_CAP_BAND``, that is L = ``ACQ_CAP_MS`` x ``ACQ_CAP_KHZ`` samples,
starting at sample index S = ``ACQ_CAP_START``. ``ACQ_CAP_KHZ`` is the band
rate in kHz as the acquisition front sees it. It is a register of its own so
that a capture never depends on the scheduler's admission registers, and
software normally writes the same value as ``BAND_KHZx``. Every register is
read when the command is accepted, so later writes only affect the next
command.

The snapshot of samples S to S + L - 1 is written to system memory from the
128-byte aligned address A = ``ACQ_CAP_ADDR``. Sample S + m sits in byte
A + m, with the canonical 4-bit I code in bits 3:0 and the Q code in bits 7:4
(the ring's layout). In each 64-bit beat, sample 8k + j is in bits
[8j+7:8j] of the beat written to A + 8k. When L is not a multiple of 8, the
bytes of the last beat past the snapshot are written as 0. The writes are
INCR bursts of 16 beats at A + 128j, and the last burst is shortened to the
beats that are left, so a snapshot takes ceil(L/8) beats and no burst crosses
4 KB. For example a 10 ms capture at 16,368 kHz is 163,680 samples in 20,460
beats (1,278 full bursts and one of 12 beats).

The tap of the band's sample input delivers every formatted sample with its
index. The capture waits for the first tapped sample with index at least S,
packs samples eight to a beat and pushes each beat into a capture buffer of
512 beats (4,096 samples). A burst address is issued once its beats are all
in the buffer, so a burst that has been accepted never waits for samples. The
buffer absorbs a write stall of 102 us at 40 MS/s and 204 us at 20 MS/s.

A command is refused (SLVERR, ``REFUSAL``, ``IRQ_CMD_REFUSED``) with the
first of these that applies:

* BAD_ARG when ``ACQ_CAP_MS`` is 0 or above 20, ``ACQ_CAP_KHZ`` is below
  8,000 or above 40,000, or the band does not exist in the build,
* START_LATE when S is below the band's sample index (``IN_INDEX``), that is
  when sample S has already left the input FIFO,
* BUSY while a capture is waiting, running or draining, or a search runs.

A capture is aborted with a cause when any of these happens after it is
accepted and before its last sample is in the buffer:

==========  =========================================================================
Cause       Event
==========  =========================================================================
1           A beat is completed while the buffer holds 512 beats
2           Samples were dropped: the first tapped sample at or after S is not S, or a
            later tapped sample does not follow the previous one
3           The band's time-base generation differs from its value at the command
            (an overrun or an ADC reset), also while the capture is still waiting
4           A write response on ID 0 is not OKAY, also after the last sample
5           ``ACQ_CMD`` op 3 (capture abort) from software
==========  =========================================================================

When several causes meet in one cycle the lowest number is recorded. Note
that the generation steps one cycle after the tap delivers the sample that
follows a gap, and the front looks at both in the same cycle, so an overrun
inside a running capture always reports cause 2. The start sample is judged
against ``IN_INDEX`` in the cycle the command is taken, and a sample S that
leaves the FIFO in that cycle is still captured. At an
abort the capture state becomes aborted with its cause, ``IRQ_ACQ_ERROR`` is
raised, and no new sample or burst address is taken. Bursts whose addresses
were accepted are still sent with their data from the buffer, and the capture
is draining (``ACQ_STATUS`` bit 2) until every one of them has its response.
A capture completes when its last burst has an OKAY response, and then the
capture state becomes complete and ``IRQ_ACQ_DONE`` is raised. Only a
complete capture is a snapshot that a search accepts. ``ACQ_CAP_COUNT`` gives
the number of samples taken into the buffer by the current or last capture.

Software must not write the snapshot's memory while a search reads it back.
An op 3 while no capture is waiting or running is refused with NOT_ACTIVE.

Search
------

A search is started by ``ACQ_CMD`` op 2. It is refused with the first of these
that applies:

* BAD_ARG when the last capture is not complete (never captured since reset,
  waiting, running or aborted), ``ACQ_SLOT_MASK`` is 0, the half-width is
  below 10 or above 80 rows, ``ACQ_NC`` is 0 or above the snapshot length in
  ms, or ``ACQ_RATE`` is below 2^24 or above 2^30,
* BUSY while a search runs or drains.

A capture and a search never run at once. A capture command during a search
is refused with BUSY, because the front reads the snapshot back through the
same memory and the capture would overwrite it. A search command during a
capture is refused with BAD_ARG, since the capture has made the snapshot
incomplete.

At the start the front latches the search registers into ``acq_search_cfg_t``
for the correlator and the slot words of the snapshot's band. The slot word of
slot index i is W_i = ``NCO_BASE`` + (``NCO_FIRST_SLOT`` + i) x
``NCO_SPACING`` modulo 2^32, from the NCO bank's slot table at the moment
the search is accepted. A later write of the slot table, which the NCO bank
allows while no channel is active, changes only the next search.

The slots of ``ACQ_SLOT_MASK`` are processed in increasing slot index. For
each slot the front reads the snapshot back, mixes, resamples and writes
1,024 x ``ACQ_CAP_MS`` baseband samples into a buffer half, then offers the
slot to the correlator as ``acq_slot_t`` (slot index, half, number of 1 ms
blocks equal to ``ACQ_CAP_MS``, and ``last`` on the highest slot of the mask).
The search ends when the correlator reports ``o_done`` or ``o_error`` and the
front holds no slot in progress. The search state then becomes done or
aborted and ``IRQ_ACQ_DONE`` or ``IRQ_ACQ_ERROR`` is raised.

A read response on ID 3 that is not OKAY does not stop the search, because the
correlator has no abort. The beat is used as it arrived, the front records
the error, and the search ends as aborted with cause 2 when the correlator is
done. A correlator error (cause 1) stops the offer of further slots, and the
front finishes the slot it is resampling before the search ends.

Mixing
------

The readback reads the ceil(L/8) beats of the snapshot in bursts of 16 beats
(the last one shorter) on ID 3 and keeps up to 128 beats outstanding or
buffered, so a memory latency of up to about 250 cycles costs no throughput.
The mixer and resampler take four samples per cycle. A beat is used as
delivered, also when its response is not OKAY.

For slot index i with slot word W = W_i, snapshot sample m (0 <= m < L) with
canonical codes c_I and c_Q has the values v_I = 2c_I + 1 and v_Q = 2c_Q + 1.
Its phase is phi_m = m x W modulo 2^32, so the phase origin is the first
sample of the snapshot, and its table index is p = floor(phi_m / 2^24). The
mixed sample is x_m = v x (C - jS):

.. code-block:: text

   C = ACQ_MIX_COS[p] = round(127 cos(2 pi (p + 0.5) / 256))
   S = ACQ_MIX_SIN[p] = round(127 sin(2 pi (p + 0.5) / 256))
   x_I = v_I C + v_Q S
   x_Q = v_Q C - v_I S

Both parts fit in 13 bits. Samples past the snapshot (m >= L) are x_m = 0.
For example W = 2^30 (a quarter cycle per sample) gives p = 0, 64, 128 and 192
for m = 0 to 3.

Resampling
----------

The resampler is a polyphase FIR whose phase comes from a rate accumulator.
``ACQ_RATE`` holds R, the number of output samples per input sample times
2^32, which software sets to R = round(2^32 x 1,024,000 / f_s) with f_s in Hz.
For example R is 0x20C49BA6 at 8 MS/s, 0x10040100 at 16.368 MS/s, 0x0D1B7176 at
20 MS/s (the reset value) and 0x068DB8BB at 40 MS/s. Input sample m sits at
output time u_m = m x R / 2^32, whose integer part is U_m and whose fraction in
units of 2^-32 is F_m. Output n collects every input within two output
samples of it:

.. code-block:: text

   acc_n = sum over m >= 0 with n - 2 <= U_m <= n + 1 of
           ACQ_TAPS[64 (U_m - n + 2) + floor(F_m / 2^26)] x x_m

The sum is exact and is formed for I and Q alike. Output n therefore sits at
the time of input n x 2^32 / R, and output 0 lines up with sample S. The first
two outputs and the last ones include zeros from outside the snapshot. With
s = ``ACQ_SHIFT`` the baseband sample is

.. code-block:: text

   y_n = clamp(floor((acc_n + 2^(s-1)) / 2^s), -127, 127)     (s >= 1)
   y_n = clamp(acc_n, -127, 127)                               (s = 0)

and outputs n = 0 to N - 1 with N = 1,024 x ``ACQ_CAP_MS`` are written.

The 256 taps sample a Hann-windowed sinc four output samples long, at the
middle of each of 64 phases per output sample:

.. code-block:: text

   ACQ_TAPS[j] = round(511 k((j - 127.5) / 64))
   k(d) = sinc(d) (0.5 + 0.5 cos(pi d / 2))   for |d| < 2

No table value lies on a half, so the rounding rule does not matter. The tap
sum of an output grows with the number of inputs per output, which is why the
shift is a register. At 20 MS/s with 2-bit samples ``ACQ_SHIFT`` = 14 is a
good setting, and one more step is needed for every factor of four in rate.

The response of the filter at 20 MS/s, relative to 0 Hz, is given below
(``make -C dv/unit/acq_front response``). A component at f aliases to f - 1,024
kHz. The edge of the code main lobe at 511 kHz therefore lands on the other
edge, and the first code sidelobes (768 kHz and up) come back at -21 dB or
less, on top of their own -13 dB.

=========  =========
Frequency  Response
=========  =========
128 kHz    -0.2 dB
256 kHz    -1.0 dB
384 kHz    -2.8 dB
511 kHz    -6.1 dB
640 kHz    -11.7 dB
768 kHz    -20.8 dB
1,024 kHz  -44.3 dB
1,280 kHz  -53.1 dB
=========  =========

The rate accumulator steps by at most R x 4 per cycle, and R at most 2^30
keeps that below one output, so at most one output completes per cycle.

Baseband buffer
---------------

The baseband RAM holds 20,480 samples of 8-bit I (low byte) and Q (high byte)
in two single-port halves of 10,240 samples. Half h holds samples 10,240h to
10,240h + 10,239, and block b of a half is its samples 1,024b to 1,024b +
1,023. A snapshot of up to 10 ms uses both halves in turn: slot k of the mask
goes to half k modulo 2, and while the correlator searches one half the next
slot is resampled into the other. A longer snapshot uses the whole RAM as half
0 with blocks 0 to 19, and the next slot is resampled only after the
correlator has released it.

A half is free at the start of a search. The front starts resampling a slot
into a half when the half is free, offers the slot (``o_slot_valid``) once all
its N samples are written, and treats the half as held by the correlator from
the handshake until ``i_slot_release``. A release frees the half of the slot
taken last. The correlator must release a slot before it takes the next one.

Block reads
-----------

A request names a half, a block and whether to rotate. The request queue holds
two requests besides the one being streamed, and ``o_bb_req_ready`` is high
while it has room. When the stream is idle, the first sample of a request
accepted in cycle t appears in cycle t + 6. A queued request starts in the
cycle after the previous request's last sample, so requests that are queued in
time stream back to back with no gap. Each request gives exactly 1,024
consecutive cycles of ``o_bb_valid``, sample k = 0 to 1,023 of the block in
order, with ``o_bb_last`` on the last. The stream cannot be stalled. Reads of
a half that is being written are not allowed (assertion).

With ``rotate`` set, sample k is turned by -500 Hz, with the phase origin at
the first sample of each block, so the angle is pi k / 1,024. The table holds
ACQ_ROT_SIN[j] = round(127 sin(pi j / 1,024)) for j = 0 to 512, and

.. code-block:: text

   S_k = ACQ_ROT_SIN[k]              C_k = ACQ_ROT_SIN[512 - k]     (k <= 512)
   S_k = ACQ_ROT_SIN[1024 - k]       C_k = -ACQ_ROT_SIN[k - 512]    (k > 512)
   z_I = clamp(floor((y_I C_k + y_Q S_k + 64) / 128), -127, 127)
   z_Q = clamp(floor((y_Q C_k - y_I S_k + 64) / 128), -127, 127)

Without ``rotate`` the stored sample is returned unchanged. A phase origin per
block is enough because the correlator accumulates power per block, where a
constant phase drops out.

Resets
------

A core reset alone resets the whole front: registers, status, the capture, the
search and both buffers. After it no snapshot is complete, so a search is
refused with BAD_ARG until a new capture completes. Bursts that were in flight
at the reset are forgotten, and the memory side must be reset with the core.
No port of the front takes a transfer while ``i_rst_n`` is low or in the cycle
after.

An ADC reset of the capture band aborts a waiting or running capture with
cause 3, because it steps the time-base generation. A search is not affected
by an ADC reset, since it reads only the snapshot in memory.

Peak merge
----------

Each Doppler row gives its four largest local maxima that pass CFAR. A strong
signal between two rows shows up in several rows and in neighbouring code
cells, and without a merge rule it can fill all four places of its slot and
hide a second signal (for example two antipodal satellites sharing one slot).

When a candidate is merged into the slot's top four, it is treated as the same
signal as a stronger entry when both of these hold:

* the code distance is at most 4 cells (one chip at 2,048 cells per ms),
  measured modulo 2,048,
* the Doppler distance is at most 1,000 Hz (two 500 Hz rows).

Of two such candidates only the stronger is kept, and a weaker candidate never
displaces an entry it merges with. Candidates farther apart in either code or
Doppler are distinct signals. Sidelobes of a strong signal more than 1 kHz
away can still take a place, because the Doppler response of a 1 ms block has
its first sidelobe at -13 dB.

Status
------

``ACQ_STATUS`` holds these fields:

==================  ==========================================================
Field               Meaning
==================  ==========================================================
capture state       0 idle, 1 waiting or running, 2 complete, 3 aborted
capture draining    Bursts of an aborted capture still wait for responses
capture waiting     The capture waits for sample S
abort cause         The capture abort causes above, 0 when none
search state        0 idle, 1 running, 2 done, 3 aborted
search cause        1 result write error, 2 readback read error, 0 when none
search draining     The search has ended its offers and finishes its slot
==================  ==========================================================

A new capture command sets the capture fields and leaves the search fields
alone, and a new search command does the reverse. ``IRQ_ACQ_DONE`` is raised
when a capture completes and when a search is done, and ``IRQ_ACQ_ERROR`` when
a capture is aborted and when a search ends aborted. Note that an aborted
capture raises its interrupt at the abort, before it has drained.

Verification
------------

``dv/unit/acq_front`` tests the front with the AXI master and a memory model
that accepts write data ahead of its address, delays write responses by 1 to
30 cycles and returns read data 40 to 120 cycles after the address, with
random ready on every channel. The testbench also plays the correlator. Each
target is one line of the test list:

====================  =========================================================================
Target                Checks
====================  =========================================================================
``capture``           Two captures of 8,000 and 8,003 samples, the second with heavy write
                      backpressure: every byte in memory, the zeroed tail of the last beat,
                      16-beat bursts, ``ACQ_CAP_COUNT``, status and ``IRQ_ACQ_DONE``
``aborts``            Each abort cause 1 to 5 in a running capture (a write stall, an index
                      jump, a generation step, an SLVERR burst, op 3) and cause 3 while
                      waiting: status, draining, one ``IRQ_ACQ_ERROR``, search refused, and a
                      complete capture afterwards
``refusals``          Every refusal rule of both commands and op 3, with its code, plus holes,
                      read-only writes, address alignment and reset values (``small`` runs it
                      on the small build, with the missing band)
``resets``            Core reset in a capture with a register read waiting in the first cycle
                      after it, and core reset in a search: status, quiet ports, search
                      refused, and a new capture that completes
``search_errors``     A read error on ID 3 ends the search aborted with cause 2, and a
                      correlator error after the first slot drains the slot in progress,
                      offers no more slots and ends with cause 1
``search_8``          8 MS/s, 2 ms, slots 0, 5 and 13 through both halves in turn
``search_16``         16.368 MS/s, 1 ms, slots 2 and 3
``search_40``         40 MS/s, 1 ms, slot 7
``search_long``       8 MS/s, 11 ms in the whole RAM, slot 1
====================  =========================================================================

The search targets capture a tone 3 kHz above the first slot of the mask
with noise, in 4-bit codes, search it, and read every block of every slot
plain and rotated. ``acq_check.py`` recomputes the mixing, resampling and
rotation of this chapter with NumPy, and every sample must match exactly. It
also requires the tone to peak in bin 3 of every plain block at least 10 dB
above any other bin (the runs give 37 to 44 dB). The testbench checks the
slot order, halves, block counts and ``last``, the latency of 6 cycles from
an idle stream, ``o_bb_last`` and that queued blocks stream without a gap.

With that memory model a slot of 16,000 samples took 4,112 to 4,143 cycles
from one offer to the next (``search_8``), against 4,000 at four samples per
cycle, and 16,368 samples took 4,197 cycles (``search_16``). A 10 ms snapshot
at 20 MS/s thus takes about 0.15 ms per slot.

Not covered by these tests: snapshots longer than 11 ms, rates other than the
three above, an ADC reset seen through a real sample input (the tests step
the generation directly), and the front inside the top-level testbench, which
has no acquisition test yet.
