Known issues
============

Each line is a feature not yet built, a target not yet met, a failing test
or a weakness found by a probe or by reasoning, with the reason. The tests
under Failing tests are in the test list with the flag ``known-issue``, so
they run and are reported but do not fail ``make test``.

Features not built
------------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
L1OC and L3OC CDMA channels                     Later work of the requirements, after the pulse blanker
GPS L1 C/A and Galileo E1 channels              Later work of the requirements, after the pulse blanker
Multipath-mitigating correlator shapes          Later work of the requirements, after the pulse blanker
==============================================  ==============================================================

Targets not met
---------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
Core clock margin of 150 ps                     Every endpoint should keep 150 ps of path slack, so that the
                                                movement between runs and the layout cannot undo the clock.
                                                Both builds meet 333 MHz in the path timing and by the layout
                                                estimate (``make synth-large`` and ``make synth-small``, commit
                                                7cb62ab), with +139.2 ps (large) and +98.8 ps (small) of worst
                                                slack and +73 ps and +93 ps by the estimate, but two endpoints
                                                of the large build (the scheduler's calibration query products
                                                ``query_low_r`` and ``query_high_r``) and three of the small
                                                build (the top bits of the sample index ``index_r``) are under
                                                150 ps. Runs move by up to about 100 ps on nearly the same RTL
Use case 2, Pd 0.9 point on a cell              Through the front, ``detect_centre`` read +0.77 dB (seed 3)
                                                and +1.10 dB (seed 5) from the curve of a cell at 200 trials a
                                                point, and +0.97 dB on both seeds together. The loss breakdown
                                                puts the arithmetic itself at +0.91 dB, and the linear
                                                interpolation between whole dB-Hz points reads 0.13 dB late on
                                                average, so about every other seed can read past the 1 dB.
                                                With uniform placement ``detect`` read +0.83 dB (seed 1) and
                                                +0.78 dB (seed 5) from the placed curve. The kernel was chosen
                                                for a margin of 0.2 dB, +0.8 dB on two seeds, which one seed of
                                                each placement met. The front's band costs 0.46 dB, where an
                                                ideal lowpass at 480 kHz costs 0.45 dB, and the rest is the
                                                data and meander of the trials (0.41 dB) and the excision
                                                (0.05 dB)
Use case 3, calibration residual                Missed at 1 bit, met at 2, 3 and 4 bits in every run made, at
                                                20 MS/s with the carrier-offset signal, windows of 20 epochs
                                                and curves fitted over the front end's delays of 0 to 20 ns.
                                                On seed 1 the worst code residual of the 14 slots is 2.61 ns
                                                at 1 bit, 0.57 ns at 2 bits, 0.32 ns at 3 bits and 0.33 ns at
                                                4 bits on the small build (``top_cal_width1_small``,
                                                ``top_cal_run_small``, ``top_cal_width3_small``,
                                                ``top_cal_width4_small``), and 2.35 / 1.44 ns, 0.60 / 0.78 ns,
                                                0.37 / 0.41 ns and 0.39 / 0.41 ns on the large build (L1 / L2,
                                                the same tests with ``_large``). For band 0 on seed 1 the
                                                truth script expects a worst mean residual of 2.58, 0.35, 0.26
                                                and 0.12 ns at 1 to 4 bits, beside a noise bound (the worst
                                                slot that the noise of one run gives alone) of 1.02, 0.59,
                                                0.42 and 0.32 ns. At 2 bits seeds 2 and 3 read 0.76 and 0.79
                                                ns on the small build and 0.44 / 0.85 and 0.54 / 0.65 ns on
                                                the large build. The truth script still gives a chance of 0.08
                                                on L1 and 0.06 on L2 that a 20 ms run at 2 bits misses 1 ns on
                                                some slot, so another seed can fail. At 1 bit seeds 2 and 3
                                                read 0.87 and 2.22 ns on the small build, and the truth's mean
                                                alone exceeds 1 ns on one or two slots of four of its six
                                                pairs of band and seed (up to 2.58 ns). The small
                                                build at 40 MS/s in two batches of 10 epochs read 1.39 ns on
                                                seed 1 and 1.22 ns on seed 2 at a half spacing of two samples
                                                (1674), where the truth script gives a chance of 0.69 of 1 ns
                                                on every slot (band 0, seeds 1 to 3). At one sample (837) it
                                                gives 0.98 (``cal_truth_batch40`` of the truth makefile), and
                                                ``top_cal_batch40_small`` and ``_seed2`` read 0.46 and 0.54
                                                ns. That spacing of 0.026 chip is below the 0.05 to 1 chip of
                                                the lane's random tests. The tables match the model bit
                                                for bit
==============================================  ==============================================================

Failing tests
-------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
``loop_pullin_switch``                          997 of 1000 trials locked at 35 dB-Hz. The other three entered
                                                PLL once and held it with 10 ms windows about 25 Hz off, which
                                                neither the window form of the FLL nor the two-quadrant PLL can
                                                see at 10 ms. Every trial locked at 39 dB-Hz
``loop_jitter_short``                           An 8 s run is too short to judge 15%: one case spreads by
                                                about 0.05. Seed 1 read 1.161 at 35 dB-Hz and 20 Hz, and
                                                since the spread gate of the frequency lock the run passes
                                                (1.098 at most), only because its pull-in changed. The 30 s
                                                runs of ``loop_jitter`` and ``loop_jitter_seeds`` pass
``loop_blank_burst_sweep``                      After 20 ms of a 60% pulse train at 35 dB-Hz the phase error
                                                reached 0.106, 0.132 and 0.190 cycle on seeds 6, 8 and 18,
                                                against the bound of 0.1 cycle. A coasted window repeats D,
                                                which holds the proportional term of the last window's phi, so
                                                the NCO runs on that term for the whole coast (4.6 Hz off on
                                                seed 6, 0.092 cycle in 20 ms). Every lock was kept and every
                                                other case and seed stayed within the bound
``top_cal_width1_small``, ``_large``,           Use case 3 at 1 bit (above)
and ``_small_seed3``
==============================================  ==============================================================

Weaknesses
----------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
Trial files of the acquisition detector tests   ``acq_model_numpy``, ``acq_corr_rtl`` and ``acq_corr_rtl_error``
                                                each write the exported trials into the same build folder
                                                (``make -C dv/unit/fft_detect trials``) before they read them,
                                                so two of them started together can read a trial that the
                                                other is still writing. Run two at a time, the first two
                                                failed once with "ends early", and both passed when run one
                                                after the other
Calibration curves outside the swept delays     The curves are fitted over the front end's delays of 0 to 20
                                                ns (Bias calibration, Curves), and a slot whose delay lies
                                                outside that range is solved on the cubic's extrapolation. At
                                                2 bits a sweep of -25 to +25 ns gives a chance of only 0.73
                                                (L1) and 0.82 (L2) that a 20 ms run meets 1 ns
                                                (``cal_truth_variants``), so a front end with a wider spread
                                                of delays would need an even term in the curve, which the loop
                                                processor's solve does not have
Spread of the calibration truth                 Over 24 calibration runs the testbench's residuals lie up to
                                                3.7 of the truth script's spreads from its expected mean (slot
                                                9 of ``top_cal_width1_small``), and 2.6 or more in 9 runs,
                                                more often than 14 or 28 Gaussian slots a run would give. The
                                                spread is taken from 16 noise draws, so the chances of 1 ns
                                                that the Bias calibration chapter gives may be optimistic
C/N0 at 30 dB-Hz                                Mean error -0.25 dB with 0.30 dB spread against the C/N0
                                                left in the prompt over seeds 1 to 16 (worst -0.80 dB), so
                                                about one seed in 150 would fall outside 1 dB. ``loop_cn0``
                                                runs seeds 1 and 2
Pull-in at 39 dB-Hz, worst case                 With the loss count ``loop_pullin`` (seed 1, 1000 trials)
                                                gives a worst case of 355 ms. Before it, seed 1 gave 594 ms
                                                and ``loop_pullin_sweep`` (10,000 trials) 512 ms, against
                                                510 ms and 454 ms before the spread gate. The sweep was not
                                                repeated with the loss count
Pull-in through the switch to 10 ms             ``loop_pullin_switch`` plays the meander unit's sync but not
                                                its sync check or return to 1 ms windows. At 30 dB-Hz two of
                                                100 trials held PLL 47 and 25 Hz off (``loop_pullin_switch_30``)
Pull-in at 30 dB-Hz needs its own profile       With the standard profile (15 Hz PLL, 10 Hz FLL, 1 Hz DLL)
                                                48 of 100 trials locked at 30 dB-Hz (``make -C dv/unit/loop
                                                loop_pullin PULLIN_CN0=30 PULLIN_TRIALS=100``). The 90 % lock
                                                rate of ``loop_pullin_30`` holds with a 20 Hz PLL, 2 Hz FLL
                                                and 2 Hz DLL (93 of 100 on seed 1, 188 of 200 on seed 2)
C/N0 above 60 dB-Hz                             Measured to 60 dB-Hz (``loop_cn0``). By reasoning the noise
                                                arm's 3/511 of the signal lowers the estimate by 0.45 dB at
                                                65 dB-Hz and 1.3 dB at 70 dB-Hz with 1 ms windows
C/N0, code lock and LOST within 20 ms           The C/N0 period is at least 50 ms of windows, so a top-level
                                                test of 20 ms shows them only on a channel whose code runs
                                                fast. ``err_stop_tie`` runs its code at about 0.46 chip a
                                                sample (50 epochs in 2.8 ms) to reach LOST. The loop
                                                processor's own testbench and its model comparison show the
                                                rest
Loop updates pending behind each other          With an update delay of 4 and epochs of 4.3 blocks (the fast
                                                code of ``err_stop_tie``, seed 1) the dumps and carrier phase
                                                of two closed-loop channels differed from the model a few
                                                dumps after their start. Such an epoch is shorter than the
                                                ``UPDATE_DELAY`` + 1 blocks that the Loop processor chapter
                                                requires, so a loop update can be replaced before its apply
                                                block, and the model does not replace it. The test keeps its
                                                delays below 4. An epoch of 1 ms lasts 31 blocks or more at 8
                                                to 40 MS/s, so no delay of 0 to 15 meets this in normal
                                                tracking
Time mark within 20 ms                          No top-level test reaches a time mark in 20 ms of signal, so
                                                string epoch records come only from the unit tests
                                                (``meander_string_record``, ``meander_uc4``)
First time mark gives a record with lock 0      Software and any count of false epochs must take only
                                                records with lock 1. ``meander_mark_flip`` shows both
Return to bit sync on a true phase              By reasoning, at 25 dB-Hz a noise bin of the histogram kept in
                                                sync can lead the true bin by the margin before the true bin
                                                confirms the phase. The channel then returns to bit sync and
                                                misses marks for a few seconds. The String time testbench
                                                fails on such a return, and none occurred in its sweeps
                                                (``sweep``, ``dumps_seeds``)
Meander model independence                      ``jsh_mtm_model`` was written from the chapter, the interface
                                                and the unit's port list without reading the unit's RTL. The
                                                points the chapter leaves open were decided by its intent, and
                                                the String time testbench README lists them. The meander unit
                                                testbench (``dv/unit/meander``) takes its expectations from the
                                                same model
Leaving PLL in sync against the RTL             The loop model check sends no symbol switch, and no top-level
                                                test keeps a channel in sync long enough to leave PLL. The
                                                return to 1 ms windows and the switch kept for PLL are checked
                                                in the model self-test only. At the top level
                                                ``meander_switch`` compares every record of two closed-loop
                                                channels after their switches (small build, seed 1: 4 switches
                                                sent, 2 applied by the loop)
Tones that clip the baseband                    A CW tone more than about 5 dB above the baseband noise clips
                                                the 8-bit baseband at the ``ACQ_SHIFT`` that suits the noise.
                                                At +10 dB it cost a 45 dB-Hz satellite 0.8 to 2.3 dB, a 39.5
                                                dB-Hz satellite was missed in 1 of 32 trials and 4 entries at
                                                a wrong cell passed CFAR. At +13 dB the loss was 2.9 to 5.3 dB,
                                                19 of 32 were missed and 29 wrong entries passed (``make -C
                                                dv/unit/fft_detect tone_clipped``). The result record counts
                                                the clipped outputs of the slot, and software must raise
                                                ``ACQ_SHIFT`` for such a slot and search it again
Satellites far above 60 dB-Hz in the search     At the nominal baseband level their strongest bins reach the
                                                excision cap from about 61.5 dB-Hz and are excised in most
                                                blocks from about 65.5 dB-Hz, so they lose power and their
                                                correlation gains sidelobes. A noise-free code at the full 8-bit scale
                                                (about 72 dB-Hz) loses most bins of its own row and is found
                                                one row off in its cell (``fft_corr_full_scale``)
Detection through the whole chain               ``detect_chain`` (2-bit samples at 20 MS/s through the front's
                                                mixing and resampling, seed 1, 200 trials a point) read Pd
                                                0.975 at 39 dB-Hz and put the Pd 0.9 point at 37.97 dB-Hz,
                                                +1.20 dB from the placed curve, so it prints FAIL on the 1 dB.
                                                Its curve takes no loss for the 2-bit samples, which cost
                                                about 0.55 dB at a threshold of one sigma. No false alarm in
                                                200 noise-only searches
Tone trials and the front's band                ``acq_tone`` and ``tone_clipped`` still cut their baseband with
                                                the ideal lowpass at 480 kHz, so the tone losses of the
                                                Acquisition chapter were not measured through the front's
                                                kernel
Tones and wrong entries                         ``acq_tone`` runs 8 trials a point. Without the test on bins
                                                loud in two blocks in a row, one entry at a wrong cell passed
                                                CFAR by 6% with a tone 5 dB above the noise, so the false-alarm
                                                rate under a tone is known only to that depth
Noise above the nominal baseband level          The excision cap assumes 32 LSB rms per part. Noise 3 dB above
                                                it has about 3% of its bins excised, which costs about 0.6 dB
                                                by calculation (Acquisition, Narrowband interference). The
                                                clipped count of the record rises with such a level
Snapshot memory during a search                 Software writing the snapshot in memory while it is searched
                                                is not detected
FFT rounding                                    Every halving rounds half up, which adds about a quarter LSB
                                                per scaled stage. The error stays within the chapter's bound,
                                                and a round trip shows it at DC
Admission right after a release                 The admitted load trails the channel counts by a few cycles,
                                                so a start judged within five cycles of a release can still
                                                be refused with CONFIG_REJECTED. It errs only towards refusing
Scheduler proof depth                           The three block-order properties are checked to depth 25
                                                only (``make formal``), and two others are proved
                                                unbounded. PDR on the same harness ran for 17 minutes on
                                                a loaded machine without closing the order properties
Bounded block proofs                            The baseband ping-pong is proved unbounded only with
                                                16-sample blocks (``make formal``, task ``short_prove``).
                                                With the shipped 1,024-sample block it is checked to 120
                                                steps, which no block end fits in, and PDR had not closed
                                                it after 8 minutes. That the short block stands for the
                                                long one rests on reasoning. The block length only sets
                                                the reader's sample count and the RAM addresses, which
                                                the slot control never reads
Ping-pong proof rests on the correlator         The proof assumes that the correlator releases a slot,
                                                ends a search or reports an error only after every block
                                                it asked for has streamed, and is done only after the
                                                last slot. The front does not check this, and without
                                                these assumptions the prover shows a fill overlapping a
                                                block read of the same half
Time-base generation within a break             The generation steps once per break, and a report that
                                                comes within 4,096 samples of the last one keeps it. A
                                                channel that the host starts inside a break therefore
                                                shares its generation with records after a later report
                                                of the same break. Every report still stops it with
                                                INPUT_LOST, which its status record shows. A value comes
                                                back only after 256 breaks (at least 2^20 samples), so a
                                                record left unread in the ring for longer could alias
Register bus has no timeout                     A unit that never answers would hang the AXI4-Lite slave
Back-to-back register requests                  The loss of every second request that a sample input
                                                testbench once saw under Verilator was not reproduced. A
                                                copy that holds valid from one request into the next,
                                                driven with blocking and nonblocking assignments, answers
                                                every request in both simulators, and ``reg_back_to_back``
                                                passes in both. Every unit now asserts the idle cycle after
                                                a response that it relies on
Calibration runs not made                       Of the acceptance set, seeds 2 and 3 at 1 bit on the large
                                                build were not run for lack of time. Seeds 2 and 3 at 1, 3
                                                and 4 bits (but seed 2 at 3 bits on the small build), seed 3
                                                at 2 bits on the small build and the batched run on seed 2
                                                were run only on the design before the generator was held to
                                                sample index 512, and their flags in the test list come from
                                                those runs. Only the runs made are in the test list
Lost calibration marker                         An overrun that begins before the generator starts aborts
                                                the run before S0, so the test of cause INPUT_LOST cannot
                                                aim at the marker sample itself. By reasoning, cause MARKER
                                                cannot be reached at the top level any more: the generator
                                                stops by itself at KEND, so S1 reaches the core before the
                                                last window closes and so before any commit, and a run that
                                                loses S1 in an overrun or an ADC reset is aborted with that
                                                earlier cause. The Bias calibration chapter lists the cause
                                                among the checks of ``cal_seq``, which was not run here
Two calibration runs in one test                A complete run is ``NB x EW`` epochs, at least 20 ms, so a
                                                second run after one that committed cannot send any signal
                                                within the 20 ms of a top-level test. ``cal_second_run``
                                                aborts its second start before the enable, and
                                                ``cal_second_commit`` commits after a start aborted that way
Update replaced at a block edge                 The model decides whether a new update replaces a pending one
                                                from the last ``IN_INDEX_LO`` read, while the design judges it
                                                against the writer block, which trails the index by a few
                                                samples. An update sent at the first sample of the next block
                                                was accepted as a replacement by the design, and the model then
                                                applied both words. ``cmd_edges`` waits 8 samples past the edge
                                                before it expects BUSY, and the model was left as it is
Model ahead of a design stop                    ``err_reset_adc``, ``err_fifo_overrun`` and
                                                ``err_overrun_long`` let the model run every channel up to the
                                                writer block before the break. The design may stop a channel
                                                with INPUT_LOST on any of the 15 blocks below the writer, and
                                                a stop on a block that the model has already run fails the
                                                test although the design is right. A ``constrained`` seed hit
                                                this, so that test keeps the model 16 blocks behind the writer
                                                around its ADC reset. The three error tests pass on their
                                                seeds and were left as they are
Random draws in the second simulator            Verilator's solver takes the first solutions it finds, so a
                                                ``constrained`` seed there draws a narrower spread than in the
                                                simulator, and ``dist`` failed outright, which is why the
                                                configuration classes weight through pick fields
Covergroup bins not hit                         ``make coverage`` counts the bins of its own Verilator runs
                                                alone, and they hit 167 of the 341 bins.
                                                Three cannot occur (the exclusion file
                                                gives why), and 171 are in ``dv/coverage/unhit.txt``
                                                with their reasons. Most are bins that ``make test``
                                                hits in the simulator but no coverage run reaches,
                                                because a top-level test takes 5 to 9 minutes of CPU
                                                time under Verilator and the target's budget holds
                                                five: calibration, most acquisition searches, the
                                                second band, the meander and the record path. The
                                                eight short directed tests aimed at 26 of the listed
                                                bins each took more than 2 minutes of CPU time under
                                                Verilator or failed there, so they are not coverage
                                                runs. The others need more than 20 ms of signal, or are
                                                configuration draws of other ``constrained`` seeds
Tone search check under Verilator               The coverage run of the acquisition front's tone search
                                                skips the sample check of ``acq_check.py``, because
                                                Verilator prints the signed member ``i`` of
                                                ``bb_sample_t`` with the bits of ``q`` above it. The
                                                testbench's own checks run, and ``make test`` runs the
                                                sample check in the simulator
Directed tests under Verilator                  ``cmd_edges`` and ``acq_host_abort`` failed in a Verilator build
                                                for ``make coverage`` (small build, seed 1) with the failures that
                                                they then also showed in the simulator, an update judged against
                                                W without the blanker's 32 samples and a snapshot check without
                                                the flag beats. Both checks were corrected and pass in the
                                                simulator. Neither is a coverage run, and they were not built in
                                                Verilator again
Calibration mutants not run again               The mutants of the calibration files (M43 to M45) were not
                                                run again on the current RTL
Calibration profile                             Calibration channels hold loop profile 0 while they run, so
                                                that profile cannot be rewritten during a run
Layout by unit                                  ``make pnr`` lays out each instance of ``jsh_top`` on its own,
                                                with 40% of the period taken for each neighbour at its ports.
                                                No layout of the whole chip exists, so the paths between
                                                units, the clock tree across them and the top-level wiring are
                                                untimed after synthesis. The lane scheduler and the FFT
                                                correlator are laid out at the small build's sizes only, and
                                                the correlator is 93,030 cells even then. Eight units have a
                                                constant x in their reference, so their layout proofs let an x
                                                of the RTL take any value (Synthesis, Layout results)
Macro LEFs changed for layout                   The flow reads copies of the platform's macro LEFs whose M4
                                                supply rails start 0.120 um from the macro edges instead of
                                                0.048 um (``syn/macro_lef.py``), since the router could not
                                                reach the pins next to the rails without DRC violations (907
                                                and 722 in two runs of ``jsh_event_merge``). The macros are
                                                fakes without GDS, so no layout check beyond the router's sees
                                                them
Blanked count of TICs dropped by an overrun     The measurement unit takes the blanked count of each TIC one
                                                core cycle after the other. An overrun that drops five or more
                                                TIC samples at once at 40 MS/s can let the next tapped sample
                                                arrive first, and its flag then counts for the last dropped TIC
                                                instead of the next one (Pulse blanker, Counters and status).
                                                The model has no FIFO overruns, so word 5 is compared across a
                                                gap only in the ``meas`` test, whose index jump passes three
                                                TICs
Commits named far ahead                         A bias commit or a notch commit named far ahead is accepted
                                                and stays pending until its TIC or sample. Meanwhile every
                                                later commit of the band is refused with BUSY, and a pending
                                                bias commit also locks the staged biases. Neither can be
                                                withdrawn short of a core reset, so a bias commit of TIC 2^31
                                                at a 1 ms TIC period holds the band for about 25 days. Only a
                                                bias commit that could never take effect is refused (Slot NCO
                                                bank, Registers)
Notch flag of a late record                     The measurement unit keeps the notch flag of the last four
                                                TICs of a band, by the low bits of the TIC number, so a
                                                measurement record formed four TIC periods or more after its
                                                TIC would carry the flag of a later TIC. Records are formed
                                                within a few hundred cycles of their latch, and a period is at
                                                least 17 blocks
Notch start far from a tone that clips the ADC  A tone 20 dB over the noise clips a 4-bit or 2-bit ADC, and
                                                its clipping products are lines too. From three of eight far
                                                starts with K = 4 the section settled on the third-order
                                                product at -3f (4 bits) or the fifth-order one aliased from 5f
                                                (2 bits) and never reached the tone in 25 ms (``make -C
                                                dv/unit/notch figures_truth``). The chapter's target holds
                                                only for a 10 dB tone
Notch figures on the RTL                        The C/N0 loss and the suppression at the section output are
                                                measured only on the NumPy model of the chapter's arithmetic,
                                                which the unit tests show bit-exact with the RTL. The tap
                                                shows the suppression after the requantization only, 30.3 dB
                                                at 2 bits with a 20 dB tone (``notch_figures``)
Notch cases outside the coverage runs           ``make coverage`` runs eight cases of the notch testbench
                                                under Verilator and counts the notch files in the sample
                                                input unit. ``passthrough``, ``double_rise``,
                                                ``convergence`` and ``figures`` run in the simulator only.
                                                The last two did not pass in the Verilator build when they
                                                were tried, and the first two were not tried there since
                                                the tone pairs were added
Flag beat against a full capture buffer         A flag or filling beat that finds the capture buffer full
                                                waits, and a sample beat completed while it waits aborts the
                                                capture with cause 1, also in the one cycle in which the
                                                buffer has just got a place back. No test reaches this case
Entries outside CI                              ``make test`` leaves out the entries flagged ``full``
                                                (Verification plan, Test list), among them 34 seeds of
                                                ``constrained``, the calibration seeds 2 and 3, 8 large-build
                                                notch tests and the pulse blanker figure runs. A fault that
                                                only one of them shows is found only by ``make test-full``
Lane flags only against the lane model          The lane's flag handling and half-epoch counts are checked
                                                against the lane testbench's own model, written with the RTL,
                                                and at the top level only through the dump records of the
                                                blanker tests, which carry the flagged samples of each epoch
                                                but not its half counts
One-cycle reset in unit testbenches             A core reset of one cycle in traffic is tested at the top level
                                                (``err_reset_pulse``) and in every unit testbench but the
                                                closed-loop loop testbench (``tb_loop``), the small string
                                                record and wrap testbenches of the meander unit and the
                                                calibration top testbench. The event merge has no unit
                                                testbench and is reset only at the top level and in its proof
Watchdog of the string time testbench           A hang of the use case 4 testbench's event driver after a
                                                one-edge reset ran 38 CPU-minutes without its cycle watchdog
                                                ending the run. The reset probe now stops the driver at the
                                                release, and why the watchdog did not fire was not looked into
Reset tests that rest on the assertions         ``err_reset_pulse`` finds assertions that misfire after a
                                                one-cycle reset only through the assertions themselves, so a
                                                run with assertions off would pass it whatever they do. In the
                                                same way ``err_adc_late_clock`` sees an input FIFO whose write
                                                side is not held at the first ADC edge only through the FIFO's
                                                pointer assertions
ADC clock before the first ADC reset            The interface requires each ADC reset to be low at the first
                                                edge of its clock after power-up (Interface, Resets). Where
                                                the clock runs an edge before that, the ADC side steps from
                                                its power-up state: with the clock started before the reset,
                                                the input FIFO's pointer and handshake assertions and the
                                                calibration generator's idle assertions fired on random start
                                                seeds. The FIFO holds its read side from the core reset until
                                                the write side has been held, so no word is taken, and those
                                                runs passed with the assertions off. No test covers this order
Locks through a burst                           ``blank_burst`` starts its burst 3 ms after the channels start,
                                                when no loop has set phase or code lock yet, so it judges the
                                                tracking state and the Doppler after the burst, and a lock
                                                only as not lost
==============================================  ==============================================================
