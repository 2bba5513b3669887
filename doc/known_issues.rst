Known issues
============

Each line is a feature not yet built, a target not yet met, a failing test
or a weakness found by a probe or by reasoning, with the reason. Tests named
here are in the test list with the flag ``known-issue``, so they run and are
reported but do not fail ``make test``.

Features not built
------------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
Small-build calibration at 40 MS/s              It runs in two batches of seven. The second batch's window
                                                opens at its first whole epoch, and the run still needs 34.0
                                                ms of signal, more than the 20 ms a top-level test may cover
==============================================  ==============================================================

Targets not met
---------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
Core clock margin of 150 ps                     Every endpoint should keep 150 ps of path slack, so that the
                                                movement between runs and the layout cannot undo the clock.
                                                On the merged RTL both builds meet 333 MHz, and ``make
                                                synth-small`` keeps the margin (worst +164.6 ps). ``make
                                                synth-large`` has two endpoints under it, the slot term of the
                                                calibration configuration (``jsh_cal_config``
                                                ``slot_term_r``, +78.6 ps), a signed slot number times the
                                                32-bit spacing in one cycle. Four rounds of fixes were made
                                                (Synthesis, Results). Runs move by 100 ps and more on the same
                                                RTL, and earlier runs also put the resampler's stage 4 (+109.5
                                                ps) and the capture buffer's skid register from the reset port
                                                (+135.4 ps) under 150 ps
Coverage target, acquisition front              82.8% of lines and 77.8% of branches with ``make
                                                coverage``, against 90% (the total is 94.8% and 92.9%).
                                                The coverage runs of the front's testbench are capture,
                                                aborts and refusals. A tone search (``search_16``) or a
                                                top-level acquisition test (``acq_slots``) would reach
                                                the readback, mixer, resampler and baseband RAM, but the
                                                tone searches need their stimulus script before the run,
                                                which the coverage runs do not yet call. A top-level
                                                search under Verilator was not tried
Use case 3, calibration residual                Missed. The test signal now spreads the slots' code phases
                                                (the spread bit of ``CAL_CHANNELS``), so that no other slot's
                                                chip edge falls in a slot's early-minus-late window. A second
                                                scheme, a code-rate offset per slot, was not tried. On seed 1
                                                at 20 MS/s the worst code residual is now 5.93 ns (small) and
                                                4.34 / 4.47 ns (large) at 1 bit (``top_cal_width1_small``,
                                                ``top_cal_width1_large``, were 24.5 and 27.7 / 30.4), 3.45 ns
                                                (small) and 2.94 / 4.71 ns (large, L1 / L2) at 2 bits
                                                (``top_cal_run_small``, ``top_cal_run_large``, were 5.17 and
                                                4.63 / 5.69), 2.19 ns at 3 bits (``top_cal_width3_small``, was
                                                2.51) and 1.06 ns (small) and 1.36 / 1.29 ns (large) at 4
                                                bits, the best figure, (``top_cal_width4_small``,
                                                ``top_cal_width4_large``). Seeds 2 and 3 read 4.20 and 3.13 ns
                                                at 2 bits and 1.42 and 1.37 ns at 4 bits on the small build.
                                                The tables match the model bit for bit. The truth script puts
                                                the noise of one draw at 1.1 to 1.7 ns per slot at 1 and 2
                                                bits, so 1 ns on every slot cannot be shown there with 14
                                                slots in 16 ms. With the quantizer taken out the spread leaves
                                                0.71 to 0.79 ns, against 0.30 to 0.42 ns on one phase, from
                                                the sign leak at the epoch starts (Bias calibration, Code
                                                offset solve)
Calibration carrier bias                        Worst 0.0115 cycle (small) and 0.0119 / 0.0113 cycle (large)
                                                at 1 bit against the 0.01 cycle of the Bias calibration
                                                chapter (``top_cal_width1_small``, ``top_cal_width1_large``).
                                                At 2 to 4 bits it is at most 0.0047 cycle
Detection on a cell, Pd 0.9 within 1 dB         With the satellite on a cell and row, the Pd 0.9 point is
                                                37.89 dB-Hz against 36.33 dB-Hz on the noncentral chi-square
                                                curve of a cell for the same cells and threshold (+1.57 dB,
                                                ``make -C dv/unit/fft_detect detect_centre DETECT_CN0='36 37
                                                38 39' DETECT_TRIALS=100 NOISE_TRIALS=60``). Two attempts were
                                                made to meet the 1 dB. The first blanked the product past 13
                                                bits. The second traced the loss, which is now explained
                                                (Verification plan, Detection statistics): the blanking costs
                                                0.26 dB and the data transitions 0.38 dB, next to the 0.45 dB
                                                of the baseband and the 0.39 dB of the local code. Blanking
                                                past 14 bits would recover the 0.26 dB, but ``acq_tone`` then
                                                fails, so the limit stays at 13 bits. A local code matched to
                                                the band-limited baseband would recover at most 0.39 dB and
                                                was not built. ``acq_detect_centre_short`` fails on this
                                                figure
Placed detection curve                          The placed curve of ``acq_theory.py`` takes the sharp
                                                correlation triangle, which loses 1.16 dB half a cell from its
                                                peak where the band-limited correlation loses 0.34 dB. Built
                                                on the band-limited correlation, the placed curve reaches Pd
                                                0.9 at 36.79 dB-Hz instead of 37.30 dB-Hz (``make -C
                                                dv/unit/fft_detect losses``), 0.47 dB from the curve of a
                                                cell, in line with the 0.32 dB between the measured points.
                                                Against it the uniform figure is +1.42 dB (``detect``, 120
                                                trials a point) and +1.04 dB (``acq_detect_short``, 60 trials
                                                a point), so use case 2 is missed with uniform placement too.
                                                The verdicts of ``detect`` and ``acq_detect_short`` still use
                                                the sharp triangle, so they look better than the design is
Clock with the CW notch                         ``make synth-large`` misses 333 MHz by 127.6 ps, but no longer
                                                in the CW notch: the 62 failing endpoints are in the
                                                acquisition front end's rate products (``rate_low_r``,
                                                ``rate_high_r``, from ``snap_khz_r``, -127.6 ps) and in the
                                                FFT correlator's merge (``list_r``, -51.8 ps), which had met
                                                the clock before this change to the notch. The notch's worst
                                                endpoint in the large build is +103.5 ps, in the gradient sum
                                                and shift (``step_r``), with 23 notch endpoints under 150 ps.
                                                The front end and the correlator move by up to 70 ps from one
                                                notch netlist to the next, and the scheduler's channel table
                                                failed instead (-111.0 ps) with the gradient shifted at the
                                                step, a variant that also took the frequency register down to
                                                +29.9 ps and was dropped. ``make synth-small`` misses by 26.3
                                                ps, and its 18 endpoints under 150 ps are all the coefficient
                                                table behind the frequency register (``cos_t_r``, ``sin_t_r``
                                                of section 0), which synthesis maps to a long chain of AND-OR
                                                cells. The sample input synthesized alone (``make synth-large
                                                TOP=jsh_sample_in SYNTH_SDC=syn/layout.sdc``) keeps +261.0 ps
                                                with no endpoint under 150 ps. The products of x and the
                                                squares of y are now taken in 18 x 9 halves and the
                                                coefficient products are 16 x 18, so every notch product is
                                                within the stage rule
==============================================  ==============================================================

Failing tests
-------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
``top_constrained_large_2``                     Channel 21, open loop on a 44 dB-Hz or stronger satellite of
                                                a 1-bit band at 39.1 MS/s with 0.05-chip spacing, read a
                                                prompt power 3.7 times its noise arm on its one weighed dump,
                                                against the 4 that the test asks. Every record matches the
                                                model bit for bit. The seed passed before the meander model
                                                moved the noise draws of the testbench, so the check may be
                                                too tight for one dump of a 1-bit band that carries 16
                                                satellites. The cause was not found
``loop_jitter_short``                           An 8 s run is too short to judge 15%: one case spreads by
                                                about 0.05. Seed 1 read 1.161 at 35 dB-Hz and 20 Hz, and
                                                since the spread gate of the frequency lock the run passes
                                                (1.098 at most), only because its pull-in changed. The 30 s
                                                runs of ``loop_jitter`` and ``loop_jitter_seeds`` pass
``acq_detect_centre_short``                     Fails on the 1 dB distance to the curve of a cell (above)
``top_cal_run_small``, ``top_cal_run_large``    Use case 3 (above)
``top_cal_width1_small``, ``_width3_small``,    Use case 3 at other ADC widths (above)
``_width4_small`` and the ``_large`` ones
``top_cal_batch40_small``                       The batched run at 40 MS/s needs 34.0 ms of signal from S0 to
                                                S1, more than a top-level test may cover. With the spread
                                                signal the model also saw no commit after the second batch,
                                                so its tables disagree with the design's. This was found in
                                                the last run and not investigated
``top_cal_second_run_small``                    Two runs need 37 ms of signal, more than a top-level test
                                                may cover. It passes
``top_cal_run_small_seed2`` and ``_seed3``,     Use case 3 on seeds 2 and 3 (above)
``top_cal_width4_small_seed2`` and ``_seed3``
==============================================  ==============================================================

Weaknesses
----------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
C/N0 at 30 dB-Hz                                Mean error -0.33 dB with 0.37 dB spread against the C/N0
                                                left in the prompt over seeds 1 to 16 (worst -0.94 dB), so
                                                about one seed in 25 would fall outside 1 dB. ``loop_cn0``
                                                runs seeds 1 and 2
Phase lock on noise                             With 1 ms windows the phase metric averages 64 windows in
                                                pull-in, so that a 30 dB-Hz lock can be told from noise, and
                                                noise alone sets phase lock 116 to 124 times in 1000 s
                                                (``loop_false_lock_long``). A channel on noise then spends
                                                about 1.6 % of its time in PLL, without its pull-in FLL,
                                                until it goes LOST
Loss of phase lock at 1 ms                      In PLL with 1 ms windows the phase metric averages 256
                                                windows. After a 100 Hz step at 35 dB-Hz the channel left PLL
                                                after 410 and 386 ms (``loop``, test ``pullin``, seeds 1 and
                                                2), where a 64-window metric would take about 100 ms
Pull-in at 39 dB-Hz, worst case                 ``loop_pullin`` (seed 1, 1000 trials) gives a worst case of
                                                594 ms and ``loop_pullin_sweep`` (10,000 trials) 512 ms,
                                                against 510 ms and 454 ms before the spread gate. The
                                                medians and 95th percentiles fell on the sweep (137 and
                                                243 ms against 140 and 254 ms), and on seed 1 the median
                                                rose from 139 to 142 ms. The slowest trials enter PLL three
                                                times. A long spread average alone gave 150 ms and 391 ms
                                                on seed 1, and a lock threshold of 6656 gave 143 ms and
                                                398 ms but 170 of 200 at 30 dB-Hz, so neither was kept
Pull-in across a switch to longer windows       Not tested. The pull-in tests run with 1 ms windows, and the
                                                loop testbench does not model the meander unit that sends
                                                the switch
Pull-in at 30 dB-Hz needs its own profile       With the standard profile (15 Hz PLL, 10 Hz FLL, 1 Hz DLL)
                                                48 of 100 trials locked at 30 dB-Hz (``make -C dv/unit/loop
                                                loop_pullin PULLIN_CN0=30 PULLIN_TRIALS=100``). The 90 % lock
                                                rate of ``loop_pullin_30`` holds with a 20 Hz PLL, 2 Hz FLL
                                                and 2 Hz DLL (95 of 100 on seed 1, 192 of 200 on seed 2)
C/N0 above about 55 dB-Hz                       By reasoning, the noise arm picks up code cross-correlation
                                                and the estimate reads low. Not measured
C/N0, code lock and LOST within 20 ms           The C/N0 period is at least 50 ms, so a top-level test of
                                                20 ms cannot show them. The loop processor's own testbench
                                                and its model comparison do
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
                                                testbench (``dv/unit/meander``) still runs a separate model of
                                                its own, which was not rewritten that way
Tones that clip the baseband                    A CW tone more than about 5 dB above the baseband noise clips
                                                the 8-bit baseband at the ``ACQ_SHIFT`` that suits the noise.
                                                At +10 dB it cost a 45 dB-Hz satellite 0.6 to 2.2 dB, a 39.5
                                                dB-Hz satellite was missed in 3 of 32 trials and 2 entries at
                                                a wrong cell passed CFAR. At +13 dB the loss was 2.6 to 5.1 dB
                                                and 33 wrong entries passed (``make -C dv/unit/fft_detect
                                                tone_clipped``). Software must raise ``ACQ_SHIFT`` for such a
                                                slot, and the front does not flag clipped samples
Satellites far above 60 dB-Hz in the search     Their strongest bins are blanked from about 59 dB-Hz at the
                                                nominal baseband level, so they lose power and their
                                                correlation gains sidelobes. A noise-free code at the full
                                                8-bit scale (about 72 dB-Hz) was found in its cell with three
                                                more entries at 4 to 7% of its power that passed CFAR at
                                                alpha 10 (``fft_corr_full_scale``)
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
Bounded block proofs                            The async FIFO (48 steps of two free clocks), the event
                                                merge (15 steps) and the baseband ping-pong (120 steps)
                                                are checked by bounded model checking only (``make
                                                formal``). PDR ran for 15 minutes on the FIFO and 10 on
                                                the merge, on a loaded machine, without closing them. A
                                                1,024-sample block is longer than the ping-pong bound,
                                                so the end of a streamed block meeting a new fill is not
                                                reached by the proof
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
Late marker of an earlier run                   A run whose marker is held back ends with cause MARKER, but
                                                the marker is still in the input FIFO. If a new run of the
                                                band is enabled before it arrives, it is taken as that
                                                run's S0 (by reasoning, not seen). It needs the FIFO held
                                                for longer than the wait, the judge and the configuration
Calibration runs not made                       Of the acceptance set, 3 bits on the large build and seeds 2
                                                and 3 at 1 and 3 bits and on the large build were not run
                                                with the spread signal for lack of time, and only the runs
                                                made are in the test list. ``top_cal_width3_large`` stays in
                                                the list from before
Start in chip 510                               The move of a batch start to the next block is run only in
                                                ``cal_seq`` with a forced S0, since at the top level it
                                                comes once in 511 later batches
Lost calibration marker                         An overrun that begins before the generator starts aborts
                                                the run before S0, so the test of cause INPUT_LOST cannot
                                                aim at the marker sample itself. A lost S1 after a commit is
                                                not tested: in a probe the generator gave its last sample 19
                                                samples before the commit showed in ``CAL_COMMIT_TIC``, so
                                                an overrun or ADC reset started from the ports comes too late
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
Cover points out of reach at the top level      A host and a LOST stop on one block, an OVERRUN stop, a
                                                saturated drop report, a full symbol FIFO and string lock
                                                cannot be produced from the ports within 20 ms of signal, and
                                                the merge steps of the correlator cannot be seen there. Their
                                                bins stay unhit (Verification plan, Cover points)
Cover point hits from part of the tests         The per-bin hits come from 27 runs of the small build in
                                                Verilator. The calibration tests, the large build and most
                                                ``constrained`` seeds were not run there, and no directed test
                                                hits the exact start and stop edges as the bins judge them
Cover points in CI                              ``make coverage`` runs two top-level tests (``random`` on the
                                                small build and ``reg_back_to_back`` on the large one), which
                                                hit 21 of the 297 bins. The other bins are listed by
                                                covergroup in the exclusion file with the tests that sample
                                                them, so CI fails only on a new covergroup or an unlisted bin.
                                                A top-level run in the coverage build of Verilator takes
                                                minutes, and the runs that hit them did not fit the CI time
Calibration profile                             Calibration channels hold loop profile 0 while they run, so
                                                that profile cannot be rewritten during a run
Layout by unit                                  ``make pnr`` lays out each instance of ``jsh_top`` on its own,
                                                with 40% of the period taken for each neighbour at its ports.
                                                No layout of the whole chip exists, so the paths between
                                                units, the clock tree across them and the top-level wiring are
                                                untimed after synthesis. The lane scheduler and the FFT
                                                correlator are laid out at the small build's sizes only, and
                                                the correlator is 75,800 cells even then. The layouts of the
                                                loop processor, the calibration sequencer, the acquisition
                                                front and the FFT correlator were made on their RTL before
                                                the last changes of the release (the CORDIC at two cycles an
                                                iteration, the split calibration run, the operand copies of
                                                the fourth timing round) and were not repeated. Only the
                                                measurement unit was laid out again
Macro LEFs changed for layout                   The flow reads copies of the platform's macro LEFs whose M4
                                                supply rails start 0.120 um from the macro edges instead of
                                                0.048 um (``syn/macro_lef.py``), since the router could not
                                                reach the pins next to the rails without DRC violations (907
                                                and 722 in two runs of ``jsh_event_merge``). The macros are
                                                fakes without GDS, so no layout check beyond the router's sees
                                                them
Gate-level tracking test                        ``make -C dv/gate track BUILD=small`` passed on the small
                                                netlist of the main line, before the 150 ps round (3 ms, 11
                                                records, 0 mismatches, 1,031,806 core cycles as in the RTL
                                                run), in about 65 minutes on a loaded machine. It has not been
                                                run on the netlists of the 150 ps round, nor on any large
                                                netlist, for lack of time. ``reset_x`` passed on both netlists
                                                of the 150 ps round and on the small one of the main line
Layout of the sample input with the notch       ``make pnr-sample_in`` routed the sample input with the CW
                                                notch (34,112 cells, setup slack +308.5 ps at the slow corner,
                                                hold +64.4 and +28.5 ps, no DRC violation, and
                                                ``syn/check_layout.py`` run by hand on its reports passes) on
                                                the RTL before the last timing change, but the equivalence
                                                check of the routed netlist ended undecided after its 1,800 s,
                                                with 1,172 registers of the RTL side unmatched, so the target
                                                fails. It was not run again on the last RTL for lack of time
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
                                                shows the suppression after the requantization only, 29.9 dB
                                                at 2 bits with a 20 dB tone (``notch_figures``)
Notch coverage of lines and branches            ``make coverage`` counts the notch files in the sample input
                                                unit, but runs only the sample input testbench and the
                                                top-level runs on them, not the notch testbench. Its cases
                                                were measured by hand under Verilator (verification plan)
Two detector rises on one sample                The chapter does not say whether ``o_notch_irq`` pulses once
                                                or twice when both sections' detectors rise on one sample.
                                                The unit testbench accepts a count between the samples with
                                                a rise and the rises
==============================================  ==============================================================
