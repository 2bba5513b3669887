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
Core clock, large build                         ``make synth-large`` of the final RTL misses 333 MHz by 56.7
                                                ps in the path timing (the FFT correlator's complex product,
                                                then the resampler's rounding stage at -21.4 ps and a bias
                                                table register at -14.5 ps). The layout estimate meets it
                                                with 10 ps. After three rounds of fixes on the new units and
                                                three more on the paths that then failed, the best figure
                                                was +28.3 ps, on the RTL before the last three fixes. The
                                                small build passes with +50.9 ps. Runs move by about 100 ps,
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
Detection, Pd 0.9 within 1 dB of the curve      The Pd 0.9 point is 37.80 dB-Hz against 36.33 dB-Hz on the
                                                ideal noncentral chi-square curve for the same cells and
                                                threshold (+1.47 dB, ``make -C dv/unit/fft_detect detect``)
                                                and +2.09 dB through the whole chain from 2-bit samples
                                                (``detect_chain``). Uniform placement on the 2,048-cell,
                                                500 Hz grid costs 0.97 dB and the 1,024-per-ms baseband
                                                0.42 dB by theory, and against the curve averaged over
                                                placement the point is +0.50 dB. A finer grid would not fit
                                                the 15 ms search budget, so only the design's one attempt
                                                was made. ``acq_detect_short`` fails on this figure only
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
``acq_detect_short``                            Fails on the 1 dB distance to the ideal curve only (above)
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
Accumulator saturation in the search            A very strong signal saturates the noncoherent accumulator
                                                after about eight blocks, and the peak is then reported at
                                                the lowest cell of the plateau
Narrowband interference in the search           A strong narrowband interferer saturates the product clamp.
                                                The loss was not measured
Resampler rate against capture rate             ``ACQ_RATE`` is not checked against ``ACQ_CAP_KHZ``, and a
                                                wrong rate word shifts the baseband time axis without a flag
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
