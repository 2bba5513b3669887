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
Calibration generator and sequencer             Not built yet. The DAC outputs are 0, and the loop
                                                processor's calibration solve is reachable from its own
                                                testbench only
Small-build calibration at 40 MS/s              By the Bias calibration chapter it runs in batches and needs
                                                about 35 ms of signal, more than the 20 ms a top-level test
                                                may cover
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
                                                +87.7 ps and +64.5 ps (path timing) and +16 ps and +5 ps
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
Pull-in at 35 dB-Hz                             The half-epoch FLL is noisy, so pull-in takes up to 2.5 s
                                                and frequency lock flickers. At 30 dB-Hz with a 10 Hz
                                                pull-in FLL the loop does not lock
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
==============================================  ==============================================================
