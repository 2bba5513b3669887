Verification plan
=================

We verify Jinsha-GNSS against its specification, not against its RTL. The
reference model is a set of SystemVerilog classes written from the interface
specification, the tracking arithmetic and the unit chapters, and it
reproduces every correlator dump and record bit for bit from the samples that
entered the design and the stamped register writes. The top-level testbench
is class-based and constrained-random. It drives the ADC ports, the register
slave and a memory model behind the AXI master, and a scoreboard compares
what reaches memory with the model. Only the hardest units get a testbench of
their own.

Every test prints PASS or FAIL, exits nonzero on failure and has a cycle
watchdog that fails it when it stops making progress. Each test runs on fixed
seeds, so a failure can be replayed, and covers at most 20 ms of signal.
``make test`` runs every entry of the test list. An entry marked as a known
issue runs and is reported but does not fail the target, and the known-issues
list gives its reason.

Unit tests
----------

==================  ===========================================================================
Unit                What its testbench checks
==================  ===========================================================================
Common library      FIFOs and RAM wrappers under random traffic with backpressure on both
                    sides, and a reset of either side of the async FIFO in mid-traffic with an
                    access in the first cycle after it
Sample input        Formatting of every width and encoding, AGC bins, ring banking, FIFO
                    overrun counting and the sample index
Correlator lane     Dumps, first-half prompt and TIC latches of one channel against a
                    sample-by-sample model, for spacings from 0.05 to 1 chip
Slot NCO bank       Word formulas, pending updates and their apply block, bias commits
Lane scheduler      Commands and their result codes, admission, dispatch order, the update
                    gate and the lag guard, with a formal proof that no sample is lost,
                    repeated or reordered per channel at small sizes
Loop processor      Pull-in from 250 Hz and 400 Hz with data and meander on, PLL jitter at
                    35 and 45 dB-Hz against the thermal-noise formula
Measurement, host   Records of every type, record FIFO drops, ring wrap, TIC generation,
                    interrupts and the register slave
Acquisition front   Snapshot layout, every abort cause and refusal, resets, and tone searches
                    at 8, 16.368 and 40 MS/s whose blocks match a NumPy model exactly, alone
                    and together with the FFT correlator
Meander, string     Every annotation, switch, FIFO entry and register answer against the
time                chapter model on sample-level dumps of 25 to 45 dB-Hz, and the symbol
                    phase and every string epoch against the truth (String time, below)
==================  ===========================================================================

Top-level tracking tests
------------------------

These tests compare every dump record and measurement record with the model:

* one channel of one band from ADC to records on the small build,
* 48 channels at 20 MS/s on the large build and 14 on the small build, with
  zero overruns,
* two antipodal satellites sharing one slot, an NCO update landing on a code
  epoch, 16.368 MS/s (a non-integer number of samples per chip), 8 and 40
  MS/s, and 1-bit and 4-bit samples in every encoding.

Error, limit and reset tests
----------------------------

These tests run at the top level in the same testbench. Wherever a run goes on
after the error, every record that reached memory is still compared with the
model. Every record the model formed must then be either in memory or counted
in ``REC_DROPPED``, and ``REC_DROPPED`` can never be below the sequence gaps.
Where the design stops channels on its own (INPUT_LOST), the model takes the
stop block from ``CH_BLOCK``, the reason must match, and the block must lie
within 15 blocks below the writer block at the break. Records formed near a
break of the time base may carry the old or the new generation, and later ones
must carry the new one. Each test runs on the small build, and on the large
build where a second band or four lanes change what is checked (the test list
names them ``_small`` and ``_large``).

============================  ==================================================================================
Test                          Stimulus and checks
============================  ==================================================================================
``err_admission``             Starts channels up to the admission limit at rates just inside and just outside it
                              (small build 14 channels at 21.4 MS/s accepted, 21.5 MS/s refused for the 14th;
                              large build 48 channels at 24.975 MS/s accepted, 24.976 MS/s refused). Rate and
                              core clock writes that would break the rule are refused. ``LOAD_KHZ`` follows
                              every start and drops back after the stop events leave the chain.
``err_cmd_results``           Every result code from a directed command, the order of the checks when a command
                              breaks several rules, ``CMD_RESULT`` fields, ``REFUSAL``, ``IRQ_CMD_REFUSED``,
                              locked tables (slot words, ratios, profiles, ring and TIC registers) and SLVERR
                              with read data 0 for unmapped addresses, absent bands and channels, and the
                              reserved windows.
``err_update_late``           Host updates of an open-loop channel timed to land within a few cycles of a block
                              edge, with apply blocks around W. An update is refused with UPDATE_LATE only when
                              its block is below W, and every accepted update takes effect exactly at its block.
``err_bias_commit``           Bias commits mid-run with TICs every 1 ms. Every measurement record of a TIC uses
                              one table, the commit's table from its TIC on. COMMIT_LATE below ``TIC_COUNT`` or
                              with the TIC off, BUSY for a second commit, WRITE_LOCKED for a staged write while a
                              commit is pending, ``IRQ_BIAS_COMMITTED`` and the pending bit.
``err_record_stall``          Full traffic with dump records on, and ``AWREADY`` held low for 300 us. Tracking
                              goes on, no channel stops, dumps stay bit-exact, dropped records are counted and
                              raise ``IRQ_REC_DROP``.
``err_record_slverr``         Full traffic and SLVERR on record writes. The writer stops with ``REC_STATUS`` and
                              ``IRQ_REC_AXI_ERROR``, later records are dropped and counted, no channel stops,
                              and after the host clears the status the writer resumes at the right offset.
``err_ring_full``             A small ring that the host does not drain. Records wait, then drop whole.
                              ``RING_WR`` never reaches ``RING_RD``, ``IRQ_REC_THRESHOLD`` rises at the threshold,
                              and writing resumes once the host advances ``RING_RD``.
``err_restart``               Channels stopped and restarted on another slot while their dumps are in the
                              chain and a block is on a lane. BUSY until the stop event has left the chain, the
                              generation increments, and nothing of the old run reaches the new one.
``err_stop_tic``              Host stops with stop blocks just before, on and just after the block of a TIC
                              sample, on three seeds with different traffic. Latch records exist exactly for
                              the TICs below the stop sample.
``err_fifo_overrun``          The ADC clock of one band runs faster than the core clock for a short burst. Drops
                              are counted, the index advances by exactly the count, the overrun flag and the
                              time-base generation are set, the band's channels stop with INPUT_LOST, the other
                              band runs on bit-exact, and new channels on later blocks are bit-exact.
``err_reset_adc``             An ADC reset of one band alone in mid-traffic. The band's channels stop with
                              INPUT_LOST, its generation increments with ``IRQ_TIMEBASE_Bb``, the index goes on
                              without a jump, a sample offered in the first cycle after the reset is not taken,
                              and the other band runs on bit-exact.
``err_overrun_long``          An overrun of more than 400 drop reports, a second one well within a ring of
                              samples after it and a third after more than a ring of clean samples. The
                              generation steps once for the first two and once for the third, and
                              ``IRQ_TIMEBASE_Bb`` rises on each step only. New channels afterwards are
                              bit-exact.
``reg_back_to_back``          AXI4-Lite writes and reads to a register of every unit window, the holes and a
                              missing band, with each valid held from one request into the next, alone and
                              with writes and reads waiting together. Every response and read value matches
                              the register fields. It also runs in Verilator (``reg_back_to_back_verilator``).
``err_reset_core``            A core reset in mid-traffic with a record write waiting for ``AWREADY``. No AXI
                              valid or ready while the reset is low and in the cycle after, a register access in
                              that first cycle completes once allowed, every register reads its reset value, and
                              a new run after the reset is bit-exact from sequence number 0.
``err_reset_core_inflight``   The same checks with slow write data and late write responses, so that the reset
                              finds a burst half written and a response owed. The memory model forgets both at
                              the reset.
``err_random_init``           The design starts from a random two-state value in every flop and memory. After
                              reset every register that configuration does not touch reads its reset value, and
                              a short tracking run is bit-exact.
============================  ==================================================================================

Some error cases cannot be reached at the top level within these rules:

* A C/N0 period lasts at least 50 ms, so within the 20 ms of signal a
  top-level test may cover no record carries a C/N0 or code lock and no LOST
  stop can occur. The top-level tests compare these fields as 0. C/N0, code
  lock and LOST are checked only by the loop processor testbench, and LOST
  stops near a TIC by neither.
* A saturated drop count needs the core to read nothing for 65,535 ADC cycles,
  which the testbench cannot arrange without stopping the core clock.
* The testbench always writes with all byte strobes set, so the rule that other
  strobes act as a full write is not exercised at the top level.
* ``o_irq`` is not observed at the top level. The tests read ``IRQ_STATUS``.
* A lane that abandons a block because the writer overtook it cannot be
  provoked at an admitted load. The lane testbench covers it
  (``lane_abandon``).

String time
-----------

Use case 4 is judged in a unit testbench of the meander unit
(``dv/unit/meander_uc4``), because a string lasts 2 s and a top-level test
covers at most 20 ms. A NumPy script (``dv/scripts/gen_strings.py``) writes the
truth of each seed: 50 bit/s random data with the meander and a time mark at
the end of every string, one satellite per C/N0 at a random string position and
carrier phase near 0 or half a cycle. The testbench turns the truth into 1 ms
dumps in one of two ways:

* Sample level (the default). The truth is sampled at 8 MS/s with 2 bits in
  Gaussian noise, and the model's channel and loop classes turn the samples
  into dumps and loop annotations. The channels run open loop on the truth's
  NCO words, so no closed PLL is involved.
* Dump level (``+DUMP_LEVEL``). Each prompt is the truth symbol at the
  carrier phase with a jitter of 0.1 rad rms, in Gaussian noise scaled to the
  C/N0 over 1 ms. It is cheap enough for two satellites per C/N0 and six
  strings, and it drives the phase-lock flag of the loop annotation on and off.

The chapter model (``jsh_mtm_model``, written from the Meander and time mark
chapter alone) judges every forwarded event, annotation, switch, symbol FIFO
entry and register read bit for bit. The truth judges the model: every sync
switch must name the true symbol phase, every accepted mark must lie on a true
string boundary with the true polarity, and every mark within tolerance whose
first symbol follows a sync dump must be accepted. A return to bit sync on the
true phase is counted as false, and the marks it then misses still count. The
testbench's README lists the remaining checks.

The figures are 60 seeds of 10 s of the sample-level source with the reset
settings (``make -C dv/unit/meander_uc4 -j2 sweep``). Bounds are one-sided 95%
Clopper-Pearson limits, and a tracked string is 2 s after sync.

======  ================  =========  =====  =====  =========  ======================  ===================
C/N0    Sync within (ms)  Expected   Found  False  Miss rate  False epochs per        Symbol errors
                                                              tracked string          in string lock
======  ================  =========  =====  =====  =========  ======================  ===================
25      681 to 7,305      238        238    0      <= 0.013   0 of 243, <= 0.013      283 of 29,246
30      253 to 659        274        274    0      <= 0.011   0 of 286, <= 0.011      1 of 37,349
35      201 to 361        285        285    0      <= 0.011   0 of 292, <= 0.011      0 of 38,172
40      201 to 302        283        283    0      <= 0.011   0 of 293, <= 0.011      0 of 38,845
45      201 to 331        277        277    0      <= 0.011   0 of 292, <= 0.011      0 of 38,514
======  ================  =========  =====  =====  =========  ======================  ===================

Over all five C/N0 values that is 1,357 of 1,357 string epochs with no false
one, a miss rate of at most 0.0023 and at most 0.0022 false epochs per tracked
string. Every channel found the true symbol phase. At 25 dB-Hz sync can take
most of a run (7.3 s on one seed), so a slow channel judges only one or two
marks. The unit with the sync check and the phase-lock bit gave the same
result for every channel, so no channel returned to bit sync.

The dump-level figures are seeds 1 to 8 of 12 s with two satellites per C/N0
and 80% output readiness (``make -C dv/unit/meander_uc4 dumps_seeds``).

======  ================  =========  =====  =====  ======================  ===================
C/N0    Sync within (ms)  Expected   Found  False  False epochs per        Symbol errors
                                                   tracked string          in string lock
======  ================  =========  =====  =====  ======================  ===================
25      606 to 3,222      82         82     0      0 of 85                 63 of 11,696
30      294 to 678        91         91     0      0 of 92                 0 of 13,475
35      207 to 351        91         91     0      0 of 93                 0 of 13,396
40      201 to 301        90         90     0      0 of 94                 0 of 13,506
45      201 to 274        91         91     0      0 of 94                 0 of 13,392
======  ================  =========  =====  =====  ======================  ===================

That is 445 of 445 string epochs and no false one in 458 tracked strings
(bounds 0.0068 and 0.0066), and no channel returned to bit sync.

CI runs seeds 1 to 4 of the sweep (``meander_uc4``), seed 1 of the dump-level
source on the large build and seed 9 on the small one
(``meander_uc4_dumps``, ``meander_uc4_dumps_small``) and the eight dump-level
seeds (``meander_uc4_dumps_seeds``). It also runs the corner cases of the
README: a data transition on every meander edge, a flipped mark symbol at
tolerance 3 and 0, inverted prompts, a restart in mid-string, misses in lock,
coasted, LOST and calibration dumps, FIFO overflow, epochs near 2^32 with the
wrap after string lock (``meander_uc4_epoch_wrap``) and at the sync dump
(``meander_uc4_wrap_sync``), a 5 ms jump of the symbol timing that the
histogram check must catch (``meander_uc4_phase_jump``), the string limit
(``meander_uc4_string_limit``) and a core reset in traffic.

At the top level 20 ms of signal reaches symbol sync only with a low minimum
count. ``meander_switch`` (minimum 8, margin 1, 5 ms after sync) and
``meander_sync_min`` (minimum 1, 10 ms after sync) show that the switch
reaches the loop processor, that the loop's longer windows and every record
and NCO update after them match the model, and that the FIFO entries read
through AXI-Lite match. ``meander_window`` checks the register window through
AXI-Lite. Only the unit testbenches show the time mark, string epochs and
string lock, polarity, pairing and data bits, misses in lock, FIFO overflow,
coasted, LOST and calibration dumps, restarts, the sync decision at the
reset settings, the return to bit sync and the phase lock of FIFO entries. The model forms string epoch records at the top level, but no
top-level test can reach a mark, so the record's layout is checked only by
``meander_string_record`` on the record former.

Calibration tests
-----------------

The calibration tests loop the DAC outputs of each band back into the band's
ADC inputs through a front-end model (``jsh_cal_loopback``). It checks every
DAC sample against the test signal of the Bias calibration chapter, takes S0
and S1 from the first and last sample of each run, and puts DAC sample k into
ADC sample S0 + ``CAL_LATENCY`` + k. Each slot passes its own fractional-delay
filter, a 17-tap windowed sinc that keeps the band within +-fs/2, with a
delay drawn from 0 to 20 ns. One filter on the sum could not give the slots
separate delays, because the code spectra of neighbouring slots overlap, so
the model splits the DAC sample into its slots by the formulas of the
chapter, which the check above has just confirmed. Complex noise sets the
C/N0 of every slot (80 dB-Hz), and the sum is quantized to the band's width
and encoding with a step scaled to the total power, as an AGC would set it.
The loopback latency is drawn per seed from 9 to 40 samples.

The truth script ``dv/scripts/cal_truth.py`` draws the delays from the seed,
writes the filter taps, and fits c1 and c3 of every slot as software would.
All 14 slots sweep a common delay from -25 to +25 ns through the same
loopback, ADC and noise, and each slot gets the least-squares cubic through
its own ratios, rounded to the register units. It then runs the test's own
delays over four noise draws with those coefficients and writes the residual
the test should see and its spread. The make target runs
it before the simulator, for example::

  make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=large SEED=1
  make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=small WIDTH=4

The model starts the reserved channels at the block and with the phases and
words that the sequencer must compute from S0, removes the signs, sums and
solves each window, and predicts both tables and every dump, measurement and
status record of the calibration channels. It takes from the design only what
the chapter leaves to timing: the stop block of each reserved channel (which
must lie after its window's closing dump and at most one block past the
writer), the start block of a later batch and the TIC of the commit. The
model applies the commit before it runs any channel past that TIC's sample.
Dumps of tracking channels whose epoch overlaps [S0, S1 + ``CAL_LATENCY`` +
1) are coasted in the model and compared with their flag.

========================  ==================================================================================
Test                      Stimulus and checks
========================  ==================================================================================
``cal_exact``             One run on every band of the build at 20 MS/s and 2 bits. Every DAC sample, S0,
                          S1 and the interval end, every record of the calibration channels and both
                          tables (staged and committed) against the model. The residuals are printed.
``cal_run``               The same run with the residuals judged: code bias within 1 ns of the truth and
                          carrier bias within 0.01 cycle on every slot (Bias calibration, Budget).
``cal_width1``,           ``cal_run`` at 1, 3 and 4 bits on both builds, the curves fitted for that
``cal_width3``,           width.
``cal_width4``
``cal_regs``              The per-slot curve registers of every band: reset values, two rounds of
                          distinct values (both ends of the signed range included) read back, SLVERR with
                          read data 0 at the removed per-band offsets 0x044 and 0x048, at the holes of the
                          curve block and past the last band, every curve of a running band refused
                          WRITE_LOCKED and kept while the other band's stay writable, and open again after
                          a host abort.
``cal_unaligned``         Reads and writes at unaligned addresses of ``CAL_CURVE_C1[5]``,
                          ``CAL_CURVE_C3[9]`` and ``CAL_LATENCY`` reach the aligned registers only.
``cal_tracking``          Ten tracking channels (five closed loop) on both bands of the large build next
                          to a run on each band. Every record bit-exact with the model, the channels still
                          active after the run, and at least 15 coasted dumps per channel with one that
                          ends after the interval.
``cal_commit_busy``       A host commit pending when the run commits. The run retries until the bank takes
                          it and commits two TICs after the host's, and the records and tables are bit-exact.
``cal_second_run``        Two runs on one band, the second committing over the first with a later TIC.
``cal_batch40``           The small build at 40 MS/s with ``CAL_COUNT`` = 7, two batches, the second one's
                          block from ``CAL_BATCH_BLOCK``, records and tables bit-exact, residuals judged.
``cal_abort_channel``     A host stop of one reserved channel in mid-run: outcome CHANNEL,
                          ``IRQ_CAL_ABORT``, host tables unchanged (staged and committed), no commit
                          pending, the other reserved channels stopped with reason 6, S1 seen, and the
                          generator silent afterwards.
``cal_abort_band``        The same host stop on band 0 while band 1 runs on (large build), with the model
                          running the calibration channels of both bands. The aborted channels' records
                          match up to the stop blocks of reason 6 (which must lie past the index the model
                          had reached and at most one block past the writer), and band 1 commits
                          bit-exact tables.
``cal_abort_timeout``     ``CAL_TIMEOUT`` of 5 ms: outcome TIMEOUT with the same checks.
``cal_commit_late``       The band's TIC turned off after 10 ms, so every commit is refused COMMIT_LATE until
                          an 18 ms timeout: outcome TIMEOUT with the same checks.
``cal_abort_adc_reset``   An ADC reset in mid-run: DAC at 0 during the reset, a sample offered in the first
                          cycle after it is not taken, outcome ADC_RESET with S1 not seen, tables unchanged.
``cal_abort_overrun``     The ADC clock runs faster than the core clock as the run starts: outcome
                          INPUT_LOST, tables unchanged, the generator silent afterwards.
``cal_refused``           Starts refused with BAD_ARG (count 0, channels past the build, op 3, band 1 on the
                          small build), CONFIG_REJECTED, BUSY (a reserved channel active) and COMMIT_LATE
                          (TIC off), each with ``REFUSAL``, ``IRQ_CMD_REFUSED`` and the generator off. During
                          a run the band's registers are write-locked and a second start is refused. A host
                          abort then ends the run with outcome HOST, and an abort without a run is accepted.
``cal_core_reset``        A core reset in mid-run: the DAC keeps moving until the generator stops within
                          four ADC edges, a read of ``CAL_STATUS`` offered in the first cycle after the reset
                          returns 0, every calibration register reads its reset value, and a new run starts.
========================  ==================================================================================

``make -C dv/tb -f tests/cal.mk cal_model`` runs the model alone on the
loopback's samples and compares each slot's residual with the truth script's
expected one within five times the pooled spread, which checks the model's
fixed-point solve against the script's floating point.

The generator and the sequencer also have unit tests in the test list
(``cal_gen``, ``cal_seq``, ``cal_seq_small``, ``cal_top_small`` and
``cal_top_large``), which the Bias calibration chapter describes.

Acquisition
-----------

The acquisition part of the reference model is written from the Acquisition
chapter alone. ``jsh_acq_fft`` runs the in-place FFT and inverse FFT
algorithms of the chapter with their rounding, ``jsh_acq_corr`` forms the code
spectrum, the products, both inverse transforms, the cell powers, the
accumulation, CFAR, the local maxima, the row top four, the merge and the
result record, ``jsh_acq_front_model`` builds the snapshot image and does the
mixing, resampling and half-bin rotation, and ``jsh_acq_model`` runs a whole
search. A second implementation of the same arithmetic in NumPy
(``dv/scripts/acq_fixed.py`` and ``acq_front.py``) runs the many trials of the
detection statistics, and the two are compared word for word.

=======================  ==========================================================================
Test                     What it checks
=======================  ==========================================================================
``acq_fft_model``        ``jsh_fft`` against ``jsh_acq_fft`` in six builds (forward and inverse at
                         ``SCALE`` 3FF, 3F0, 0FF and 000, each with inputs at the edge of the
                         overflow contract), frames back to back and with gaps, a reset in the
                         middle of a frame and a frame in the first cycle after it. Every output,
                         ``o_index``, ``o_last`` and the latency of 1,050 cycles are checked, and
                         every output is also within the error bound of the chapter of an exact
                         DFT in double precision, which checks both orders
``acq_model_numpy``      The model against the NumPy twin on eight slot searches (39 dB-Hz, noise
                         alone, 60 dB-Hz, 50 and 41 dB-Hz in one slot), every record word
``acq_front_numpy``      The front model against the NumPy front at 8, 16.368 and 40 MS/s, every
                         baseband and rotated sample, and the search of that snapshot finds its
                         satellite
``acq_corr_rtl``         ``jsh_fft_corr`` through its ports on the same eight trials as one search,
                         with a behavioural front that serves the blocks as the chapter times
                         them and a memory with random backpressure. Every record word equals the
                         model, and the model equals NumPy
``acq_corr_rtl_error``   An error response on the third record: ``o_error``, no later record,
                         every slot taken is released
``acq_corr_rtl_stats``   The first 28 trials at 39 dB-Hz and 28 noise-only trials of ``detect``,
                         in four searches of 14 slots, every record word equal on design, model
                         and NumPy
``acq_corr_rtl_chain``   The same for the first 14 trials at 39 dB-Hz and 14 noise-only trials of
                         ``detect_chain``
``acq_detect_short``     ``detect`` with 60 trials per point, for the test list
=======================  ==========================================================================

Detection statistics
~~~~~~~~~~~~~~~~~~~~

Each trial is one slot search of 10 blocks and 21 rows (+/-5 kHz in 500 Hz
rows), 43,008 cells. A signal trial places one satellite at a uniformly random
code phase, Doppler (+/-5 kHz), carrier phase and position in its 10 ms
symbol, with data and meander. It is detected when a reported entry lies
within two cells and 500 Hz of its truth. In ``detect`` the baseband is
synthesized at 16 times 1,024 samples per ms with complex Gaussian noise, low
pass filtered at 480 kHz, decimated and quantized to 8 bits at 32 LSB rms, and
the rotated blocks are formed the same way. ``detect_chain`` instead takes
2-bit samples at 20 MS/s through the front's own mixing, resampling and
rotation. The theory curves are the noncentral chi-square with 20 degrees of
freedom at the same threshold, once for a signal in the centre of a cell and
row (the ideal curve) and once averaged over uniform placement between cells
(``dv/scripts/acq_theory.py``).

The threshold is set for 1e-4 false alarms per slot search (``cfar_alpha`` =
1,042, 4.07 times the row mean), so that the requirement of 1e-3 is met with
margin. The slot rate is counted directly over whole noise-only searches. The
per-cell rate of the same searches is counted at twelve levels up to the
threshold and compared with the chi-square tail, and times 43,008 it gives the
union bound on the slot rate.

=============================================  =============================  ===========================================
Figure (seed 1)                                Result                         Measured by
=============================================  =============================  ===========================================
Pd at 39 dB-Hz                                 0.995 (398 of 400, 95%         ``make -C dv/unit/fft_detect detect``
                                               interval 0.982 to 0.999)
False alarms per slot search                   3.3e-4 (1 of 3,000, 95%        ``make -C dv/unit/fft_detect detect``
                                               interval 8e-6 to 1.9e-3)
Pd 0.9 point                                   37.80 dB-Hz                    ``make -C dv/unit/fft_detect detect``
Distance to the ideal curve (36.33 dB-Hz)      +1.47 dB                       ``make -C dv/unit/fft_detect detect``
Distance to the placed curve (37.30 dB-Hz)     +0.50 dB                       ``make -C dv/unit/fft_detect detect``
Threshold for 1e-3 (``cfar_alpha`` = 966):     5 of 3,000 (1.7e-3, 95%        ``make -C dv/unit/fft_detect detect_nominal``
false alarms per slot search                   interval 5.4e-4 to 3.9e-3),
                                               Pd 0.9 at 37.50 dB-Hz
Whole chain from 2 bits, Pd at 39 dB-Hz        0.983 (295 of 300, 95%         ``make -C dv/unit/fft_detect detect_chain``
                                               interval 0.962 to 0.995)
Whole chain: false alarms per slot search      0 of 2,000 (one-sided 95%      ``make -C dv/unit/fft_detect detect_chain``
                                               bound 1.5e-3)
Whole chain: Pd 0.9 point                      38.42 dB-Hz, +2.09 dB from     ``make -C dv/unit/fft_detect detect_chain``
                                               the ideal curve, +1.12 dB
                                               from the placed one
=============================================  =============================  ===========================================

Pd at 35, 36, 37 and 38 dB-Hz was 0.175, 0.415, 0.703 and 0.950 with 400
trials each. No run saw a wrapped FFT value. With one alarm in 3,000
searches the one-sided 95% bound on the slot rate is 1.6e-3, so the count
alone does not show 1e-3 with that confidence. The per-cell rate follows the
chi-square tail within 4% down to 3e-6 per cell and lies 17% and 30% above it
at 5e-7 and 1e-7, where 73 and 14 cells were counted. Scaled by the union
bound, the chi-square tail at the threshold gives 1e-4 per search and the
measured tail, taken 30% higher, 1.3e-4.

Against the ideal curve the requirement's 1 dB is missed. Uniform placement
between cells at 2,048 cells per ms and 500 Hz rows costs 0.97 dB by itself
(``acq_theory.py``), and a baseband of 1,024 samples per ms keeps only the
code power within about 500 kHz, which costs another 0.42 dB, so this cell
grid cannot meet 1 dB against the ideal curve in any implementation. Against
the curve averaged over the same placement the distance is 0.5 dB. Through
the whole chain the 2-bit samples (about 0.55 dB for a 2-bit quantizer) and
the gentler slope of the resampler add another 0.6 dB, so that Pd at 39 dB-Hz
is 0.983 and the Pd 0.9 point lies 1.1 dB from the placed curve.

The many trials run on the NumPy twin only. The design ran 56 trials of
``detect`` (``acq_corr_rtl_stats``), 28 of ``detect_chain``
(``acq_corr_rtl_chain``) and eight more (``acq_corr_rtl``), and agreed with the
model and the twin on every record word. The model agreed with the twin on all
of those.

Top-level acquisition tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of the top-level testbench guide (``acq_*``) compare every capture
beat and every result word with the model and check every satellite against
its truth. All eighteen pass on seed 1 (``dv/run_tests top_acq_...``), eight
of them also passed on seed 2 or 3 by hand, and ``acq_slots`` passed in the
Verilator build of the testbench (``make -C dv/tb verilate``). Every
satellite of a searched slot above the test's C/N0 floor was found in its
cell, the two satellites sharing a slot included, and the 48 channels of
``acq_tracking`` kept every record bit-exact through the capture and the
search.

=======================================================  ===============  ==========================================
Figure                                                   Result           Measured by
=======================================================  ===============  ==========================================
Use case 2 search, 14 slots, +/-5 kHz in 500 Hz rows,    3,098,438        ``make -C dv/tb run TEST=acq_throughput BUILD=small``
10 ms snapshot, search command to the done interrupt,    cycles, 9.30 ms
reads 200 cycles late with a beat in 90% of cycles
Correlator alone, 14 slots of 21 rows of 10 blocks,      3,013,869        ``make -C dv/unit/fft_detect rtl_stats``
start to ``o_done``, with a front that never waits       cycles, 9.05 ms
=======================================================  ===============  ==========================================

The ADC reset tests offer samples all through the reset and one in the first
ADC cycle after it. The sample index afterwards must lie at most 16 samples
below the count of samples driven before the reset, and never above it, and
the snapshot taken afterwards is bit-exact.

Invariants
----------

The scoreboard checks these in every top-level test:

* no sample is lost, repeated or reordered per channel, which the bit-exact
  dumps and the phases of the measurement records show,
* the NCO phase is the exact integral of the commanded words,
* all channels of a band latch on the same sample index,
* records of one channel arrive in sample order, and sequence gaps equal
  ``REC_DROPPED``,
* no record of a run reaches memory after that run's stop.

The RTL carries concurrent assertions on its handshakes, FIFOs and
invariants, and the testbench interfaces assert the AXI rules (requests held
until taken, INCR bursts of 8-byte beats with all strobes, no burst across
4 KB, nothing valid or accepted in reset or in the cycle after).

Cover points
------------

Coverage will measure these points once every unit runs at the top level.

=============================  ============================================================
Cover point                    Bins
=============================  ============================================================
Command result                 Every result code for start, stop and update
Start block against W          start + 14 = W (accepted), start + 14 < W, start above W
Stop and apply blocks          Block = W (accepted), block = W - 1 (late)
Commit against ``TIC_COUNT``   T = ``TIC_COUNT`` (accepted), T = ``TIC_COUNT`` - 1, commit
                               while pending
Admission                      Start refused at the limit, accepted one step below, rate
                               write refused
Stop meets LOST                Host and LOST stop of one channel on the same block
Stop near a TIC                TIC sample in the block before, at and after the stop block
Dump meets latch               Dump and TIC latch on the same sample
Update on an epoch             Apply block that holds a code epoch start
Record drop                    FIFO full, writer stopped
Ring                           Full (write waits), wrap inside a record, threshold reached
AXI write                      ``AWREADY`` stall over 1,000 cycles, SLVERR, DECERR
Input FIFO                     Overrun with a count of 1, a count over 1, a saturated count
Reset in traffic               Core reset, ADC reset of each band, access in the first
                               cycle after each
Restart                        Start refused with BUSY while draining, then accepted
=============================  ============================================================

Mutants
-------

``dv/mutants/mutants.py`` draws 30 one-line faults across the units' RTL,
half in control logic, on lines picked with ``shuf`` from a fixed seed. Each
fault comes from a fixed list of operators (invert a condition, swap == and
!=, swap < and <=, swap + and -, drop a term, stuck reset value, off-by-one
constant, flip a bit, swap & and \|). The table lists the id, file, line, old
and new text and the test that should catch each one, and states that these
are deliberate test bugs. ``mutants.py run`` applies each fault to a copy of
the tree and runs its test there. A fault counts as killed only when the test
ran and failed (a cycle watchdog counts), and a build error or a wall-clock
time-out does not. A unit's share joins ``make mutants`` once the unit's own
tests pass.

Status
------

Every entry of the test list runs with ``make test``. The unit tests of the
common library, the sample input, the correlator lane, the lane scheduler, the
slot NCO bank, the loop processor, the measurement unit and the host interface
pass. ``loop_jitter_short`` fails and is a listed known issue.

Every error, limit and reset test above ran against the wired design on seed
1 (``make test``), and the timing-sensitive ones also on seeds 2 to 4 by hand.
All of them pass on both builds, ``err_reset_core`` included, because the
register slave and the master gate their valid and ready outputs with the
reset itself.

The mutants of the landed units were run with ``mutants.py run``. Of 25 rows,
19 were killed by their unit tests in the first run. The six survivors were run
again after new checks were added, and five of them are now killed:

* M11 (slot NCO bank) by the check that an error answer carries read data 0,
  on reads of a missing band and of unaligned offsets next to live registers.
* M14 (asynchronous FIFO) by the check that the write side never shows full
  before it has accepted ``DEPTH`` words since its last flush.
* M16 (record writer) by a record that first lacks one word of room and then
  fits with exactly one word to spare.
* M21 and M23 (loop processor) by ``loop_model``, which runs the loop
  processor against the reference model and compares every update and
  annotation bit-exactly. M21 shows on a C/N0 period whose prompt and noise
  powers are equal, and M23 through the CORDIC magnitude of the late arm.

Each new unit drew its share when its own tests first passed: M32 to M34
(FFT correlator), M35 and M36 (FFT), M37 to M39 (meander and time mark), M40
to M42 (acquisition front) and M43 to M45 (calibration). The last run of
``make mutants`` on the whole table killed 42 of its 44 rows. M45 (generator)
is killed by ``cal_gen``, M44 (sequencer) by ``cal_seq``, and M43, which let a
batch start without waiting for its channels to be idle, by ``cal_seq`` once
its batched run made the releases slow.

Two rows are waived as equivalent. M10 resets the bias table's newest-bank
pointer to 1, which only swaps two banks that both hold zeros with TIC 0, and
sby proves on the table and its mutated copy that every output agrees after a
reset (``mutant_m10_equiv``). M41 changes the reset value of the resampler's
output sample register, which is read only with its valid, so its reset value
never reaches the baseband RAM. A proof of that on the resampler decided the
valid, index and done outputs but not the sample within 12 minutes, so this
waiver rests on the reasoning. M13 left the table when a change of the RAM
wrapper removed its line.

``loop_model_full`` is the same comparison with the frequency lock included.
It passes, since the metric step of the frequency lock takes the metric and
its target as signed values. The formal proof of the scheduler with the ring
runs in CI as ``make formal``. Line and branch coverage is not measured yet.

The calibration tests ran against the wired design with a curve for every
slot, on seed 1. The DAC check, both tables and every record of ``cal_exact``
agree with the model bit for bit on both builds, and so do those of
``cal_run``, the width tests, ``cal_batch40``, ``cal_second_run`` and
``cal_tracking``. The aborts, the refusals, the busy commit and ``cal_regs``
pass on the builds they run on. ``cal_core_reset`` fails on the DAC during
the reset (Known issues).

Use case 3 is still missed. The worst code residual is the largest of the 14
slots of a band, and the truth column is the truth script's mean over four
noise draws for the same delays and curves:

======================  =============  =============  ==============  =============  ==================================================================
Build and front end     L1 code (ns)   L2 code (ns)   Carrier         Truth, L1 /    Measured by
                                                      (cycle)         L2 (ns)
======================  =============  =============  ==============  =============  ==================================================================
Small, 20 MS/s, 1 bit   28.6                          0.042           24.1           ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width1 BUILD=small WIDTH=1``
Small, 20 MS/s, 2 bits  5.2                           0.012           3.7            ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=small``
Small, 20 MS/s, 3 bits  2.1                           0.010           1.8            ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=small WIDTH=3``
Small, 20 MS/s, 4 bits  1.4                           0.006           0.9            ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=small WIDTH=4``
Large, 20 MS/s, 1 bit   27.7           30.4           0.042           24.1 / 29.6    ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width1 BUILD=large WIDTH=1``
Large, 20 MS/s, 2 bits  5.3            5.5            0.013           3.7 / 5.5      ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=large``
Large, 20 MS/s, 3 bits  1.2            4.2            0.010           1.8 / 4.0      ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=large WIDTH=3``
Large, 20 MS/s, 4 bits  0.85           1.8            0.006           0.9 / 1.4      ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=large WIDTH=4``
Small, 40 MS/s, 2 bits  1.6                           0.012           1.7            ``make -C dv/tb -f tests/cal.mk cal TEST=cal_batch40 BUILD=small RATE=40e6``
======================  =============  =============  ==============  =============  ==================================================================

The carrier limit of 0.01 cycle is exceeded at 1 and 2 bits and on L2 at
3 bits (0.0103). Only L1 at 4 bits on the large build meets 1 ns, and the
same front end on the small build reads 1.4 ns, because the two builds draw
different noise. One noise draw moves a slot's residual by up to 1.2 ns at
2 bits and 0.5 to 0.8 ns at 4 bits (the truth script's spread), so a single
seed cannot show a margin below 1 ns.

The per-slot curves take out the spread of the slope across the band (c1
from -0.79 on the edge slots to -1.10 on the centre slots through a linear
ADC at 20 MS/s), and on L1 the truth falls from 2.4 to 0.9 ns at 4 bits. On
L2 it stays at 1.4 ns. What is left comes from the ADC. Two probes were run
on copies of the truth script for seed 1 at 4 bits and were not kept. With
the quantizer taken out, a curve per slot leaves 0.30 ns on L1 and 0.24 ns on
L2 (one curve per band 2.7 and 1.4 ns). With six noise draws at each fit
delay instead of one, L2 still reads 1.4 ns, so the noise of the fit is not
the cause. The third-order products of the 14 slots in the ADC carry the
other slots' delays, and a sweep with every slot at one delay cannot fit
them. The batched run at 40 MS/s needed 49.0 ms of signal from S0 to S1.
