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
Meander and time-mark unit                      Not built yet; the loop processor runs 1 ms windows only, and
                                                string-epoch records and the symbol FIFO do not exist
Acquisition front and FFT correlator            Not built yet; their window answers SLVERR, capture and
                                                readback ports of the AXI master are idle
Calibration generator and sequencer             Not built yet; the DAC outputs are 0 and the loop
                                                processor's calibration solve is reachable from its own
                                                testbench only
Coverage, formal and place-and-route targets    Coverage and formal join CI once every unit is built;
                                                ``make pnr`` is not written yet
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
                                                (seed 7 reads -1.01 dB); ``loop_cn0`` runs seeds 1 and 2
Pull-in at 35 dB-Hz                             The half-epoch FLL is noisy, so pull-in takes up to 2.5 s
                                                and frequency lock flickers; at 30 dB-Hz with a 10 Hz
                                                pull-in FLL the loop does not lock
C/N0 above about 55 dB-Hz                       By reasoning, the noise arm picks up code cross-correlation
                                                and the estimate reads low; not measured
C/N0, code lock and LOST within 20 ms           The C/N0 period is at least 50 ms, so a top-level test of
                                                20 ms cannot show them; the unit testbench does
Time-base generation in a long overrun          The 8-bit generation steps once per drop report and wraps
                                                in a long overrun, so two breaks can show one value
Register bus has no timeout                     A unit that never answers would hang the AXI4-Lite slave
==============================================  ==============================================================
