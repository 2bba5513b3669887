Loop processor
==============

The loop processor closes the carrier and code loops of every tracking
channel. It takes each event from the event FIFO, keeps the channel's loop
state in a RAM, sums dumps into coherent windows and, when a window ends, runs
the discriminators, the loop filters, the lock detectors and the C/N0
estimator. Every dump of a closed-loop channel yields exactly one NCO update,
changed or not, and every event is forwarded down the chain with the loop
annotation filled in. The arithmetic below is bit-exact, so the reference model
can reproduce every update and annotation from the events alone.

The unit is one sequencer (``jsh_loop_proc``) with the channel state RAM, a
shared CORDIC and a shared multiplier. The window calculation sits in
``jsh_loop_calc``, which holds the step modules below and the two shared units.
The shared units sit in ``jsh_loop_units``, which passes on the one request of
each cycle and keeps the CORDIC results by tag. The pending symbol-sync switches and the calibration
intervals are held in flops by ``jsh_loop_window``, which tells the sequencer
whether the event in hand closes, drops or coasts its window. The sequencer
itself judges a dump's blanked share from its counts while it reads the
channel state, and keeps the blanked state of the channel's last
dump in the state RAM beside the window sums. The window steps
live in three modules that run on the sequencer's step counter:
``jsh_loop_filter`` (discriminators, loop filters, phase and frequency lock),
``jsh_loop_cn0`` (C/N0, code lock and LOST) and ``jsh_loop_cal`` (calibration
sums and solve). A closing tracking window takes 84 steps and a calibration
solve 96, so an event stays inside its 128-cycle budget.

Notation
--------

All numbers are two's complement integers unless called unsigned. ``a >>> s``
is an arithmetic right shift (rounds towards minus infinity), ``wrap_n(a)``
keeps the low n bits as a signed n-bit number, and ``bitlen(x)`` of an
unsigned x is the position of its leading one plus one (``bitlen(0) = 0``).
Angles are in units of 2^-16 cycle and wrap at 16 bits. Frequencies are in
NCO word units (cycles per sample x 2^32 for the carrier, chips per sample x
2^32 for the code), and the filter accumulators hold them in *fine units* of
2^-16 word.

Per-channel flow
----------------

Events of a channel are handled in order, one at a time. An event whose
generation differs from the channel's current one, or any event other than a
start for a channel that is not running, is dropped. It is neither forwarded
nor answered by an update.

============  ===============================================================================
Event         Action
============  ===============================================================================
Start         Initialise the loop state (below), forward
Dump          Sum, close the window if due, update the loop, forward, emit one update (closed loop)
Latch         Forward with the current annotation
Stop          Forward with the current annotation, then free the channel
============  ===============================================================================

A start initialises the loop state as follows:

* mode, profile, band and slot are taken from the event,
* the state is pull-in (calibration for a ``MODE_CAL`` channel) and every lock
  is 0,
* the coherent length is 1 and symbol sync is off,
* the sums and the window count are 0 and the previous-window angle is invalid,
* ``F = D0 x 2^16``, ``R = 0``, ``Ci = C0 x 2^16``, ``D = D0`` and ``C = C0``,
  where D0 and C0 are the ``doppler`` and ``code_corr`` fields of the start
  payload (``start_payload_t``),
* the phase metric is ``pm = 2^17``, the loss count 0, the frequency metric
  ``fm = 2^19 - 1`` and both spread metrics ``2^17``,
* C/N0 is 0 and not yet valid, and the C/N0 period and the LOST count are
  cleared.

The previous sample is set to the start sample, and the calibration window w
to ``i_cal_epoch0`` of the event's band.

Channels in ``MODE_CAL`` are forwarded with state 3 (calibration), get no
update and follow the section on calibration mode instead of the tracking
steps. Open-loop channels run everything below except that they emit no update
and never go LOST.

Coherent windows
----------------

Each dump adds its E, P, L and N into the window sums (32 bits each, which
never overflow for 10 dumps of 28 bits) and counts one dump. The window closes
at the dump where the count reaches the coherent length, or at the dump named
by a pending symbol-sync switch, whichever comes first. ``Nw`` below is the
number of dumps in the closing window (1 to 10). The dump's own H and
S = P - H are used only before symbol sync, when every window is one dump.

Symbol sync reaches the unit as ``sym_switch_t`` on ``i_sym_valid``/``i_sym``
(always accepted). It names a channel, its generation, a switch epoch Es, the
new coherent length (1 to 10 ms, with 0 or more than 10 taken as 1) and a sync
flag. A new switch replaces a pending one. At the dump whose ``epoch`` field
equals Es and whose generation matches, the window closes after that dump is
added, and from the next dump on the coherent length and the sync flag are the
switch's. A pending switch whose Es lies behind the epoch k of a dump, that is
when ``(Es - k) mod 2^32`` is 2^31 or more, is dropped unused, so the meander
unit must name an epoch at least two above the last dump it has seen. Taken
modulo 2^32, a switch epoch past the wrap of the epoch count is kept. With Es
on a symbol edge and a length of 1, 2, 5 or 10 ms every later window stays
inside one symbol.

A closed-loop channel takes longer windows only in PLL. When a switch with the
sync flag set is due at a dump and, before that dump, the channel is not in PLL
or its loss count u is not 0, the switch waits one symbol: it stays pending
with ``Es + 10`` (modulo 2^32) and the dump is handled as if no switch were
pending. Switches of open-loop channels and switches without the sync flag take
effect at Es. When a closed-loop channel in sync leaves PLL at a window that
closes at the dump with epoch k, its windows are 1 ms from the next dump on and
sync is off. Unless another switch of its generation is still pending after
that dump, a switch with the sync flag, ``Es = k + 10`` and the coherent length
it would otherwise have kept becomes pending, and it then waits for PLL like
any other. A switch that reaches the unit while that dump is handled takes
precedence over both changes.

We hold the long windows back because after sync the FLL takes the window form,
which aliases beyond a quarter cycle per window (plus or minus 25 Hz at 10 ms),
and the two-quadrant PLL has a stable point at every half cycle per window
(50 Hz at 10 ms). Neither can then see a channel that is 25 or 50 Hz off. A
channel that entered PLL with a residual frequency error soon slips, and its
loss count seldom reads 0, so the condition on the count holds most such
channels at 1 ms until the count has cleared them. It cannot hold back one
whose count still reads 0 at the first symbol end in PLL (Closed-loop
results).
Since Es moves by whole symbols and k closes a window, every later window
still stays inside one symbol.

Coasting for blanking
~~~~~~~~~~~~~~~~~~~~~

A dump that the pulse blanker has emptied would reach atan2(0, 0), a 0/0 DLL
ratio and the logarithm of zero. With the dump event's counts (n1, b1 for the
first half and n2, b2 for the second, Interface specification, Events) a dump
of a tracking channel is *coasted for blanking* when

* 2 (b1 + b2) > n1 + n2, so more than half of its samples were flagged, or
* n1 > 0 and b1 = n1, or n2 > 0 and b2 = n2, so a half-epoch was wholly
  flagged.

Such a dump is coasted exactly as a dump in the calibration interval (below):
it is summed and counted, its window is marked coasted, and the annotations
``coasted`` and ``blanked`` are set on it. A latch event carries ``blanked``
when the channel's last dump before it was coasted for blanking, and the
measurement unit copies it into flag 2 of the record. Calibration channels
are never coasted for blanking, because the blanker passes the calibration
interval. Dumps with a smaller blanked share are processed as usual. The
blanked samples lower the prompt and the noise arm alike, so the C/N0
estimate of such dumps falls by about 10 log10(1 / (1 - b)) for a blanked
share b.

Coasting in calibration
~~~~~~~~~~~~~~~~~~~~~~~

For each band the unit keeps the latest two calibration intervals [S0, E)
that the sequencer has handed over (Bias calibration, Tracking channels during
a run). The latest one follows ``i_cal_start`` and ``i_cal_end`` from the first
rise of ``i_cal_active`` on, so it also takes an end that the sequencer sets
as the run ends. Each later rise of ``i_cal_active`` brings a new S0 and makes
the latest interval the older one. A dump of a tracking channel is judged
against the latest interval whose S0 lies below the dump's sample, and it is
*coasted* when ``prev < E`` of that interval, where prev is the sample of the
channel's previous dump (or its start). A dump with no interval below its
sample is not coasted. For example, with an older interval [731, 6,582) and a
new S0 of 15,000, a dump at sample 6,553 whose epoch began at 6,400 is
coasted, and a dump at 14,900 whose epoch began at 6,600 is not.

Two intervals are enough because a lane runs a block at most 16 blocks behind
the writer, and the sequencer puts the S0 of a new run at least twice that far
past the end of the last interval (Bias calibration, Tracking channels during
a run). A dump that needs the older interval lies below the latest S0, and it
has been taken before a third S0 can arrive.

A coasted dump is still summed and counted, but its window is marked
coasted. A coasted window changes nothing when it closes: no discriminator,
filter, detector, C/N0 or state step, the previous-window angle becomes
invalid, and the update repeats D and C. The annotation ``coasted`` is set on
the coasted dump itself.

The smoke test of ``loop`` drives the interval ports as the sequencer does and
checks the annotation of every dump around three intervals of a band: dumps of
an interval that are taken after the next S0, a dump between two intervals, a
run that ends without S1 and, on the large build, an interval of the other band.

CORDIC
------

One pipelined CORDIC with 16 iterations serves every angle, magnitude and
ratio. Its x and y paths are 38 bits wide. Each iteration takes two cycles,
the low 19 bits of its adds in the first and the high 19 in the second,
because a 38-bit ripple add after the fan-out of the sign of y left under
150 ps of slack at 333 MHz. A result is usable 36 cycles after its operands
are issued.

Circular vectoring of a vector (x, y), each 32 bits:

1. ``x = 4x``, ``y = 4y``, ``z = 0`` (z is 20 bits, units 2^-20 cycle).
2. If x < 0: ``x = -x``, ``y = -y``, ``z = 2^19``.
3. For i = 0 to 15: if y >= 0, then ``x' = x + (y >>> i)``,
   ``y' = y - (x >>> i)``, ``z' = z + A[i]``, otherwise
   ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``z' = z - A[i]``. z wraps
   at 20 bits.
4. Angle ``theta = wrap_16((z + 8) >>> 4)``, magnitude ``M = x >>> 2``.

``A[i] = round(2^20 x atan(2^-i) / (2 pi))``, rounded half away from zero:
131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41,
20, 10, 5. The magnitude carries the CORDIC gain (about 1.6468) and is only
ever compared or divided with another magnitude, so we never remove it. Note
that (0, 0) gives a nonzero angle, which is why the rules below test for it.

Linear vectoring of (x, y) with x >= 0 gives ``y / x`` in units of 2^-16:
``z = 0``, then for i = 0 to 15: if y >= 0, ``y' = y - (x >>> i)`` and
``z' = z + 2^(16-i)``, otherwise ``y' = y + (x >>> i)`` and
``z' = z - 2^(16-i)``. The result is z, and it is 0 when x = 0.

Discriminators
--------------

At a window close (not coasted) the unit vectors the window sums P, E, L and N
and, before symbol sync, the dump's H and S.

PLL (two-quadrant Costas). ``phi = theta_P`` when
``-2^14 <= theta_P < 2^14``, otherwise ``phi = wrap_16(theta_P + 2^15)``.
phi lies in [-2^14, 2^14) and is insensitive to the data sign.

FLL, half-epoch form (four-quadrant, between the two half-epoch prompts of
the dump). ``eh = wrap_16(theta_S - theta_H)``, in 2^-16 cycle per half epoch
(about 0.0305 Hz per unit, range plus or minus 1 kHz). ``eh = 0`` when the
dump's H is (0, 0), which happens for the first, partial epoch. No data edge
falls inside an epoch, so eh never sees one.

FLL, window form (cross times sign of dot, between consecutive windows).
``dtheta = fold(wrap_16(theta_P - theta_prev))`` with the fold of the PLL rule,
which is the angle of the cross product taken in the half plane of the dot
product, and ``ew = (dtheta x NORM[Nw]) >>> 16`` with
``NORM[n] = round(2^15 / n)``. This puts ew in the same units as eh.
``ew = 0`` when the previous-window angle is invalid. A data or meander edge
between the two windows adds half a cycle, which the fold removes, but the form
aliases beyond a quarter cycle per window (plus or minus 250 Hz at 1 ms).

The loop filter takes ``ef`` and the frequency metric takes ``em``, chosen by
symbol sync and by the frequency lock of the state before this window:

======================================  ======  ======
Case                                    ef      em
======================================  ======  ======
After symbol sync                       ew      ew
Before symbol sync, frequency lock      ew      eh
Before symbol sync, no frequency lock   eh      eh
======================================  ======  ======

Then ``theta_prev`` is set to ``theta_P`` and made valid.

We switch the filter on frequency lock because the half-epoch form is noisy.
Each half holds half the energy and the two halves are only half an epoch
apart, so at 39 dB-Hz eh has about 180 Hz rms per window against 60 Hz for ew.
Once frequency lock is set the residual sits well inside the 250 Hz range of
the window form (the reset thresholds are 62.5 Hz to set and 125 Hz to clear).
The metric keeps the half-epoch form before sync, so it still sees the whole
plus or minus 1 kHz. A Costas lock 500 Hz off, where ew reads 0, therefore
clears frequency lock and hands the filter back to eh. For the same reason the
unlock threshold of ``FLOCK`` must stay below 8192 (250 Hz). At 30 dB-Hz eh
reads only about half of the error (some 4100 at 250 Hz), so the reset unlock
threshold of 4096 sits near the edge of the window form there.

DLL (normalized early minus late envelope).
``r = linear(M_E + M_L, M_E - M_L)`` in 2^-16. For a triangle correlation and
spacing d the code error in chips is r x (2 - d) / 2, and that factor is
folded into the DLL coefficients by software, since the unit does not see the
spacing.

Loop filters
------------

Each coefficient register holds a mantissa m ([15:0], unsigned) and a shift s
([20:16]), and a term is

  ``term(e, c) = (e x m x 2^8) >>> s``

computed exactly and kept in 48 bits. The carrier filter is an FLL-assisted
PLL. With the gains of the state before this window (the pull-in gains in
pull-in, the assist gains in PLL):

  ``R' = wrap_48(R + term(Nw phi, PLL_RATE) + term(Nw ef, FLL_RATE))``

  ``F' = wrap_48(F + Nw R' + term(Nw phi, PLL_FREQ) + term(Nw ef, FLL_FREQ))``

  ``D = wrap_32((F' + term(phi, PLL_PROP)) >>> 16)``

The code filter is carrier aided through the NCO bank's ratio and adds only
the correction:

  ``Ci' = wrap_48(Ci + term(Nw r, DLL_FREQ))``

  ``C = wrap_32((Ci' + term(r, DLL_PROP)) >>> 16)``

Zero rate gains give a second-order PLL with first-order FLL assist, nonzero
ones a third-order PLL with second-order assist, and ``DLL_FREQ = 0`` gives a
first-order DLL. Positive gains make the loops converge: phi, ef and r are
positive when the signal's phase, frequency or code runs ahead of the replica.

The host converts Kaplan's continuous gains with the band's sample rate fs.
For the carrier one cycle of error per second is 2^48 / fs fine units, so a
gain of g Hz per cycle becomes ``m x 2^(8-s) = g x 2^32 / fs`` per unit of
phi, and the ``Nw`` factor supplies T in ms. For example at 20 MS/s a 10 Hz
second-order PLL (a2 w0 = 26.68, w0^2 T = 0.356 per ms) uses
``PLL_PROP = 5729, s = 8`` and ``PLL_FREQ = 19584, s = 16``.

Lock detectors
--------------

At a window close (not coasted):

* Phase metric ``pm' = pm + (((|phi| << 4) - pm) >>> 6)`` (20 bits,
  unsigned), the 64-window average of the narrow-band angle of the prompt sum.
* Loss count ``u' = max(0, u + |phi| - PLOCK[31:16])`` (20 bits, unsigned)
  when phase lock is set before this window, and ``u' = 0`` when it is clear.
* Phase lock, when clear before this window, is set when ``pm' >> 4`` is below
  ``PLOCK[15:0]`` and frequency lock is set before this window. When set, it
  is cleared when ``u'`` is 2^17 or more, and then ``pm' = 2^17`` and
  ``u' = 0``. Otherwise it is held.
* Frequency metric ``fm' = fm + (((em << 4) - fm) >>> s)`` (20 bits, signed),
  with s = 4 without frequency lock and s = 8 with it, taken from the state
  before this window.
* Spread metrics. The spread reading a is ``|eh|`` before symbol sync and
  ``2 |dtheta|`` after it (0 to 2^15, in 2^-16 cycle), the magnitude of the
  angle that the frequency metric reads. When that reading is invalid (H is
  (0, 0) before sync, or the previous-window angle is invalid after it) both
  metrics hold. Otherwise ``ss' = ss + (((a << 3) - ss) >>> 5)`` and
  ``sl' = sl + (((a << 3) - sl) >>> 8)`` (20 bits, unsigned).
* Frequency lock is set when ``|fm' >>> 4|`` is below ``FLOCK[15:0]`` and
  either ``ss' >> 3`` is below 9728 or ``sl' >> 3`` is below 14336. It is
  cleared when ``|fm' >>> 4|`` is above ``FLOCK[31:16]``, or when ``ss' >> 3``
  is above 12288 and ``sl' >> 3`` above 15360 together, and held otherwise.
* Code lock is set when the filtered C/N0 (below) is at or above
  ``CN0_LOST[31:16]`` and cleared when it is below, at each C/N0 period end.

A start sets ``pm = 2^17``, ``fm = 2^19 - 1`` and ``ss = sl = 2^17``, which is
the noise level of each, and ``u = 0``. Then the state moves from pull-in to
PLL when phase lock is set, and from PLL back to pull-in when it is cleared.

Setting and clearing phase lock are two different tests. Setting it is a
question of level, so we threshold an average. With 1 ms windows a tracking
loop has a mean ``|phi|`` of about 5850 (in 2^-16 cycle) at 30 dB-Hz,
3700 at 35 dB-Hz and 2500 at 39 dB-Hz, against 8192 (0.125 cycle) for noise
alone. The 64-window average spreads by about 380 at 30 dB-Hz and 420 on
noise, so the reset lock threshold of 6912 sits about three of these from
both. That alone still set phase lock on noise about once in eight seconds,
which is why the set also needs frequency lock. On noise the frequency lock is
held off by the spread metrics (below), and with it phase lock was never set
in the noise runs of the Closed-loop results. Note that a channel now enters
PLL only with frequency lock, so ``FLOCK`` must leave a tracking loop able to
reach it.

Clearing it is a question of change, so in lock we run a CUSUM test instead
of an average. Each window adds how far ``|phi|`` lies above the reference
``PLOCK[31:16]`` and the count never goes below zero. In lock ``|phi|`` stays
below the reference on average and the count keeps returning to zero. Once the
loop has slipped, ``|phi|`` is close to uniform, its mean is 8192 and the count
grows by about 1300 a window, so with the reset reference of 6912 it reaches
2^17 some 100 windows after the loss. An average that answers as fast (about
32 windows) would spread by over 500 at 30 dB-Hz and cross any threshold
above its mean of 5850 every few hundred milliseconds, while the count at
30 dB-Hz drifts down by about 1000 a window and seldom climbs far. The count
is in windows, so after symbol sync with 10 ms windows a loss takes about a
second to see. Clearing phase lock puts the phase metric back at the noise
level, so the channel goes through the whole 64-window set test again before
it reenters PLL.

We gate the frequency lock with the spread because the signed metric alone
cannot see noise. On noise the discriminator angle is uniform, its average goes
to zero and the lock was set within 92 ms in every trial at 30 dB-Hz, after
which the filter took the window form and aliased beyond 250 Hz. The mean of
``|a|`` is 2^14 on noise whatever the signal level and the gains, so fixed
thresholds serve every profile. Before symbol sync it is about 12200 at
30 dB-Hz, 7700 at 35 dB-Hz and 4500 at 39 dB-Hz with no frequency error, and
13500, 10400 and 8600 at 250 Hz. The short metric (32 windows) spreads by about
1200 on noise, and its threshold sits 5.5 of these below the noise level. It
passes within about 30 ms at 39 dB-Hz. The long metric (256 windows) spreads by
about 420 on noise and 390 at 30 dB-Hz, and its threshold sits about five of
these from both. Alone it took some 55 ms at 39 dB-Hz, which slowed the
pull-in there. To clear the lock both metrics must read noise, so the slower
one never drops a lock that the faster one set.

Once locked, the frequency metric averages 256 windows. At 30 dB-Hz the
16-window average of eh spreads by about 100 Hz, and the lock flickered with
it, handing the filter back to the noisy half-epoch form each time. A Costas
lock 500 Hz off still clears the lock, within about 80 windows at high C/N0.

C/N0
----

The estimator compares prompt power with noise-arm power over a period of at
least 50 ms of non-coasted windows of one length. At the first window of a
period it picks ``sh = max(0, bitlen(max(M_P, M_N)) - 14)`` and keeps it for
the period.
Each window then adds ``mp^2`` and ``mn^2`` to the 40-bit sums PS and NS, with
``mp = min(M_P >> sh, 65535)`` and ``mn = min(M_N >> sh, 65535)``, and adds
``Nw`` to the period's ms count. A window whose ``Nw`` differs from the
period's restarts the period with itself.

When the ms count reaches 50 or more the period ends. With X = PS - NS:

  ``c = ((log2q(X) - log2q(NS)) x 24660) >>> 13 + OFFSET[Nw]``

clamped to 0 to 65535, and ``c = 0`` when PS <= NS. Here
``log2q(x) = 256 k + LOG2[f]`` with ``k = bitlen(x) - 1`` and f the six bits
below the leading one (``f = ((x << 6) >> k) & 63``),
``LOG2[f] = round(256 log2(1 + (f + 0.5) / 64))`` and
``OFFSET[n] = round(2560 log10(1000 / n))`` (7680, 6909, 6459, 6139, 5891,
5688, 5517, 5368, 5237, 5120 for n = 1 to 10). c is in 2^-8 dB-Hz, since
10 log10 x = 3.0103 log2 x and 24660 / 8192 = 3.0103.

The reported C/N0 is ``cn0 = c`` after the first period and
``cn0 = cn0 + ((c - cn0) >>> 2)`` after later ones.

We take the shift from the larger of the two magnitudes so that a strong
prompt cannot saturate mp. With the shift set by the noise arm alone, a first
window whose noise magnitude happened to read low clipped the prompt of the
whole period at 65535, and at 60 dB-Hz the estimate read 0.61 dB low on
average and 1.29 dB low on one of 16 seeds (``loop_cn0`` before the change). The 14 bits leave
a factor of four for the magnitudes to grow within the period. The noise arm
still sees the signal through the cross-correlation of the two codes (3/511
at zero lag, 7/511 and -1/511 a chip to either side), which at 60 dB-Hz with
1 ms windows adds about 3 % to NS and lowers the estimate by about 0.15 dB.

We average over at least 50 ms because c is the log of a noisy ratio, which
reads low on average. At 30 dB-Hz with 1 ms windows X has a relative spread of
about 45 % over 20 ms, and about one period in 80 has PS <= NS and reads 0,
which the filter then carries for several periods. Over 50 ms the spread falls
to about 28 % and an empty excess practically never happens.

LOST
----

At every C/N0 period end of a closed-loop channel, the LOST count grows by the
period's ms when ``cn0`` is below ``CN0_LOST[15:0]`` and is cleared otherwise.
When it has grown and is then at or above ``LOST_MS``, the state becomes LOST
and the update of that dump and
of any later dump repeats D and C with ``stop = 1``, and the scheduler stops
the channel at that update's apply block. Nothing else changes in LOST.

Calibration mode
----------------

A calibration channel tracks one slot of the looped-back test signal in open
loop. We sum one window of the channel's first EW whole epochs and then
solve the slot's code offset and carrier phase. Each start solves once. The dumps before and
after the window are forwarded and change nothing, and no calibration dump is
coasted.

The sequencer drives these ports, one entry per band:

========================  ================  ==========================================================
Port                      Width             Meaning
========================  ================  ==========================================================
``i_cal_epoch0[b]``       4                 w, the window of the band's calibration channels in tens of
                                            epochs less one (EW = 10 x (w + 1)). Read at the start event.
``i_cal_first_odd[b]``    1                 Not used by the calibration solve since the test signal has
                                            no signs. Kept on the port.
``i_cal_c1[b][i]``        32, signed        c1 of slot index i of the band, 2^-16 chip. Read during the
                                            solve of a channel with that slot index.
``i_cal_c3[b][i]``        32, signed        c3 of slot index i of the band, 2^-16 chip. Read during the
                                            solve of a channel with that slot index.
``o_cal_valid``           1                 One-cycle strobe of a result, no handshake
``o_cal_result``          ``cal_result_t``  Channel, slot index, band, code offset, carrier phase
========================  ================  ==========================================================

The sequencer must hold ``i_cal_epoch0`` from before it starts a batch of
channels until their start events have left the unit, and the curves until the
last result of the batch.

Window
~~~~~~

The window length is ``EW = 10 x (w + 1)`` epochs, where w is
``i_cal_epoch0`` of the channel's band read at the start event (0 to 15, so
EW is 10 to 160). The dump with epoch field k closes channel epoch k - 1. The
first dump (k = 1) closes the part of an epoch before the window, because the
sequencer starts the channel just before its batch's window, and the window
takes the dumps with k = 2 to EW + 1.

For example, with w = 1 (EW = 20) the dump with k = 2 closes generator epoch
``j x 20`` of batch j and the dump with k = 21 closes the window.

Sums
~~~~

Each window dump adds its E, P and L (I and Q) into the channel's 32-bit E, P
and L sums, which start at 0. N and H are not used. The bias calibration
chapter (Window and solve) gives the level of the dumps, which keeps 160 of
them below 2^31.

Solve
~~~~~

At the closing dump the unit runs these steps, with the CORDIC of the
tracking steps:

1. Circular vectoring of (P_I, P_Q) gives theta_P, and of the E and L sums the
   magnitudes M_E and M_L.
2. ``S = M_E + M_L`` (37 bits) and ``D = 16 x (M_E - M_L)`` (41 bits), and
   ``y`` is D clamped to [-2S, 2S].
3. ``q = linear(S, y)``, 18 bits signed, and q = 0 when S = 0. q is r in
   units of 2^-20, where ``r = (M_E - M_L) / (M_E + M_L)``. The clamp keeps
   r within plus or minus 1/8 (about 0.12 chip at 0.1-chip spacing), and a
   larger offset saturates there.
4. ``a = abs(q) >> 4`` (13 bits, the magnitude of r in 2^-16), ``r2 = (a x a) >> 10``
   (16 bits, r^2 in 2^-22) and ``r3 = (a x r2) >> 8`` with the sign of q
   (22 bits, r^3 in 2^-30).
5. ``T = 2^29 + c1 x q x 2^10 + c3 x r3``, exact in 64 bits (units 2^-46
   chip), and ``tau = T >>> 30`` saturated to 16 bits signed. c1 and c3 are
   ``i_cal_c1[b][i]`` and ``i_cal_c3[b][i]`` for the band b and slot index i of
   the closing channel.

The products go through the shared multiplier as 22 x 16-bit passes, with c1
and c3 split into the two halves of their magnitude and the sign applied in
the 64-bit sum. tau is ``c1 x r + c3 x r^3`` in 2^-16 chip, rounded to
nearest, and positive when the looped-back code arrives later than the
replica.

The bias calibration chapter (section Code offset solve) defines E and L as the
in-phase sums. We take the
magnitudes of the complex sums instead. To first order they equal the in-phase
sums rotated into the prompt's phase, and they do not depend on the carrier
phase that is being measured. At calibration signal levels the difference is
far below the noise.

Results
~~~~~~~

One cycle after the last step, ``o_cal_valid`` is asserted for one cycle with:

==============  =========  ================================================
Field           Width      Value
==============  =========  ================================================
``ch``          6          Channel of the closing dump
``slot``        4          Slot index of the channel
``band``        1          Band of the channel
``code_bias``   16         tau, signed, 2^-16 chip
``carr_bias``   16         theta_P, signed, 2^-16 cycle
==============  =========  ================================================

Both values are in the units of the bias tables (``NCO_CODE_BIAS`` and
``NCO_CARR_BIAS``). Whether the sequencer writes them as they are or negated
is the calibration unit's rule, which fixes the sign of the table.

Worked example
~~~~~~~~~~~~~~

A slot delayed by 10 ns (0.00511 chip, or 334.9 in 2^-16 chip) at 0.1-chip
spacing gives M_E = 24896717 and M_L = 25166002. Then S = 50062719,
D = y = -4308560 and q = -5642 (the exact 2^20 r is -5640.3), so a = 352,
r2 = 121 and r3 = -166. With the ideal curve c1 = -62259 (that is
-(2 - 0.1) / 2) and c3 = 0, T = 360232515584 and tau = 335. With the fitted
curve c1 = -68682 and c3 = 16777216 (-1.048 and 256), T = 394555789312 and
tau = 367, where the curve in real numbers gives 366.8.

The loop testbench checks the solve on every slot of each band with
``make -C dv/unit/loop loop_cal`` (and ``loop_cal_small``): 14 channels a band,
random delays of -25 to 25 ns and random phases, cross terms of the other
slots that cancel only with the right signs and window, noise free and at
80 dB-Hz. Every code offset must be within 2^-15 chip of the curve evaluated
on the testbench's own sums, within 1 ns of the delay for the ideal curve, and
every carrier phase within 4 x 2^-16 cycle (noise free) or 0.002 cycle
(80 dB-Hz) of the truth. The curves are the ideal one, one fitted curve on
every slot, and a curve of each slot's own (slopes from -1.10 in the centre to
-0.79 at the edges, with every fourth slot on the ideal curve), so that taking
another slot's or band's coefficients shows as a deviation from the curve.
Over both seeds and builds the largest curve deviation was 0.59 x 2^-16 chip,
and the largest delay error 0.017 ns noise free and 0.55 ns at 80 dB-Hz.

Updates and annotations
-----------------------

For every dump of a closed-loop channel the unit emits one ``nco_update_t``
with the dump's channel, generation, band and slot, ``doppler = D``,
``code_corr = C`` (the values after this dump, unchanged unless a window
closed), ``apply_block`` copied from the dump event and ``stop = 1`` in LOST.
Updates of one channel leave in dump order.

The scheduler holds an update as the channel's pending update until a lane
takes it at its apply block, and the channel's next update replaces it if it
arrives first. The next dump must therefore come from the apply block or
later, so a closed-loop epoch must be longer than ``UPDATE_DELAY`` + 1 blocks
(at least 256 x (``UPDATE_DELAY`` + 1) + 1 samples). With a shorter epoch an
update can be replaced before it is applied, and its words never take effect.
At 0.511 Mchip/s an epoch is 31 blocks or more at every rated sample rate,
more than the 16 blocks that the largest ``UPDATE_DELAY`` of 15 needs, so the
limit binds only faster code words.

Every forwarded event carries ``loop_ann_t``:

==============  ============================================================
Field           Value
==============  ============================================================
``state``       0 pull-in, 1 PLL, 2 LOST, 3 calibration
``phase_lock``  Phase lock after this event
``freq_lock``   Frequency lock after this event
``code_lock``   Code lock after this event
``coasted``     This dump is coasted, in calibration or for blanking (0 for other
                events)
``blanked``     This dump is coasted for blanking, or, on a latch, the channel's
                last dump was (0 for other events)
``cn0``         Reported C/N0, 2^-8 dB-Hz, 0 until the first period ends
``doppler``     D after this event
``coh_ms``      Coherent length in force after this event
==============  ============================================================

The ``mtm_ann_t`` part leaves this unit as zero.

Registers
---------

The loop window is at 0x1800. A profile register is write-locked (refused with
``WRITE_LOCKED``) while ``i_profile_in_use`` is set for its profile. Other
offsets in the window answer SLVERR. A write to ``CH_STATE`` or ``CH_DOPPLER``
also answers SLVERR and records no refusal.

===================  ===============  ====  ==================================================================
Offset               Name             Acc   Fields
===================  ===============  ====  ==================================================================
0x000 + 0x40 p       ``PLL_PROP``     RW    [15:0] m, [20:16] s: proportional phase gain
0x004 + 0x40 p       ``PLL_FREQ``     RW    Phase to frequency integrator
0x008 + 0x40 p       ``PLL_RATE``     RW    Phase to rate integrator (third order)
0x00C + 0x40 p       ``PULL_FREQ``    RW    FLL to frequency integrator in pull-in
0x010 + 0x40 p       ``PULL_RATE``    RW    FLL to rate integrator in pull-in
0x014 + 0x40 p       ``ASSIST_FREQ``  RW    FLL to frequency integrator in PLL
0x018 + 0x40 p       ``ASSIST_RATE``  RW    FLL to rate integrator in PLL
0x01C + 0x40 p       ``DLL_PROP``     RW    Proportional code gain
0x020 + 0x40 p       ``DLL_FREQ``     RW    Code integrator (second-order DLL)
0x100                ``CN0_LOST``     RW    [15:0] LOST threshold, [31:16] code-lock threshold, 2^-8 dB-Hz, reset 0x1E00_1A00
0x104                ``LOST_MS``      RW    [15:0] ms below the LOST threshold before LOST, reset 500
0x108                ``PLOCK``        RW    [15:0] lock threshold of pm >> 4, [31:16] loss reference of ``|phi|``, reset 0x1B00_1B00
0x10C                ``CAL_BAND``     RW    [0] reserved, no effect
0x110                ``FLOCK``        RW    [15:0] lock and [31:16] unlock threshold of ``|fm| >> 4``, reset 0x1000_0800
0x200 + 8 ch         ``CH_STATE``     RO    [1:0] state, [2] phase, [3] frequency, [4] code lock, [5] symbol sync, [11:8] coherent length, [31:16] C/N0
0x204 + 8 ch         ``CH_DOPPLER``   RO    D of the last update
===================  ===============  ====  ==================================================================

The channel registers show the state after the last event the unit finished
for that channel, and read 0 for a channel that has never started.

Worked example
--------------

A closed-loop channel in pull-in with one-dump windows and no frequency lock,
profile gains
``PLL_PROP = 0x0008_1661``, ``PLL_FREQ = 0x0010_4C80``, ``PULL_FREQ =
0x000C_9C40``, ``DLL_PROP = 0x0008_0508`` (others 0), ``F = -123456 x 2^16``,
``R = Ci = 0``, gets a dump with P = (12000, 5000), E = (9000, 3500),
L = (8000, 3300), H = (6100, 2400) and N = (900, -1300).

* theta_P = 4118, so phi = 4118. M_P = 21408, M_E = 15903, M_L = 14252,
  M_N = 2605.
* S = (5900, 2600), theta_S = 4329, theta_H = 3910, eh = 419, so
  ef = em = 419.
* r = linear(30155, 1651) = 3586 (the exact ratio is 3588.8).
* term(phi, PLL_PROP) = 23592022, term(phi, PLL_FREQ) = 315027,
  term(ef, PULL_FREQ) = 1047500, F' = -8089449889, so D = -123076.
* term(r, DLL_PROP) = 4618768 and Ci' = 0, so C = 70.
* The update carries ``doppler = -123076``, ``code_corr = 70`` and the dump's
  apply block.

For the C/N0 step with one-dump windows, sh = bitlen(21408) - 14 = 1. A period
with PS = 572878080 and NS = 8476020 gives log2q(X) = 7444,
log2q(NS) = 5891 and c = ((1553 x 24660) >>> 13) + 7680 = 12354, which is
48.26 dB-Hz.

Closed-loop results
-------------------

The loop testbench closes the loop around a signal model with data and meander
on, 2 Hz and 0.05 chip from the start values. PLL jitter is the standard
deviation of the true phase error at mid-epoch, folded to half a cycle, over
30 s that start after one second without leaving PLL. Any dump out of PLL in
that time fails the run, and so does a dump without frequency lock. The table
gives the ratio to the thermal-noise formula (second-order PLL, 1 ms, squaring
loss included) over seeds 1 to 64 of
``make -C dv/unit/loop loop_jitter_seeds`` with ``JITTER_SEEDS`` set to 1 to 64.

=========  =========  ==========  =========  ========
C/N0       Bandwidth  Mean ratio  Std. dev.  Largest
=========  =========  ==========  =========  ========
35 dB-Hz   10 Hz      1.066       0.028      1.117
35 dB-Hz   20 Hz      1.083       0.022      1.137
45 dB-Hz   10 Hz      1.011       0.028      1.082
45 dB-Hz   20 Hz      1.034       0.018      1.081
=========  =========  ==========  =========  ========

The ratio sits above 1 for two reasons that are not rounding. The loop updates
once per window and the update acts one window later, which raises the jitter
by 1.3 % at 10 Hz and 2.6 % at 20 Hz. At 35 dB-Hz the two-quadrant
arctangent works at 5 dB per window, where its noise is about 3 % above the
squaring loss of the formula and its slope about 4 % below 1.

An 8 s run (``loop_jitter_short``) is too short to judge the 15 % limit at
35 dB-Hz. The spread of the estimate scales with the inverse square root of its
length, so the deviations above become about 0.054 and 0.048 at 8 s, and a
single 8 s case at 35 dB-Hz and 20 Hz exceeds 1.15 with a probability of about
7 %. Seeds 1 and 2 read 1.161 at most before the spread gate and 1.098 after
it, only because the pull-in before the measurement changed.

Pull-in from acquisition
~~~~~~~~~~~~~~~~~~~~~~~~

A channel started from an acquisition result can be up to 250 Hz and half a
chip off at 39 dB-Hz, the detection point of the acquisition. The pull-in test
starts a channel at the four corners (plus or minus 250 Hz with plus or minus
0.5 chip) and then at carrier errors drawn uniformly up to 250 Hz and code
errors up to 0.5 chip, with alternating signs. Data and meander are on, and
the standard profile is a second-order 15 Hz PLL, a 10 Hz pull-in FLL and a
1 Hz DLL at 20 MS/s, with no FLL assist in PLL. A trial locks when the channel
enters PLL within 3 s and stays there for 1 s, with the mean Doppler of that
second within 5 Hz of the truth and the code within 0.1 chip at its end. The
lock time is the entry into PLL, and the range is the 95 % Wilson score
interval of the lock rate.

=========  ======  ======  ============  =======  ===============  =======  ===========================================
C/N0       Trials  Locked  95 % range    Median   95th percentile  Worst    Measured by
=========  ======  ======  ============  =======  ===============  =======  ===========================================
39 dB-Hz   1000    1000    0.9962 to 1   139 ms   234 ms           355 ms   ``loop_pullin`` (seed 1)
39 dB-Hz   10000   10000   0.9996 to 1   137 ms   243 ms           512 ms   ``loop_pullin_sweep`` (seeds 2 to 11)
35 dB-Hz   1000    1000    0.9962 to 1   296 ms   664 ms           1242 ms  ``loop_pullin`` (seed 1)
35 dB-Hz   10000   10000   0.9996 to 1   297 ms   662 ms           1481 ms  ``loop_pullin_sweep`` (seeds 2 to 11)
30 dB-Hz   100     93      0.863 to      1285 ms  2452 ms          2719 ms  ``loop_pullin_30`` (seed 1)
                           0.966
30 dB-Hz   200     188     0.898 to      1211 ms  2495 ms          2986 ms  ``loop_pullin_30`` with ``PULLIN_SEEDS=2``
                           0.965                                            and ``PULLIN_TRIALS=200``
=========  ======  ======  ============  =======  ===============  =======  ===========================================

Before the spread gate of the frequency lock the same runs gave a median of
139 ms, a 95th percentile of 261 ms and a worst case of 510 ms at 39 dB-Hz
(140 ms, 254 ms and 454 ms on seeds 2 to 11), and 339 ms, 788 ms and 1368 ms
at 35 dB-Hz (330 ms, 804 ms and 2221 ms), also with every trial locked.
Frequency lock now comes after 28 to 109 ms at 39 dB-Hz (median 45 ms) and
34 to 233 ms at 35 dB-Hz (median 88 ms) on seed 1. The rows of
``loop_pullin_sweep`` were measured before phase lock needed frequency lock and
before the loss count, and were not repeated since.

At 30 dB-Hz the standard profile locked 48 of 100 trials (``loop_pullin`` with
``PULLIN_CN0=30 PULLIN_TRIALS=100``). The 30 dB-Hz rows use a second-order
20 Hz PLL, a 2 Hz pull-in FLL and a 2 Hz DLL, chosen by trial on seed 2 with
200 trials each: with the same FLL and DLL a 12 Hz PLL locked 152, 15 Hz 179,
20 Hz 192 and 25 Hz 195, and a 20 Hz PLL with a 3 Hz FLL 184. Frequency lock
came after 122 to 510 ms. Before the spread gate 2 of 100 trials locked at
30 dB-Hz with the standard profile.

``loop_pullin``, ``loop_pullin_30`` and the short profile sweep run in CI.
``loop_pullin_sweep`` repeats ``loop_pullin`` on seeds 2 to 11, and
``PULLIN_CN0``, ``PULLIN_TRIALS`` and ``PULLIN_ARGS`` (for example
``+pll_bn=20 +fll_bn=2 +dll_bn=2 +order=3 +fs_mhz=40``) pick other cases.

Other profiles
~~~~~~~~~~~~~~

``loop_pullin_profiles`` runs the same test at 39 and 35 dB-Hz with one change
each from the standard profile: a third-order 18 Hz PLL (b3 = 2.4, a3 = 1.1,
w0 = Bn / 0.7845), a 5 Hz FLL, and sample rates of 8 and 40 MS/s.
``loop_pullin_profiles_short`` runs 100 trials of each at 35 dB-Hz in CI.

=====================  ========  ======  ======  ======  ===============  =======
Change from standard   C/N0      Trials  Locked  Median  95th percentile  Worst
=====================  ========  ======  ======  ======  ===============  =======
Third-order 18 Hz PLL  39 dB-Hz  1000    1000    130 ms  272 ms           791 ms
Third-order 18 Hz PLL  35 dB-Hz  1000    1000    284 ms  886 ms           1635 ms
5 Hz FLL               39 dB-Hz  1000    1000    210 ms  289 ms           415 ms
5 Hz FLL               35 dB-Hz  1000    1000    319 ms  597 ms           1066 ms
8 MS/s                 39 dB-Hz  1000    1000    137 ms  237 ms           385 ms
8 MS/s                 35 dB-Hz  1000    1000    284 ms  654 ms           1514 ms
40 MS/s                39 dB-Hz  1000    1000    138 ms  242 ms           503 ms
40 MS/s                35 dB-Hz  1000    1000    296 ms  659 ms           1136 ms
=====================  ========  ======  ======  ======  ===============  =======

Every trial locked, on seed 1. At 39 dB-Hz the pull-in waits on the FLL, so
the 5 Hz FLL is slower there, while at 35 dB-Hz its lower noise shortens the
tail. The third-order PLL enters PLL a little sooner at the median and has a
longer tail at 35 dB-Hz, which these runs do not explain. The sample rate
changes only the rounding of the gains and NCO words, and the figures stay
within the spread of the standard profile. These rows were measured before
phase lock needed frequency lock and before the loss count. Since then
``loop_pullin_profiles_short`` locked 100 of 100 trials at 35 dB-Hz with each
change (worst 1614 ms with the third-order PLL, 703 ms with the 5 Hz FLL,
911 ms at 8 MS/s and 838 ms at 40 MS/s), and the third-order row at 39 dB-Hz
gave 1000 of 1000 with a median of 131 ms, a 95th percentile of 395 ms and a
worst case of 713 ms.

Pull-in through the switch to 10 ms
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+switch`` the pull-in test also plays the meander unit. It keeps the
sign-change histogram of consecutive prompts and declares sync with the
reset values of the meander unit (200 compared dumps, a margin of 16 and a
ratio of 20/16), whatever the lock, and then sends the switch to 10 ms windows
with the switch epoch of the Meander and time mark chapter. The sync check and
the return to 1 ms windows are not played. A trial locks when a stay in PLL
that began within 3 s of the start has lasted through 1 s of 10 ms windows,
with the mean Doppler of the stay within 5 Hz of the truth and the code within
0.1 chip at its end. The lock time is the entry into PLL, and a trial ends
after 6 s.
Sync came 201 to 1051 ms after the start, and every trial synced on the
right phase.

=========  ======  ======  =======  ===============  =======  ========================================
C/N0       Trials  Locked  Median   95th percentile  Worst    Measured by
=========  ======  ======  =======  ===============  =======  ========================================
39 dB-Hz   1000    1000    136 ms   239 ms           396 ms   ``loop_pullin_switch`` (seed 1)
35 dB-Hz   1000    997     296 ms   713 ms           2570 ms  ``loop_pullin_switch`` (seed 1)
30 dB-Hz   100     94      1413 ms  2361 ms          2635 ms  ``loop_pullin_switch_30`` (seed 1)
=========  ======  ======  =======  ===============  =======  ========================================

The smoke test of ``loop`` checks the two rules directly at 45 dB-Hz. A switch
sent for epoch 20 while the channel pulls in must be taken at a symbol end in
PLL (dump 90 on both seeds, after PLL from dump 41 and 88), and after a 100 Hz
step the channel must go back to 1 ms windows as it leaves PLL and take 10 ms
windows again at a symbol end once it is back in PLL. The step is one cycle per
10 ms window, so the loop sees it only as the loss of the window sums, and the
channel left PLL 1360 and 1740 ms after it. It was back in PLL with 10 ms
windows 130 and 140 ms later. ``LOST_MS`` is at its largest for this test,
because with the reset value of 500 the channel goes LOST first.

The smoke test also sends dumps with blank counts on both sides of each
coasting limit (a flagged share of exactly one half and one sample more, a
wholly flagged half of 100 samples, an empty half, counts whose sums pass 16
bits) and checks the ``coasted`` and ``blanked`` annotations of the dump, of
the next latch and of the dumps after it.

The 30 dB-Hz row uses the weak-signal profile of ``loop_pullin_30``. The three
trials at 35 dB-Hz that did not lock entered PLL once and held it with 10 ms
windows about 25 Hz off, which neither the window form of the FLL nor the
two-quadrant PLL can see at 10 ms. At 30 dB-Hz two held PLL 47 and 25 Hz off,
one never entered PLL, and three had not stayed 1 s in PLL with 10 ms windows
when the trial ended, all of them within 5 Hz. In runs of the same
test on seed 1 while the design changed, the switch applied at its epoch
whatever the lock left 27 of 1000 trials at 35 dB-Hz and 1 of 1000 at
39 dB-Hz 25 or 50 Hz off, and with the lock detector before the loss count 33
of 1000 at 35 dB-Hz.

Blanking bursts
~~~~~~~~~~~~~~~

``loop_blank_burst`` pulls a channel in at 40 dB-Hz and then at 35 dB-Hz with
the standard profile, waits until it has held PLL with phase, frequency and
code lock for 500 ms, and then sends four bursts of flagged samples, each
followed by 300 ms of clean dumps. Every dump carries the half-epoch counts
of the lane (10,020 and 9,980 samples at 20 MS/s), and the flagged samples add
neither signal nor noise to the sums. The bursts are:

* two whole epochs, both halves of each wholly flagged,
* the second halves of four epochs and then the first halves of four,
* a train that flags 10% of every epoch (five pulses of 20 us an epoch at a
  random offset) for 200 ms, and
* a train that flags 60% of every epoch in the same way for 20 ms.

Every dump must be coasted, with ``coasted`` and ``blanked`` set, exactly when
its counts meet the coasting rule, a coasted dump must leave D as it was, and
the latch after a burst that ends on an epoch edge must carry ``blanked``. The
channel must stay in PLL with all three locks and never go LOST from the first
dump of a burst to the end of its clean dumps. The true phase error at
mid-epoch, folded to half a cycle, must stay within 0.1 cycle over the clean
dumps. That bound sits just below the loss reference of ``PLOCK`` (6912, or
0.105 cycle) and is about seven times the thermal jitter of the 15 Hz loop at
35 dB-Hz (0.0118 cycle by the formula, 0.0134 cycle with the largest ratio of
the jitter table). ``loop_blank_burst`` runs seeds 1 to 3 in CI, and
``loop_blank_burst_sweep`` runs seeds 4 to 19 with the 10% train lasting 1 s.

==========  ========  =============  =========================  ===========================
Burst       C/N0      Dumps coasted  Largest phase error after  Largest phase error after,
                                     (seeds 1 to 3)             seeds 4 to 19
==========  ========  =============  =========================  ===========================
Whole       40 dB-Hz  2 of 2         0.022 cycle                0.022 cycle
Whole       35 dB-Hz  2 of 2         0.034 cycle                0.046 cycle
Halves      40 dB-Hz  8 of 8         0.021 cycle                0.024 cycle
Halves      35 dB-Hz  8 of 8         0.031 cycle                0.056 cycle
10%         40 dB-Hz  0              0.016 cycle                0.022 cycle
10%         35 dB-Hz  0              0.037 cycle                0.046 cycle
60%         40 dB-Hz  20 of 21       0.054 cycle                0.070 cycle
60%         35 dB-Hz  20 of 21       0.068 cycle                0.190 cycle
==========  ========  =============  =========================  ===========================

Every dump followed the coasting rule and no lock dropped on any seed. The
60% train covers 21 dumps because its offset splits the first and last epoch,
and the last one holds less than half of its samples flagged. At 35 dB-Hz the
sweep exceeded the bound on seeds 6, 8 and 18 (0.106, 0.132 and 0.190 cycle),
so ``loop_blank_burst_sweep`` is a known issue. A coasted window repeats D,
and D holds the proportional term of the last window's phi, which at 35 dB-Hz
is a few hertz (4.6 Hz on seed 6). The phase then drifts through the whole
coast. With 300 ms of 60% blanking (``+dense_ms=300``, seed 1) the channel
was out of PLL or a lock on 239 dumps at 35 dB-Hz, and reached 0.19 cycle
at 40 dB-Hz with every lock kept.

False lock on noise
~~~~~~~~~~~~~~~~~~~

``loop_false_lock`` runs a closed-loop channel on noise alone with the
standard profile for 600 s, restarting it every minute with ``LOST_MS`` at
its largest, and fails on any frequency or phase lock. ``loop_false_lock_long``
runs four seeds of 1000 s. Neither lock was set in those 4000 s, which bounds
each rate below 7.5e-4 per second at 95 % confidence. Before phase lock needed
frequency lock, phase lock was set 116 to 124 times in each 1000 s and held
for 15 to 17 s in all.

Loss of lock
~~~~~~~~~~~~

The same testbench also runs 2 s in PLL at 45 dB-Hz with a 10 Hz FLL assist
(``loop``, test ``pullin``) and compares the Doppler steps after a data or
meander edge between two windows with the other steps. The mean step at edges
must stay within 1 Hz, and with the window form it was -0.003 Hz and
-0.145 Hz on seeds 1 and 2. It then steps the signal's frequency by 100 Hz at 35 dB-Hz,
which the 15 Hz PLL cannot follow, and the channel must leave PLL within
300 ms. ``loop_unlock`` repeats the step 100 times on each of seeds 1 and 2
from a new pull-in, and also asks for a median within 100 ms and a 95th
percentile within 150 ms.

=====  =====  ======  ===============  =======  =======
Seed   Steps  Median  95th percentile  Fastest  Slowest
=====  =====  ======  ===============  =======  =======
1      100    93 ms   134 ms           44 ms    176 ms
2      100    88 ms   133 ms           47 ms    169 ms
=====  =====  ======  ===============  =======  =======

With the 256-window phase metric that the loss count replaced, the channel left
PLL 410 and 386 ms after the step on seeds 1 and 2.

C/N0 accuracy
~~~~~~~~~~~~~

The C/N0 test runs 2 s at 30 to 60 dB-Hz in steps of 5 dB and compares the
mean report from 0.5 s on with the C/N0 left in the prompt (the truth less the
loss from the testbench's own code and carrier errors). Its noise arm carries
the code cross-correlation given in the C/N0 section (3/511 of the signal at
zero lag). Run once per seed 1 to 16 with ``make -C dv/unit/loop loop_cn0``,
the mean error was -0.25 dB at 30 dB-Hz (standard deviation 0.30 dB, worst
-0.80 dB), within 0.06 dB from 35 to 55 dB-Hz, and -0.11 dB at 60 dB-Hz
(standard deviation 0.09 dB, worst -0.25 dB).
