Acquisition
===========

The acquisition front (``jsh_acq_front``) captures a snapshot of 1 to 20 ms of
one band's formatted samples into system memory, then reads it back slot by
slot, mixes each slot to baseband and resamples it to 1,024 samples per ms.
The FFT correlator (``jsh_fft_corr``) searches each slot over code phase and
Doppler and writes the four strongest peaks per slot to a result table in
system memory.

The registers of both units are in the acquisition window of the interface
specification.

Front modules
-------------

The front is split into these modules:

========================  ==========================================================
Module                    Contents
========================  ==========================================================
``jsh_acq_front``         Search sequencing, slot words, buffer halves, wiring
``jsh_acq_regs``          Register window, command checks, status, interrupts
``jsh_acq_capture``       Tap to capture buffer with flag and padding beats, write bursts
                          on ID 0, aborts
``jsh_acq_readback``      Read bursts on ID 3, read buffer and flag queue, groups of four
                          samples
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
``i_tap_flag[b]``           in    1                         Blank flag of the tapped sample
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
``o_slot_valid``,            out   ``acq_slot_t``            Resampled slot offered to the correlator
``o_slot``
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
registers. It takes M milliseconds (1 to 20, the length field of
``ACQ_CAP_CFG``) of the band named there, that is L = M x ``ACQ_CAP_KHZ``
samples, starting at sample index S = ``ACQ_CAP_START``. ``ACQ_CAP_KHZ`` is
the band rate in kHz as the acquisition front sees it. It is a register of its
own so that a capture never depends on the scheduler's admission registers,
and software normally writes the same value as ``BAND_KHZx``. Every register
is read when the command is accepted, so later writes only affect the next
command.

The snapshot of samples S to S + L - 1 is written to system memory from the
128-byte aligned address A = ``ACQ_CAP_ADDR`` in groups of 64 samples. Group
g takes nine 64-bit beats at A + 72g: eight sample beats and one flag beat.
Sample S + 64g + 8k + j sits in bits [8j+7:8j] of the beat at A + 72g + 8k,
with the canonical 4-bit I code in bits 3:0 and the Q code in bits 7:4 (the
ring's layout), and its blank flag (Pulse blanker) in bit 8k + j of the flag
beat at A + 72g + 64. When L is not a multiple of 64, the last group is
filled up with zero bytes and zero flags, so a snapshot takes 9 x ceil(L/64)
beats in every case, with or without the blanker in use. The writes are INCR
bursts of 16 beats at A + 128j, and the last burst is shortened to the beats
that are left, so no burst crosses 4 KB. For example a 10 ms capture at
16,368 kHz is 163,680 samples in 2,558 groups, 23,022 beats (1,438 full
bursts and one of 14 beats).

The tap of the band's sample input delivers every formatted sample with its
index. The capture waits for the first tapped sample with index at least S,
packs samples eight to a beat and pushes each beat into a capture buffer of
512 beats, which holds at least 3,640 samples with their flag beats. A burst
address is issued once its beats are all in the buffer, so a burst that has
been accepted never waits for samples. A write stall therefore begins with at
most one burst and a flag beat in the buffer, and from there the buffer
absorbs a stall of 3,520 samples, 88 us at 40 MS/s and 176 us at 20 MS/s. A
longer stall aborts the capture with cause 1.

A command is refused (SLVERR, ``REFUSAL``, ``IRQ_CMD_REFUSED``) with the
first of these that applies:

* BAD_ARG when M is 0 or above 20, ``ACQ_CAP_KHZ`` is below 8,000 or above
  40,000, or the band does not exist in the build,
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

When several causes meet in one cycle the lowest number is recorded. Note that
the tap follows the pulse blanker and the CW notch cascade. The blanker's
delay line holds 32 samples and moves only when a sample enters, so the
sample that follows a gap reaches the tap 32 sample periods (plus the
pipeline of the blanker and the notch cascade) after the band's generation
has stepped for that gap, and the last 32 samples ahead of the gap reach it
only after the step. An overrun inside a running capture therefore reports
cause 3 when it starts a break of the time base, and cause 2 when it falls
within the break of an earlier report and leaves the generation alone. A
capture whose remaining samples all lie ahead of the gap is aborted with
cause 3 too, although none of them is lost, when the overrun comes within 32
samples after its last sample entered the sample input. For the same reason
a capture completes no earlier than 32 sample periods after its last sample
entered. The start sample is judged against
``IN_INDEX`` in the cycle the command is taken, and a sample S that leaves the
FIFO in that cycle is still captured. At an abort the capture state becomes
aborted with its cause, ``IRQ_ACQ_ERROR`` is raised, and no new sample or
burst address is taken. Bursts whose addresses were accepted are still sent
with their data from the buffer, and the capture is draining (``ACQ_STATUS``
bit 2) until every one of them has its response. A capture completes when its
last burst has an OKAY response, and then the capture state becomes complete
and ``IRQ_ACQ_DONE`` is raised. Only a complete capture is a snapshot that a
search accepts. ``ACQ_CAP_COUNT`` gives the number of samples taken into the
buffer by the current or last capture.

Software must not write the snapshot's memory while a search reads it back.
An op 3 while no capture is waiting or running is refused with NOT_ACTIVE.
The op takes effect one cycle after it is judged. An op 3 taken in the cycle
after the capture's last write response is answered OKAY and leaves the
capture complete, and one taken earlier aborts it.

Search
------

A search is started by ``ACQ_CMD`` op 2. It is refused with the first of these
that applies:

* BAD_ARG when the last capture is not complete (never captured since reset,
  waiting, running or aborted), ``ACQ_SLOT_MASK`` is 0, the half-width is
  below 10 or above 80 rows, ``ACQ_NC`` is 0 or above the snapshot length in
  ms, or ``ACQ_RATE`` is below 2^24 or above 2^30,
* RATE_MISMATCH when ``ACQ_RATE`` does not match the snapshot's sample rate
  (Resampling),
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
each slot the front reads the snapshot back, mixes, resamples and writes 1,024
x M baseband samples into a buffer half, then offers the slot to the
correlator as ``acq_slot_t`` (slot index, half, number of 1 ms blocks equal to
M, ``last`` on the highest slot of the mask, and the count of clipped
outputs of Resampling). The search ends when the
correlator reports ``o_done`` or ``o_error`` and the front holds no slot in
progress. The search state then becomes done or aborted and ``IRQ_ACQ_DONE``
or ``IRQ_ACQ_ERROR`` is raised.

A read response on ID 3 that is not OKAY does not stop the search, because the
correlator has no abort. The beat is used as it arrived, the front records
the error, and the search ends as aborted with cause 2 when the correlator is
done. A correlator error (cause 1) stops the offer of further slots, and the
front finishes the slot it is resampling before the search ends.

Mixing
------

The readback reads the 9 x ceil(L/64) beats of the snapshot in bursts of 16 beats
(the last one shorter) on ID 3 and keeps up to 128 beats outstanding or
buffered. Flag beats go to a flag queue of 16 entries beside the read
buffer, and a group's first sample beat waits at the head of the buffer until
the queue holds its flag beat. A flagged sample leaves the readback masked,
which the mixer takes as the value 0. The readback takes a sample beat every
two cycles, or nine beats in 16 cycles, so a read latency of up to about 250
cycles costs little throughput.
The mixer and resampler take four samples per cycle. A beat is used as
delivered, also when its response is not OKAY.

For slot index i with slot word W = W_i, snapshot sample m (0 <= m < L) with
canonical codes c_I and c_Q has the values v_I = 2c_I + 1 and v_Q = 2c_Q + 1,
or v_I = v_Q = 0 when its flag is set. A flag beat comes after the sample
beats it describes, so the readback holds a group's sample beats until its
flag beat has arrived.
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
20 MS/s (the reset value) and 0x068DB8BB at 40 MS/s.

R must match the rate of the snapshot. With K the ``ACQ_CAP_KHZ`` of the
capture that made the snapshot, a search is refused with RATE_MISMATCH unless
R x K lies within 2^29 of 2^42 (1,024 kHz x 2^32), that is unless the two
rates agree within 122 ppm. That leaves room for the rounding of f_s to whole
kHz (at most 62.5 ppm at 8 MS/s) and of R itself, so software that derives
both from the same f_s is never refused. At 20 MS/s, for example, R from
0x0D1B089B to 0x0D1BDA51 is accepted. Without the check a wrong rate word
would stretch the baseband time axis and move every peak without a flag. The
window forms R x K and its comparison in four register stages, so a write of ``ACQ_CMD`` that
comes within four cycles of a write of ``ACQ_RATE`` or of a capture start is
taken only once the product has caught up, and its response comes that much
later.

Input sample m sits at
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

and outputs n = 0 to N - 1 with N = 1,024 x M are written.

An output is clipped when the clamp changes its I part, its Q part or both.
The front counts the clipped outputs among the N it writes for a slot and
offers the count with the slot (the ``clipped`` field of ``acq_slot_t``, 15
bits, at most 20,480). The correlator writes it into the slot's result
record, so software can see a tone that overdrives the 8-bit baseband and
raise ``ACQ_SHIFT``. At the nominal level of 32 LSB rms per part, noise alone
clips about one output in 7,000.

The 256 taps sample a Kaiser-windowed sinc four output samples long, at the
middle of each of 64 phases per output sample:

.. code-block:: text

   ACQ_TAPS[j] = round(511 k((j - 127.5) / 64))
   k(d) = sinc(1.05 d) I0(3 sqrt(1 - d^2 / 4)) / I0(3)   for |d| < 2

Here sinc(x) = sin(pi x) / (pi x), and I0 is the modified Bessel function of
the first kind and order zero. The taps lie between -62 and 511 and sum to
30,634. No table value lies on a half, so the rounding rule does not matter.
The tap sum of an output grows with the number of inputs per output, which is
why the shift is a register. At 20 MS/s with 2-bit samples ``ACQ_SHIFT`` = 14
is a good setting, and one more step is needed for every factor of four in
rate.

The kernel is chosen for the noise that the resampler folds into the band.
Everything between 512 kHz and about 800 kHz lands on the other edge of the
band, where the code has little power left, so a slow transition adds noise
there without adding signal. The stretched sinc puts the -6 dB point near
540 kHz, and the Kaiser window tapers less than the Hann window of earlier
versions, which narrows the transition for the same four output samples. Against a matched local code a satellite on a cell loses
0.46 dB through the front at 20 MS/s, where the Hann kernel lost 0.51 dB and
an ideal lowpass at 480 kHz loses 0.45 dB (``make -C dv/unit/fft_detect
losses``). A longer kernel would need more accumulators and products, and the
little that is left to gain did not justify them.

The response of the filter at 20 MS/s, relative to 0 Hz and averaged over the
placement of the inputs between the outputs, is given below (``make -C
dv/unit/acq_front response``). A component at f aliases to f - 1,024 kHz. The
edge of the code main lobe at 511 kHz therefore lands on the other edge, and
everything from 768 kHz up, where the first code sidelobes start, comes back
at -27.8 dB or less, on top of their own -13 dB.

=========  =========
Frequency  Response
=========  =========
128 kHz    +0.2 dB
256 kHz    +0.2 dB
384 kHz    -1.2 dB
511 kHz    -4.8 dB
640 kHz    -12.2 dB
768 kHz    -27.8 dB
1,024 kHz  -61.1 dB
1,280 kHz  -56.7 dB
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
taken last. The correlator must release a slot before it takes the next one,
and a release in the cycle of a take frees the slot taken before it.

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

Timing
------

Every stage of the front holds at most two 32-bit additions or one multiply of
up to 13 x 10 bits, except the rate check, which takes R x K as four 16 x 8
products and sums them in the next stage. The two halves of R each take a copy
of the snapshot rate of their own. The register window copies the values of an accepted
command one cycle after its checks, so the comparison of the start sample
with the sample index drives only the command pulses. The capture compares
each band's tap index with every value the next index can take as the tap is
registered, and selects only the result by band, so neither the wide
comparison nor the band select reaches the buffer logic. The resampler keeps
a registered copy of the shift and of its rounding offset, because the shift
fans out to every bit of the output stage. The rounding offset is added to
the early taps in stage 5, so stage 6 holds a single add. In the synthesis
of both builds at the slow corner (``make synth-large`` and ``make
synth-small``) every register path of the front had at least 150 ps of
slack, but a second large run put the resampler's stage 4 at +109.5 ps and
the capture buffer at +135.4 ps (Known issues). With the present taps both
builds again left every path of the front at 150 ps or more.

Resets
------

A core reset alone resets the whole front: registers, status, the capture, the
search and both buffers. After it no snapshot is complete, so a search is
refused with BAD_ARG until a new capture completes. Bursts that were in flight
at the reset are forgotten (interface specification, Resets). No port of the
front takes a transfer while ``i_rst_n`` is low or in the cycle after.

An ADC reset of the capture band aborts a waiting or running capture with
cause 3, because it steps the time-base generation. A search is not affected
by an ADC reset, since it reads only the snapshot in memory.

FFT pipeline
------------

``jsh_fft`` is a 1,024-point radix-2^2 single-path delay-feedback (SDF)
pipeline that takes and gives one complex sample per cycle. The FFT correlator
uses three instances: the forward FFT and the two inverse FFTs. One module gives
both builds by a parameter, and everything below is bit-exact, so a model can
reproduce every output bit from the input frames and the parameters alone.

==============  =====================  =================================================
Parameter       Default                Meaning
==============  =====================  =================================================
``INVERSE``     0                      0: forward (DIF), 1: inverse (DIT, conjugate kernel)
``DATA_W``      16                     Width W of each component, in and out and inside
``SCALE``       ``10'h3FF``            Bit s set: radix-2 stage s halves its results
==============  =====================  =================================================

==============  ==========  ===========================================================
Port            Width       Meaning
==============  ==========  ===========================================================
``i_valid``     1           Input sample; a frame is 1,024 valid cycles in a row
``i_re/i_im``   W, signed   Input components
``o_valid``     1           Output sample; output frames are 1,024 valid cycles in a row
``o_re/o_im``   W, signed   Output components
``o_index``     10          Natural index of the output sample (bin or time)
``o_last``      1           Last sample (position 1,023) of an output frame
==============  ==========  ===========================================================

Frames and latency
~~~~~~~~~~~~~~~~~~

A frame is 1,024 samples on consecutive cycles. Frames may follow each other
with no gap (the normal case) or with any gap. The *position* of a sample is its
place in its frame, 0 to 1,023. Output position j of a frame leaves exactly
``LATENCY = 1050`` cycles after input position j of the same frame entered, so
``o_valid`` is ``i_valid`` delayed by 1,050 cycles, whatever the gaps. A frame
may start on any cycle after the synchronous reset (``i_rst_n`` low) is
released. Reset drops every frame in flight. A frame that is cut short or
longer than 1,024 samples is outside the contract (assertion), and its output is
not defined.

==========  ================================  =================================
Build       Input position i carries          Output position j carries
==========  ================================  =================================
Forward     x[i] (natural time order)         X[bitrev(j)]; ``o_index`` = bitrev(j)
Inverse     X[bitrev(i)] (bit-reversed bins)  x[j] (natural time order); ``o_index`` = j
==========  ================================  =================================

``bitrev`` reverses the 10 bits of the index. ``o_last`` is set at output
position 1,023.

Notation
~~~~~~~~

All values are two's complement integers. ``a >>> s`` is an arithmetic right
shift (rounds towards minus infinity) and ``wrap_W(a)`` keeps the low W bits of
a as a signed W-bit number. A complex value is a pair (re, im) of W-bit
components, and each operation below works on exact integers (never wider than
32 bits) before its final ``wrap_W``. The contract under *Overflow* guarantees
that no ``wrap_W`` ever changes a value. The radix-2 stages are numbered
s = 0 to 9 in dataflow order in both builds, and ``SCALE[s]`` belongs to stage s.

Twiddle factors
~~~~~~~~~~~~~~~

For e = 0 to 1,023

* ``C[e] = floor(2^14 x cos(2 pi e / 1024) + 0.5)``
* ``S[e] = floor(2^14 x sin(2 pi e / 1024) + 0.5)``

which are 16-bit signed numbers with 14 fraction bits, at most 16,384 in
magnitude. No value lies within 3.9e-4 of a rounding tie, so any
round-to-nearest of a double-precision cosine gives the same table. Only e = 0,
256, 512 and 768 are exact (C, S = (16384, 0), (0, 16384), (-16384, 0),
(0, -16384)); e = 128 gives (11585, 11585) and e = 1 gives (16384, 101). The
forward build multiplies by ``W[e] = C[e] - jS[e]`` (exp(-j 2 pi e/1024)), the
inverse by ``C[e] + jS[e]``.

The twiddle product ``T(x, e)`` of x = (xr, xi) is

* forward: ``re = (xr C[e] + xi S[e] + 2^13) >>> 14``,
  ``im = (xi C[e] - xr S[e] + 2^13) >>> 14``
* inverse: ``re = (xr C[e] - xi S[e] + 2^13) >>> 14``,
  ``im = (xi C[e] + xr S[e] + 2^13) >>> 14``

each followed by ``wrap_W``, which rounds half up. It is exact for e = 0 and
e = 256 (it gives x and -jx, or +jx in the inverse).

Butterfly rounding
~~~~~~~~~~~~~~~~~~

Stage s turns the exact integer sum or difference v of one component into
``R_s(v) = wrap_W((v + 1) >>> 1)`` when ``SCALE[s]`` is set (halve, rounding
half up) and ``R_s(v) = wrap_W(v)`` when it is clear (no rounding).

Forward algorithm
~~~~~~~~~~~~~~~~~

The pipeline computes exactly the following in-place algorithm on an array
x[0..1023] of complex values, loaded with the input frame in input order
(position i in x[i]). When it ends, x[j] is output position j. Each pass p = 0
to 4 has a block size M = 1024 / 4^p and D = M / 4 (D = 256, 64, 16, 4, 1),
and covers the blocks with base B = 0, M, 2M, and so on.

1. Stage s = 2p (BF2I, span 2D): for a = 0 to 2D - 1, with u = x[B + a] and
   v = x[B + a + 2D], set x[B + a] = R_s(u + v) and x[B + a + 2D] = R_s(u - v),
   componentwise.
2. Stage s = 2p + 1 (BF2II, span D): for h = 0, 1 and a = 0 to D - 1, with
   base H = B + 2Dh, u = x[H + a] and v = x[H + D + a]: when h = 1, first
   replace v by -jv = (v.im, -v.re) (exact, no rounding). Then
   x[H + a] = R_s(u + v) and x[H + D + a] = R_s(u - v). Written out for h = 1:
   x[H + a] = (R_s(u.re + v.im), R_s(u.im - v.re)) and
   x[H + D + a] = (R_s(u.re - v.im), R_s(u.im + v.re)).
3. Twiddle pass p (only for p = 0 to 3): for q = 0 to 3 and n = 0 to D - 1, set
   x[B + qD + n] = T(x[B + qD + n], e) with ``e = (n x r(q)) x 4^p``, where
   r(0) = 0, r(1) = 2, r(2) = 1, r(3) = 3. The largest e is 765.

Pass p = 4 has no twiddle pass. The result is X[k] / 2^(number of set SCALE
bits) with X[k] = sum over t of x[t] exp(-j 2 pi k t / 1024), held at
position bitrev(k).

Inverse algorithm
~~~~~~~~~~~~~~~~~

The array x is loaded with the input frame in input order (position i holds
X[bitrev(i)]), and the passes run backwards, p = 4 down to 0, with the same M,
D and blocks. Each pass is

1. Twiddle pass p (only for p = 3 down to 0), exactly as in the forward
   algorithm but with the inverse ``T`` (times C + jS), at the same e for the
   same array position.
2. Stage s = 2(4 - p) (BF2II transposed, span D): for h = 0, 1 and a = 0 to
   D - 1, with H = B + 2Dh, u = x[H + a], v = x[H + D + a] and the exact
   difference d = u - v: when h = 1, replace d by jd = (-d.im, d.re) (exact).
   Then x[H + a] = R_s(u + v) and x[H + D + a] = R_s(d), componentwise. Written
   out for h = 1: x[H + D + a] = (R_s(v.im - u.im), R_s(u.re - v.re)).
3. Stage s = 2(4 - p) + 1 (BF2I, span 2D): as forward step 1.

So the inverse stages run with spans 1, 2, 4, ..., 512 (stage 0 has span 1).
The result at position n is x[n] = 2^-(number of set SCALE bits) times the sum
over k of X[k] exp(+j 2 pi k n / 1024); with all ten bits set that is NumPy's
``ifft``. This is the transpose of the forward flow graph with conjugate
constants, which is why the rotation by j sits on the difference.

Overflow
~~~~~~~~

Let A bound the modulus (complex magnitude) of every input sample and G be the number of clear
SCALE bits. If

    (A + 10) x 2^G x 1.0002 <= 2^(W-1) - 1

then no ``wrap_W`` ever changes a value, so every component stays within
-(2^(W-1) - 1) to 2^(W-1) - 1. Proof: every value is a linear function of the
input (a partial transform, divided by 2 per scaled stage so far) plus the
rounding errors made so far, carried forward. The partial transform sums at
most 2^(stages so far) input terms, each times at most four quantized
twiddles of modulus at most 1 + 4.26e-5, so it is at most
A 2^G (1 + 4.26e-5)^4. There are at most 14 rounding points (10 butterflies
and 4 twiddle passes), each off by at most 0.5 per component (modulus
0.7072), and the stages after a rounding point grow it by at most
2^G (1 + 4.26e-5)^4; 14 x 0.7072 = 9.9. A component is at most the modulus.
For the correlator's 8-bit baseband input (A = 127 sqrt 2 = 180) this allows
G = 7 with DATA_W = 16, and with all stages scaled it allows A up to 32,750.
The contract is sufficient, not necessary: an input outside it wraps only if
a value really leaves the range, and the assertion ``a_no_overflow`` fires on
any butterfly sum or difference or twiddle product of a valid sample that does
not fit W bits. The unrounded sums need W + 1 bits and the twiddle sums at most
31 bits plus sign, so nothing wraps before the final ``wrap_W``.

Accuracy
~~~~~~~~

Against the exact transform of the same integer input, divided by 2 per set
SCALE bit (NumPy's ``fft``, or ``1024 x ifft``, in double precision), every
output differs in modulus by at most

    E = 1.0002 x ( sum over scaled stages s of 0.7072 x 2^g(s)
                 + sum over twiddle passes t of (0.7072 + 4.26e-5 x m(t)) x 2^g(t) )

where g(.) is the number of clear SCALE bits of the stages after that point in
dataflow order and m(t) is the largest modulus entering twiddle pass t, which
is at most (A + 10) x 2^(clear SCALE bits before t) x 1.0002. The first term
is the butterfly rounding and the second the product rounding and the twiddle
quantization (the largest ``|W[e] - exp(-j 2 pi e/1024)|`` is 4.26e-5). With
all ten bits set, E is at most 15.5 for any input inside the contract, and it
is about 11 for full-scale noise; the largest error seen is about 4 and the
rms error about 1, since butterfly rounding is biased by +0.25 per component
and stage. A forward transform with G1 clear bits followed by an inverse with
G2 clear bits and G1 + G2 = 10 returns the input within
E(inverse) + 2^G2 x 1.0002 x E(forward).

Structure
~~~~~~~~~

Each radix-2 stage with span D is one SDF butterfly: the first D samples of
each 2D-block go into a feedback delay of D cycles; the next D meet them in the
butterfly, whose sum leaves at once and whose difference goes back into the
delay and leaves D cycles later. The delay runs on every cycle while a frame
or its tail is in the stage, so gaps between frames need no flush and the
latency is fixed. The forward delays are 512, 256, ..., 1 and the inverse ones
1, 2, ..., 512. A delay of 32 or more is an entry register, a pairing register,
a circular buffer of D / 2 - 2 words of two samples (4W bits) in
``jsh_ram_1r1w`` (forced onto the register-file macros, which it fills to the
full 64-bit width at W = 16) and an exit register; the pair is written and read
on every other cycle. Smaller delays are flops. A butterfly stage takes D + 1
cycles. A
twiddle pass is a registered pipeline of 4 cycles: index and octant, table and
sign, four products, sum and rounding. Each product is formed as two 16 x 8
partial products on the bytes of the twiddle (the low byte unsigned), and the
sum step joins them, which keeps the fan-out of the twiddle register off a
full 16 x 16 multiply. The octant table of C and S for
e = 0 to 128 is generated by ``rtl/gen/gen_fft_twiddle.py`` into
``rtl/jsh_fft_twiddle_rom.sv``, and the other octants follow by exact symmetry
of the rounding. The input and output are registered. The latency is
1 + (1023 + 10) + 4 x 4 = 1050 cycles.

Assertions at the end of ``jsh_fft`` check the input framing
(``a_in_frame``), that nothing wraps (``a_no_overflow``), the output framing and
``o_last`` (``a_out_frame``, ``a_out_last``) and that each output frame starts
exactly 1,050 cycles after its input frame (``a_latency``, ``a_out_due``). Each
stage also checks that its delay runs exactly while it holds a sample
(``a_run_tail``) and that leaving differences never meet the sums
(``a_exit_alone``).

One instance holds six register-file macros (three 64 x 64 for the delays of
32, 64 and 128, three 128 x 64 for 256 and 512) and about 3,100 flops. Unit
synthesis at the slow corner meets 3.0 ns with about 0.3 ns to spare, the
twiddle products being the longest paths.

Tests
~~~~~

``dv/unit/fft`` drives a forward build, an inverse build and, for the round
trip, an inverse build fed by the forward output, with frames back to back,
with gaps of every length around the delays and the latency, and with resets
between frames and in the middle of one. Every output is compared bit for bit
with a Python model of the algorithms above (``fft_model.py``), with its
``o_index``, ``o_last``, contiguity and latency, and then with NumPy's FFT of the same input within the
bound E (and the round trip with its input). The frames are random noise up to
the contract's amplitude, Gaussian noise, impulses, tones on and off the bins,
DC, the alternating sequence, the 511-chip code resampled to 1,024 samples
with Doppler and noise, 8-bit baseband and zeros; the scale settings are
``3FF``, ``3C0``/``0FF``, ``2AA``/``155``, ``3E0`` for the round trip and
``155``/``3F0`` at DATA_W = 12. One test leaves the contract on purpose
(full-scale DC, nothing scaled): the wrapped outputs still match the model and
``a_no_overflow`` must fire.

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

FFT correlator
--------------

The correlator runs one forward FFT and two inverse FFTs (``jsh_fft``) as a
single streaming pipeline. It first transforms the local code once per search
and keeps its spectrum. Every 1 ms block of a slot then goes through the
forward FFT, loses the bins that a tone has taken (the excision), is
multiplied by the code spectrum shifted to the row's Doppler,
and comes back through both inverse FFTs in parallel, the second one with a
half-sample phase ramp. This gives 2,048 code cells per ms. The squared
magnitudes are summed over the blocks of a row in a 2,048-cell accumulator,
and during the last block of a row the peak logic picks the row's candidates.
Nothing waits on a block, so the FFTs take one block after the other without
a gap as long as the front delivers them.

Rows and blocks
~~~~~~~~~~~~~~~

A slot is searched in rows r = 0 to 2 x ``half_rows``. Row r has the Doppler
number d = ``doppler_centre`` + r - ``half_rows`` and covers d x 500 Hz. For an
odd d the row reads rotated blocks (the front removes 500 Hz) and for an even
d unrotated ones. Either way the code spectrum is shifted by s = floor(d / 2)
bins of 1 kHz, which is d shifted right by one with its sign kept.

Each row reads the blocks 0 to B - 1 of the slot's buffer half, where B is
``nc_blocks``, or the slot's ``num_blocks`` if that is smaller. A value of 0
counts as 1. Rows go in order of r and blocks in order within a row, and the
slots in the order the front offers them.

For example, with ``doppler_centre`` = -3 and ``half_rows`` = 10, row 0 has
d = -13 (-6.5 kHz), reads rotated blocks and uses s = -7, and row 13 has d = 0
with unrotated blocks and s = 0.

Arithmetic
~~~~~~~~~~

All FFTs run with ``DATA_W`` = 16 and ``SCALE`` = 10'h3FF, so every radix-2
stage halves with rounding and no FFT can overflow. The forward FFT is
``INVERSE`` = 0 and the two inverse FFTs are ``INVERSE`` = 1. Their own
arithmetic is given in the FFT section. Rounding below means adding half an
LSB of the result and shifting right arithmetically (round half up), and
saturation clamps to -32,768 and 32,767.

=======================  ======================================================================
Step                     Rule
=======================  ======================================================================
Code samples             Sample n (0 to 1,023) is L[n] = (1/2) x sum over j = 0 to 255 of
                         ACQ_TAPS[j] x c(floor((128 (n - 2) + 2j + 1) x 511 / 131,072)
                         mod 511), with c(i) = +1 for chip i of bit 0 and -1 for bit 1 of the
                         ranging code as the lanes generate it (Tracking datapath chapter).
                         It enters as re = L[n], im = 0.
Code spectrum            The forward FFT of the code samples, C[k], stored in natural order k
Block samples            Sample m of a block enters as re = 128 x i, im = 128 x q
Block energy             E = sum over the block's 1,024 samples of i^2 + q^2, exact
Block spectrum           The forward FFT output X[k], taken in its bit-reversed order with its
                         index k
Bin excision             With T = min(floor(E / 8), 262,144) and the bin power
                         W[k] = X.re^2 + X.im^2, bin k is loud when W[k] > floor(T / 2).
                         X'[k] = 0 when W[k] > T, or when bin k is loud in this block and was
                         loud in the previous block of the same row. Otherwise X'[k] = X[k].
                         The first block of a row has no previous block.
Shifted code             C'[k] = C[(k - s) mod 1,024]
Product                  P = X' x conj(C'): P.re = X'.re C'.re + X'.im C'.im and
                         P.im = X'.im C'.re - X'.re C'.im, each sum exact and rounded by 6 bits
Half-sample phase        H[k] = (Hc, Hs) for k' = k (k < 512) or k - 1,024 (k >= 512), with
                         Hc = round(32,768 cos(pi k' / 1,024)) and
                         Hs = round(32,768 sin(pi k' / 1,024)), rounded half away from zero and
                         saturated (k = 0 gives Hc = 32,767, k = 511 gives Hs = 32,767 and
                         k = 512 gives Hs = -32,768)
Phased product           Q = P x H: Q.re = P.re Hc - P.im Hs and Q.im = P.re Hs + P.im Hc, each
                         sum exact, rounded by 15 bits and saturated to 16 bits
Inverse transforms       P into the first inverse FFT and Q into the second, both in the
                         bit-reversed order in which they were formed
Correlation              The inverse outputs at natural index n give cell 2n (first FFT) and
                         cell 2n + 1 (second FFT)
Cell power               p = re^2 + im^2 of the inverse output, exact, 32 bits unsigned
Accumulation             A = p for the first block of a row, then A = min(A + p, 2^32 - 1)
Row sum                  S = sum of the 2,048 final A of the row, exact, 43 bits unsigned
=======================  ======================================================================

The code samples are the noise-free baseband that the front makes of the
code. Each chip is weighted by the resampler taps as if the code arrived at
64 input samples per output sample, one in the middle of each tap phase, so
the correlator is matched to the band the resampler passes rather than to
whole chips. The tap sum is 30,634, which is even, so every L[n] is an exact
integer. A run of equal chips gives L = +/-15,317, and the samples lie
within -19,656 and 19,656. ``rtl/gen/gen_fft_corr_code.py`` writes the 1,024
samples into ``jsh_fft_corr_code_rom``. Their spectrum has a modulus of at
most 682 (at k = 1,023), 2.20 times the mean power of C.

Every FFT input stays inside the FFT's overflow contract (a modulus of at
most 32,750). Block samples reach 23,170 at most and code samples 19,656. A
bin that survives the excision has a modulus of at most 512, so the parts of
P are at most 512 x 682 / 64 + 0.5 = 5,456 in magnitude, and Q, which turns P
by a phase of unit modulus and rounds, stays below 5,457. Nothing in P or Q
is ever clamped or blanked. We round P by 6 bits, which leaves white noise of
32 LSB rms per component in the 8-bit block at about 1,300 rms in modulus in
P and 41 rms at the inverse output, well above the FFT's rounding error of
about 1.

The power path is sized by the excision. An inverse output is at most
5,457 x 1.0001 + 15.5 = 5,473 in modulus, the second term being the FFT's
error bound. A cell power is then at most 3.0 x 10^7 per block, and A stays
below 6.0 x 10^8 after the 20 blocks of the longest snapshot, 14% of the
32-bit range. The saturation of the accumulation is therefore never reached,
whatever the input, and ``jsh_fft_corr_acc`` asserts it
(``a_no_saturation``). A 60 dB-Hz satellite over 20 blocks peaks at 2.2 x
10^7 (``make -C dv/unit/fft_corr strong``). A noise-free code at the full
8-bit scale loses most bins of its own row to the excision and peaks at
2.8 x 10^5, one row off (``make -C dv/unit/fft_corr full_scale``).

Narrowband interference
~~~~~~~~~~~~~~~~~~~~~~~

A CW tone in a slot puts its power into one or a few bins of the block
spectrum, where noise and satellites spread theirs over all 1,024 bins. The
excision zeroes every bin whose power exceeds T, so the tone drops out of the
search at the cost of its bins. Blanking the bin itself, rather than the
product with the code spectrum, makes the test independent of the code
spectrum, so noise costs the same in every bin. A clamp would leave a residue
of the tone in every cell, the same in every block, which raises the CFAR
threshold like extra noise and builds up over the blocks into false peaks.

By Parseval the mean bin power of a block is E / 64, so floor(E / 8) puts the
threshold 9 dB above the block's own mean. Noise alone then excises one bin
in 3,000, which costs about 0.01 dB by calculation. A tone also raises E, and a tone 5 dB above
the noise would lift that threshold by 6 dB and let more of its sidelobes
through, so T is capped at 262,144, which is 8 times the mean bin power of
noise at the nominal 32 LSB rms per part (E = 2^21). Below the nominal level
the threshold follows the block, and above it the cap holds.

The sidelobes of a tone below T are the same in every block of a row, so
their residue adds up over the blocks into a fixed pattern that lifts some
noise cells towards the CFAR threshold. A tone stays in its bins from block
to block and noise does not, so a bin that is loud in two blocks in a row is
excised at half the threshold. Noise alone makes one bin in 55 loud and one
in 3,000 loud twice in a row, which costs about 0.01 dB more. The loss
breakdown of the Verification plan measured 0.05 dB for the excision as a
whole. Note that noise above the nominal level pays for the cap: at 3 dB
above it about 3% of the bins are excised and the loss is about 0.6 dB by
calculation, which the clipped count of the record helps to catch. Because
the code spectrum peaks at 2.20 times its mean power, the strongest bins of a
satellite start to reach the cap at about 61.5 dB-Hz and are excised in most
blocks from about 65.5 dB-Hz. Such a satellite
loses some power and keeps its cell, although its correlation gains
sidelobes (Known issues).

The loss was measured on the fixed-point arithmetic of this chapter with a
satellite on a cell and row at 45 dB-Hz, 10 blocks and 21 rows, and a tone
100 kHz plus an offset from the slot's centre, at three levels over the
noise power of the baseband (``make -C dv/unit/fft_detect tone``, 8 trials per
point). The loss is the drop of the satellite's cell over the row mean, taken
as a change of C/N0. These trials still cut their baseband with the ideal
lowpass at 480 kHz rather than the front's taps (Known issues).

===============  ========  ============  =============  ============
Tone over noise  On a bin  0.1 bin off   0.25 bin off   0.5 bin off
===============  ========  ============  =============  ============
-10 dB           -0.01 dB  0.04 dB       0.10 dB        0.12 dB
0 dB             0.00 dB   0.14 dB       0.31 dB        0.39 dB
+5 dB            0.02 dB   0.28 dB       0.52 dB        0.70 dB
===============  ========  ============  =============  ============

A tone up to 5 dB above the noise of the baseband costs a slot less than
1 dB, and a tone on a bin costs nothing. A tone in another slot's band
reaches a slot through the resampler's stopband and at a larger offset, so
it costs less. In the same runs a satellite at 39.5 dB-Hz was found in every
trial, and no entry at a wrong cell passed CFAR. Without the second test on
loud bins, one entry at a wrong cell passed CFAR by 6% with the tone 5 dB
above the noise, and the worst loss was 0.88 dB. A louder tone clips the 8-bit baseband at the ``ACQ_SHIFT`` that suits the
noise, and software must then raise ``ACQ_SHIFT`` so that the tone fits,
which the clipped count of the record shows.

Cell 2n is the correlation at a lag of n samples and cell 2n + 1 at n + 1/2
samples. A block whose code is delayed by t samples against the local code
(sample m carries chip floor((m - t) x 511 / 1,024)) peaks in cell 2t, and a
block with a carrier of f Hz after the front's mixing peaks in the row with
d x 500 Hz nearest to f. Cell c is a code delay of c x 511 / 2,048 chips.

Peak detection
~~~~~~~~~~~~~~

The peak logic sees the final A of a row as it streams out of the last block,
two cells per cycle, and works on it without reading the accumulator again.

=======================  ======================================================================
Rule                     Definition
=======================  ======================================================================
Local maximum            Cell i, when A[i] > A[i - 1] and A[i] >= A[i + 1], indices modulo
                         2,048. On a plateau the lowest cell of the plateau is the maximum, and
                         a row with all cells equal has none.
Row order                By A, larger first. Of two equal A the lower cell comes first.
Row top four             The first four local maxima of the row in row order
CFAR                     A cell passes when A x 2^19 > ``cfar_alpha`` x S, compared as exact
                         integers. With ``cfar_alpha`` in units of 2^-8 this is
                         2,048 x A > alpha x S.
Row candidates           The top-four entries that pass CFAR, in row order
=======================  ======================================================================

Because every cell of a row has the same threshold, the candidates are always
a leading part of the row top four, from none to all four.

Merge procedure
~~~~~~~~~~~~~~~

Candidates are merged into the slot's list one at a time, rows in order of r
and the candidates of a row in row order. The list starts empty for every
slot and holds at most four entries, ordered by power, larger first. A
candidate c and an entry e are near when the code distance
min((c - e) mod 2,048, (e - c) mod 2,048) is at most 4 and their rows differ
by at most 2. Each candidate is merged as follows:

1. If any near entry has a power of at least that of c, c is dropped.
2. Otherwise every near entry is removed and c is inserted after the last
   entry whose power is at least that of c.
3. If the list now holds five entries, the last one is dropped.

For example, a signal midway between rows 4 and 5 gives candidates (cell 600,
row 4, power 900) and (cell 601, row 5, power 1,000). The second is near the
first and stronger, so it replaces it. A second signal at cell 1,400 in row
5 is far in code and keeps its own place.

Result table
------------

Each slot of the mask gets a record of eight 64-bit words (64 bytes) at
``result_base`` + 64 x slot, where slot is the slot index of
``acq_slot_t``. Bits [5:0] of ``result_base`` are taken as zero. A record is
written as one 8-beat INCR burst on AXI ID 2 once the last row of its slot is
merged, so records arrive in the order of the slots, and records of slots
outside the mask are not written.

Entry e (0 to 3) of the slot's list fills words 2e and 2e + 1:

======  =======  ==========================================================================
Word    Bits     Field
======  =======  ==========================================================================
2e      31:0     Power A of the entry's cell
2e      42:32    Code cell (0 to 2,047)
2e      47       Valid, 1 for e below the count
2e      63:48    Doppler number d of the entry's row, signed (500 Hz units)
2e + 1  42:0     Row sum S of the entry's row
2e + 1  46:43    Slot index
2e + 1  50:48    Count of valid entries in the record (0 to 4)
2e + 1  63:51    Clipped outputs of the slot (Resampling), saturated at 8,191
======  =======  ==========================================================================

All other bits are 0. An entry at or past the count has word 2e and the row
sum at zero, while its count, slot index and clipped outputs are filled in
like the others. A 10 ms slot has 10,240 outputs, so the clipped field
saturates only when most of a long slot is clipped.

Search control
--------------

=====================  ======================================================================
Port                   Behaviour
=====================  ======================================================================
``i_start``            Starts a search when ``o_busy`` is low, and is ignored otherwise.
                       ``i_cfg`` must hold from the start until ``o_done`` or ``o_error``.
``o_busy``             High from the cycle after ``i_start`` to the cycle of ``o_done`` or
                       ``o_error``, both included
``o_done``             One-cycle pulse in the cycle after the write response of the record
                       of the slot marked last
``o_error``            One-cycle pulse that ends a search after an error response (below)
``o_slot_ready``       High from the end of the code frame while no slot is held, the slot
                       marked last has not been taken, no error has been seen and fewer than
                       two taken slots still wait for their record to be sent
``o_slot_release``     One-cycle pulse in the cycle after ``i_bb_last`` of the last block a
                       slot reads. A slot is held from its take to its release, so the
                       release always frees the half of the slot taken last.
``o_bb_req_valid``     At most two requests are outstanding, counted from the request cycle
                       to the ``i_bb_last`` of their block. Requests hold while not ready.
Result writes          At most two record bursts are outstanding. A burst's address is
                       presented before its data, and the data beats follow without a gap
                       when ``i_w_ready`` is high.
=====================  ======================================================================

The first block request is issued only after the 1,024 code samples have
entered the forward FFT, in cycles 3 to 1,026 after the start.
The front needs far longer than that to resample the first slot.

Blocks stream in with no backpressure, so every stage behind the input
accepts one sample per cycle and has a fixed latency, and a block that
arrives while a later stage is still busy with the block before is never a
hazard. The accumulator is read and written at the same address one block
period apart.

Errors
~~~~~~

Any write response other than OKAY ends the search. From the next cycle on the
correlator issues no new block request and no new record burst, although a
request or burst address already presented is held until it is taken. It
finishes the data of the bursts whose address was accepted, waits for their
responses, takes and discards the blocks already requested, releases every
slot it had taken, and lets its pipeline run empty. Records of rows that
finish meanwhile are dropped. It then pulses
``o_error`` and drops ``o_busy``, without ``o_done``. Records written before
the error stay in memory, and the rest of the table is not touched.

Cycle budget
~~~~~~~~~~~~

Once its first slot is ready, a search costs 1,024 cycles for every block
read, as long as the front answers a request within a block time, so that the
blocks of a slot arrive back to back. Between slots the input waits for the
release, the next take and its first block, which is three cycles plus the
front's request latency and, if the front is late, its resampling time. At
the end come the latency of one forward and one inverse FFT (2 x 1,050
cycles), 14 cycles of multiply and accumulation, about 20 of peak logic and merge,
and the last record write with its response. The search of 14 slots at 21
rows of 10 blocks is therefore 3,010,560 cycles (9.04 ms at 333 MHz) of
blocks plus the first slot's resampling time and these gaps.

Structure
~~~~~~~~~

=========================  =================================================================
Module                     Work
=========================  =================================================================
``jsh_fft_corr``           Search control, slot hand-over and block requests, the input
                           register in front of the forward FFT with the block energy and
                           its excision threshold, the three FFTs and the frame tags that
                           travel beside them (three tag FIFOs of four entries and a
                           threshold FIFO beside the forward FFT), and the clipped counts
                           of the two slots that may be open
``jsh_fft_corr_code``      The code frame, a sample counter reading the code table
``jsh_fft_corr_code_rom``  The 1,024 code samples L[n], registered
``jsh_fft_corr_mul``       Code RAM (1,024 x 32 bits), phase table, the bin power and its
                           excision test, and the two complex multiplies, six registered
                           stages. The RAM and the table are read from the forward FFT's
                           output registers, so their words are registered before the
                           first product. Each product and square is formed as two 16 x 8
                           partial products that the next stage joins.
``jsh_fft_corr_acc``       Squares, powers and the accumulator RAM (1,024 x 64 bits, both
                           cells of a lag in one word), four stages
``jsh_fft_corr_peak``      Local maxima, row top four, row sum and the CFAR threshold from
                           six 16 x 8 partial products summed in three stages
``jsh_fft_corr_merge``     Slot list, merge procedure and the record
``jsh_fft_corr_writer``    One record buffer, the burst and its responses, done and error
=========================  =================================================================

The phase table is generated by ``rtl/gen/gen_fft_corr_phase.py`` and the
code table by ``rtl/gen/gen_fft_corr_code.py``. A frame
tag carries the row's Doppler number, whether the block is the first or last
of its row and of its slot, and the slot, so no stage counts blocks on its
own. The peak logic works while the next row's blocks already stream. When
rows of one block follow each other without a gap, the finished top four is
copied out in the cycle the next row's first candidate arrives, and that
candidate goes into an empty list.

Every product of the correlator and of the twiddles is split into byte
partial products, and each product takes its operands from a register copy
of its own. A 16 x 16 product behind a register that fans out to two
multipliers left about 60 ps short, and the byte products alone still missed
by up to 46 ps in the path timing. The bin power is compared with the
threshold a stage after its sum, and the flag zeroes both outputs a stage
after that, so it drives no select behind a multiplier. In the
synthesis of both builds at the slow corner (``make synth-large`` and ``make
synth-small``) no register path of the correlator or its FFTs has less than
150 ps of slack.

Tests
~~~~~

The unit testbench in ``dv/unit/fft_corr`` drives the correlator with its
FFTs through its ports. Its README describes the harness and the case file.
Every record is compared bit for bit with an integer model of this section
built on the FFT's own model, and with a floating-point model within 4% of
power, and the signals of each case must be found in their cell and row.

==============================  =========================================================
Figure                          Result
==============================  =========================================================
14 slots, 21 rows of 10 blocks  3,062,822 cycles (9.20 ms at 333 MHz) from the start to
                                ``o_done``, with the first slot offered after 50,000
                                cycles (``make -C dv/unit/fft_corr budget``). The blocks
                                alone are 3,010,560 cycles.
==============================  =========================================================

Detection
~~~~~~~~~

Against the noncentral chi-square curve for the same cells and threshold (10
blocks, 21 rows, ``cfar_alpha`` = 1,042), the Pd 0.9 point of the front and
the correlator lies as follows. The trials make their baseband through the
front's taps, shift and clamp from Gaussian samples at 20 MS/s, with 200
trials a point on two seeds (Verification plan, Detection statistics, where
the runs and the losses are given):

=================================  ==========================  ==================  ===================
Satellites                         Curve                       Distance, seeds     Both seeds together
=================================  ==========================  ==================  ===================
On a cell and row                  Curve of a cell, 36.33      +0.77 and +1.10 dB  +0.97 dB
Uniform in code and Doppler        Placed curve, 36.77         +0.83 and +0.78 dB  +0.81 dB
Uniform in code and Doppler        Curve of a cell, 36.33      +1.27 and +1.22 dB  +1.25 dB
=================================  ==========================  ==================  ===================

The placed curve takes the band-limited correlation of the baseband through
the front with the code frame, and the last row is the distance to the
unshifted ideal curve. A satellite on a cell loses 0.92 dB in all, of which
0.46 dB is the band of the front and 0.41 dB the data and meander of the
trials, so the arithmetic itself reaches Pd 0.9 at +0.91 dB. The readings sit
about 0.13 dB higher on average, because they interpolate linearly between
whole dB-Hz points, and one of the two seeds on a cell reads past the 1 dB of
the requirement (Known issues). The Hann kernel of earlier versions lost
0.05 dB more than the present one in the band of the front.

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

======================  =========================================================================
Target                  Checks
======================  =========================================================================
``capture``             Captures of 8,000, 8,003 and 8,056 samples with random flags on one
                        sample in 16, the last two with heavy write backpressure, and on the
                        large build one more of band 1 while band 0 taps other codes: every
                        byte and flag in memory, the zeroed filling of the last group, 16-beat
                        bursts, ``ACQ_CAP_COUNT``, status and ``IRQ_ACQ_DONE`` (``small`` runs
                        it on the small build too)
``aborts``              Each abort cause 1 to 5 in a running capture (a write stall, an index
                        jump, a generation step, an SLVERR burst, op 3) and cause 3 while
                        waiting: status, draining, one ``IRQ_ACQ_ERROR``, search refused, and a
                        complete capture afterwards
``refusals``            Every refusal rule of both commands and op 3, with its code, plus holes,
                        read-only writes, address alignment and reset values (``small`` runs it
                        on the small build, with the missing band)
``resets``              Core reset in a capture with a register read waiting in the first cycle
                        after it, and core reset in a search: status, quiet ports, search
                        refused, and a new capture that completes
``search_errors``       A read error on ID 3 ends the search aborted with cause 2, and a
                        correlator error after the first slot drains the slot in progress,
                        offers no more slots and ends with cause 1
``search_8``            8 MS/s, 2 ms, slots 0, 5 and 13 through both halves in turn
``search_16``           16.368 MS/s, 1 ms, slots 2 and 3
``search_16_late``      The same with read data 200 to 250 cycles after the address
``search_16_later``     The same with read data 400 to 450 cycles after the address
``search_16_blanked``   The same with pulses of 40 to 400 flagged samples in about 5% of the
                        time (9% in the seed used), whose codes are 0 as the blanker leaves
                        them, and the model taking them as the value 0
``search_40``           40 MS/s, 1 ms, slot 7, first slot number +3
``search_long``         8 MS/s, 11 ms in the whole RAM, slot 1
``search_max``          40 MS/s, 20 ms (800,000 samples) in the whole RAM, slot 12, first slot
                        number 0
``search_fast``         16.368 MS/s, 1 ms, slots 0 and 1 with ``ACQ_RATE`` twice the right value:
                        the search is refused with RATE_MISMATCH. With the check forced off from
                        the testbench, each slot ends halfway through the snapshot, the reads
                        still in flight are dropped, and the next slot starts clean (exact
                        check only)
``search_clipped``      ``search_16`` with ``ACQ_SHIFT`` two steps below the nominal one, so that
                        the tone clips the baseband
``integration``         Front and FFT correlator together: a search of slots 0 and 13 over a 2 ms
                        snapshot ends done with one result record per slot
``budget``              The same for 14 slots at 5 kHz over a 10 ms snapshot at 20 MS/s, which
                        must end within 4,995,000 cycles (15 ms at 333 MHz)
======================  =========================================================================

The search targets capture a tone 3 kHz above the first slot of the mask
with noise, in 4-bit codes, search it, and read every block of every slot
plain and rotated. ``acq_check.py`` recomputes the mixing, resampling and
rotation of this chapter with NumPy, and every sample must match exactly, as
must the count of clipped outputs offered with each slot. It
also requires the tone to peak in bin 3 of every plain block at least 10 dB
above any other bin (the runs give 37 to 44 dB). The testbench checks the
slot order, halves, block counts and ``last``, the latency of 6 cycles from
an idle stream, ``o_bb_last`` and that queued blocks stream without a gap.

The time from one slot offer to the next is the resampling time of a slot.
It was 4,123 to 4,144 cycles for 16,000 samples (``search_8``), against 4,000
at four samples per cycle. For 16,368 samples it was 4,209 cycles with reads
answered after 40 to 120 cycles (``search_16`` and ``search_16_blanked``),
5,404 cycles after 200 to 250 (``search_16_late``) and 9,368 cycles after 400
to 450 (``search_16_later``), where the 128 beats in flight limit the rate and
a group's sample beats wait for its flag beat. A 10 ms snapshot at 20 MS/s
thus takes about 0.15 ms per slot with a fast memory. The full search of the
``budget`` target took 3,062,941 cycles (9.20 ms at 333 MHz) from the search
command to its end (``make -C dv/unit/acq_front budget``).

``refusals`` also checks the rate rule at 8,000 kHz: 0x20000000 and the two
words just outside the 2^29 window are refused with RATE_MISMATCH, and the
highest word inside it is accepted.

Not covered by these tests: snapshots between 2 and 10 ms and between 11 and
20 ms, rates other than the three above, and an ADC reset seen through a real
sample input (the tests step the generation directly). The top-level tests of
the Verification plan run the front inside the whole design.
