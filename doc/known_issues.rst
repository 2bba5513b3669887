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
Coverage target (``make coverage``)             Not written yet, so CI has no line or branch figure. The
                                                top-level testbench and most unit testbenches build in
                                                Verilator, which is where the figures will come from
Small-build calibration at 40 MS/s              It runs in two batches of seven, and the second batch waits
                                                for a window that begins a Hadamard period, so the run needs
                                                about 49 ms of signal, more than the 20 ms a top-level test
                                                may cover, and a ``CAL_TIMEOUT`` above the 25 ms reset value
==============================================  ==============================================================

Targets not met
---------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
Core clock, both builds                         On the RTL of the 150 ps round, ``make synth-large`` misses
                                                333 MHz by 181.5 ps in the path timing, in the calibration
                                                run's slot term (``jsh_cal_run`` ``slot_term_r``, whose RTL
                                                did not change and which had more than 150 ps in the run
                                                before), and ``make synth-small`` misses by 26.4 ps in the FFT
                                                correlator's complex product. The layout estimate meets both
                                                (+9 and +13 ps). On the RTL of the fourth round both builds
                                                meet it (+41.2 and +34.9 ps). Runs move by
                                                100 ps and more on the same RTL, so the paths near the clock
                                                keep changing places. The best large-build figure was +28.3
                                                ps, on earlier RTL
Core clock margin of 150 ps                     Every endpoint should have 150 ps of path slack. After the
                                                third round of the Synthesis chapter 101 endpoints of the
                                                large build and 136 of the small one have less (``make
                                                synth-equiv-large``, ``make synth-equiv-small``). By unit,
                                                worst slack large / small in ps: ``jsh_cal_run`` -181.5 /
                                                +123.2, ``jsh_cal_phase`` +58.4 / +149.1, ``jsh_cordic`` +23.4 /
                                                +34.5, ``jsh_sched_chan`` +122.8 / above 150 (the pick clears
                                                a due update in the same cycle), ``jsh_rec_writer`` ``free_r``
                                                +149.99 / above 150 (the free count may not grow older). The
                                                last two are in the units of that round and were not changed
                                                further, since a change would have needed new layout and
                                                equivalence runs. The fourth round took ``jsh_fft_corr_mul``,
                                                ``jsh_fft_twiddle``, ``jsh_acq_resampler`` and the base
                                                registers of ``jsh_meas`` above 150 ps in both builds (``make
                                                synth-large``, ``make synth-small``), which leaves 85 and 49
                                                endpoints under it. A second large run on the final RTL had 136,
                                                among them the resampler's stage 4 (``s4_early_q_r``, +109.5) and
                                                the capture buffer's skid register from the reset port (+135.4)
Use case 3, calibration residual                Missed after two attempts. With one discriminator curve per
                                                band the worst code residual at 20 MS/s and 2 bits was 5.7
                                                ns (small build) and 5.8 ns (large build). With a curve for
                                                every slot, the second attempt, it is 5.17 ns and 5.69 ns
                                                at 2 bits (``top_cal_run_small``, ``top_cal_run_large``)
                                                and 1.01 ns and 1.87 ns at 4 bits, the best figure
                                                (``top_cal_width4_small``, ``top_cal_width4_large``), on
                                                seed 1 of the final RTL. The 3- and 1-bit runs read 2.1 to
                                                4.2 ns and 24 to 30 ns. The tables match the model bit for
                                                bit, and the truth script expects the same figures within
                                                their noise spread of 0.5 to 1.3 ns. Third-order products
                                                of the 14 slots in the ADC carry the other slots' delays,
                                                and a curve fitted with every slot at one delay cannot
                                                remove them. With the quantizer taken out the script
                                                expects 0.24 to 0.30 ns
Calibration carrier bias                        Worst 0.0121 to 0.0129 cycle at 2 bits and 0.042 cycle at 1
                                                bit against the 0.01 cycle of the Bias calibration chapter,
                                                for the same reason. At 4 bits it is 0.006 cycle
Detection on a cell, Pd 0.9 within 1 dB         With the satellite on a cell and row, the Pd 0.9 point is
                                                37.89 dB-Hz against 36.33 dB-Hz on the noncentral chi-square
                                                curve of a cell for the same cells and threshold (+1.57 dB,
                                                ``make -C dv/unit/fft_detect detect_centre
                                                DETECT_CN0='36 37 38 39' DETECT_TRIALS=100
                                                NOISE_TRIALS=60``). By calculation the 480 kHz baseband costs
                                                0.45 dB, the local code sampled from whole chips 0.41 dB
                                                and the data transitions about 0.2 dB, and about 0.5 dB is
                                                not explained. A local code matched to the band-limited
                                                baseband would recover the 0.41 dB only. This is the first
                                                attempt, and the second was not made for lack of time.
                                                ``acq_detect_centre_short`` fails on this figure
Placed detection curve                          The placed curve of ``acq_theory.py`` takes the sharp
                                                correlation triangle and lies 0.97 dB from the curve of a
                                                cell, but the measured Pd 0.9 points on a cell and with
                                                uniform placement lie 0.32 dB apart. The uniform figure
                                                against the placed curve (+0.92 dB, ``make -C
                                                dv/unit/fft_detect detect DETECT_CN0='37 38 39'
                                                DETECT_TRIALS=120 NOISE_TRIALS=120``) therefore looks
                                                better than the design is
==============================================  ==============================================================

Failing tests
-------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
``loop_jitter_short``                           An 8 s run is too short to judge 15%: one case spreads by
                                                about 0.05, and seed 1 reads 1.161 at 35 dB-Hz and 20 Hz.
                                                The 30 s runs of ``loop_jitter`` and ``loop_jitter_seeds``
                                                pass
``acq_detect_centre_short``                     Fails on the 1 dB distance to the curve of a cell (above)
``top_cal_run_small``, ``top_cal_run_large``    Use case 3 (above)
``top_cal_width1_small``, ``_width3_small``,    Use case 3 at other ADC widths (above)
``_width4_small`` and the ``_large`` ones
``top_cal_batch40_small``                       The batched run at 40 MS/s needs 49.0 ms of signal from S0
                                                to S1, more than a top-level test may cover
``top_cal_second_run_small``                    Two runs need 37 ms of signal, more than a top-level test
                                                may cover. It passes
``top_cal_core_reset_small``                    In a core reset the DAC holds its sample for three edges
                                                with ``i_adc_valid`` high, instead of moving on to its last
                                                sample, and is 0 from the fourth
==============================================  ==============================================================

Weaknesses
----------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
C/N0 at 30 dB-Hz                                Mean error -0.34 dB with 0.35 dB spread against the C/N0
                                                left in the prompt, so some seeds fall just outside 1 dB
                                                (seed 7 reads -1.01 dB). ``loop_cn0`` runs seeds 1 and 2
Pull-in at 30 dB-Hz                             From acquisition errors (up to 250 Hz and 0.5 chip) 2 of 100
                                                trials locked within 3 s (``make -C dv/unit/loop loop_pullin
                                                PULLIN_CN0=30 PULLIN_TRIALS=100``). Before symbol sync the
                                                windows are 1 ms, at which the phase metric rarely falls
                                                below the lock threshold at 30 dB-Hz, and a 10 Hz FLL is too
                                                wide there. Pull-in across a switch to longer windows is not
                                                tested
Frequency lock on noise at low C/N0             The frequency metric averages about 16 half-epoch readings,
                                                and at 30 dB-Hz it set frequency lock within 92 ms in every
                                                trial of the run above, whatever the error. The filter then
                                                takes the window form, which aliases beyond 250 Hz. At 35
                                                and 39 dB-Hz no trial of ``loop_pullin_sweep`` failed
Frequency lock flickers at 35 dB-Hz             The metric keeps the half-epoch form before symbol sync. In
                                                ``loop_jitter`` about 6 % of the dumps in PLL at 35 dB-Hz lack
                                                frequency lock, and an FLL assist in PLL takes the noisy
                                                half-epoch form on those dumps
Pull-in tested with one profile                 ``loop_pullin`` uses a 15 Hz PLL, a 10 Hz FLL and a 1 Hz DLL
                                                at 20 MS/s. Other bandwidths, third-order loops and other
                                                sample rates are not measured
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
Two use-case-4 testbenches                      ``mtm_uc4`` (dump-level signal model) and ``meander_uc4``
                                                (sample-level reference model, FIFO and corner cases) cover
                                                much of the same ground
Meander model independence                      The meander model follows its chapter, but part of the unit's
                                                event sequencer (no arithmetic) had been read before the model
                                                was written, so the model is not fully independent there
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
                                                only (``make formal``); two others are proved unbounded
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
Late calibration markers                        A run ends 256 cycles after the generator's running level
                                                falls, and a marker that reaches the core later is ignored.
                                                If that was S0, the run hands no interval to the loop
                                                processor. It needs the input FIFO to stall that long
                                                (by reasoning, not seen)
Calibration start right after a core reset      The generator's running level reads high for the first two
                                                core cycles after a core reset only. A run judged within a
                                                few ADC cycles of the reset could meet a generator that has
                                                not yet seen its enable drop (by reasoning, not seen)
Lost calibration marker                         An overrun that begins before the generator starts aborts
                                                the run before S0, so the test of cause INPUT_LOST cannot
                                                aim at the marker sample itself. A lost S1 after a commit is
                                                not tested: in a probe the generator gave its last sample 19
                                                samples before the commit showed in ``CAL_COMMIT_TIC``, so
                                                an overrun or ADC reset started from the ports comes too late
Calibration aborts on the large build           Only the abort by a channel stop runs with two bands
                                                (``cal_abort_band``). The other abort causes and the
                                                refusals run on the small build only
Calibration profile                             Calibration channels hold loop profile 0 while they run, so
                                                that profile cannot be rewritten during a run
Size of the calibration run module              ``jsh_cal_run`` is about 800 lines with its declarations
                                                and assertions, past the split guide
Layout by unit                                  ``make pnr`` lays out each instance of ``jsh_top`` on its own,
                                                with 40% of the period taken for each neighbour at its ports.
                                                No layout of the whole chip exists, so the paths between
                                                units, the clock tree across them and the top-level wiring are
                                                untimed after synthesis. The lane scheduler and the FFT
                                                correlator are laid out at the small build's sizes only, and
                                                the correlator is 75,800 cells even then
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
