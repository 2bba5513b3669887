Meander and time mark
=====================

The meander and time-mark unit (``jsh_meander``) sits in the event chain
between the loop processor and the measurement unit. For every tracking
channel it finds where the 10 ms symbols start, decides the symbols, pairs
them into 20 ms data bits, and looks for the 30-symbol time mark that ends
each 2 s string. It tells the loop processor where the symbol edges are, so
the loop can integrate up to 10 ms coherently, it annotates every event it
forwards, and it fills a symbol FIFO that software reads through the register
window. The measurement unit turns each accepted time mark into a string epoch
record.

Everything below follows from the events alone, so the reference model can
reproduce every annotation, switch, FIFO entry and record bit for bit.

Structure
---------

The unit takes one event at a time. It reads the channel's state from a RAM,
runs a fixed sequence of steps and writes the state back, then forwards the
event with ``mtm_ann_t`` filled in. The measurement unit can take a dump 21
cycles after the unit took it, and any other event 3 cycles after, and the
unit takes its next event one cycle after the measurement unit has taken the
last. That is well inside the chain's budget of one event per 128 cycles. The
measurement unit only holds the output while it builds a record, so the unit
never waits on AXI.

=======================  =========================================================
Module                   Job
=======================  =========================================================
``jsh_meander``          Event sequencer, channel state RAM, annotation, switch
``jsh_mtm_sync``         Prompt normalization, sign change and histogram decision
``jsh_mtm_symbol``       Symbol sums, pairing, time-mark correlation and lock
``jsh_mtm_regs``         Register window and the symbol FIFO
=======================  =========================================================

Notation
--------

Numbers are two's complement unless called unsigned. ``a >>> s`` is an
arithmetic right shift, ``bitlen(x)`` of an unsigned x is the position of its
leading one plus one (``bitlen(0) = 0``), and ``sat16(x)`` is
``min(x, 65535)``. The epoch k of a dump is its ``epoch`` field (32 bits,
unsigned). A dump with epoch k carries the sums of channel epoch k - 1. P_I
and P_Q are the dump's ``p_i`` and ``p_q``. The residue r of a dump is its
epoch modulo 10 on the channel's extended epoch count (see Epoch wrap below),
and equals ``k mod 10`` until the count first wraps.

Per-channel flow
----------------

A channel is running in the unit from its start event until its stop event.
An event whose generation differs from the channel's current one, or any event
other than a start for a channel that is not running, is dropped. It is not
forwarded, as in the loop processor, which drops the same events first.

============  ===================================================================
Event         Action
============  ===================================================================
Start         Clear the state, take the generation, forward with a zero annotation
Dump          Run the steps below, forward with the annotation after this dump
Latch         Forward with the current annotation
Stop          Forward with the current annotation, then clear the state
============  ===================================================================

A cleared state has every count, sum, flag and shift register at 0, no previous
prompt, no symbol sync, no candidate, no string lock and polarity 0. This
includes the wrap state (w and t), the unlocked count U, the return count R
and its cause C below.

A start of a channel in ``MODE_CAL`` makes it running but passive. Its events
are forwarded with a zero annotation and nothing else happens. Closed-loop and
open-loop channels run every step.

A dump whose loop annotation has state LOST clears the state (the channel stays
running with its generation) and is forwarded with a zero annotation. Since the
loop processor marks every later dump LOST as well, the channel stays cleared
until its stop.

Epoch wrap
~~~~~~~~~~

The epoch field is a 32-bit count that wraps after 2^32 ms (49.7 days), and
2^32 is not a multiple of 10. Were the residue taken as ``k mod 10``, it would
jump from 5 to 0 at the wrap and every symbol phase would move by 6 ms. The
unit therefore counts the wraps of each channel modulo 5 (w, 0 to 4) and keeps
the top bit t of the last dump's epoch. As the first step of every dump of a
tracking channel (not passive, not LOST):

1. If ``t = 1`` and ``k[31] = 0``, the epoch has wrapped and
   ``w = (w + 1) mod 5``.
2. ``t = k[31]``.
3. ``r = (k mod 10 + 6 w) mod 10``.

This is the residue of the extended count ``k + 2^32 w`` (2^32 is 6 modulo
10, and 5 wraps make 30), so the residue steps by one at every dump, wrap
included. For example a channel at epoch 4,294,967,295 has ``r = 5`` with
``w = 0``. The next dump has epoch 0, so w becomes 1 and ``r = 6``. The rule
needs consecutive dumps of a channel less than 2^31 ms apart, which always
holds. Every use of r below (histogram bin, position in the symbol, switch
epoch) takes this residue.

Restart in mid-string
~~~~~~~~~~~~~~~~~~~~~

A stop and a new start clear everything. The new run starts again from an
empty histogram, with no sync, no candidate and polarity 0, whatever the old
run had found. Events of the old run that are still in the chain carry the old
generation and are dropped. A switch sent for the old run carries the old
generation too, so the loop processor never applies it to the new run.

Symbol sync
-----------

Every dump of a tracking channel goes through these steps after the wrap
step, in order, whether the channel is in sync or not.

1. Normalize the prompt. With ``m = max(|P_I|, |P_Q|)`` and
   ``sh = max(0, bitlen(m) - 15)``, the normalized prompt is
   ``u = (P_I >>> sh, P_Q >>> sh)``, two 16-bit signed numbers.
2. If the dump is coasted (``loop.coasted``), the previous prompt becomes
   invalid and steps 3 to 5 are skipped.
3. If a previous prompt v is valid, the dump is *compared*:
   ``d = u_I v_I + u_Q v_Q`` (exact, 33 bits) and a sign change is counted when
   ``d < 0``. Then ``h[r] = sat16(h[r] + 1)`` for a sign change and
   ``n = sat16(n + 1)`` for every compared dump.
4. The previous prompt becomes u and is valid.
5. After a compared dump the decision below is made. Before sync it declares
   sync, and in sync it checks the phase held (Sync check, below).

The dot product of consecutive prompts does not need phase lock, because a
residual frequency of a few hertz turns the prompt by only a few degrees per
millisecond. A sign change at the dump with epoch k means that channel epoch
k - 1 starts a new symbol, so the bin ``r`` of the dump names the symbol phase.

The decision takes the best bin b (the smallest index among the bins with the
largest count) and h2, the largest count among the other nine bins. Sync is
declared when all three hold:

* ``n >= SYNC_MIN``
* ``h[b] - h2 >= SYNC_MARGIN``
* ``16 h[b] >= SYNC_RATIO x h2``

The channel is then in sync with phase ``p = b``, and h and n are cleared,
so the histogram starts again for the sync check. A symbol edge changes sign
three times in four with random data (always in mid-bit, and at a bit edge
when the bit repeats). With the reset values (200, 16, 20) a strong signal therefore syncs after
about 300 ms. At 25 dB-Hz a noise bin also gets a sign change on about one
compared dump in three and the symbol bin on about 0.58, and sync took 1.7 to
2.5 s in ``meander_weak``.

Switch to the loop processor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the dump with epoch k and residue r that declares sync, the unit
sends one ``sym_switch_t`` on ``o_sym_valid``/``o_sym``, in the first cycle in
which the dump is offered downstream:

==========  ===================================================================
Field       Value
==========  ===================================================================
``ch``      The dump's channel
``gen``     The dump's generation
``epoch``   ``Es = k + 2 + ((p + 7 - r) mod 10)``, modulo 2^32
``coh_ms``  Field of ``MTM_COH`` for the dump's profile
``sync``    1
==========  ===================================================================

Es is the first epoch at least two above k whose residue is ``(p + 9) mod 10``,
so the dump with epoch Es closes the last millisecond of a symbol. The loop
processor closes its window there and, from the next dump on, integrates
``coh_ms`` dumps per window. With 1, 2, 5 or 10 every window stays inside one
symbol. For example with p = 3 and sync declared at k = 1234 (r = 4),
Es = 1234 + 2 + 6 = 1242, and the loop's 10 ms windows are then the dumps 1243
to 1252, 1253 to 1262 and so on, each a whole symbol.

Es may lie past the wrap. With p = 8 and sync declared at k = 4,294,967,293
(r = 3, w = 0), Es = k + 2 + 2 modulo 2^32 = 1. The dump with epoch 1 has
w = 1 and ``r = 7``, the last millisecond of a symbol. The loop processor
takes a switch epoch as lying ahead of a dump while ``(Es - k) mod 2^32`` is
below 2^31, so the switch is kept until that dump.

Symbols
-------

The symbol steps run at every dump after the sync dump, unless the histogram
check finds a contradiction at that dump. Every such dump has the position
``pos = (r - p) mod 10`` inside its symbol. Dumps with pos 0 to 9 carry the
ten milliseconds of one symbol. A coasted dump adds 0 instead of its P_I.

* pos 0: ``S = P_I`` and the symbol is open.
* pos 1 to 9: if the symbol is open, ``S = S + P_I`` (32 bits, which never
  overflow).
* pos 9 with the symbol open: the symbol is complete and closed, and its raw
  value is ``s = 1`` when ``S < 0``, otherwise ``s = 0``.

Dumps before the first pos 0 after the sync dump make no symbol. The symbol
index j counts complete symbols from 0 (16 bits, wrapping). The steps below run
in order at each complete symbol, at the dump with epoch k that completes it,
and the unlocked count of the sync check (String limit, below) comes last.

Pairing and meander wipe-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The data bit is sent as two symbols, the bit and its inverse, so a correct
pairing never has two equal symbols in a pair. The unit counts these meander
violations for both pairings: for j >= 1, when ``s_j = s_(j-1)``,
``v[j mod 2] = sat16(v[j mod 2] + 1)``. Here ``v[q]`` counts the violations
of the pairing whose pairs end at symbols with ``j mod 2 = q``.

The pairing is decided when ``v[0] != v[1]``, and then ``q = 0`` when
``v[0] < v[1]``, otherwise ``q = 1``. A symbol with ``j mod 2 = q`` completes
a data bit, and the bit is ``s_(j-1) XOR pol`` (the first symbol of the pair,
after polarity). A data transition on a meander edge (two equal symbols across
a bit boundary) is a violation of the wrong pairing only, so it helps the
decision rather than harming it. The symbols of the time mark are not meander
coded and add violations to both pairings about equally.

Time-mark correlation
~~~~~~~~~~~~~~~~~~~~~

The raw symbols enter a 30-bit shift register, ``sr = {sr[28:0], s}``, so the
newest symbol is bit 0, and the fill count grows to at most 30. When the fill
is 30 the unit counts the mismatches ``e = popcount(sr XOR PATTERN)`` against
``MTM_PATTERN``, whose bit 29 is the first symbol of the mark and bit 0 the
last. The mark is found

* with polarity 0 when ``e <= TOL``,
* otherwise with polarity 1 when ``30 - e <= TOL``,

where TOL is ``MTM_MARK[4:0]``. A TOL of 15 or more finds a mark on every
symbol, with polarity 1 whenever more than TOL symbols mismatch. The reset pattern 0x3E37_5096 is the GLONASS time
mark 111110001101110101000010010110 in transmission order.

Polarity 0 means that a transmitted 1 gives a negative in-phase sum. The
polarity covers the half-cycle ambiguity of the Costas loop and the sign of
the carrier together, and ``s XOR pol`` is the transmitted symbol.

A window of 30 meander-coded data symbols can never match the reset pattern
within 6 errors. Under either pairing the pattern has 7 pairs of equal
symbols, and each of them is a mismatch against any meander-coded sequence.

String epoch
~~~~~~~~~~~~

A mark found at the dump with epoch k names the string epoch. It is the
dump's ``sample`` field, the first band sample of the epoch after the last
symbol of the mark, which is the first sample of the next string. X below is
the epoch at which the next mark is expected, and M the count of misses in
lock.

Not in lock:

* A found mark at ``k = X`` while a candidate is held, with the polarity of the
  candidate: the string is locked, ``X = k + 2000`` and ``M = 0``. The mark is
  accepted.
* Any other found mark: it becomes the candidate, ``pol`` becomes its
  polarity, ``X = k + 2000`` and ``M = 0``. The mark is accepted.
* No mark found at ``k = X`` while a candidate is held: the candidate is
  dropped.

In lock only the symbol that completes at ``k = X`` is judged, and marks found
elsewhere are ignored:

* Found with polarity ``pol``: accepted, ``X = k + 2000`` and ``M = 0``.
* Not found, or found with the other polarity: ``M = M + 1``. When M reaches
  ``MTM_MARK[11:8]`` (0 is taken as 1) the lock and the candidate are dropped
  and M is cleared, otherwise ``X = k + 2000``.

2000 epochs are 200 symbols, or 2 s. Every accepted mark sets ``string_epoch``
in the dump's annotation and adds one to the string epoch count, and the
measurement unit writes a string epoch record for it. The record tells whether
the mark locked or confirmed the string, so software can ignore the
unconfirmed first detection.

For example a channel in sync finds a mark at k = 5040 and holds it as a
candidate (record with lock 0). At k = 7040 the mark is found again with the
same polarity, the string is locked (record with lock 1), and from then on only
the symbols completing at k = 9040, 11040 and so on are judged. With a miss
limit of 2, two missed marks in a row drop the lock, and the search starts
again at the next symbol.

FIFO entry
~~~~~~~~~~

Last, the symbol is offered to the symbol FIFO, with ``pol``, the pairing and
the lock after the steps above:

=========  ==========================================================
Bits       Field
=========  ==========================================================
[15:0]     Symbol index j
[21:16]    Channel
[24]       Symbol, ``s XOR pol``
[25]       Data bit valid, the pairing is decided and ``j mod 2 = q``
[26]       Data bit, ``s_(j-1) XOR pol`` when bit 25 is set, otherwise 0
[27]       String lock
[28]       Phase lock, set when every one of the ten dumps of the symbol had
           ``loop.phase_lock``
[31]       Entry valid, set in every entry read from the FIFO
=========  ==========================================================

Symbols are the signs of in-phase sums, so before the carrier loop has phase
lock they carry no data. Software should discard the entries with bit 28
clear. The flag is kept per symbol in the channel's state: the dump at
position 0 sets it to its own ``loop.phase_lock``, and every later dump of the
open symbol ANDs its own in. A coasted dump takes part like any other.

The FIFO holds 256 entries. An entry offered while it holds 256 is dropped,
the sticky overflow flag is set and ``IRQ_SYMBOL_OVERFLOW`` is raised. A
read of ``MTM_FIFO`` in the same cycle does not make room for it. At 48
channels the FIFO fills in about 53 ms, so software must read it at least that
often.

Sync check
----------

A wrong symbol phase must not stay until the channel stops. The unit checks
the phase held in two ways, and when either fails the channel returns to bit
sync and starts again from an empty histogram.

Histogram check
~~~~~~~~~~~~~~~

In sync, steps 1 to 5 of Symbol sync go on at every dump, with h and n
cleared at the sync dump. After each compared dump the decision is made with
the same three conditions and the same b and h2. When it holds:

* ``h[p] = h[b]``: the phase held is confirmed, and h and n are cleared.
* ``h[p] < h[b]``: the histogram contradicts the phase held.

A contradiction is decided before the symbol steps of its dump, and those
steps are skipped. The dump makes no symbol, no FIFO entry and no string
epoch, and the channel returns to bit sync (cause 0). With the reset settings
a strong signal confirms the phase about every 300 ms, and a 25 dB-Hz signal
about as often as it took to sync. A zero margin lets a single sign change in
another bin decide, so such settings make a channel return often on a noisy
signal.

String limit
~~~~~~~~~~~~

A correct phase locks the string at the second mark it finds, at most about
430 symbols after sync, and a 25 dB-Hz signal misses a mark now and then. The
unit therefore allows 5 strings (1,000 symbols) without string lock. The
unlocked count U is updated at each complete symbol, last, after the FIFO
entry:

* ``U = 0`` when the string is locked after the steps of this symbol,
* otherwise ``U = min(U + 1, 1000)``.

When U is 1000 and this symbol accepted no mark, the channel returns to bit
sync (cause 1). The check is fixed and has no setting. A symbol that accepted
a mark only delays the return to the next symbol, so the record of that mark
keeps the sync that found it. U counts again from 0 after a lock is dropped
for misses, so a phase that loses its string for 5 strings is also given up.

Return to bit sync
~~~~~~~~~~~~~~~~~~

A return is the last step of its dump. The channel's state is cleared as at a
start, apart from the following, which are kept:

* the previous prompt, as step 4 left it for this dump,
* the wrap state w and t,
* the string epoch count,
* the return count R, which becomes ``min(R + 1, 15)``, and the cause C of
  this return (0 histogram, 1 string limit), shown in ``MTM_CH``.

The symbol index j starts again from 0 at the next sync. The dump is
forwarded with the annotation after the return (no sync, no lock, polarity 0,
no string epoch), and in the first cycle it is offered downstream the unit
sends the loop processor a switch back to 1 ms windows:

==========  ===================================================================
Field       Value
==========  ===================================================================
``ch``      The dump's channel
``gen``     The dump's generation
``epoch``   ``k + 2``, modulo 2^32
``coh_ms``  1
``sync``    0
==========  ===================================================================

It replaces a sync switch that is still pending in the loop processor. The
loop closes its window at the dump with epoch k + 2 and runs 1 ms windows from
there until the next sync sends a new switch.

For example, a channel synced on phase 3 while the signal's symbols start at
phase 8. Its 10 ms windows straddle the symbol edges and its symbols are
mostly wrong, while the sign changes of the prompts keep falling in bin 8.
After about 300 ms at 45 dB-Hz the decision holds with ``b = 8`` and
``h[3] < h[8]``, and the channel returns to bit sync with cause 0. About 300
ms later it syncs on phase 8. Had the histogram never decided, the channel
would have returned with cause 1 at the 1,000th symbol without string lock.

Annotation
----------

Every forwarded event carries ``mtm_ann_t`` with the state after the event:

=======================  ===========================================================
Field                    Value
=======================  ===========================================================
``symbol_sync``          The channel is in sync
``string_lock``          The string is locked
``polarity``             pol
``string_epoch``         This dump completes an accepted mark (0 for other events)
``string_epoch_count``   Accepted marks since the start, 32 bits, wrapping
=======================  ===========================================================

The ``ev`` and ``loop`` parts pass through unchanged.

String epoch record
-------------------

The measurement unit forms a string epoch record (type 4, 2 words) for every
dump with ``string_epoch`` set, while the record writer is enabled. When dump
records are also enabled, the dump record comes first. The header has the
band flag. Word 1 holds:

==========  ================================================================
Bits        Field
==========  ================================================================
[47:0]      String epoch, the dump's sample
[48]        Polarity
[49]        String lock after the mark (1 when it locked or confirmed)
[63:56]     Channel generation
==========  ================================================================

Registers
---------

The window is at 0x2000. The settings ``MTM_SYNC``, ``MTM_PATTERN``,
``MTM_MARK`` and ``MTM_COH`` are write-locked (refused with ``WRITE_LOCKED``)
while any channel is running in the unit, so one run sees one set of rules.
Other offsets answer SLVERR.

==============  ====================  ====  ==================================================================
Offset          Name                  Acc   Fields
==============  ====================  ====  ==================================================================
0x000           ``MTM_SYNC``          RW    [15:0] SYNC_MIN, [23:16] SYNC_MARGIN, [31:24] SYNC_RATIO (2^-4); reset 0x1410_00C8
0x004           ``MTM_PATTERN``       RW    [29:0] time-mark pattern, bit 29 first; reset 0x3E37_5096
0x008           ``MTM_MARK``          RW    [4:0] TOL, [11:8] miss limit in lock; reset 0x0000_0203
0x00C           ``MTM_COH``           RW    [4p+3:4p] coherent length in ms after sync for profile p; reset 0x0000_AAAA
0x010           ``MTM_FIFO``          RO    Pops the oldest entry (layout above), 0 when empty
0x014           ``MTM_FIFO_STATUS``   RW    [8:0] level, [16] overflow, sticky, write one to clear
0x100 + 4 ch    ``MTM_CH``            RO    [0] sync, [1] string lock, [2] polarity, [3] candidate, [7:4] p,
                                            [11:8] R returns to bit sync, [12] C cause of the last return
==============  ====================  ====  ==================================================================

``MTM_CH`` shows the state after the last event the unit finished for the
channel, and reads 0 for a channel that has never started. R and C are cleared
by a start, a stop and a LOST dump like the rest of the state. A write of one to
the overflow flag in the cycle an entry is dropped leaves it set. A read of
``MTM_FIFO`` while entries are still on their way into the FIFO's output
register waits for them, so a read returns 0 only when the level is 0.

Ports
-----

===================  ====  ===================================================
Port                 Dir   Meaning
===================  ====  ===================================================
``i_reg_req``        in    Meander window of the register bus
``o_reg_rsp``        out   Response
``i_cev_valid``      in    Event from the loop processor
``i_cev``            in    The event (``chain_event_t``)
``o_cev_ready``      out   Event taken
``o_cev_valid``      out   Event to the measurement unit
``o_cev``            out   The event with ``mtm_ann_t`` filled in
``i_cev_ready``      in    Taken by the measurement unit
``o_sym_valid``      out   One-cycle strobe of a switch (sync or return), always accepted
``o_sym``            out   The switch (``sym_switch_t``)
``o_irq_overflow``   out   Pulse: a symbol FIFO entry was dropped
===================  ====  ===================================================

Verification
------------

The unit testbench (``dv/unit/meander``) drives chain events of several
channels with random gaps into the unit and takes its output with random
backpressure. A model written from this chapter judges every event as it is
queued, and every forwarded event, annotation, switch and FIFO entry must match
it bit for bit. The dumps come from a signal model with the string structure
(85 meander-coded bits and the time mark per string), a random symbol phase
and string position, a small phase jitter and Gaussian noise, so the switch
phase, the string epochs, the symbols and the data bits are also checked
against the truth. Each scenario is a line of the test list.

=========================  ================================================================
Test                       What it shows
=========================  ================================================================
``meander_regs``           Reset values, field masks, SLVERR for gaps, read-only registers
                           and absent channels
``meander_sync_min``       No sync before the minimum count, sync at the dump that reaches
                           it (margin and ratio 0), the reset values, ``MTM_CH``
``meander_edge``           Alternating data, so every bit edge is a data transition on a
                           meander edge: sync, pairing and every data bit still right
``meander_mark_flip``      One flipped mark symbol: found at tolerance 3, missed at
                           tolerance 0, then found and locked on the next two strings
``meander_polarity``       Inverted prompt: polarity 1 and the transmitted symbols
``meander_restart``        String lock, then a stop and restart in mid-string with stale
                           dumps, latches and a stop of the old generation in flight
``meander_overflow``       256 entries, dropped entries counted by the interrupt, the
                           sticky flag and its clear, write lock of the settings
``meander_epoch_wrap``     Epochs across 2^32: a switch epoch past the wrap on the true
                           phase, and string lock held across the wrap
``meander_false_phase``    A wrong decision forced by the signal, whose first 400 ms carry
                           the symbols 5 ms off: sync on the false phase, a return with
                           cause 0, sync on the true phase and string lock
``meander_forced_phase``   A wrong phase forced onto the unit's decision on a steady signal:
                           a return with cause 0, then sync and string lock on the true phase
``meander_string_limit``   An all-ones pattern that no mark matches: a return with cause 1
                           at the 1,000th symbol without lock, then sync again
``meander_phase_lock``     Phase lock off for 800 ms and for single milliseconds later: bit
                           28 of every entry against the dumps of its symbol
``meander_switch_wrap``    The loop processor's window logic alone: sync and return switches
                           past the wrap kept until their epoch, stale ones dropped
``meander_random``         12 channels, noise, coasted dumps, a LOST dump, inverted
                           channels and 60% output readiness
``meander_all_small``      Every scenario but the weak signals on the small build
``meander_weak``           Four channels from 25 to 45 dB-Hz with the reset settings
``meander_string_record``  The record former's string epoch records: layout, order after
                           the dump record, drops and the sequence number
``meander_lint``           The unit alone on both builds through Verilator, slang and the
                           synthesis rules
``meander_verilator``      The random scenario built and run in Verilator
=========================  ================================================================

Every FIFO entry is also checked against the phase lock of the dumps of its
symbol. On seed 1 all scenarios but the weak signals together
(``make -C dv/unit/meander meander TEST=all``) checked 12,126 FIFO entries
against the model, 2,842 symbols and 1,316 data bits against the signal, with
no false string epoch. The signals of these runs lie between about 38 and 47
dB-Hz.

``meander_weak`` runs four channels at 25, 30, 35 and 45 dB-Hz for 12 s with
the reset settings, and fails on any return to bit sync. The signal model tracks the phase ideally apart from a
jitter of 0.15 rad rms, so this is not a closed loop, and the use-case
testbench remains the judge of the acceptance range. Over seeds 1 to 3 every
channel found the right symbol phase and only true string epochs (5 or 6 each,
4 or 5 of them confirmed), and the symbol errors under string lock were 1 to 6
in about 3,200 symbols.

======  ===================  ===================
C/N0    Sync within (ms)     String epochs found
======  ===================  ===================
25      1,700 to 2,500       5
30      400 to 600           6
35      300 to 400           5 or 6
45      300                  6
======  ===================  ===================

The same four channels ran for 120 s on seeds 1 to 3 to look for needless
returns to bit sync (``make -C dv/unit/meander meander TEST=weak SEED=n
PLUSARGS=+WEAK_MS=120000``). No channel returned, every channel found 59 or 60
of its string epochs with none false, and the symbol errors under string lock
were 69 to 85 in about 46,500 symbols, nearly all at 25 dB-Hz.

Four deliberate test bugs were applied by hand to copies of the unit, one for
each new rule: no wrap count, no contradiction, no string limit and the phase
lock bit stuck at 1. Each made its own scenario fail (``meander_epoch_wrap``,
``meander_false_phase``, ``meander_string_limit`` and
``meander_phase_lock``), and the missing contradiction also fails
``meander_forced_phase``. With the wrap count removed from both the unit and
the model, the truth checks of ``meander_epoch_wrap`` still failed on the lost
string lock. The old unsigned compare of the loop window failed
``meander_switch_wrap``.

The three deliberate test bugs of the unit in the mutant table (rows M37 to
M39) are all caught on this RTL, by ``meander_random`` and
``meander_sync_min`` (``python3 dv/mutants/mutants.py run M37 M38 M39``).

Synthesis of the unit alone at the slow corner against the unit constraints
(``make synth-equiv EQUIV_UNIT=jsh_meander`` with the unit's sources) gave
15,382 cells with 3,529 registers, and the 3.0 ns clock met with 513 ps by the
layout estimate. The latest path runs from the event register into the symbol
sum. Runs of earlier RTL gave between 100 and 433 ps, the lowest on a path
from the reset input, which the unit constraints delay by 40% of the period.

In both builds of this RTL no endpoint of the unit has less than +150 ps of
slack. ``make synth-large`` missed the clock by 260.1 ps on the acquisition
front's resampler, and its 200 worst endpoints end at +138.8 ps. Both builds
were then run with a copy of the synthesis script of ``make synth-large`` and
``make synth-small`` that also lists every endpoint below +150 ps. The large
build has 223 such endpoints and the small build 279 (worst -11.1 ps, in the
acquisition front), and none of them is in the unit.

An earlier netlist of the unit was proved equal to its RTL with the memory
macros compared at their pins. The equivalence step of that target does not
give the macro libraries to the reference, so the proof was run by hand with
them. On this RTL the step ended inconclusive for that reason (the state RAM's
macro has no partner), and the proof by hand was not repeated.
