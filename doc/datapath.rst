Tracking arithmetic
===================

This chapter pins the arithmetic of the tracking path from the ring to the
correlator dumps and TIC latches. A channel's dumps and latches are a function
of its band's sample stream, its start command and the NCO words in force at
each block, so the reference model reproduces them without looking at any
internal timing. Widths are those of ``jsh_pkg``.

Channel state
-------------

A running channel holds the following state, all of it in its context:

==================  ======  =============================================================
Field               Bits    Meaning
==================  ======  =============================================================
``carr_cycles``     32      Whole carrier cycles
``carr_frac``       32      Carrier phase fraction, units 2^-32 cycle
``code_frac``       32      Chip fraction, units 2^-32 chip
``chip``            9       Chip index, 0 to 510
``epoch``           32      Code epoch count, 0 at the start
``lfsr_p``          9       Ranging code register
``lfsr_n``          9       Noise-arm code register
``carr_word``       32      Carrier word, cycles per sample x 2^32, two's complement
``code_word``       32      Code word, chips per sample x 2^32, unsigned
E, P, L, N, H       28 x 2  Complex accumulators, two's complement, wrapping
==================  ======  =============================================================

The carrier phase is the 64-bit number ``carr_cycles`` x 2^32 + ``carr_frac``.
The code phase within the epoch is ``chip`` + ``code_frac`` x 2^-32.

At the start sample the carrier phase is 0 x 2^32 + ``CMD_CARR_FRAC``, the chip
index and fraction are the staged ones, the epoch count is 0, the accumulators
are 0 and both registers hold their state for the staged chip index (below).

Code generators
---------------

Both registers are 9 bits, with bit k holding stage k + 1, and both hold all
ones at chip 0. One step of each is a shift towards the higher stage:

* ranging code (1 + x^5 + x^9): ``lfsr_p <= {lfsr_p[7:0], lfsr_p[4] ^ lfsr_p[8]}``
* noise arm (1 + x^4 + x^9): ``lfsr_n <= {lfsr_n[7:0], lfsr_n[3] ^ lfsr_n[8]}``

The ranging chip at the current chip index is ``lfsr_p[6]`` (stage 7), the
previous chip is ``lfsr_p[7]`` and the next chip is ``lfsr_p[5]``, so one
register gives the three-chip window. The noise chip is ``lfsr_n[8]``. A chip
bit b has the value +1 for b = 0 and -1 for b = 1. Both sequences have period
511, so the registers return to all ones exactly when the chip index wraps to
0. The state for a start at chip index k is the state after k steps from all
ones, which the scheduler reads from a constant table.

Carrier wipe-off
----------------

The table index is ``carr_frac[31:26]``. For index k the table gives

  COS[k] = round(31 x cos(2 pi (k + 0.5) / 64)),
  SIN[k] = round(31 x sin(2 pi (k + 0.5) / 64)),

rounded half away from zero, as 6-bit two's complement numbers. With sample
values vi and vq (the canonical odd values of the input chapter) the wiped
sample is

  wi = vi x COS + vq x SIN,
  wq = vq x COS - vi x SIN,

which is the sample times exp(-j 2 pi phase). Its components are at most 930
in magnitude.

One sample
----------

For every sample n of a running channel, in order:

1. Form wi and wq from the carrier phase before this sample. For a sample
   that the pulse blanker flagged, wi = wq = 0.
2. Early chip: the next chip if ``code_frac`` + h >= 2^32, else the current
   chip, where h = half spacing x 2^16. Late chip: the previous chip if
   ``code_frac`` < h, else the current chip. Prompt: the current chip.
   Noise: the noise chip.
3. Add chip x (wi, wq) to each of E, P, L and N.
4. Advance the carrier phase by the sign-extended ``carr_word`` (64-bit add).
5. Add ``code_word`` to ``code_frac``. On a carry the chip index steps by one
   and both registers step once. Past 510 the chip index wraps to 0 and the
   epoch count increments.
6. If the chip index stepped to 256, copy P into H.
7. Count the sample, and count it as flagged if it is, in the first half
   when H is still to be taken (the chip index was below 256 before step 5),
   and in the second half otherwise.
8. If the chip index wrapped to 0, emit a dump event with E, P, L, N and H,
   the four counts, sample n + 1 and the new epoch count, then clear all five
   accumulators and the counts.

A code word below 2^32 steps the chip at most once a sample, which every rate
of the specification meets (at least 15.6 samples per chip). H is the prompt
sum from the start of the epoch up to the chip 256 boundary. It is 0 in a
dump whose epoch began after that boundary, which happens only for the first
epoch of a run.

TIC latch
---------

When the TIC sample s of the channel's band lies in a block the channel runs,
the lane emits a latch event with the carrier phase, chip index, chip
fraction, epoch count and words as they stand before sample s is processed,
and with the TIC number. If a dump is emitted with sample s, the dump event
comes first.

Words and updates
-----------------

The NCO bank forms a channel's words from a Doppler word D and a code
correction C (both signed 32-bit) and the slot of the channel:

  carr_word = slot carrier word + D (modulo 2^32)

  code_word = ``NCO_CHIP_RATE`` + ((D x ``NCO_RATIO[slot]``) >>> 40) + C (modulo 2^32)

where D is signed, the ratio is unsigned, the product is exact (64 bits
signed) and ``>>>`` is an arithmetic shift, which rounds towards minus
infinity. The slot carrier word is ``NCO_BASE`` + (``NCO_FIRST_SLOT`` + slot
index) x ``NCO_SPACING`` modulo 2^32.

Words change only at block boundaries. An update with apply block A takes
effect at sample 256 x A, so carrier and code phases stay continuous and the
samples before A use the old words. For a closed-loop channel, every dump
produces one update from the loop processor with apply block A = (dump sample
>> 8) + 1 + ``UPDATE_DELAY``, and the channel never runs block A before that
update has arrived. An update with its stop bit set stops the channel at
block A with reason LOST instead. Open-loop and calibration channels take only
host or sequencer updates.

Lag guard and overrun
---------------------

A channel whose next block is below W - 14 is stopped with OVERRUN at once,
and its stop event carries sample 256 x next block. A lane that finds during a
block that the writer could have overwritten a word it has still to read
abandons the block, which is not counted as run, and the channel is stopped in
the same way. Neither happens at a load that the admission rule allows.
