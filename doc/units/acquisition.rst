Acquisition
===========

The acquisition front (``jsh_acq_front``) captures a snapshot of 1 to 20 ms of
one band's formatted samples into system memory, then reads it back slot by
slot, mixes each slot to baseband and resamples it to 1,024 samples per ms.
The FFT correlator (``jsh_fft_corr``) searches each slot over code phase and
Doppler and writes the four strongest peaks per slot to a result table in
system memory.

Neither unit is built yet. This chapter fixes the rules for a snapshot that
lost samples and for the merge of peaks, which their design and tests must
meet. Register offsets in the acquisition window are assigned when the units
are built.

Capture
-------

A capture starts at a given band sample index and writes consecutive samples
as 8-bit values in 16-beat bursts on AXI ID 0. Between the sample stream and
the AXI master sits a capture buffer of 512 words of 64 bits (4,096 samples).
It absorbs a write stall (no ``AWREADY`` or ``WREADY``) of up to 102 us at
40 MS/s and 204 us at 20 MS/s. A longer stall loses samples.

A snapshot is complete only when every sample from the first to the last was
written without a gap. The capture is aborted, with its cause in
``ACQ_STATUS`` and ``IRQ_ACQ_ERROR`` raised, when any of these happens between
its first and last sample:

* the capture buffer is full when a sample arrives,
* the band's input FIFO drops samples (the sample index jumps),
* the band's time-base generation changes, which covers an ADC reset,
* a write response on ID 0 is not OKAY.

After an abort the unit finishes the bursts whose addresses were already
accepted, as AXI requires, and issues no new ones. A capture that has not
started yet when its start sample is already written is refused with
START_LATE.

Search
------

A search of a snapshot that is not complete (aborted, still running or never
captured since reset) is refused with BAD_ARG, and ``REFUSAL`` records it. The
search reads the snapshot back on AXI ID 3 and processes the slots of its slot
mask one at a time.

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
sign, four 16 x 16 products, sum and rounding. The octant table of C and S for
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

Status
------

``ACQ_STATUS`` holds these fields:

==================  ==========================================================
Field               Meaning
==================  ==========================================================
capture state       0 idle, 1 running, 2 complete, 3 aborted
abort cause         1 buffer full, 2 samples dropped, 3 time base changed,
                    4 write error
search state        0 idle, 1 running, 2 done, 3 aborted
==================  ==========================================================
