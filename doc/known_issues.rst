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
Place and route (``make pnr``)                  Not written yet, so there is no layout, hold timing, fast
                                                corner or equivalence of a routed netlist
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
Core clock, large build                         ``make synth-large`` misses 333 MHz by 53.8 ps in the path
                                                timing, on the loop processor's CORDIC, after the products of
                                                the FFT correlator and the twiddles were split and the
                                                resampler's rounding offset registered. Every path of the
                                                acquisition front and the FFT correlator then has at least
                                                170 ps of slack. Before those changes the run missed by 56.7
                                                ps on the correlator's complex product, then the resampler's
                                                rounding stage at -21.4 ps and a bias table register at
                                                -14.5 ps. The layout estimate meets it with 18 ps. After
                                                three rounds of fixes on the new units and
                                                three more on the paths that then failed, the best figure
                                                was +28.3 ps, on the RTL before the last three fixes. The
                                                small build passes with +2.1 ps, on the calibration
                                                sequencer, and its acquisition paths keep at least 190 ps.
                                                Runs move by about 100 ps,
                                                so the paths near the clock keep changing places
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
Equivalence after the last changes              The synthesized netlists of both builds were proved equal to
                                                the RTL with the meander unit, before the acquisition front,
                                                the FFT correlator and the calibration units were merged.
                                                The runs have not been repeated since
Unit equivalence with memory macros             ``make synth-equiv`` of a unit that holds macros ends without
                                                an answer, because its reference is read without the macro
                                                libraries. Runs by hand with them proved the meander unit and
                                                the FFT correlator equal
==============================================  ==============================================================
