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
Meander and time-mark unit                      Not built yet. The loop processor runs 1 ms windows only, and
                                                string-epoch records and the symbol FIFO do not exist
Acquisition front and FFT correlator            Not built yet. Their window answers SLVERR, and the capture
                                                and readback ports of the AXI master are idle
Small-build calibration at 40 MS/s              It runs in two batches of seven, and the second batch waits
                                                for a window that begins a Hadamard period, so the run needs
                                                about 49 ms of signal, more than the 20 ms a top-level test
                                                may cover, and a ``CAL_TIMEOUT`` above the 25 ms reset value
Coverage target                                 Joins CI once every unit is built. The testbenches build in
                                                Verilator, but no line or branch figure has been taken
Place and route (``make pnr``)                  Not written yet, so there is no layout, hold timing, fast
                                                corner or equivalence of a routed netlist
==============================================  ==============================================================

Targets not met
---------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
Core clock, margin of both builds               ``make synth-large`` and ``make synth-small`` pass with
                                                +23.9 ps and +128.0 ps (path timing) and +4 ps and +38 ps
                                                (layout estimate), meander unit included. Runs move by
                                                about 100 ps, and the CORDIC iteration stages (one 38-bit
                                                add each) keep coming within 100 ps, so a build can fail
                                                after an unrelated edit. The acquisition front, the FFT
                                                and the calibration units are not yet in these runs
==============================================  ==============================================================

Failing tests and weaknesses
----------------------------

==============================================  ==============================================================
Item                                            Reason
==============================================  ==============================================================
``loop_jitter_short``                           An 8 s run is too short to judge 15%: one case spreads by
                                                about 0.05, and seed 1 reads 1.161 at 35 dB-Hz and 20 Hz.
                                                The 30 s runs of ``loop_jitter`` and ``loop_jitter_seeds``
                                                pass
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
Admission right after a release                 The admitted load trails the channel counts by a few cycles,
                                                so a start judged within five cycles of a release can still
                                                be refused with CONFIG_REJECTED. It errs only towards refusing
Scheduler proof depth                           The three block-order properties are checked to depth 25
                                                only (``make formal``); two others are proved unbounded
Time-base generation within a break            The generation steps once per break, and a report that
                                                comes within 4,096 samples of the last one keeps it. A
                                                channel that the host starts inside a break therefore
                                                shares its generation with records after a later report
                                                of the same break. Every report still stops it with
                                                INPUT_LOST, which its status record shows. A value comes
                                                back only after 256 breaks (at least 2^20 samples), so a
                                                record left unread in the ring for longer could alias
Register bus has no timeout                     A unit that never answers would hang the AXI4-Lite slave
Back-to-back register requests in Verilator     Not reproduced. A copy of the sample input testbench that
                                                holds valid from one request into the next, driven with
                                                blocking and with nonblocking assignments, answers every
                                                request in both simulators, and ``reg_back_to_back``
                                                passes in both. No race was found in the units' request
                                                handling. They rely on the idle cycle after each response,
                                                which the register slave always leaves and every unit now
                                                asserts. The run that lost requests is not on record, so
                                                the testbench change behind it is not known
Late calibration markers                        A run ends 256 cycles after the generator's running level
                                                falls, and a marker that reaches the core later is ignored.
                                                If that was S0, the run hands no interval to the loop
                                                processor. It needs the input FIFO to stall that long
                                                (by reasoning, not seen)
Calibration start right after a core reset      The generator's running level reads high for the first two
                                                core cycles after a core reset only. A run judged within a
                                                few ADC cycles of the reset could meet a generator that has
                                                not yet seen its enable drop (by reasoning, not seen)
Equivalence after the last changes              The synthesized netlists of both builds were proved equal to
                                                an earlier version of the RTL. The runs have not been
                                                repeated since
``top_cal_run_small``, ``top_cal_run_large``    Use case 3 is missed with a curve for every slot. The worst
                                                code residual at 2 bits is 5.2 ns on the small build and
                                                5.3 ns (L1) and 5.5 ns (L2) on the large build against 1 ns,
                                                and the truth script expects 3.7 ns and 5.5 ns. The tables
                                                match the model bit for bit. Third-order products of the 14
                                                slots in a coarse ADC carry the other slots' delays, and a
                                                curve fitted with every slot at one delay cannot remove them
Calibration at 1, 3 and 4 bits                  The worst code residual is 28.6 ns, 2.1 ns and 1.4 ns on the
                                                small build (``top_cal_width1_small``,
                                                ``top_cal_width3_small``, ``top_cal_width4_small``) and
                                                30.4 ns, 4.2 ns and 1.8 ns on the large build, where L2 is
                                                the worse band (``top_cal_width1_large``,
                                                ``top_cal_width3_large``, ``top_cal_width4_large``). Only L1
                                                at 4 bits on the large build reads below 1 ns (0.85 ns). On
                                                L2 at 4 bits the truth script expects 1.4 ns with one curve
                                                for the band and with a curve per slot alike, and 0.24 ns
                                                with a curve per slot when its quantizer is taken out (a
                                                probe on a copy of the script)
Calibration carrier bias                        Worst 0.012 to 0.013 cycle at 2 bits and 0.042 cycle at 1 bit
                                                against the 0.01 cycle of the Bias calibration chapter, and
                                                0.0103 cycle on L2 at 3 bits. The truth script predicts the
                                                same figures from the ADC's third-order products
``top_cal_batch40_small``                       The batched run at 40 MS/s needs 49.0 ms of signal from S0
                                                to S1, more than a top-level test may cover. Its residuals
                                                are 1.6 ns and 0.012 cycle with a curve for every slot
``top_cal_second_run_small``                    Two runs need 37 ms of signal, more than a top-level test
                                                may cover. It passes
``top_cal_unaligned_small``                     The calibration window answers OKAY at an unaligned address
                                                and reads and writes the register of the aligned address
                                                (``CAL_CURVE_C1[5]``, ``CAL_CURVE_C3[9]`` and
                                                ``CAL_LATENCY`` were tried), where the calibration window of
                                                the interface specification requires SLVERR with read data 0
``top_cal_core_reset_small``                    In a core reset the DAC holds its sample for three edges
                                                with ``i_adc_valid`` high, instead of moving on to its last
                                                sample, and is 0 from the fourth
Lost calibration marker                         An overrun that begins before the generator starts aborts
                                                the run before S0, so the test of cause INPUT_LOST cannot
                                                aim at the marker sample itself. A lost S1 after a commit is
                                                not tested: in a probe the generator gave its last sample 19
                                                samples before the commit showed in ``CAL_COMMIT_TIC``, so
                                                an overrun or ADC reset started from the ports comes too late
Calibration aborts on the large build           Only the abort by a channel stop runs with two bands
                                                (``cal_abort_band``). The other abort causes and the
                                                refusals run on the small build only
==============================================  ==============================================================
