Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it, working concrete cases through it. Each row below is a fault they could
show, with the fix now in the specification and the test or run that covers
it. Rows DR-13 to DR-18 come from a second pass over the same material, and
rows from DR-19 on are faults that showed up while the units were built and
tested, each with the case that showed it. Rows from DR-37 on come from the
review of the redesigned calibration signal and of the CW notch, and rows
from DR-42 on from the review of the pulse blanker. A
top-level test named here runs in the test list on the small build and, where
it matters, the large one (entries ending in ``_small`` and ``_large``), and
its current result is given in the verification plan.

.. list-table::
   :header-rows: 1
   :widths: 6 7 37 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - High
     - The memory stalls the record path (``AWREADY`` low for 300 us) or
       answers SLVERR. If the event chain waited on AXI, it would back up
       into the loop processor, NCO updates would stop and every channel
       would hit OVERRUN within about 180 us. With SLVERR the event FIFO would
       fill and the chip would hang. A stalled lane could also go on reading
       ring words that the writer had overwritten.
     - The chain never waits on AXI. Records pass through a record FIFO
       sized for one TIC burst and are dropped whole and counted when it is
       full or the writer has stopped on an error. A lane checks the writer
       position during a block and abandons the block with OVERRUN rather
       than read overwritten words (Interface specification, Records, and
       Tracking arithmetic, Lag guard and overrun).
     - ``err_record_stall``, ``err_record_slverr``
   * - DR-2
     - High
     - Channel 5 is stopped and restarted on another slot while its last
       dump is still in the event FIFO and its last block is on a lane. The
       old block overwrites the new context, the old dump reaches the new
       run, and its update lands on the new run's first block.
     - Every start increments the channel's generation, which travels in the
       context, every event and every update, and stale items are dropped.
       A start is refused with BUSY until the previous stop event has left
       the chain (Interface specification, Scheduler window).
     - ``err_restart``
   * - DR-3
     - High
     - A LOST stop from the loop or a host stop takes effect at core time,
       so whether the next blocks run, and whether a TIC latch in them makes
       a record, depends on queue depth. Records stop being reproducible
       whenever a satellite sets.
     - Stops are stamped. A host stop names its stop block and is refused
       with STOP_LATE when late. A LOST stop rides on the dump's update and
       takes effect at its apply block (Tracking arithmetic, Words and
       updates).
     - ``err_stop_tic`` on three seeds, host stops only. A LOST stop cannot
       occur within the 20 ms of signal a top-level test may cover, because
       the C/N0 period is at least 50 ms. The unit tests cover its two halves
       (``loop_model``: the stop bit on the update, bit-exact with the model;
       ``sched_large``: the stop taking effect at its apply block), but LOST
       near a TIC at the top level is not yet covered.
   * - DR-4
     - High
     - Bias tables, slot ratios or loop profiles written while channels run
       take effect at core time, so one TIC's records can mix two bias
       tables and a run cannot be reproduced.
     - Bias tables are double-buffered and a commit names its first TIC. A
       second commit waits a full TIC. Other tables in use are write-locked
       (Interface specification, NCO window).
     - ``err_bias_commit``, ``err_cmd_results``
   * - DR-5
     - High
     - In pull-in with 1 ms windows, atan2 of cross and dot across a meander
       or data edge reads about +-pi, a false 500 Hz error every 10 to 20 ms
       that kicks the FLL-assisted PLL.
     - Lanes also dump the first-half prompt, and the FLL discriminator
       works between the two halves of one epoch. After symbol sync the
       data-insensitive form is used across windows.
     - ``loop_large`` and ``loop_small`` (pull-in from 250 Hz and 400 Hz
       with data and meander on, and the Doppler step at data edges),
       ``loop_pullin``, ``loop_jitter``. The switch to the window form after
       symbol sync is checked bit-exactly in ``meander_uc4`` and at the top
       level in ``top_meander_switch``. Before symbol sync the filter now also
       takes the window form once frequency lock is set (Loop processor,
       Discriminators), which this review has not covered.
   * - DR-6
     - High
     - Calibration runs while 20 L1 channels track at 35 to 45 dB-Hz. The 14
       strong test signals raise the noise floor by about 22 dB and put a
       copy of each channel's own code on its slot, so channels are pulled
       off or lost and their records are corrupt without a flag.
     - The calibration interval is stamped in samples, and tracking channels
       of the band coast through it with flagged records (Bias calibration,
       Tracking channels during a run).
     - ``top_cal_tracking_large``: every dump whose integration overlaps
       the interval is coasted and flagged, bit-exact with the model,
       including the first dump after the generator stops.
   * - DR-7
     - High
     - With one code phase for all slots, slots an even number apart turn
       through whole carrier cycles per ms, so their cross terms repeat every
       ms and never average out. A noise-free model shows 7 to 10 ns of bias
       on the worst slot.
     - Each slot carries a per-epoch Hadamard sign times (-1)^(slot x
       epoch), removed by the loop processor, so every cross term cancels
       over the window (Bias calibration, Test signal).
     - ``cal_top_small`` and ``cal_top_large``: 14 slots at once through the
       design with one sample of extra delay, worst code error 1.02 and
       1.19 ns at 4 bits. The testbench's ``cal_run`` with random delays is
       listed in the known issues (DR-8)
   * - DR-8
     - Medium
     - The 14 equal slots add to a pulse every 1.78 us with an 11.5 dB crest
       factor. A 1- or 2-bit ADC clips it, and third-order products land on
       other slots with their delays.
     - Slot start phases from a low-crest-factor table. The residual is
       measured against ADC width, because the signs do not cancel
       third-order products.
     - ``top_cal_run_small``, ``top_cal_run_large`` and
       ``top_cal_width1_small``, ``top_cal_width3_small``,
       ``top_cal_width4_small``. Every width misses 1 ns (Known issues)
   * - DR-9
     - High
     - The sequencer starts the generator and then its channels fail
       admission, an ADC reset stops them or the marker is lost. It waits
       forever with the generator on. The small build at 24 MS/s would need
       336 MS/s for 14 channels against a 300 MS/s limit.
     - Admission is checked before the generator starts. A reserved channel
       stop, an ADC reset, a lost marker or a timeout aborts the run with
       the generator off. Tables are committed only when every slot is
       solved, and the small build calibrates in batches (Bias calibration,
       Sequence).
     - ``cal_seq`` and ``cal_seq_small``: refusal by admission, every abort
       cause with the generator off and no commit, batches of five. At the
       top level ``top_cal_refused_small``, ``top_cal_abort_channel_small``,
       ``top_cal_abort_band_small`` and ``_large``,
       ``top_cal_abort_adc_reset_small``, ``top_cal_abort_overrun_small``,
       ``top_cal_abort_timeout_small`` and ``top_cal_batch40_small``, the
       last a known issue for its length. On the large build the aborts and
       refusals run with band 1 calibrating beside band 0
       (``top_cal_refused_large``, ``top_cal_abort_channel_large`` and the
       other ``top_cal_abort_*_large``)
   * - DR-10
     - High
     - An ADC reset or FIFO overrun on L2 loses samples while the sample
       index runs on, so every later L2 latch sits microseconds after the L1
       latch of the same TIC. That is a pseudorange error of kilometres with
       no flag.
     - Dropped samples are counted and the index advances by exactly that
       count. Each band has a time-base generation in every record, which
       increments with an interrupt on overrun or ADC reset, and the TIC
       record carries both band indices from one core cycle (Interface
       specification, Sample input and time base, Resets).
     - ``err_fifo_overrun``, ``err_reset_adc``, ``err_overrun_long`` (the
       generation now steps once per break, so a long overrun cannot wrap it)
   * - DR-11
     - High
     - A signal 0.25 chip off a cell of a 1,024-cell search and 250 Hz off a
       Doppler bin loses 3.4 dB, giving Pd 0.85 at 39 dB-Hz. With random
       placement the Pd 0.9 point sits 1.8 dB from the ideal curve, beyond
       the 1 dB allowed.
     - Two IFFT pipelines, one fed with a half-sample linear phase, give
       2,048 code cells per ms in the same search time. The worst cell loses
       2.1 dB.
     - ``fft_corr_found`` (a delay that lands in an odd cell), ``acq_corr_rtl_stats``,
       ``acq_detect_short``, ``acq_detect_centre_short`` and ``make -C
       dv/unit/fft_detect detect`` and ``detect_centre``. With the satellite
       on a cell the Pd 0.9 point sits 0.90 dB from the curve of a cell, and
       with uniform placement 0.82 dB from the band-limited placed curve
   * - DR-12
     - Medium
     - A radix-2^2 SDF FFT outputs in bit-reversed order, so a plain second
       pipeline cannot take its output as it comes, and the peak search
       needs natural order.
     - The FFT is decimation in frequency (natural in, bit-reversed out) and
       the IFFTs are decimation in time (bit-reversed in, natural out).
     - ``fft_random``, ``fft_gaps`` and ``acq_fft_model``, both orders against
       NumPy and an exact DFT
   * - DR-13
     - High
     - The calibration solve scales the early-minus-late ratio by
       (2 - d)/2, which assumes a sharp correlation triangle. At 20 MS/s and
       0.1 chip the loopback passes at most +-10 MHz, the slope is 0.90 of the
       assumed one, and a 20 ns delay solves to 18.6 ns. That error alone
       (1.4 ns) exceeds the 1 ns budget.
     - The ratio is turned into a delay by an odd cubic whose coefficients
       software fits for the sample rate, spacing and front end. The fit
       error (0.02 ns in this case) is in the budget (Bias calibration, Code
       offset solve).
     - ``loop_cal``, ``top_cal_run_small`` and ``top_cal_run_large``. One
       curve per band does not fit every slot of the band (Known issues)
   * - DR-14
     - High
     - A tracking channel's dump whose epoch sample lies after the generator
       stops but whose integration overlaps the run carries up to 0.9 ms of
       80 dB-Hz test signal and is not coasted. The stop crosses a
       synchronizer, so the model and the design can disagree on the
       interval's end.
     - The generator marks its last sample as well as its first. Every dump
       whose integration overlaps S0 to S1 plus the loopback latency is
       coasted and flagged (Bias calibration, Markers and Tracking channels
       during a run).
     - ``top_cal_tracking_large``, ``top_cal_exact_small`` and
       ``top_cal_exact_large`` (S0, S1 and the interval end)
   * - DR-15
     - Medium
     - One strong satellite midway between Doppler rows fills all four peaks
       of its slot from neighbouring rows and code cells and hides a second
       satellite in the same slot.
     - Candidates within one chip and 1 kHz of a stronger peak are merged
       into it (Acquisition, Peak merge). Sidelobes more than 1 kHz away can
       still take a place.
     - ``fft_corr_between``, ``fft_corr_apart``, ``top_acq_antipodal_small``
   * - DR-16
     - High
     - A snapshot that lost samples (a memory stall at 40 MS/s, an ADC reset
       during the capture) is searched as if it were continuous and gives
       wrong code phases without a flag.
     - The capture is aborted with its cause and an interrupt on buffer
       overflow, dropped samples, a time-base change or a write error, a
       search of an incomplete snapshot is refused, and the buffer absorbs a
       stall of 88 us at 40 MS/s (Acquisition, Capture and Search).
     - ``top_acq_abort_stall_small``, ``top_acq_abort_overrun_small``,
       ``top_acq_abort_adc_reset_small``, ``top_acq_abort_write_error_small``
       and ``acq_front_aborts``, each followed by a refused search
   * - DR-17
     - Medium
     - Calibration needs 21 ms of signal (the reserved channels start after
       S0 and the 20-epoch window is aligned to generator epochs), but a
       top-level test covers at most 20 ms, so the acceptance case cannot be
       run.
     - Windows of whole generator epochs inside 20 ms of signal, with the
       reserved channels started in the ring's past so that their first whole
       epoch opens the window (DR-37): one batch of 20 epochs, or two of 10
       where admission needs batches (Bias calibration, Sequence).
     - ``top_cal_exact_small`` and ``top_cal_run_small`` complete within 20
       ms, and so does the small build's batched run at 40 MS/s
       (``top_cal_batch40_small``)
   * - DR-18
     - High
     - A bias commit accepted after the writer passed its TIC mixes two
       tables in one TIC, and a host NCO update accepted after the writer
       passed its apply block applies at a time that depends on the lanes.
     - Already in the specification. A commit for a TIC below
       ``TIC_COUNT`` is refused with COMMIT_LATE and an update with an
       apply block below W with UPDATE_LATE (Interface specification, NCO
       window and Scheduler window). Lanes read only blocks below W and
       records look up their table by TIC number, so an accepted commit or
       update can still be applied exactly.
     - ``err_bias_commit``, ``err_update_late``
   * - DR-19
     - Medium
     - A requester that holds valid from one register request into the next
       can make a unit answer a request twice or never, depending on the
       order in which the simulator evaluates the two sides.
     - The register slave leaves an idle cycle after every response, and
       every unit that answers the register bus asserts it (Host interface).
     - ``reg_back_to_back_small``, ``reg_back_to_back_large`` and
       ``reg_back_to_back_verilator``, 81 back-to-back requests in both
       simulators
   * - DR-20
     - Medium
     - A capture accepted while a search reads the snapshot back overwrites
       the samples being searched.
     - A capture is refused with BUSY while a search runs (Acquisition,
       Capture).
     - ``acq_front_refusals``
   * - DR-21
     - High
     - A read error on the readback ID stops the front, and the correlator
       waits for its next slot forever.
     - The front still offers every slot of the mask, and the search ends
       aborted with its cause (Acquisition, Search).
     - ``acq_front_search_errors``, ``top_acq_read_error_small``
   * - DR-22
     - Medium
     - From a random start state, RAM enables of the FFT delay lines and the
       baseband RAM fire with out-of-range addresses in the first cycles of
       reset.
     - RAM enables are gated with the reset.
     - ``err_random_init_small``, ``err_random_init_large``,
       ``fft_corr_random_start``
   * - DR-23
     - High
     - An ADC reset with the generator enable still high restarts the test
       signal, and a marker sent in the first samples after an ADC reset is
       dropped by the input FIFO, so S0 is never seen.
     - An ADC reset turns the generator off until a new run, and a run
       enables the generator only once the band's sample index has moved
       (Bias calibration, Enable, stop and resets).
     - ``cal_gen``, ``top_cal_abort_adc_reset_small``
   * - DR-24
     - Medium
     - The 8-bit time-base generation steps on every drop report, so a long
       overrun wraps it and two breaks can show one value.
     - The generation steps once per break, a drop report or ADC reset after
       4,096 clean samples (Interface specification, Sample input and time
       base).
     - ``err_overrun_long_small``, ``err_overrun_long_large``
   * - DR-25
     - Medium
     - A channel started from an acquisition result (up to 250 Hz and half a
       chip off at 39 dB-Hz) pulls in on the half-epoch FLL, which has about
       180 Hz of noise per 1 ms window there. Pull-in took up to 2.2 s, and
       at 35 dB-Hz a quarter of the trials did not lock in 3 s.
     - Before symbol sync the filter takes the window form once frequency
       lock is set, and the metric keeps the half-epoch form so that the
       +-1 kHz range stays (Loop processor, Discriminators).
     - ``loop_pullin``, ``loop_pullin_profiles`` (third-order PLL, 5 Hz
       FLL, 8 and 40 MS/s)
   * - DR-26
     - High
     - A channel tracks across the wrap of the 32-bit epoch count (49.7
       days). The symbol phase was the epoch modulo 10, and 2^32 is 6 modulo
       10, so the phase moved by 6 ms and string lock was lost. A switch
       epoch past the wrap also looked stale to the loop processor, which
       dropped it.
     - The meander unit counts the wraps of each channel modulo 5 and takes
       the residue of the extended count (Meander and time mark, Epoch
       wrap). The loop processor compares switch epochs modulo 2^32 (Loop
       processor, Coherent windows).
     - ``meander_epoch_wrap``, ``meander_uc4_epoch_wrap``,
       ``meander_switch_wrap``
   * - DR-27
     - High
     - A wrong symbol-sync decision (a false histogram peak or a signal
       whose phase changed) stayed until the channel stopped, and the
       string never locked.
     - In sync the histogram goes on, and a peak outside the phase held, or
       1,000 symbols without string lock, return the channel to bit sync
       with a switch back to 1 ms windows and the cause in ``MTM_CH``
       (Meander and time mark, Sync check).
     - ``meander_false_phase``, ``meander_forced_phase``,
       ``meander_string_limit``
   * - DR-28
     - Medium
     - Before phase lock the symbol FIFO fills with symbols of no meaning,
       and no field of the entry tells them apart.
     - Bit 28 of the entry is set when every dump of the symbol had phase
       lock (Meander and time mark, FIFO entry).
     - ``meander_phase_lock``
   * - DR-29
     - High
     - The product P was clamped to 15 bits, which allowed an inverse output
       of 23,170 and a cell power of 5.4 x 10^8 per block. Eight such blocks
       saturate the 32-bit accumulator, the peak becomes a plateau and is
       reported at its lowest cell, a wrong code phase.
     - A bin of the block spectrum above the excision limit is zeroed, so a
       kept bin has a modulus of at most 512, the parts of P stay within
       5,897, a cell power is at most 3.5 x 10^7 per block and 20 blocks use
       16% of the range, whatever the input (Acquisition, Arithmetic).
       ``a_no_saturation`` asserts it.
     - ``fft_corr_strong``, ``fft_corr_full_scale``, ``top_acq_strong_small``
   * - DR-30
     - High
     - A CW tone in a slot drove the clamped product bins to the clamp, and the
       residue of the clamp came back in every cell in the same pattern every
       block, so it raised the threshold and could build up into false peaks.
     - A bin above the block's excision limit, or loud in two blocks of a row
       in a row, is zeroed before the product. A tone up to 5 dB above the
       baseband noise costs at most 1 dB and gives no passing peak at a wrong
       cell (Acquisition, Narrowband interference). A tone that clips the
       8-bit baseband shows in the clipped count of the record and is a known
       issue.
     - ``acq_tone``
   * - DR-31
     - Medium
     - A search whose ``ACQ_RATE`` belongs to another sample rate than the
       snapshot's stretches the baseband time axis, so every satellite is
       reported at a wrong code phase without a flag.
     - A search is refused with RATE_MISMATCH unless ``ACQ_RATE`` x
       ``ACQ_CAP_KHZ`` lies within 2^29 of 2^42 (Acquisition, Resampling).
     - ``top_acq_rate_mismatch_small``, ``acq_front_refusals``,
       ``acq_front_search_fast``
   * - DR-32
     - High
     - At 30 dB-Hz frequency lock was set within 92 ms in every pull-in
       trial, whatever the error, because the averaged signed reading of the
       frequency discriminator goes to zero on noise. The filter then took
       the window form, which aliases beyond 250 Hz, and 2 of 100 trials
       from acquisition errors locked. The 16-window phase metric could not
       tell a 30 dB-Hz lock from noise either.
     - Frequency lock also needs the mean angle of the discriminator below
       its noise level in a 32- or a 256-window average, and the signed
       metric averages 256 windows once locked. The phase metric averages
       64 windows, and 256 in PLL with 1 ms windows (Loop processor, Lock
       detectors).
     - ``loop_false_lock``, ``loop_pullin_30``, ``loop_model``
   * - DR-33
     - High
     - Use case 3 with all 14 slots on one code phase: at 1 bit the worst
       code residual was 24.5 ns (``top_cal_width1_small``). The ADC
       multiplies each slot by the envelope of the others, which dips at
       their chip edges, and those edges sat inside every slot's
       early-minus-late window within the 20 ns delay spread, so each slot
       was pulled towards the other slots' delays. No sign pattern removes
       this, because an envelope has no sign.
     - With the spread bit of ``CAL_CHANNELS`` set, every slot runs its code
       ahead by i/14 chip, so the other slots' edges stay at least 140 ns
       from a slot's own, and the Hadamard rows are chosen so that no
       third-order product of three other slots lands on a slot with its row
       (Bias calibration, Test signal). The residual at 1 bit fell to 5.9
       ns, and the target is still missed at every width (Known issues).
     - ``top_cal_width1_small`` and the other width tests,
       ``dv/scripts/cal_truth.py --offsets 0`` against ``--offsets 1``
   * - DR-34
     - Medium
     - A core reset in mid-run zeroed the generator's carrier words and chip
       rate before the generator saw its enable drop, so the DAC held one
       sample for three ADC edges instead of moving on.
     - The generator configuration is left out of the core reset (Bias
       calibration, Enable, stop and resets).
     - ``top_cal_core_reset_small``
   * - DR-35
     - Medium
     - An ADC reset stops the generator and leaves it waiting for a low
       enable. A core reset followed at once by a start could raise the
       enable again before the generator had seen it low, so the run was
       accepted and no S0 ever came.
     - A ready level from the generator, low in and after a core reset until
       the generator is idle and has seen its enable low, makes the start
       judge answer BUSY (Bias calibration, Enable, stop and resets).
     - ``top_cal_reset_start_small`` and ``_large``
   * - DR-36
     - Medium
     - With the input FIFO held, S1 (or S0 of a run aborted before it) can
       reach the core after the sequencer's 256-cycle wait, and the run
       ended without saying that its interval was incomplete.
     - A run whose generator was enabled and that ends without both markers
       ends with cause MARKER and ``IRQ_CAL_ABORT`` (Bias calibration,
       Stops).
     - ``cal_seq``, ``top_cal_late_marker_small`` and ``_large``
   * - DR-37
     - High
     - Reserved channels started at the block after S0's block, inside
       generator epoch 0, so their first whole epoch was epoch 1 and a window
       of 20 epochs ended 21 ms after S0. Two batches of 10 epochs at 40 MS/s
       ended at about 22 ms, against the 20 ms of signal of use case 3.
     - Each batch starts at a block in the ring's past, just before its
       window, with the phases taken back to that block, so the channel's
       first whole epoch opens the window. The generator sends each slot only
       in its batch's window and stops by itself after the last one (Bias
       calibration, Start of a batch).
     - ``cal_seq`` and ``cal_seq_small`` (every start block and phase),
       ``cal_gen`` (the stop at KEND), ``top_cal_batch40_small`` and the
       top-level runs with S1 - S0 of at most 20 ms
   * - DR-38
     - High
     - With carrier offsets of q(i) = i^2, slot 6 lands on slot 4 at 20 ms
       on L1 (a mismatch that is a multiple of the 20 grid steps between the
       1 kHz code lines) and leaves about 2 ns with no quantizer, and slots
       (5, 2, 7) land their third-order product on slot 0. At 10 ms no law
       keeps 14 slots apart on 10 residues.
     - The offsets come from a generated table with p(m) = q(m) + (N / 2) m
       distinct modulo N and q(a) + q(b) distinct modulo N over pairs of
       equal a + b, indexed by the position in the batch, and a batch of more
       than 10 slots needs a window of a multiple of 20 epochs (Bias
       calibration, Why the offsets cancel).
     - ``make -j4 -f dv/scripts/cal_truth.mk cal_truth_table`` (under 0.1
       ns with no quantizer, 1 to 4 bits, three seeds), ``cal_gen`` and the
       top-level width tests
   * - DR-39
     - High
     - Two notch register writes six core cycles apart at 40 MS/s apply on the
       same sample or on two, depending on the FIFO and the clock crossing, so
       the model cannot reproduce the dumps of that band.
     - The notch settings are staging registers, committed together at a band
       sample index named by the host and refused with COMMIT_LATE when that
       sample has passed, as NCO updates are (CW notch, Commit).
     - ``notch_commit`` (unit), ``top_notch_commit_small`` and ``_large``
   * - DR-40
     - High
     - An ADC reset or an overrun loses the S1 marker, so a bypass switched by
       markers stays on for all later traffic, and the test signal still
       reaches an adapting section for up to ``CAL_LATENCY`` samples after S1.
     - The bypass follows the sequencer's interval [S0, S1 + ``CAL_LATENCY`` +
       1), which the sequencer ends on an abort, a timeout or an input break
       (CW notch, Calibration bypass).
     - ``top_notch_cal_small``, ``top_notch_cal_adc_reset_small``
   * - DR-41
     - Medium
     - An adaptation step on every sample closes a loop of about six cycles
       (gradient, phase add, sine table, coefficient multiply, two adds), which
       does not fit the four-cycle slot of a sample.
     - The step uses the gradient of the sample before, so the gradient of
       sample n first moves the coefficient of sample n + 2, and the model
       copies that delay (CW notch, Adaptation).
     - ``notch_adapt`` (unit, against the model), ``make synth`` with the
       notch in both builds
   * - DR-42
     - High
     - An overrun restarts the mean from its register value set 4 dB below
       the real level. The window sum of plain noise passes the threshold, the
       mean freezes while blanking, the blanker releases after the maximum
       length with the mean still frozen, and the detector never falls again,
       so no pulse is blanked until the host acts. A steady tone that switches
       on does the same.
     - The mean follows every sample while the blanker is released and is
       kept across input breaks and commits, and the register value is loaded
       only by the first commit after a core reset (Pulse blanker, Detector).
     - ``blanker_level_step`` (unit, against the model, a 6 dB step and a tone
       switched on, release, recovery and later pulses blanked),
       ``top_blank_release_small``
   * - DR-43
     - High
     - A section locked on a 20 dB tone (K = 8) is fed zeros over 460-sample
       blanked runs at 2,500 pulses a second. Its memory decays, the tone leaks
       back after every pulse and the notch depth falls to about 20 dB.
     - A flagged sample enters each section as its own prediction a xp,
       rounded as p, adds no gradient and no detection power, and keeps its
       flag (CW notch, Flagged samples).
     - ``blanker_notch_pulses`` (unit, bit-exact against the model, 53.9 dB
       with a 4% train against 53.9 dB for the tone alone),
       ``top_blank_notch_small``
   * - DR-44
     - Medium
     - A 2 ms burst blanks a whole epoch. E = P = L = N = 0 reach the FLL as
       atan2(0, 0), the DLL as 0/0 and C/N0 as log2(0), and phase lock drops.
     - Lanes count samples and flagged samples per half-epoch, the counts
       travel in the dump event, and a dump with more than half of its samples
       flagged, or a wholly flagged half, is coasted as in calibration, with
       flag 2 in its records (Loop processor, Coasting for blanking).
     - ``loop_model_blank`` and ``_small`` (every update and annotation against
       the model), ``top_blank_burst_small``, ``loop_blank_burst`` (locks kept
       in PLL at 40 and 35 dB-Hz through whole-epoch, half-epoch, 10% and 60%
       bursts) and ``loop_blank_burst_sweep`` (a known issue)
   * - DR-45
     - Medium
     - At 8 MS/s with P = 16 and Q = 200, 2 us pulses at 10% duty merge into
       one blanked run while the detector is high a fifth of the time, so a
       maximum length on the detector's run never expires and the band stays
       blanked for as long as the train lasts.
     - The maximum length applies to the run of would-be flags, so merged
       pulses count as one run, and the release holds until that run ends
       (Pulse blanker, Maximum length).
     - ``blanker_merge`` (unit, release, status bit and interrupt against the
       model), ``top_blank_release_small``
   * - DR-46
     - Medium
     - A blanker enable committed for a future sample is accepted at 2 bits,
       then the format is set to 1 bit before that sample, which a check on an
       enabled blanker alone lets through.
     - A commit that enables the blanker at 1 bit and an ``IN_CTRL`` write of
       1 bit while an enable is staged, pending or in force are both refused
       with CONFIG_REJECTED (Pulse blanker, Settings and commit).
     - ``blanker_one_bit`` (unit, both orders and the commit at 1 bit)
