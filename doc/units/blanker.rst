Pulse blanker
=============

Each band has a pulse blanker (``jsh_blanker``) inside its sample input,
between the format stage and the CW notch cascade. L2 shares its band with
aeronautical radars, and a pulse strong enough to saturate the front end
carries no usable signal. The blanker finds such pulses against the mean
power of the band, marks their samples with a blank flag, and every unit
behind it treats a flagged sample as zero. A flagged sample keeps its place
and its sample index, so the time base, blocks, epochs and TICs never move.

The rules below are bit-exact, and the reference model contains the blanker,
so every dump and record of a band with its blanker in use still matches the
model.

Detector
--------

For each sample the blanker forms the power ``p = vI^2 + vQ^2`` of the
canonical values (v = 2c + 1, so p lies between 2 and 450) and keeps the sum
S of p over the last 2^L samples (L from 2 to 5). It compares S with R / 16
times a slow mean m of the per-sample power, scaled to the window:

.. math::

   d = \left( 16 \cdot S \cdot 2^{22} > R \cdot m \cdot 2^{L} \right)

m is unsigned with 22 fractional bits (units of v^2), so the comparison is
exact in integers of at most 45 bits. R is 8 bits (0 to 255, units 1/16), so
R = 48 blanks a window whose mean power is more than 3 times m. d is the
detector state of the sample, judged with m before that sample's own update.

The mean follows the power through an exponential average with a time
constant of 2^A samples (A from 4 to 16):

.. math::

   m \leftarrow m + \left( (p \cdot 2^{22} - m) \ggg A \right)

taken modulo 2^32, where the shift is arithmetic on the 33-bit signed
difference and rounds towards minus infinity. The update is skipped for a
sample whose detector is set while the blanker is not released (Maximum
length), so a pulse never raises its own threshold. While the detector is
clear, or while the blanker is released, every sample updates the mean, so a
step in the input level or a new steady tone pulls the threshold up until the
detector falls. The mean is kept across input breaks and commits. After a
core reset it is loaded from the staged ``BLANK_MEAN`` by the band's first
commit, and never from the register again. Until that first commit m is 8.0,
the reset value of ``BLANK_MEAN``.

The threshold must sit above what noise alone reaches and below a saturated
pulse. At 4 bits with noise of 3 (v units) per component the mean is about
18 and a saturated sample gives up to 450. A window of 16 samples of noise
alone passes 2.5 times its mean with a chance of about 5e-6, which blanks
about 1e-4 of the samples at the default pre- and post-blank, and 3 times its
mean with a chance below 1e-8, which is why the reset value of R is 48. At 2
bits with noise of 1 per component the mean is about 2.7 and a saturated
sample has p = 18, so a pulse still passes 6 times the mean. An input set far
above the usual level leaves less room: at 2 bits a mean above 6 puts every
pulse below R = 48.

Blank flags
-----------

Blanking starts P samples (0 to 31) before a sample whose detector is set and
ends Q samples (0 to 1,023) after it. Within one segment of the stream
(Segments, below), the would-be flag of sample n is

.. math::

   g[n] = \bigvee_{k = n - Q}^{n + P} d[k]

over the samples k of the same segment. Runs of close pulses therefore merge
into one run of would-be flags. A leading edge is covered when P is at least
2^L - 1, because the window can need up to 2^L samples of the pulse before the
detector rises.

Every sample passes a delay line of exactly 32 samples, which moves one place
per sample and carries the sample's codes, index, calibration bypass and
would-be flag. Pre-blanking sets the flags of entries still in the line, and
a sample leaves the line when the 32nd sample after it enters. The delay
does not depend on the settings, so enabling or disabling the blanker never
moves a sample in time. The delay line is part of the pipeline that the ring
reservation counts (Sample input, Ring), and it moves only when a sample
enters, so a stopped FIFO also stops it. Note that the last 32 samples of a
stream that stops therefore wait in the line until the stream goes on, and
the notch, the ring and the tap see a band's samples only up to 32 below its
sample index.

Maximum length
--------------

A continuous interferer or a wrong threshold must not blank a band for good.
When a run of would-be flags lasts longer than the maximum length X
(``BLANK_MAXLEN``, 1 to 65,535 samples), the blanker releases: the first X
samples of the run are flagged, and from the sample after them the flags are
dropped until the run ends (the first sample with g = 0, or a segment start).
The run is counted over would-be flags, so runs of close pulses that merge
count as one run. While released the continuous-interference bit of
``BLANK_STATUS`` is set, and ``IRQ_BLANK_Bb`` is raised when it sets. The
flag that leaves the blanker is f = g AND NOT released.

Segments
--------

An input break (an overrun or an ADC reset, as the sample input defines it)
and a commit each start a new segment at their sample. Detections never
blank across a segment start, in either direction. The first sample of a
segment clears the window (S and its history) and the post-blank count, and
starts a new run at the output, so blanking ends at the first sample after a
break. Samples ahead of it in the delay line keep the flags of their own
segment and pass as usual.

Order of the steps
------------------

The blanker takes every sample that leaves the format stage, in index order,
at most one every four core cycles. For sample n:

1. If a commit of the band is pending and n is at or above ``NOTCH_AT``, the
   commit takes effect (the blanker's settings load, and after a core reset
   the first commit also loads m). Sample n starts a segment.
2. If n is the first sample after an input break, it starts a segment.
3. At a segment start the window sum, the window history and the post-blank
   count are set to 0, and the previous detector state is taken as clear.
4. If n lies in the band's calibration interval, or the blanker is disabled,
   d[n] = 0 and g[n] = 0, and no state of steps 5 and 6 changes.
5. Otherwise p[n] enters the window. The window holds the powers of the
   last 2^L samples of the segment that reached this step (0 for places not
   yet filled), and S is their sum. d[n] is judged with that S. The mean is
   updated unless d[n] is set and the blanker is not released (as it stands
   after the previous sample's step 7).
6. If d[n] is set, g[n] = 1. Of the P samples just before n in the delay
   line, those of the same segment and outside the calibration interval get
   g = 1, and the post-blank count is set to Q. A detector that rises (clear for the
   previous sample of the segment) counts one pulse in ``BLANK_PULSES``.
   Otherwise g[n] is 1 when the post-blank count is above 0, which then
   counts down by one.
7. Sample n enters the delay line, and sample n - 32 leaves it. If that
   sample starts a segment, the run and the release are cleared. If it lies
   in the calibration interval, it leaves with f = 0 and the run and release
   stay as they are. Otherwise, with g = 0 the run and the release clear and
   f = 0. With g = 1 and a run shorter than X, the run grows by one and
   f = 1. With g = 1 and a run of X or more (X may have been lowered by a
   commit), the blanker releases and f = 0.
8. A sample that leaves with f = 1 counts in ``BLANK_COUNT`` and leaves with
   the blank flag and both codes 0 (v = +1). Its index and marker are kept.

Step 7 uses the maximum length in force at sample n, which is the setting of
the sample that enters, not of the sample that leaves. The samples in the
window and the delay line are those that entered the blanker, so a sample
dropped by the FIFO is never part of either.

Settings and commit
-------------------

The blanker's settings (``BLANK_CTRL``, ``BLANK_POST``, ``BLANK_MAXLEN``
and ``BLANK_MEAN``) are staging registers in the band's input window. They
are committed by the band's ``NOTCH_COMMIT`` together with the notch
settings, at the same ``NOTCH_AT`` sample and with the same COMMIT_LATE and
BUSY refusals (CW notch, Commit). A commit is also refused with
CONFIG_REJECTED when the staged enable is set while the band's input width is
1 bit. The checks are made in the order BUSY, COMMIT_LATE, CONFIG_REJECTED.
At 1 bit every sample has the same power, so the detector would mean nothing.
For the same reason a write of ``IN_CTRL`` with width 1 bit is refused with
CONFIG_REJECTED while the staged enable is set, while a pending commit
carries an enable, or while the blanker is enabled. Either order is therefore
refused, whichever of the two writes comes second.

==============  ======================================  =====
Setting         Meaning                                 Reset
==============  ======================================  =====
enable          Blanker on                              0
L               Window of 2^L samples, 2 to 5           4
P               Pre-blank samples, 0 to 31              15
A               Mean time constant 2^A samples, 4 to    16
                16
R               Threshold ratio, units 1/16             48
Q               Post-blank samples, 0 to 1,023          32
X               Maximum run length, 1 to 65,535         4,096
m0              Mean loaded by the first commit         8.0
==============  ======================================  =====

A value written below its range is stored as the lowest value of the range,
and above it as the highest, and the register reads back what is stored.

Calibration bypass
------------------

The calibration test signal must pass untouched, so the blanker passes every
sample of the band's calibration interval [S0, E) unflagged, and none of its
state changes for such a sample (CW notch, Calibration bypass, for the
interval). The blanker judges a sample against the interval at least four
core cycles after its format stage, so the interval that covers it is known.

Counters and status
-------------------

``BLANK_COUNT`` counts samples that left with f = 1 and ``BLANK_PULSES``
counts detector rises, both modulo 2^32, so software takes differences. The
TIC record of a band carries the number of flagged samples whose index lies
between the previous TIC sample of that band and this one (Interface
specification, Records), counted from the core reset for the first TIC. The
measurement unit counts the flags of the samples that the band's tap delivers
(the tap follows the cascade, so it sees every sample that leaves the
blanker) and takes the count at the first tapped sample at or above each TIC
sample, before that sample is counted. When the tap has passed the base of a
sequence already at the enable, the count of TIC 0 comes from a history of
the tapped flags instead (Measurement unit, TIC sequence). It steps through
the TICs in order, one a core cycle, so an overrun that drops the samples of
several TICs gives the first of them the count and the others 0, which is
what the rule gives. Only an overrun that drops five or more TIC samples at
once at 40 MS/s can let the next tapped sample arrive before the last of them
is taken, and that sample's flag then counts for the last of them instead of
the TIC after it.
The TIC record waits until its count is taken. This is at least 32 samples
after the band's sample index passes the TIC sample, because the tap trails
the index by the delay line, except for a TIC 0 taken from the history, which
is counted once its restart takes effect at the tap, at the earliest four
cycles after the write.

Downstream of the blanker
-------------------------

The flag travels with the sample through the rest of the band's path:

==========================  ====================================================================
Unit                        Treatment of a flagged sample
==========================  ====================================================================
CW notch section            Takes the sample as its prediction a xp of the input (CW notch,
                            Flagged samples), adds nothing to its gradient or detection window,
                            and passes the flag on. The cascade outputs codes 0 and does not
                            count the sample as saturated
AGC                         Not counted. The AGC sits at the blanker's output and counts only
                            unflagged samples
Ring                        Stored with its flag, one bit per sample beside each word
Correlator lane             Wipe-off product forced to zero in E, P, L, N and H. Counted per
                            half-epoch in the dump event (Correlator lane)
Loop processor              A dump with a blanked share over one half, or with a wholly
                            blanked half-epoch, is coasted (Loop processor, Coasting)
Acquisition capture         The snapshot carries one flag beat after every eight sample beats
Acquisition readback        The sample's value is taken as 0 before mixing
==========================  ====================================================================

Structure
---------

The blanker is ``jsh_blanker``, placed in the band's sample input between the
four-cycle wait after the format stage and the CW notch cascade. Its staging
registers, the clamps and the 1-bit refusals are in ``jsh_sample_in_regs``.
The notch cascade judges ``NOTCH_COMMIT`` and hands the accepted commit and
``NOTCH_AT`` to the blanker, which keeps a pending copy of its own. The
cascade takes its copy at the same sample but later in time, so BUSY, judged
against the cascade's pending commit, covers the blanker's as well.

The steps of a sample run in the five cycles after it enters, and the next
sample may enter four cycles after it. The sample that it pushes out of the
delay line appears on the output in cycle 5. The arithmetic is spread over
the slot so that every stage holds at most one 16 x 16 multiply or two 32-bit
adds:

=====  ===================================================================
Cycle  Work
=====  ===================================================================
0      Entry: due commit, calibration interval, segment start, power p
1      Window sum and history. R times each byte of m. p 2^22 - m
2      R x m from the byte products. (p 2^22 - m) >>> A
3      d = S > (R x m) >> (26 - L). Candidate mean m + ((p 2^22 - m) >>> A)
4      Mean update, post-blank count, pre-blank marks, delay line shift,
       run and release of the sample that leaves
5      Output register: the sample pushed out, with codes 0 when flagged
=====  ===================================================================

The compare in cycle 3 is exact, because 16 S 2^22 has no bits below 2^26.
R is 8 bits wide, like a byte of m, so the products of bytes 0 and 2 do not
overlap, nor do those of bytes 1 and 3, and a single add in cycle 2 joins
the two pairs.
The shift of the mean step and its add are a cycle apart, since the two
together missed the clock. Neither m nor A can change between cycle 1 and
cycle 4, so the candidate is the same as in a single stage.
A commit of the next sample lands on the same clock edge as the mean update
of cycle 4 and wins, as step 1 of that sample follows step 5 of this one.

The delay line is 32 entries of flops. Each entry holds the codes, index, gap
and break bits, the segment start, the calibration bypass and the would-be
flag. A count of the entries of the current segment (saturating at 31)
limits the pre-blank marks to the segment, so no chain across the line is
needed. The sample input counts the samples between its FIFO and the line
and reserves ring queue entries for the samples that each pop pushes out of
the line (Sample input, Data path).

The sample input carries these ports for the blanker:

=================  =====  ==================================================
Port               Dir    Meaning
=================  =====  ==================================================
``o_rd_flags``     out    Flags of the word on ``o_rd_data``, bit j for
                          sample j, valid with ``o_rd_data_valid``
``o_tap_flag``     out    Blank flag of the sample on ``o_tap_sample``
``o_blank_irq``    out    One-cycle pulse when the blanker releases
=================  =====  ==================================================

Figures
-------

================================================  =======================================
Figure                                            Target
================================================  =======================================
Samples blanked on noise alone, default           At most 1e-4 at 2, 3 and 4 bits
settings
C/N0 loss of 40 dB-Hz channels under a            Within 0.5 dB of 10 log10(1 / (1 - b)),
saturating pulse train (2 to 20 us, duty up to    b the blanked fraction from the counters,
10%, 30 dB over the noise), averaged over all     averaged over channels and seeds
channels of several seeds
Leading edges covered                             Every pulse edge with P >= 2^L - 1
Pd at 39 dB-Hz with a 5% duty train through the   At least 0.9
snapshot's flags, FFT correlator testbench
================================================  =======================================

One 20 ms run resolves a C/N0 loss only to about 1 dB, which is why the loss
is judged as a mean over channels and seeds.
