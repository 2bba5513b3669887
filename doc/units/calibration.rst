Bias calibration
================

The calibration unit measures, for every slot of a band, the code delay and
carrier phase that the analog front end adds, and writes them into the band's
bias tables. A generator per band (``jsh_cal_gen``, on the ADC clock) drives
``o_dac_i`` and ``o_dac_q`` with a test signal at every slot at once, and the
DAC output is looped back into the band's ADC. A sequencer (``jsh_cal_seq``,
on the core clock) tracks the looped-back signals on reserved channels in open
loop and solves each slot's offsets from their correlator sums.

The unit is not built yet. This chapter fixes the rules that its design and
tests must meet. Register offsets in the calibration window are assigned when
it is built.

Test signal
-----------

The generator outputs the sum over the 14 slot indices i of the ranging code
times the slot's carrier times a sign s(i, e) that is constant over one
generator epoch e (one code period, counted from 0 at the first output
sample). The start phases of the slot carriers follow a low-crest-factor
(Newman) table to limit clipping in a coarse ADC.

The signs come from the 16 x 16 Sylvester Hadamard matrix
H(r, k) = (-1)^popcount(r AND k). Slot index i with slot number n uses row
i + 1:

  s(i, e) = H(i + 1, (e - 1) mod 16) x (-1)^(n x e)

Over any 16 consecutive epochs starting at e = 1 + 16m the rows are
orthogonal. The factor (-1)^(n x e) cancels the half carrier cycle per epoch
between slots an odd number apart (562.5 cycles on L1 and 437.5 cycles on L2),
so every pairwise cross term sums to exactly zero over the window.

Markers
-------

The generator sets the marker bit of the ADC sample taken on the same clock
edge as its first output sample, and again for its last output sample. The
core turns them into the band sample indices S0 and S1. Both markers travel
through the input FIFO with their samples, so S0 and S1 never depend on
synchronizer timing. ``CAL_LATENCY`` (samples) is the loopback delay from the
DAC to the ADC, and the test signal is present in the band's samples from
S0 + ``CAL_LATENCY`` to S1 + ``CAL_LATENCY``.

If the FIFO drops the sample that carries a marker, the run is aborted as for
an ADC reset.

Sequence
--------

A run of one band takes these steps:

1. Check that every reserved channel is idle and that starting all of them
   passes the admission rule of the interface specification. Otherwise the run
   is refused and the generator stays off.
2. Enable the generator.
3. When S0 is known, start the reserved channels in calibration mode at block
   (S0 >> 8) + 2, with the code and carrier phase of the generator at that
   sample shifted by ``CAL_LATENCY``.
4. Sum the dumps of generator epochs 1 to 16 (the calibration window), after
   removing s(i, e) from each dump.
5. Solve each slot's code offset and carrier phase.
6. Commit both bias tables with a TIC number by the commit rule of the
   interface specification, once every slot of the band is solved.
7. Stop the reserved channels and then the generator.

A run needs at most 17 ms of signal after S0 plus ``CAL_LATENCY``, so a
top-level test of 20 ms holds one complete run. We use 16 epochs rather than
20 because a 20-epoch window aligned to generator epochs does not fit in 20 ms
of signal once the channels start after S0. The thermal noise of the code estimate rises from about 0.25 ns to 0.28 ns rms at
80 dB-Hz and 0.1 chip spacing.

The run is aborted with ``IRQ_CAL_ABORT``, the generator off and the tables
unchanged when a reserved channel stops for any reason other than step 7,
when the band's ADC is reset, when a marker is lost, or when the tables are not
committed within 25 ms of S0 (for a batch, of the batch's start).

The small build has too little lane capacity for 14 channels above 21.4 MS/s.
It then calibrates the slots in batches of as many channels as admission
allows, and commits only after the last batch. At 40 MS/s this takes two runs
of the window, about 35 ms of signal.

Code offset solve
-----------------

With E and L the in-phase early and late sums of the window, the ratio is
r = (E - L) / (E + L), and the code offset in chips is

  tau = c1 x r + c3 x r^3

where c1 and c3 are the band's ``CAL_CURVE_C1`` and ``CAL_CURVE_C3``. A
positive tau means the looped-back code arrives later than the replica. For
an ideal correlation triangle c1 = -(2 - d) / 2 and c3 = 0, where d is the
spacing in chips. The front end passes at most +-fs/2, which rounds the
triangle, and then the ideal coefficients are wrong by too much. For example,
at 20 MS/s and 0.1 chip the early-minus-late slope is 0.90 of the ideal one,
and a 20 ns delay solves to 18.6 ns.

Software fits c1 and c3 for the band's sample rate, spacing and front-end
response over delays of -25 to +25 ns. For an ideal low-pass front end at
+-fs/2 the fit gives c1 = -1.048 and c3 = 256 at 20 MS/s and 0.1 chip, and its
error is at most 0.08 ns from 8 to 40 MS/s at 0.1 chip and 0.17 ns at 40 MS/s
and 0.05 chip.

The carrier phase of a slot is atan2 of the window's prompt sum.

Budget
------

==============================  ===============================
Item                            Code offset error
==============================  ===============================
Thermal noise, 80 dB-Hz         0.28 ns rms
Discriminator curve fit         0.02 ns (20 MS/s, 0.1 chip)
Requirement                     1 ns on every slot
==============================  ===============================

Third-order products of the slots in a 1- or 2-bit ADC are not cancelled by
the signs and are measured by the calibration test at each ADC width.

Tracking channels during a run
------------------------------

A tracking channel of the band coasts through every dump whose integration
overlaps the calibration interval. The unit hands the loop processor the
interval [S0, S1 + ``CAL_LATENCY`` + 1), with its end counted as infinite
while S1 is not yet known, and the loop processor coasts a dump with sample e
whose epoch began at sample b when e > S0 and b is below the interval's end
(Loop processor, Coasting in calibration). For example, at 20 MS/s a dump 0.1 ms
after the generator stops has b about 0.9 ms before S1 and is coasted.

The input unit publishes S1 before the block that contains it is complete, so
no lane can emit a dump that needs S1 before S1 is known. A coasted dump gets
the unchanged loop update, is skipped by the lock detectors, the C/N0
estimator and the symbol histogram, and its records carry the coasted flag.

Registers
---------

==================  ====  ========================================================
Name                Acc   Meaning
==================  ====  ========================================================
``CAL_CURVE_C1``    RW    c1 per band, signed 32 bits, units 2^-16 chip
``CAL_CURVE_C3``    RW    c3 per band, signed 32 bits, units 2^-16 chip
``CAL_LATENCY``     RW    Loopback delay per band, samples
``CAL_S0``          RO    S0 of the band's last run, 48 bits
``CAL_S1``          RO    S1 of the band's last run, 48 bits
==================  ====  ========================================================

The curve registers and ``CAL_LATENCY`` are write-locked while a run of the
band is in progress.
