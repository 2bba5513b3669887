Known issues
============

Each line is a feature not yet built, a target not yet met, a failing test
or a weakness found by a probe or by reasoning, with the reason. Tests named
here are in the test list with the flag ``known-issue``, so they run and are
reported but do not fail ``make test``.

Features not built
------------------

None at present.

Targets not met
---------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
Core clock margin of 150 ps                     Every endpoint should keep 150 ps of path slack, so that the
                                                movement between runs and the layout cannot undo the clock.
                                                On the merged RTL both builds meet 333 MHz, and ``make
                                                synth-small`` keeps the margin (worst +164.6 ps). ``make
                                                synth-large`` had two endpoints under it, the slot term of the
                                                calibration configuration (``jsh_cal_config``
                                                ``slot_term_r``, +78.6 ps), a signed slot number times the
                                                32-bit spacing in one cycle. That product is now formed by
                                                shift and add over five cycles, and ``make synth-large`` has
                                                not been run since. A synthesis of the calibration sequencer
                                                alone, with its ports unconstrained, met 3000 ps with 144 ps
                                                to spare by the layout estimate, its latest path the 32-bit
                                                shift-and-add sum of ``jsh_cal_config``, so that sum may
                                                still fall under 150 ps in the whole build. Four rounds of fixes were made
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
Use case 3, calibration residual                Met at 3 and 4 bits and at 2 bits on the small build, missed
                                                at 1 bit and at 2 bits on L1 of the large build, on seed 1 at
                                                20 MS/s with the carrier-offset signal and windows of 20
                                                epochs. The worst code residual of the 14 slots is 3.66 ns at
                                                1 bit, 0.77 ns at 2 bits, 0.45 ns at 3 bits and 0.41 ns at 4
                                                bits on the small build (``top_cal_width1_small``,
                                                ``top_cal_run_small``, ``top_cal_width3_small``,
                                                ``top_cal_width4_small``), and 2.53 / 2.04 ns, 1.14 / 0.79
                                                ns, 0.63 / 0.80 ns and 0.54 / 0.35 ns on the large build (L1
                                                / L2, the same tests with ``_large``). For band 0 on seed 1
                                                the truth script expects a worst mean residual of 2.64, 0.56,
                                                0.41 and 0.28 ns at 1 to 4 bits, and puts the worst that the
                                                noise of one run gives alone at 0.96, 0.60, 0.42 and 0.32 ns.
                                                At 1 bit the products of the ADC leave more than 1 ns by
                                                themselves. At 2 bits the mean and the noise of one 20 ms run
                                                reach 1 ns on some draws: L1 of the large build read 1.14 ns
                                                on slot 13, where the truth expects -0.56 ns with a spread of
                                                0.41 ns, and the same delays read 1.23 ns on the small build
                                                before the generator was held to sample index 512, which
                                                changed the noise draw. On the merged design seeds 2 and 3
                                                read 0.96 / 1.13 ns (slot 5 of L2) and 0.89 / 0.91 ns at 2
                                                bits on the large build, and seed 2 reads 0.84 ns at 2 bits
                                                and 0.54 ns at 3 bits on the small build. On the earlier
                                                design seeds 2 and 3 read 3.04 and 3.07 ns at 1 bit, 1.17 ns
                                                at 2 bits (seed 3), 1.05 ns at 3 bits (seed 3) and 0.44 and
                                                0.51 ns at 4 bits on the small build, and 0.63 / 0.46 and
                                                0.50 / 0.36 ns at 3 bits and 0.27 / 0.40 and 0.42 / 0.42 ns at
                                                4 bits on the large build. Four of the five misses at 20 MS/s
                                                and 2 or 3 bits are on slot 13, the edge slot, whose mean
                                                residual in the truth script is the largest of the band
                                                (-0.42 to -0.73 ns), so one draw of about two standard
                                                deviations takes it past 1 ns. The small build at 40 MS/s in
                                                two batches of 10 epochs read 0.84 ns on seed 1 and, on the
                                                earlier design, 1.15 ns on seed 2 (slot 2, where the truth
                                                expects 0.59 ns with a spread of 0.55 ns). The tables match
                                                the model bit for bit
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
``top_cal_run_large`` and ``_large_seed2``      Use case 3 at 2 bits (above)
``top_cal_width1_small``, ``_large``,           Use case 3 at 1 bit (above)
``_small_seed2`` and ``_small_seed3``
``top_cal_run_small_seed3``,                    Use case 3 at 2 and 3 bits on seed 3 (above)
``top_cal_width3_small_seed3``
``top_cal_batch40_small_seed2``                 Use case 3 at 40 MS/s in batches on seed 2 (above)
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
Mutant M46 survives                             M24 lost its line when the calibration sums dropped their
                                                signs, and the top-up drawn for the loop unit, M46, turns off
                                                the state RAM's read enable for register reads
                                                (``jsh_loop_proc``). ``loop_large``, ``loop_small`` and
                                                ``loop_cal`` (which now reads a calibration channel's state
                                                word and, on the large build, that of a channel never
                                                started) all pass with it in place, probably because the
                                                simulation model of the macro reads without the enable. No
                                                test or proof kills it yet. The other mutants of the
                                                calibration files (M43 to M45) were not run again on the new
                                                RTL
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
==============================================  ==============================================================
