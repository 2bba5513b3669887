Synthesis
=========

Both builds are synthesized whole, flat, at the ASAP7 slow corner and timed
against ``syn/constraints.sdc`` (core clock 3.0 ns, ADC clocks 25 ns). The full
design takes about a minute per build, so it is not split into units for
timing. The tool behind each step and its version are listed in the README
of the ``tools`` folder.

Running it
----------

``make synth`` runs ``synth-large`` and then ``synth-small`` (use ``make -k
synth`` to get the second when the first fails). Each writes its netlist and
reports to ``$(BUILD_DIR)/synth/<build>``, and none of it is committed.
``SYNTH_THREADS`` sets the threads (4 by default).

.. list-table:: Settings
   :header-rows: 1

   * - Setting
     - Value
   * - Standard cells
     - ASAP7 RVT, SS corner, NLDM (``syn/libraries.mk``)
   * - Cells not used
     - ``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``, the platform's own list
   * - Macros
     - The Liberty file of every shape that has a model in ``rtl/macros``
   * - Constraints
     - ``syn/constraints.sdc``
   * - Resets
     - ``i_rst_n`` and ``i_adc_rst_n``
   * - Registers
     - Every register keeps its polarity, so the netlist can be proved against
       the RTL. A combinational loop stops the run.

.. list-table:: Reports of one build
   :header-rows: 1

   * - File
     - Contents
   * - ``reports/summary.txt``
     - Worst setup slack of each clock, worst slack and endpoint count of the
       paths between each pair of clocks, failing endpoints, endpoints under
       150 ps, cells, registers, area, total negative slack, run time
   * - ``reports/estimate_note.txt``
     - Cells, area and slack by the layout estimate
   * - ``reports/failing_paths.txt``
     - The full path to the worst bit of each register that misses setup
   * - ``reports/near_paths.txt``
     - The full path to the worst bit of each register with less than 150 ps
       of setup slack
   * - ``reports/worst_paths.txt``
     - The 20 worst paths in full
   * - ``reports/endpoints.txt``
     - Every endpoint with less than 150 ps of setup slack, one line each
   * - ``reports/units.txt``
     - The same endpoints by unit instance, with generate indices merged (all
       lanes of ``g_lane[*].u_corr_lane`` on one line), the worst first
   * - ``reports/paths_<clock>.txt``
     - The 5 worst paths launched by each clock
   * - ``reports/crossings.txt``
     - Every endpoint of a path from one clock to another, one line each,
       under a line that names the two clocks
   * - ``reports/cells.txt``
     - Count and area of every cell and macro

Two slacks
----------

Synthesis gives two views of setup timing, and the run must pass both.

The layout estimate adds wires, a clock tree and the buffers that layout will
put on wide nets. It is the figure that synthesis aims at, trading any spare
time for area, so it tends to come out just positive.

The path timing takes ideal clocks and wires by fan-out, and leaves wide nets
unbuffered, so it is harsher on a register that drives 50 to 100 loads. We
count such a path as failing, to keep some margin for layout, where real
wires only add delay.

``make synth`` fails when either view shows negative setup slack on any clock,
when a clock launches no timed path, or when the constraints have a line that
synthesis could not apply. All reports are written first. Hold is not timed by
synthesis. It is checked after layout at the fast corner.

Clock crossings
---------------

The core clock and the ADC clock of each band are asynchronous. Every path
between them ends at the first flop of a two-flop synchronizer (``jsh_sync``),
at the FIFO word that the sample input takes on the core side, or in the
calibration generator, whose configuration words cross without a
synchronizer. The constraints bound each of these paths with
``set_max_delay -ignore_clock_latency``, so that only the data path counts,
and take them out of the hold check, since the clocks have no phase relation.
The core clock is in no clock group, because a group would outrank these
bounds. The two ADC clocks of the large build stay asynchronous to each
other, and no path joins them.

.. list-table:: Bounds on the crossings of one band (``syn/constraints.sdc`` and ``syn/layout.sdc``)
   :header-rows: 1

   * - Crossing
     - Endpoints
     - Bound
     - Reason
   * - Write pointer to the core side, read pointer to the ADC side
     - First stage of ``u_fifo.u_sync_wptr`` and ``u_fifo.u_sync_rptr`` in
       ``jsh_sample_in``, four bits each
     - One source period, 25 ns and 3 ns
     - The bits of a Gray pointer arrive within one source cycle of each
       other, so the reader never sees more than one bit change
   * - Reset handshake of the sample FIFO (busy, request, echo), the ADC
       live level, and the generator's enable, running and ready levels
     - First stage of the synchronizers of both ``jsh_reset_handshake``
       sides, of ``u_adc_live_sync``, and of ``u_enable_sync``,
       ``u_running_sync`` and ``u_ready_sync`` in ``jsh_cal_gen``
     - One source period
     - Levels launched a source cycle apart, such as a side's busy and its
       request, arrive in the order they left
   * - FIFO word
     - ``a_word_r`` of ``jsh_sample_in``
     - One core period, 3 ns
     - The word is taken at least three core cycles after its write pointer
       reaches the first synchronizer flop
   * - Calibration configuration (carrier words, chip rate, slot batches,
       window, batch count)
     - ``state_r``, ``o_dac_i``, ``o_dac_q``, ``o_marker`` and ``last_r`` of
       ``jsh_cal_gen``
     - Two ADC periods, 50 ns
     - The configuration holds still from before the enable rises, and the
       generator first reads it two ADC cycles after the enable reaches its
       synchronizer

The bounds name the source clock and the endpoint registers, not the source
registers, because synthesis may join a source with another register. The
top bit of a Gray pointer, for example, leaves from the flop of the binary
pointer. A path between the clocks that no bound covers would be timed as
if the clocks were related, against their closest pair of edges. Synthesis
lists every path between two clocks in ``reports/crossings.txt``, and the
layout check fails a unit in which such a path is timed outside a maximum
delay.

A reset port that ended at the first flop of such a synchronizer would share
its data pin with a 3 ns crossing. The layout estimate keeps one needed time
for each pin, so it would judge the reset, which arrives with 10 ns of input
delay, against the 3 ns bound and fail the run, although the path timing
meets the path. The sample input and the calibration generator therefore
register ``i_adc_rst_n`` once on the ADC clock and reset their synchronizers
from that copy alone (Sample input, Resets, and Bias calibration, Enable,
stop and resets). The port itself reaches only that flop, the FIFO's write
side outside its synchronizers (handshake state, pointers, full flag and
write enable), the drop count, and the generator's run control and DAC
registers, none of which ends a 3 ns crossing.

Both builds were synthesized with these bounds on commit 228d8b6 (``make
synth-small SYNTH_THREADS=2``, and ``make synth-large SYNTH_THREADS=2`` on
its parent, which differs in an assertion only). Every line of the
constraints was applied, and every crossing is timed by its bound and meets
it:

.. list-table:: Crossings in synthesis, commit 228d8b6
   :header-rows: 1

   * - Build
     - Core to ADC: endpoints, worst slack (ps)
     - ADC to core: endpoints, worst slack (ps)
   * - Small
     - 540, +2,845.6 (write-side handshake, ``u_sync_busy``)
     - 35, +2,659.3 (FIFO word ``a_word_r``)
   * - Large, band 0 / band 1
     - 540 / 540, +2,837.1 / +2,836.7
     - 35 / 35, +2,678.4 / +2,657.3

No path runs between the two ADC clocks. Both targets pass. The estimate
meets the clock by 131 ps in the small build and by 18 ps in the large one,
and no path from ``i_adc_rst_n`` is among its latest paths in either build.

Results
-------

Whole design
~~~~~~~~~~~~

With the acquisition front, the FFT correlator and the calibration units
merged, the small build passes and the large build misses the clock in the
path timing. Three rounds of RTL fixes were made on paths of the new units,
each measured with ``make synth-large SYNTH_THREADS=2`` and ``make
synth-small SYNTH_THREADS=2``.

.. list-table::
   :header-rows: 1

   * - Run
     - Large: path, estimate (ps)
     - Small: path, estimate (ps)
     - Worst endpoints
   * - As merged
     - -306.4, +6
     - -208.2, +4
     - Bias table commit behind the calibration commit port, calibration
       solve sum, calibration run carrier word
   * - Solve term registered
     - -168.8, +9
     - -70.2
     - Calibration run carrier word (``word_acc_r``)
   * - Commit registered in the NCO bank, slot term a cycle ahead
     - -131.1, +10
     - +23.1, +43
     - ``u_cal_seq.g_run[1].u_run.u_phase.o_carr_frac`` (-131.1), calibration
       solve ``term_r`` (-3.2), 13 endpoints, total -1,576 ps
   * - Calibration start phase and first slot word registered, curve per slot
     - +28.3, +14
     - -136.7
     - CFAR threshold product of the FFT correlator (``u_peak.part_r``)
   * - CFAR product from 8 x 8 byte products over one more stage
     - not run
     - -121.7
     - Resampler output adder behind a select of fanout 66
       (``u_resampler.s5_out_i_r``), measurement registers (-74.5)
   * - Resampler select decoded a stage early
     - -108.5
     - -9.3
     - Resampler output adder (large), CORDIC stage 12 and the correlator's
       product (small)
   * - Resampler output sum moved to the rounding stage (final RTL)
     - -56.7, +10
     - +50.9, +12
     - Correlator product ``u_mul.re_im3_r`` (-56.7), resampler rounding
       stage (-21.4), bias table ``busy_until_r`` (-14.5)
   * - 150 ps round (this chapter's third round)
     - -181.5, +9
     - -26.4, +13
     - Calibration run ``slot_term_r`` (-181.5, large), correlator product
       ``u_mul.re_re3_r`` (-45.9 large, -26.4 small), resampler rounding
       stage (-12.7, large)
   * - Operand copies in the correlator and twiddle products, resampler
       offset a stage earlier, measurement base enables (fourth round)
     - +41.2, +57 (second run +40.6, +15)
     - +34.9, +21
     - Event FIFO count of ``jsh_event_merge`` from the reset port (+41.2,
       large), CORDIC stages (+41.7 large, +34.9 small)
   * - Every branch of the release merged: loop CORDIC at two cycles per
       iteration, calibration start paths pipelined, the rounds above
     - +78.6, +4
     - +164.6, +13
     - Calibration configuration slot term ``slot_term_r`` (+78.6, large,
       the only unit under 150 ps with 2 endpoints); none under 150 ps in
       the small build
   * - CW notch, carrier-offset calibration, band-limited code frame and
       bin excision, loop lock rules (final RTL of the notch round)
     - -131.1, +13
     - -42.4, +33
     - Coefficient registers of one notch section behind its table lookup
       (``cos_t_r``, ``sin_t_r``), 12 failing endpoints in the large build
       and 7 in the small one
   * - Notch table as magnitudes, acquisition rate check in 16 x 8 products
       (commit b318a05)
     - +113.4, -151
     - +5.0, +2
     - Reset port to the AXI4-Lite outputs by the estimate (large),
       calibration configuration ``product_r`` (+5.0, small)
   * - AXI outputs straight from flops, calibration configuration term a
       step ahead (commit 70a5bdb)
     - +113.9, +3
     - +30.0, +33
     - Notch cascade gain ``gain_re_r`` (+113.9, large), frequency word
       ``w_r`` of notch section 0 (+30.0, small)
   * - Pulse blanker merged, before the last change of the measurement
       unit
     - -103.7, +14
     - -116.6, +13
     - Prediction products of the notch sections (``hat_prod_r``), R x m
       of the blanker (``ratio_high_r``, -4.6 large) and its candidate mean
       (``mean_next_r``, -18.7 small)
   * - Prediction products in halves, mean step shifted a cycle before its
       add
     - -12.6, +5
     - +131.7, +15
     - Blanker ``ratio_high_r`` (-12.6, large), measurement unit's
       ``tic_period_r`` (+131.7, small)
   * - R x m from four byte products (final RTL of the blanker round)
     - +79.8, +23
     - +163.2, +14
     - Products of a u in the notch sections (``coef_prod_r``, +79.8,
       large), none under 150 ps in the small build
   * - Clock crossings bounded, same RTL (commit 974e183)
     - -62.7, -36
     - +93.1, -67
     - Calibration solve accumulator ``acc_r`` of the loop processor
       (-62.7, large, 2 endpoints), ADC reset into the synchronizers by
       the estimate in both builds (Clock crossings)
   * - ADC reset registered in the sample input and the generator (commit
       228d8b6)
     - +30.2, +18
     - +1.3, +131
     - Step of notch section 1 (``step_r``, +30.2, large, 26 endpoints),
       measurement unit's ``threshold_r``, ``ring_rd_r`` and ``rsp_r``
       (+1.3, small, 71 endpoints), neither touched by the change
   * - Second TIC entry and tap history, two calibration intervals per band,
       stop tie (commit 590ac50)
     - +18.5, +1
     - +137.0, +5
     - Step of notch section 1 of band 1 (``step_r``, +18.5, large, 27
       endpoints), the loop window's ``sw_epoch_r`` (+33.1, large, 380
       endpoints, one inverter driving 19 loads), and the TIC sequence's
       ``next_r`` (+137.0, small, the only endpoint under 150 ps)

.. list-table:: Whole design, final RTL of the notch round, commit 251f44d (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 541,283
     - 330,550
   * - Registers
     - 108,871
     - 65,429
   * - Area (um²)
     - 120,425
     - 88,733
   * - Worst path slack, ``core_clk`` (ps)
     - -131.1
     - -42.4
   * - Endpoints under 150 ps, failing endpoints
     - 54, 12
     - 40, 7
   * - Total negative slack (ps)
     - -880.8
     - -148.5
   * - Setup slack by the layout estimate (ps)
     - +13
     - +33
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +14,006 / +13,980
     - +13,936
   * - Run time with 2 threads on a loaded machine (s)
     - 667
     - 195

On the final RTL of the notch round both builds miss the core clock in the
path timing, so ``make synth-large`` and ``make synth-small`` fail. Every
failing endpoint is a coefficient register of a CW notch section
(``cos_t_r`` and ``sin_t_r`` of ``jsh_notch``). The path starts at the
section's frequency word ``w_r``, runs through the table of
``jsh_notch_rom``, where the upper index bits pick a quadrant and the lower
eight are looked up in the 257-entry quarter-wave case twice (at the offset
and at 256 minus the offset), and ends in the registers that take the table's
output. It is about 60 cells deep. The worst endpoint is
``g_band[1].u_sample_in.u_notch.u_section1.cos_t_r[14]`` at -131.1 ps in
the large build and ``g_band[0].u_sample_in.u_notch.u_section0.cos_t_r[13]``
and ``sin_t_r[13]`` at -42.4 ps in the small one. The other sections hold
the same table and came out above 150 ps on that path, so the miss moves
with the way synthesis builds each copy of the lookup. The rest of the
endpoints under 150 ps are the notch's products and gains (+18.2 ps large,
+24.2 ps small at the worst), the end bound of the calibration run
(``end_r``, +72.7 ps large and +133.6 ps small) and the sample index of the
large build (+120.9 ps). The round below took the lookup off the list.

A further round took the notch table off the failing list: the generated
table now holds the magnitudes of cos and sin, and the quadrant signs are
applied one stage later, and the acquisition rate check is taken as four
16 x 8 products. On that RTL (commit b318a05) ``make synth-small`` passed
with +5.0 ps, its 4 endpoints under 150 ps all in the product of the
calibration configuration, and ``make synth-large`` had no failing endpoint
but failed on the estimate of the layout, which missed by 151 ps on the paths
from ``i_rst_n`` to the AXI4-Lite outputs.

The last round removed both. The register slave and the AXI master used to
gate their valid and ready outputs with ``i_rst_n`` itself, so a path ran from
the reset port through its buffer tree to the output ports. Every such
output now comes from a flop on the synchronous reset (Host interface), and
the readback's ``RREADY`` lost the same gate. In the calibration
configuration the shift-and-add step used to pick the addend, its sign and
the state in front of the 32-bit adder, and synthesis built a ripple adder
behind that decode. The partial product of the next multiplier bit is now
selected into ``term_r`` one step ahead, with the sign bit's term as the
complement and a carry in, so the adder takes only flops. The configuration
still takes the same number of cycles.

.. list-table:: Whole design, commit 70a5bdb (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 545,316
     - 332,574
   * - Registers
     - 110,628
     - 66,032
   * - Area (um²)
     - 121,638
     - 89,147
   * - Worst path slack, ``core_clk`` (ps)
     - +113.9
     - +30.0
   * - Endpoints under 150 ps, failing endpoints
     - 4, 0
     - 16, 0
   * - Setup slack by the layout estimate (ps)
     - +3
     - +33
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +13,939 / +14,085
     - +14,064
   * - Run time with 2 threads on a loaded machine (s)
     - 446
     - 117

Both targets pass on that commit. No endpoint of the calibration
configuration is under 150 ps in either build. The large build keeps 4
endpoints under 150 ps: the notch's cascade gain (``gain_re_r``, 2 endpoints,
+113.9 ps), the admission query of the lane scheduler
(``u_admit.query_high_r``, +138.3 ps) and the end bound of the calibration
run (``end_r``, +145.7 ps, from the sample index). The small build's 16 are
all the frequency word ``w_r`` of notch section 0 (+30.0 ps), whose RTL did
not change in this round, so they show the movement between runs. The
estimate's latest path in both builds now runs from ``i_rst_n`` into the
count of a sync FIFO in the acquisition front (``ram_count_r`` of the
readback and capture buffers, +3 ps in the large build), where the FIFO
gates its RAM read with the reset.

The final RTL adds one change to commit 70a5bdb, the notch cascade's single
interrupt pulse per sample (four flops and an OR, commit 1b23507). Both
builds were synthesized again on it:

.. list-table:: Whole design, final RTL (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 545,496
     - 332,003
   * - Registers
     - 110,636
     - 66,036
   * - Area (um²)
     - 121,710
     - 89,126
   * - Worst path slack, ``core_clk`` (ps)
     - +128.6
     - +138.9
   * - Endpoints under 150 ps, failing endpoints
     - 1, 0
     - 2, 0
   * - Setup slack by the layout estimate (ps)
     - +20
     - +11
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +13,945 / +13,916
     - +14,002
   * - Run time with 2 threads on a loaded machine (s)
     - 480
     - 208

Both targets pass on the final RTL. The endpoints under 150 ps have moved
again with the run: the TIC generator's next TIC in the large build
(``next_r``, +128.6 ps), and in the small build a row sum of the FFT
correlator's peak search (``row_sum_r``, +138.9 ps) and the free count of
the record writer (``free_r``, +142.5 ps). None of them is in the notch, and
the notch's frequency word, 16 endpoints at +30.0 ps on commit 70a5bdb, is
above 150 ps here, although its RTL is the same.

The resampler's Kaiser taps and the code frame made from them change two
constant tables of the acquisition front and the FFT correlator, and nothing
else. Both builds were synthesized again with them:

.. list-table:: Whole design, present taps (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 545,145
     - 332,382
   * - Registers
     - 110,636
     - 66,174
   * - Area (um²)
     - 121,705
     - 89,184
   * - Worst path slack, ``core_clk`` (ps)
     - +106.7
     - +3.6
   * - Endpoints under 150 ps, failing endpoints
     - 5, 0
     - 31, 0
   * - Setup slack by the layout estimate (ps)
     - +15
     - +19
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +13,970 / +13,998
     - +14,160
   * - Run time with 2 threads on a loaded machine (s)
     - 560
     - 473

Both targets pass. No endpoint of the acquisition front or the correlator is
under 150 ps in either build. The large build's are the record writer, the
loop processor and the TIC generator (down to +106.7 ps), and the small
build's the notch's gain words (5 endpoints, down to +3.6 ps), the
measurement unit's thresholds (25) and the record writer (1). The notch's
RTL is the same as in the run above, where it was above 150 ps.

Pulse blanker
~~~~~~~~~~~~~

The pulse blanker adds a detector and a 32-sample delay line to each band's
sample input, a blank flag beside every ring word, and a prediction a xp to
each CW notch section. As merged, and before the last change of the
measurement unit, it made both builds miss the core clock in the path
timing of ``make synth-large`` and ``make synth-small``, by 103.7 ps (large, 34 failing endpoints, total -2,385 ps) and by
116.6 ps (small, 16 failing endpoints, total -743 ps). Every failing
endpoint was new logic of the blanker work:

* The prediction products of the notch sections (``hat_prod_r``, 16 x 18
  bits, written every cycle from operands loaded at phase 3). The products of
  a u have the same widths and passed in the same runs.
* The candidate mean of the blanker (``mean_next_r``), where the shift by A
  and the 32-bit add sat in one cycle (-18.7 ps, small).
* R x m of the blanker (``ratio_high_r``), an 8 x 16 product behind the
  settings register (-4.6 ps as merged and -12.6 ps after the first round,
  large).

We fixed them in the RTL without changing a result bit. The notch sections
now take the prediction products as two halves of xp, as they already did
for the products of x, and the rounding stage adds the halves. The blanker
shifts the mean step in cycle 2 and adds it in cycle 3, and it forms R x m
from four 8 x 8 byte products in cycle 1 (Pulse blanker, Structure).

.. list-table:: Whole design with the pulse blanker, final RTL of the blanker round (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 629,197
     - 375,299
   * - Registers
     - 131,714
     - 76,712
   * - Area (um²)
     - 134,452
     - 95,870
   * - Worst path slack, ``core_clk`` (ps)
     - +79.8
     - +163.2
   * - Endpoints under 150 ps, failing endpoints
     - 17, 0
     - 0, 0
   * - Setup slack by the layout estimate (ps)
     - +23
     - +14
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +13,922 / +14,149
     - +14,341
   * - Run time with 2 threads on a loaded machine (s)
     - 436
     - 168

Both targets pass on that RTL. None of the endpoints under 150 ps is in the
blanker or in the prediction of the notch. In the large build 12 are the
products of a u in the notch sections (``coef_prod_r``, +79.8 ps), whose RTL
the blanker round did not change, 4 are the calibration run's phase
products (``u_phase``, +108.1 ps) and one is a pair sum of the FFT
correlator's peak search (``pair_sum_r``, +148.5 ps). The small build has
none, and its worst endpoint is the admission query of the lane scheduler
(``u_admit.query_low_r``, +163.2 ps). In the run between the two blanker
fixes the small build's 29 endpoints under 150 ps were all the TIC period of
the measurement unit (``tic_period_r``, +131.7 ps), which is above 150 ps on
the final RTL.

Two changes followed: the threshold ratio of the blanker resets to 48, and
the new resampler taps came in from the acquisition work. On that RTL the
small build missed the clock by 2.1 ps on the measurement unit's TIC period
(31 endpoints, from the registered request through the window's whole chain
of write checks to the enable of ``tic_period_r``). The period now takes a
write enable of its own with only its two checks, as the base registers
already did, and an assertion ties it to the window's checks. The final RTL
gives:

.. list-table:: Whole design, final RTL (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 629,321
     - 375,379
   * - Registers
     - 131,714
     - 76,712
   * - Area (um²)
     - 134,454
     - 95,885
   * - Worst path slack, ``core_clk`` (ps)
     - +79.8
     - +48.1
   * - Endpoints under 150 ps, failing endpoints
     - 21, 0
     - 8, 0
   * - Setup slack by the layout estimate (ps)
     - +13
     - +28
   * - Run time with 2 threads on a loaded machine (s)
     - 577
     - 431

The large build's endpoints under 150 ps are the products a u of the notch
sections and the calibration run's phase products, the small build's the top
bits of the sample index (+48.1 ps), a calibration marker and the calibration
phase products.

.. list-table:: Whole design, merged RTL (``make synth SYNTH_THREADS=3``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 471,661
     - 291,786
   * - Registers
     - 98,988
     - 59,864
   * - Area (um²)
     - 111,070
     - 83,524
   * - Worst path slack, ``core_clk`` (ps)
     - +78.6
     - +164.6
   * - Endpoints under 150 ps, failing endpoints
     - 2, 0
     - 0, 0
   * - Setup slack by the layout estimate (ps)
     - +4
     - +13
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +14,088 / +14,048
     - +14,112
   * - Run time with 3 threads on a loaded machine (s)
     - 255
     - 138

With every branch of release 1.0 merged, before the notch round, both
builds met 333 MHz in the path timing (table above). The
small build kept 150 ps on every endpoint. The large build had two
endpoints under it, the calibration configuration's slot term, a signed slot
number times the 32-bit spacing in one cycle. The table below gives the RTL
of the 150 ps round for comparison.

.. list-table:: Whole design, RTL of the 150 ps round (``make synth-equiv-large`` and ``make synth-equiv-small``, two threads)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 452,910
     - 275,476
   * - Registers
     - 94,446
     - 55,496
   * - Area (um²)
     - 108,283
     - 80,971
   * - Worst path slack, ``core_clk`` (ps)
     - -181.5
     - -26.4
   * - Endpoints under 150 ps, failing endpoints
     - 101, 14
     - 136, 4
   * - Setup slack by the layout estimate (ps)
     - +9
     - +13
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +14,077 / +14,136
     - +14,156
   * - Run time with 2 threads on a loaded machine (s)
     - 664
     - 374

Both builds miss the path timing on the RTL of the 150 ps round, the large
one by 181.5 ps in the calibration run's slot term, whose RTL did not change
and which was above +150 ps in the run before, and the small one by 26.4 ps
in the complex product of the FFT correlator. The paths that fail move from
run to run among the calibration run, the correlator's product, the
resampler's rounding stage and the CORDIC stages. The best large-build
figure of these runs is +28.3 ps, on the RTL before the last three fixes of
the second round. These runs used ``make synth-large`` and ``make
synth-small`` (or the synthesis of ``make synth-equiv-large`` and ``make
synth-equiv-small``) with two to four threads. The figures further down are
those of the tracking path with the meander unit, before the new units were
merged.

Tracking path and meander unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Both builds at the slow corner, meander unit included (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 296,538
     - 136,820
   * - Registers
     - 66,402
     - 31,908
   * - Area (um²)
     - 55,198
     - 31,084
   * - Setup slack by the layout estimate (ps)
     - +16
     - +5
   * - Worst path slack, ``core_clk`` (ps)
     - +87.7
     - +64.5
   * - Worst path slack, ``adc_clk0`` (ps)
     - +14,378
     - +14,018
   * - Worst path slack, ``adc_clk1`` (ps)
     - +14,497
     - (no band 1)
   * - Failing endpoints, total negative slack (ps)
     - 0, 0
     - 0, 0
   * - Run time with 2 threads (s)
     - 58
     - 32

Both builds passed ``make synth-large`` and ``make synth-small`` with the
meander and time-mark unit merged, before the acquisition front, the FFT
correlator and the calibration units were merged. The ADC domains hold little
more than the write side of the sample FIFO and its drop counter, and have
more than half of their period to spare.

Note that the path timing moves by up to about 100 ps from one run to the next
whenever the RTL changes, because synthesis rebuilds its adders for the
estimate. A path with little to spare can therefore turn up as failing after
an unrelated edit. For example, the CORDIC stages of the small build, whose
RTL did not change between the two runs, came out at +138.3 ps and then at
+17.9 ps after edits of the scheduler and the lane.

Paths near the clock
--------------------

These paths came within about 100 ps of the clock in the last run, or in one
of the runs just before it with the same logic.

.. list-table::
   :header-rows: 1

   * - Endpoint
     - Slack, large / small (ps)
     - RTL
   * - ``u_cordic.y_r``, ``y_negative_r``, ``x_r`` of the iteration stages
     - +87.7 / +64.5 (+23.9 and +17.9 in earlier runs)
     - ``jsh_cordic.sv``, one 38-bit add per stage

The sign of each y decides the direction of the next stage, so the add cannot
take its carry a stage later the way the lane's carrier phase does. A carry
select on the high half of each add was tried and gave the same figure
(+64.9 ps against +64.4 ps), so it was taken out again. Closing these stages
for good needs a redundant-digit CORDIC or two stages per iteration, which
would lengthen every loop window by 16 cycles per CORDIC pass. We have not
done that.

Paths closed in the RTL
-----------------------

With the RTL before the changes below, the same runs gave −277.9 ps (large,
27 failing endpoints) and −47.4 ps (small). Each path was fixed in the RTL at
its cause, and the clock and the constraints are unchanged. A register that
is not among the 200 worst endpoints of ``reports/endpoints.txt`` is given as
better than the last one listed. The sign-copy and word changes were made for
paths that an earlier run had shown failing (−48.7 ps on the CORDIC and
−16.7 ps on ``s1_high_high_r``).

.. list-table::
   :header-rows: 1

   * - Register
     - Before, large / small (ps)
     - Change
     - Now, large / small (ps)
   * - ``jsh_sched_admit`` ``load_product_r``, admitted load
     - −132.9 / −22.5
     - Kept copies of the channel counts, product split at count bit 3
     - above +275 / above +256
   * - ``jsh_sched_admit`` ``new_product_r``, band rate check
     - −277.9 / +19.6
     - Count selected in ``S_CAPTURE``, same split product
     - above +275 / above +256
   * - ``jsh_sched_admit`` ``candidate_r``, candidate load
     - +17.7 / +46.5
     - Operands selected into registers in ``S_ADM_B``
     - above +275 / above +256
   * - ``jsh_sched_regs`` ``max_lag_r``, lag samples
     - above +281 / above +210 (−63.2 in the large build once the first
       three were fixed)
     - Lag sample registered before the compare
     - above +275 / above +256
   * - ``jsh_cordic`` ``x_r``, ``y_r``, iteration stages
     - −105.1 / −3.6
     - Kept copies of the sign of y, one per half word and one for z
     - +70.9 / +154.4
   * - ``jsh_nco_words`` ``s1_high_high_r``, stage 1
     - +141.3 / +143.4
     - High Doppler half multiplied as unsigned, sign taken off in stage 2
     - +192.2 / +146.2

Admitted load (``load_product_r``)
  Each band's channel count (6 bits) was multiplied by the band's rate in kHz
  in one cycle, and every count bit drove 40 to 55 gates ahead of a 38-bit
  ripple sum. We now register four kept copies of each count, one per group of
  nine rate bits, and form count x rate as two partial products (count bits 2:0
  and 5:3) that are added a cycle later. ``LOAD_KHZ`` trails the channel
  counts by four cycles instead of two.

Band rate check (``new_product_r``)
  The same product for a ``BAND_KHZx`` write, with the count selected by
  ``reg_band_r`` in the same cycle. The count is now selected in
  ``S_CAPTURE`` into kept copies, and ``S_ADM_A`` forms the two partial
  products.

Candidate load (``candidate_r``)
  ``kind_r`` selected the two 48-bit operands (fan-out about 60) right before
  the add. ``S_ADM_B`` now selects them into registers and ``S_ADM_C`` adds
  them. To keep the number of judgement steps, the operands are already ten
  times the load, the rate or the new product (kept by the free-running load
  pipeline and by ``S_CAPTURE``), so the add gives 10 x the candidate load
  directly and the separate x10 step is gone. A command therefore still
  reaches ``S_DECIDE`` four cycles after ``S_CAPTURE``. The channel state is
  taken in ``S_CAPTURE`` and acted on in ``S_DECIDE``, so lengthening that
  window lets more stop events pass unseen. A trial with one more step failed
  ``sched_large`` (a stop accepted for a channel that had just gone idle).
  The judge now compares the snapshot with the live channel state in the
  deciding cycle and judges again when it moved. The admission steps and the
  register windows have since moved into ``jsh_sched_admit`` and
  ``jsh_sched_regs``.

Lag samples (``max_lag_r``)
  This path appeared once the admission paths were fixed. The scheduler picks
  the larger of two lags right before the port, and ``max_lag_r`` compared
  that again in the same cycle. The sample is now registered first, so
  ``MAX_LAG`` follows the lag guard one cycle later.

CORDIC stages (``x_r``, ``y_r``)
  The sign of ``y_r[i]`` chose add or subtract for all three words of the next
  stage (about 160 gates). Each stage now also registers five kept copies of
  the sign of the y that it writes, one for each half of x and of y and one
  for z. The adds are written as a + (b ^ s) + s, so the two halves of one operand
  can take different copies of the same sign.

Word pipeline (``s1_high_high_r``)
  The sign bit of the Doppler word drove the sign extension of every row of the
  16 x 17 bit signed product. The high half is now multiplied as unsigned, and
  stage 2 subtracts 2^16 x ratio_high for a negative Doppler, which gives the
  same low 32 bits. The unit tests ``nco_bank`` and ``nco_bank_small`` compare
  every word bit-exactly over the full Doppler range.

Second round
~~~~~~~~~~~~

The runs of this round started from ``make synth-large SYNTH_THREADS=2`` at
-5.7 ps (six endpoints of the CORDIC input) with the RTL of the results
above it, and from earlier runs of nearly the same RTL at -22.3 ps (word
pipeline) and -54 ps (lane carrier add). Each row below was fixed in the RTL
and measured again with the same two targets. The last column is the run of
the results above. A register that is not among the 200 worst endpoints is
given as better than the last one listed (+254 ps large, +281 ps small).

.. list-table::
   :header-rows: 1

   * - Register
     - Before, large / small (ps)
     - Change
     - Now, large / small (ps)
   * - ``jsh_nco_words`` ``s1_high_low_r``
     - -22.3 and +9.1 / +210
     - Eight 16 x 8 pieces over one more stage, own operand copies
     - +183.4 / +264.7
   * - ``jsh_lane_dp`` ``carr_cycles_r``, ``jsh_corr_lane`` ``slot_ctx_r``
     - -54 (earlier run), +118 / +275
     - Cycle count takes the fraction's carry a sample late, context saved
       a cycle after the last sample, count up and down formed from the
       register
     - above +254 / above +281 (+8.1 small, before the up and down counts)
   * - ``jsh_cordic`` ``y_r[0]``, input stage
     - -5.7 / +53.9
     - Operands registered ahead of the pre-rotation
     - above +254 / +233.2
   * - ``jsh_lane_sched`` ``p_apply_r``, ``p_block_r``, ``p_writer_r``
     - +38.3, then -53.4 and -56.1 with the meander merged / above +240
     - Round robin in groups of eight with a look-ahead over the groups,
       fields selected a cycle after the pick
     - above +254 / above +281
   * - ``jsh_sched_events`` ``stop_lag_writer_r``, ``jsh_sched_chan``
       ``last_reason_r``
     - +8.6, then -86.4 and -23.2 / above +240
     - Event slot waits until empty, off the reset-gated ready of the chain,
       stop chosen a cycle ahead of its event
     - above +254 / above +281
   * - ``jsh_rec_writer`` ``fill_words_r``
     - +96.2 / +101.8
     - Both ring distances formed side by side
     - +140.3 / +171.9
   * - ``jsh_rec_writer`` ``free_r``
     - +73.2 / above +240
     - Both free counts formed side by side
     - +149.6 / +232.4
   * - ``jsh_rec_former`` ``words_r``, corrected carrier
     - +86.2 / +99.8
     - Both high words formed in ``F_BIAS``, the borrow selects
     - above +254 / above +281
   * - ``jsh_meas`` ``tic_period_r``, ``ring_base_r``
     - above +311 / +9.4
     - Register request registered before it is decoded
     - above +254 / above +281

Word pipeline (``s1_*``)
  D is now multiplied as an unsigned word in eight 16 x 8 pieces, with
  2^32 x ratio taken off for a negative D in stage 3, and each half of D and
  of the ratio has its own registered copy. The response comes seven cycles
  after the request instead of six. ``nco_bank``, ``nco_bank_small`` and the
  top-level tests compare every word bit-exactly.

Lane carrier phase (``carr_cycles_r``)
  The 64-bit add of word and phase was the latest path of the lane. The
  fraction now keeps its carry, less the word's sign, in ``carr_step_r``, and
  the cycle count adds it with the next sample. The TIC latch and the context
  take the exact count, and the context now takes the NCO state in the cycle
  after the last sample. The lane chapter gives the detail, and the lane,
  top-level and model tests are unchanged and pass.

CORDIC input (``y_r[0]``)
  The loop filter and the calibration solve select the CORDIC operands with
  muxes of their own, and the pre-rotation negated y right behind them. The
  operands are now registered first, so the CORDIC takes 19 cycles and
  ``CORDIC_USE`` is 20. The loop tests and the loop model comparison pass.

Scheduler picks (``p_*``, ``stop_lag_*``)
  The round robin searched 48 channels with a loop, a ripple of about 40
  gates, and the picked channel's fields were selected behind it in the
  same cycle. Synthesis builds the 48-way field select as a chain as well,
  so pick and select together stayed near the clock however the pick was
  written (a v & -v form came out at -53.4 ps). The pick now looks for the
  lowest request in groups of eight with a look-ahead over the groups and
  registers its one-hot select, and the fields, the channel number and the
  writer block are taken in the next cycle. A channel is eligible only when
  nothing changed it in the cycle before and no NCO response for it arrives
  in the pick cycle, so its fields are the same in both cycles, which
  ``a_pick_fields_stable`` asserts. ``MAX_LAG`` follows one cycle later. The
  stop path also ran from the reset port, whose input delay is 40% of the
  period, through the reset-gated ready of the event FIFO. The event slot
  now takes a new event only once it is empty, which costs one idle cycle
  between start and stop events. A stop is likewise chosen a cycle ahead,
  and it fires only if its channel is still due.

Measurement registers (``tic_period_r``)
  The window decoded the request, checked ranges and locks and wrote the
  register in the cycle the request arrived from the register slave. It now
  registers the request first and answers two cycles after it appears,
  which the register bus allows.

Third round, 150 ps margin
~~~~~~~~~~~~~~~~~~~~~~~~~~

The layout adds wire delay, and the path timing moves by about 100 ps from
run to run, so we now aim at 150 ps of path slack on every endpoint of both
builds. ``reports/endpoints.txt`` lists every endpoint under that margin and
``reports/units.txt`` groups them by unit. The first run of today's RTL
(``make synth-large SYNTH_THREADS=2`` and ``make synth-small
SYNTH_THREADS=2``) had 265 endpoints under 150 ps in the large build and 72
in the small one. The rows below are the registers of the units changed in
this round. The others are those of the acquisition, calibration and loop
units, and the Known issues chapter lists what is left of them.

.. list-table::
   :header-rows: 1

   * - Register
     - Before, large / small (ps)
     - Change
     - Now, large / small (ps)
   * - ``jsh_bias_table`` ``busy_until_r``
     - -14.5 / above +150
     - Bound formed a cycle after the commit
     - above +150 / above +150
   * - ``jsh_sync_fifo`` ``count_r``, ``ready_r`` (capture buffer)
     - +9.9 / above +150
     - Sums and compares of the count picked by the handshakes
     - above +150 / above +150
   * - ``jsh_sync_fifo`` ``skid_data_r`` (readback buffer), from ``i_rst_n``
     - +24.1 / above +150
     - Data registers enabled without the reset mask
     - above +150 / above +150
   * - ``jsh_sched_admit`` ``query_sum_r``
     - +66.3 / +138.8
     - Low half of the sum added a cycle ahead
     - above +150 / above +150
   * - ``jsh_rec_writer`` ``fill_words_r``, ``free_r``
     - +109.5 / +130.4
     - Both fill distances registered, free count by complement
     - +149.99 (``free_r``) / above +150
   * - ``jsh_corr_lane`` ``slot_ctx_r``
     - +110.4 / above +150
     - Accumulators saved a cycle after the block ends
     - above +150 / above +150
   * - ``jsh_sched_chan`` ``pend_valid_r``
     - +121.2 / above +150
     - Word response channel decoded in ``jsh_lane_sched``
     - +122.8 (another path) / above +150

Bias table (``busy_until_r``)
  The calibration commit's TIC check (a 32-bit compare behind the band
  select of ``cal_req_r``) chose the commit, which drove about 200 loads and
  the select of the commit TIC, and the bound added one to that TIC behind it.
  The bound is now formed in the cycle after the commit, from the bank that
  the commit wrote, and ``o_busy`` is held in that cycle. The TIC count moves
  by one or back to 0 in a cycle, so the table was busy in that cycle before
  as well, which ``a_fresh_busy`` asserts.

Sync FIFO (``count_r``, ``ready_r``, ``skid_data_r``)
  A late push ran through the count's add and subtract and the depth compare.
  The count plus one, minus one and as it is, and the compare of each, are
  now formed from the register, and push and pop pick one. The head and skid
  data registers of the RAM form took the reset-masked pop as enable, so the
  reset port, with its 40% input delay and its fan-out, reached 64 data bits.
  They now take the pop without the mask. They may load during a reset, but
  the head is loaded again in the first cycle after it and the skid register
  in the cycle that marks it valid, so no data that is read changes.

Admission query (``query_sum_r``)
  Ten times the load plus the query product was a 48-bit add between
  registers. The low 24 bits are now added in the same step with their
  carry, and the high half is added in front of the compare with the lane
  budget in the next, so the query still ends after five steps.

Record writer (``fill_words_r``, ``free_r``)
  The fill check took the ring distance (a subtract, an add of three and a
  select) in one cycle. Both distances are now registered and the sign picks
  one in the next cycle, in front of the threshold compare, which keeps the
  check two cycles after the pointer moves. The free count subtracts the
  admit pointer and one, which is an add of its complement.

Lane context (``slot_ctx_r``)
  The accumulators of the last sample went into the slot's context in the
  same cycle, through the 250-bit slot select behind the accumulate add. They
  are now saved a cycle later from the datapath's register. A write-back in
  that cycle takes them from the datapath, and the slot cannot be dispatched
  or started again before then, which ``a_acc_save_alone`` asserts.

Word response (``pend_valid_r``)
  The channel field of the registered NCO word response was compared with
  each of the 48 channel numbers in ``jsh_sched_chan``. ``jsh_lane_sched``
  now registers the decoded one-hot hit, qualified by the valid, next to the
  response.

The runs after the changes (``make synth-equiv-large SYNTH_THREADS=2`` and
``make synth-equiv-small SYNTH_THREADS=2``, whose synthesis is that of ``make
synth``) had 101 endpoints under 150 ps in the large build and 136 in the
small one. None of the registers above is among them but for two. The
pending update of ``jsh_sched_chan`` (+122.8 ps) is now reached from the
hold flag of ``jsh_sched_cmd`` through the channel pick, which clears a due
update in the cycle of the pick. A fix would move the pick's effect on the
channel state by a cycle, and we have not tried it. The free count of ``jsh_rec_writer`` reads +149.99 ps, and
registering it would make it two cycles old, which the admission does not
allow. Both are listed in the Known issues chapter with the measurement
registers of ``jsh_meas`` (``tic_base_r``, ``ring_base_r``, +68.0 ps in the
small build), whose write enable waits for every write check of the window,
the ring pointer compare among them.

Each change was run with the unit's own tests (``nco_bank``,
``nco_bank_small``, ``common_sync_fifo``, ``common_random_start``, ``meas``,
``meas_small``, ``sched_large``, ``sched_small`` and the eight ``lane_*``
tests) and with ``top_one_channel_small``, ``top_all_channels_small`` and
``top_all_channels_large``, which compare every dump and record bit-exactly
with the model.

Fourth round, acquisition products
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This round took the paths of the acquisition units under 150 ps on the RTL
of the third round: the complex product of the FFT correlator, the twiddle
products of its FFTs and the rounding stage of the resampler, and then the
base registers of ``jsh_meas``. Every change keeps each result bit for bit
and no latency changes. The "Before" figures are those of the third round,
and the "Now" figures come from ``make synth-large SYNTH_THREADS=2`` and
``make synth-small SYNTH_THREADS=2`` on the RTL of this round. A register
that is not in ``reports/endpoints.txt`` is given as above +150.

.. list-table::
   :header-rows: 1

   * - Register
     - Before, large / small (ps)
     - Change
     - Now, large / small (ps)
   * - ``jsh_fft_corr_mul`` ``re_re3_r``, ``re_im3_r``
     - -45.9 / -26.4
     - Own copy of both operands for each of the four products, range
       blanking moved behind the sums
     - above +150 / above +150
   * - ``jsh_fft_twiddle`` product parts
     - +36.7 / +46.5
     - Own copy of both operands for each of the four products
     - above +150 / above +150
   * - ``jsh_acq_resampler`` ``s6_i_r``, ``s6_q_r``
     - -12.7 / +135.7
     - Rounding offset added to the early taps in stage 5, output sum
       without the valid as enable
     - above +150 (``s4_early_q_r`` +109.5 in the second run) / above +150
   * - ``jsh_meas`` ``tic_base_r``, ``ring_base_r``
     - above +150 / +68.0
     - Own write enables with only the lock check
     - above +150 / above +150

Complex product (``jsh_fft_corr_mul``)
  The byte partial products of stage 3 were taken from one register per
  part of the block sample and of the code word, and each bit of those
  drove two multipliers, 32 gates. Stage 2 now registers a kept copy of
  both operands for each product, so a bit drives 16 gates. Stage 4 does
  the same for the phase products of stage 5. The range check of the
  product used to blank both parts in stage 4, a select of 32 bits behind
  the 33-bit sum and its range compare. Stage 4 now only registers the
  flag, stage 5 blanks the product that leaves for the first inverse FFT,
  and stage 6 blanks the phased product. A blanked product gave a phased
  product of 0 before as well, so both outputs are the same.

Twiddle products (``jsh_fft_twiddle``)
  The same fan-out: each bit of the sample and of the twiddle drove two of
  the four products. Step 2 now registers two kept copies of each, one per
  product.

Resampler rounding stage (``s6_i_r``, ``s6_q_r``)
  Stage 6 added the held accumulator, the early taps and the rounding
  offset, with the stage's valid as the enable of its 64 bits. The offset
  is now added to the early taps as they are registered in stage 5, where
  the add runs beside the accumulator adds of that stage, and stage 6 is
  one add into registers that load in every cycle. Stage 7 reads them only
  when they are valid. The shift, and with it the offset, is constant for a
  whole search.

Base registers (``tic_base_r``, ``ring_base_r``)
  The shared write enable of the measurement window waits for every write
  check, the ring pointer compare among them. The two base registers now
  have their own enables, formed from the address decode, the range of the
  band and the one lock that applies to them, which admits the same writes.

.. list-table:: Whole design, RTL of the fourth round (``make synth-large SYNTH_THREADS=2`` and ``make synth-small SYNTH_THREADS=2``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 466,564
     - 285,707
   * - Registers
     - 96,784
     - 57,630
   * - Area (um²)
     - 109,871
     - 82,334
   * - Worst path slack, ``core_clk`` (ps)
     - +41.2
     - +34.9
   * - Endpoints under 150 ps, failing endpoints
     - 85, 0
     - 49, 0
   * - Setup slack by the layout estimate (ps)
     - +57
     - +21
   * - Worst path slack, ``adc_clk0`` / ``adc_clk1`` (ps)
     - +14,011 / +13,878
     - +14,138
   * - Run time with 2 threads on a loaded machine (s)
     - 600
     - 275

Both builds meet the path timing. The large run of the table was made
before the change of ``jsh_meas``, the small one after it. A second ``make
synth-large SYNTH_THREADS=2`` on the final RTL of the round gave 469,167
cells, 96,784 registers, 110,041 um², +40.6 ps (CORDIC stages), 136
endpoints under 150 ps and none failing, +15 ps by the layout estimate and
+13,824 / +14,025 ps on the ADC clocks, in 185 s. In that run the
resampler's stage 4 (``s4_early_q_r``, the early-tap select behind
``s3_early_r`` and the sum of four terms, not changed in this round) came
to +109.5 ps, and the skid register of the capture buffer, reached from the
reset port, to +135.4 ps. Both were above 150 ps in the first run, and we
have not fixed them. In the small build only the 49 endpoints of the CORDIC
stages are under 150 ps. In the large build the
worst endpoints are the count of the event
FIFO in ``jsh_event_merge``, reached from the reset port (+41.2), the CORDIC
stages (+41.7, 54 endpoints) and the calibration run's ``slot_term_r``
(+59.4), none of them in the units of this round. The copies of this
round add 898 registers to either build, 64 in each of the 12 twiddle
passes of the correlator's three FFTs and 130 in the product. The third
round's counts come from the synthesis of ``make synth-equiv-large`` and
``make synth-equiv-small`` on the RTL of that round, so the difference
between the two tables is not all this round's.

The changes were run with the unit tests of the FFT (``fft_*``), the
correlator (``fft_corr_*``) and the front (``acq_front_*``) but
``acq_front_numpy`` and ``fft_corr_verilator``, with ``acq_corr_rtl``,
``acq_corr_rtl_error`` and ``acq_corr_rtl_stats``, with ``meas`` and
``meas_small``, and with ``top_acq_slots_small``,
``top_acq_throughput_small``, ``top_acq_tracking_large`` and
``top_one_channel_small``. These compare every result with the bit-exact
models, and all passed. The search of use case 2 still takes 9.295 ms
(``top_acq_throughput_small``).

Layout
------

Both builds are well past 40,000 cells, the size above which the design is
laid out in parts, so ``make pnr`` lays it out unit by unit: each
instance of ``jsh_top`` is synthesized on its own at the large build's sizes
and taken through the OpenROAD flow scripts for ASAP7, from floorplan to
routing and GDS. A unit that is itself past 40,000 cells at the large build's
sizes is laid out at the small build's sizes (``JSH_SMALL``), where it keeps
every feature with fewer channels. These are the lane scheduler
(``jsh_lane_sched``) and the FFT correlator (``jsh_fft_corr``), with 19,424
and 13,436 named cells, nearly all registers, in the large build's netlist,
which at the design's ratio of about 4.8 cells per register puts each past
40,000 cells. On the final RTL, at the small build's sizes, the lane
scheduler comes to 33,940 cells after synthesis, and the FFT correlator to
93,030, still past the limit, since its transforms and buffers do not shrink
with the channel count. The loop processor comes to 45,760 cells at the
large build's sizes, past the limit, and was laid out at those sizes all the
same. The units
and their sizes are listed in ``syn/layout.mk``, and the results further down
say which were run.

``make pnr`` runs every unit, and ``make pnr-<unit>`` one of them (for
example ``make pnr-host_regs``). Use ``make -j2 pnr`` for two at a time. Each
unit writes to ``$(BUILD_DIR)/pnr/<unit>``: ``synth/`` with the netlist and
the stages that the equivalence check uses, ``flow/`` with the flow's
results, logs and reports, and ``equiv/`` with the proof of the routed
netlist. Each run takes these steps and stops at the first that fails:

#. Synthesis of the unit against ``syn/layout.sdc``, as for the whole design.
#. The flow, from the synthesized netlist, with ``syn/config.mk``.
#. Equivalence of the routed netlist (``6_final.v``) with the unit's RTL.
#. ``syn/check_layout.py``, which reads the sign-off report and the router's
   DRC report and prints the figures below.

.. list-table:: Layout settings (``syn/config.mk``)
   :header-rows: 1

   * - Setting
     - Value
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), RVT cells
   * - Macros
     - Every shape of ``rtl/macros`` as ``ADDITIONAL_LEFS`` and
       ``ADDITIONAL_LIBS``, with a 2 um halo and their routing blockages
       grown by two global-routing cells (``MACRO_EXTENSION``). They have no
       GDS of their own (``GDS_ALLOW_EMPTY``).
   * - Floorplan
     - Square core at 40% utilization, 25% for a unit with macros, 2 um
       margin
   * - Placement
     - Density 0.2 above the flow's lower bound

The platform's macro LEFs run their M4 supply rails to 0.048 um from the
left and right edges, where the M4 signal pins sit. A wire that reaches such
a pin then lies within the end-of-line keep-out of a rail. The first layouts
of ``jsh_event_merge`` (seven ``fakeregfile_128x64``) ended with 907 router
DRC violations at 40% utilization and 722 at 25%, nearly all at the pin
columns of the macros, against the rails and the macro's obstruction.
``syn/macro_lef.py`` therefore writes a copy of each macro LEF into the
unit's build folder with the M4 rails starting 0.120 um from each edge,
clear of the M4 obstruction's edge at 0.1 um, and the flow reads these
copies. Pins, sizes,
obstructions and the Liberty files are unchanged.

The constraints of a unit have the core clock at 3.0 ns on ``i_clk`` and, for
the sample input and the calibration generator, the ADC clock at 25 ns on
``i_adc_clk``, with the paths between them bounded as in Clock crossings.
Every other input and output has its own maximum and minimum delay against
the clock of its domain: 40% of the period at most, and a hold of 50 ps
(core) or 500 ps (ADC). The ADC side of a unit is its ADC reset, valid,
sample and calibration marker inputs and its DAC and marker outputs
(``i_cal_marker`` of the sample input and ``o_marker`` of the generator),
since ADC-clock flops take or drive all of them. In the generator's layout
the enable and the configuration arrive at core ports, so their bounds
include the input delay of 1.2 ns.

The resets drive thousands of registers with no buffer until placement
repairs the net. Up to clock tree synthesis the flow therefore times the data
pins only (the resets are a false path), and a hook
(``syn/layout_resets.tcl``) takes the exception off before the clock tree is
built, so the resets are timed from then on, at both corners.

A unit passes when every net with two or more pins has wires, the router
reports no DRC violation, and the worst setup and hold slack are not negative
at either corner, as the hook ``syn/layout_report.tcl`` finds them after the
final extraction. A unit with two clocks must also have every path between
them timed by its maximum delay and meet it at both corners, and its marker
port timed against the ADC clock, as the same hook writes them to
``crossings.txt``. A missing report or figure fails the unit.

Layout results
~~~~~~~~~~~~~~

Every unit of ``make pnr`` was laid out with ``make pnr-<unit>
SYNTH_THREADS=2``, two or three at a time on a shared machine, with the
scripts as committed, and proved equal to the RTL it ships with. The table
gives the commit of each layout. After those commits the RTL of every unit
changed only in its assertion sections, except the TIC sequence of the
measurement unit, whose restart and earlier-flag registers were rewritten in
an equal form (commit adf61ed). The routed netlists of the seven units laid
out on commits bb660c1 to df6d4c8 were therefore proved equal once more to
the RTL of commit adf61ed (the measurement unit) or 4a8bf5f (the other six,
whose RTL is the same in both) with the equivalence step of ``make pnr``
alone (``tools/equiv_netlist.sh`` on ``6_final.v``). The event merge, the
calibration generator and the sample input were laid out on commit 590ac50. The FFT correlator keeps its layout of commit 0baca10, since
only its assertions and new items of the acquisition package have changed
since. Cells are counted after synthesis and after layout (buffers, hold
cells and the clock tree included, fill and tap cells not). Every unit in the
table has every net routed, no router DRC violation and no negative setup or
hold slack at either corner.

The sample input and the calibration generator were laid out on
commit 590ac50, with the ADC reset registered in both (Clock crossings), by
``make pnr-sample_in SYNTH_THREADS=2`` and ``make pnr-cal_gen
SYNTH_THREADS=2`` side by side, with the crossing bounds and the marker
ports of the ADC domain in ``syn/layout.sdc``. Every crossing is timed by its
bound and meets it at both corners, and the marker ports are timed against
``adc_clk``:

.. list-table:: Crossings and marker ports in layout, commit 590ac50 (``crossings.txt`` of ``make pnr-sample_in`` and ``make pnr-cal_gen``)
   :header-rows: 1

   * - Unit
     - Paths (endpoints)
     - Bound
     - Worst slack WC / BC (ps)
   * - ``jsh_sample_in``
     - Read pointer and write-side handshake into the ADC domain (7)
     - 3 ns
     - +2,862.2 / +2,936.1
   * - ``jsh_sample_in``
     - Write pointer, read-side handshake and ADC live level into the core
       domain (8)
     - 25 ns
     - +24,801.2 / +24,911.5
   * - ``jsh_sample_in``
     - FIFO word ``a_word_r`` (25)
     - 3 ns
     - +2,671.9 / +2,845.4
   * - ``jsh_sample_in``
     - ``i_cal_marker`` into the FIFO, setup and hold
     - Input delay 10 ns and 0.5 ns on ``adc_clk``
     - Setup +14,978.5 / +14,997.2, hold +463.4 / +473.2
   * - ``jsh_cal_gen``
     - Enable from its core port, with 1.2 ns of input delay (1)
     - 3 ns
     - +1,747.1 / +1,773.6
   * - ``jsh_cal_gen``
     - Running and ready levels into the core domain (2)
     - 25 ns
     - +24,722.8 / +24,866.1
   * - ``jsh_cal_gen``
     - Configuration into ``state_r``, the DAC words, ``o_marker`` and
       ``last_r`` (532)
     - 50 ns
     - +46,650.6 / +47,776.7
   * - ``jsh_cal_gen``
     - ``o_marker`` out, setup and hold
     - Output delay 10 ns and -0.5 ns on ``adc_clk``
     - Setup +13,840.9 / +14,454.3, hold +540.9 / +19.1

The marker output, like the DAC words, meets its 500 ps of hold at the fast
corner only through a row of hold buffers, which puts it about 1.0 ns behind
its flop at WC.

.. list-table:: Layouts proved equal to the final RTL (``make pnr-<unit>``)
   :header-rows: 1

   * - Unit
     - Sizes
     - Laid out on commit
     - Cells, synthesis / layout
     - Macros
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
   * - ``jsh_host_regs``
     - large
     - adf61ed
     - 2,234 / 3,244
     - 0
     - +1,290.0 / +1,562.5
     - +23.3 / +26.7
   * - ``jsh_axi_master``
     - large
     - adf61ed
     - 1,000 / 1,668
     - 0
     - +326.3 / +464.1
     - +4.7 / +9.6
   * - ``jsh_cal_gen``
     - large
     - 590ac50
     - 5,888 / 7,126
     - 0
     - +1,659.4 / +1,733.2
     - +53.3 / +10.7
   * - ``jsh_event_merge``
     - large
     - 590ac50
     - 4,193 / 13,532
     - 8
     - +71.7 / +351.5
     - +77.0 / +40.1
   * - ``jsh_corr_lane``
     - large
     - bb660c1
     - 22,921 / 31,532
     - 0
     - +145.8 / +1,018.8
     - +49.0 / +27.5
   * - ``jsh_nco_bank``
     - large
     - bb660c1
     - 26,826 / 32,954
     - 0
     - +457.0 / +529.6
     - +40.9 / +23.1
   * - ``jsh_cal_seq``
     - large
     - df6d4c8
     - 39,956 / 51,798
     - 0
     - +273.3 / +563.5
     - +51.4 / +20.3
   * - ``jsh_sample_in``
     - large
     - 590ac50
     - 67,123 / 72,903
     - 2
     - +458.2 / +530.9
     - +56.9 / +20.4
   * - ``jsh_meas``
     - large
     - 39016a3
     - 33,077 / 42,038
     - 4
     - +292.4 / +445.3
     - +44.7 / +15.6
   * - ``jsh_meander``
     - large
     - adf61ed
     - 15,743 / 23,424
     - 9
     - +940.9 / +1,412.6
     - +44.9 / +16.3
   * - ``jsh_acq_front``
     - large
     - df6d4c8
     - 37,540 / 48,353
     - 11
     - +61.3 / +347.9
     - +49.7 / +23.8
   * - ``jsh_loop_proc``
     - large
     - df6d4c8
     - 46,655 / 64,198
     - 13
     - +194.7 / +387.8
     - +60.4 / +20.8
   * - ``jsh_lane_sched``
     - small
     - 39016a3
     - 34,556 / 53,610
     - 9
     - +81.8 / +352.5
     - +36.8 / +2.1
   * - ``jsh_fft_corr``
     - small
     - 0baca10
     - 92,937 / 103,172
     - 34
     - +120.8 / +356.7
     - +45.6 / +7.4

The FFT correlator and the lane scheduler are laid out at the small build's
sizes (``JSH_SMALL``). The sample input holds the CW notch and the pulse
blanker, and the measurement unit grew from 18,081 to 33,077 cells after
synthesis with the pulse blanker's TIC counts, the lanes' second TIC entry
and the history of the tapped flags. The tightest units at WC are the
acquisition front (+61.3 ps, from the reset port through its buffer tree)
and the lane scheduler (+81.8 ps), and the correlator lane fell from +372.3
to +145.8 ps with the compare of the second TIC entry. The event merge needs
more hold buffers than the flow's own repair may add, because every event
input reaches the write pins of its eight macros through one gate, and
``syn/layout_hold.tcl`` repairs its hold once more after the clock tree with
a budget of half its cells (``LAYOUT_HOLD_UNITS`` in ``syn/layout.mk``).

The references of the acquisition front, the calibration sequencer, the FFT
correlator, the lane scheduler, the loop processor, the measurement unit, the
sample input and the correlator lane have a constant x (``x Const`` in the
findings), so in their proofs an x of the RTL was free to take any value.
The sample input's reference also reads an array at an index that can
leave it (``x Index``). ``jsh_cal_gen`` and ``jsh_sample_in`` have two
clocks, so their proofs do not check glitches or clock crossings. The proof
of ``jsh_cal_gen`` took 543 s and that of the sample input about
100 s, from the job file to the verdict, where the others took between 4 s
and 318 s
(``jsh_fft_corr``).
The hold slack of ``jsh_axi_master`` rounded to 0.0 ps at both corners in its
layout of commit 16feea9. Its worst hold path ran straight from an input port
to an output port (``i_axi_bresp`` to ``o_b_resp``), where the minimum input
delay of 50 ps and the minimum output delay of -50 ps cancel, so the slack
was the wire's own delay (0.03 ps). That path is still there, and in the
layout of commit 796392e the worst hold path at WC runs from the read address
input into ``ar_addr_r`` (+4.7 ps).

Gate-level tests
----------------

Two tests run a synthesized netlist of a build in the simulator, with the
platform's cell models (RVT, zero delay, no timing checks) and the macro
models of ``rtl/macros``. They need the netlist of ``make synth-<build>``,
which CI does not make, so they run outside CI:

.. code-block:: text

   make synth-small
   make -C dv/gate reset_x track BUILD=small

``reset_x`` starts the netlist with every register at x, holds the core reset
for 120 cycles (the ADC reset for the first 60) and runs 400 more, with every
input idle. Each of the 11 control outputs (the AXI-Lite and AXI valids and
readies, and ``o_irq``) must be known from cycle 112, eight cycles before the
reset ends, to the end, and the test names each one that is not. It also
reports how many data output bits were unknown in the first cycle, to show
that the run did start from x, and at the end. ``track`` runs the top-level
test ``one_channel`` (3 ms of signal, one channel tracked, every dump and
record compared with the model) on the netlist.

.. list-table:: Gate-level runs
   :header-rows: 1

   * - Run
     - Netlist
     - Result
   * - ``reset_x BUILD=small``
     - small, main line before the 150 ps round
     - pass, 20 data bits unknown at first
   * - ``reset_x BUILD=small``
     - small, RTL of the 150 ps round
     - pass, 20 data bits unknown at first
   * - ``reset_x BUILD=large``
     - large, RTL of the 150 ps round
     - pass, 40 data bits unknown at first
   * - ``track BUILD=small``
     - small, main line before the 150 ps round
     - pass, 11 records, 0 mismatches, 1,031,806 core cycles as in the RTL
       run, about 65 minutes
   * - ``reset_x BUILD=small``
     - small, final RTL of the notch round (commit 251f44d)
     - pass, 20 data bits unknown at first, 10 s
   * - ``reset_x BUILD=large``
     - large, final RTL of the notch round
     - pass, 40 data bits unknown at first, 12 s
   * - ``track BUILD=small``
     - small, final RTL of the notch round
     - stops while compiling, ``g_band is not declared`` at ``tb.sv`` lines
       42 and 43
   * - ``track BUILD=small``, testbench copy without the FIFO hold
     - small, final RTL of the notch round
     - pass, 11 records, 0 mismatches, 1,031,806 core cycles as in the RTL
       run, 3,247 s on a loaded machine
   * - ``track BUILD=large``, testbench copy without the FIFO hold
     - large, final RTL of the notch round
     - not finished, stopped after 74 minutes on a loaded machine
   * - ``reset_x BUILD=small``
     - small, RTL of commit b318a05 with the testbench's gate-level guard
     - pass, 20 data bits unknown at first, 4 s (``make synth-small
       SYNTH_THREADS=2`` 111 s, same cells and slack as in the Results)
   * - ``track BUILD=small``
     - the same netlist
     - compiles and starts ``one_channel``, stopped after 90 s as a check of
       the build only
   * - ``reset_x BUILD=small``
     - small, commit 70a5bdb
     - pass, 20 data bits unknown at first, 5 s
   * - ``reset_x BUILD=large``
     - large, commit 70a5bdb
     - pass, 40 data bits unknown at first, 7 s
   * - ``track BUILD=small``
     - small, commit 70a5bdb
     - pass, 11 records, 0 mismatches, 1,031,806 core cycles as in the RTL
       run, 3,294 s on a loaded machine
   * - ``track BUILD=large``
     - large, commit 70a5bdb
     - pass, 11 records, 0 mismatches, 1,031,806 core cycles as in the RTL
       run, 4,254 s on a loaded machine
   * - ``reset_x BUILD=small``
     - small, final RTL (``make synth-small SYNTH_THREADS=2`` of the Results)
     - pass, 20 data bits unknown at first
   * - ``reset_x BUILD=large``
     - large, final RTL
     - pass, 40 data bits unknown at first
   * - ``track BUILD=small``
     - small, final RTL
     - pass, 11 records, 0 mismatches, 1,031,806 core cycles as in the RTL
       run, 3,652 s on a loaded machine
   * - ``reset_x BUILD=small``
     - small, commit 590ac50 (``make synth-small SYNTH_THREADS=2``)
     - pass, 20 data bits unknown at first, 2 s
   * - ``reset_x BUILD=large``
     - large, commit 590ac50 (``make synth-large SYNTH_THREADS=2``)
     - pass, 40 data bits unknown at first, 2 s
   * - ``track BUILD=small``
     - small, commit 590ac50
     - pass, 11 records, 0 mismatches, 1,032,477 core cycles as in the RTL
       run, 778 s
   * - ``track BUILD=large``
     - large, commit 590ac50
     - pass, 11 records, 0 mismatches, 1,032,477 core cycles as in the RTL
       run, 1,902 s

In every ``reset_x`` run all 11 control outputs were known from the first
cycle of the reset on. The test samples on the falling clock edge, so on the
RTL of commit 70a5bdb, where these outputs come from registers cleared by the
synchronous reset, the first rising edge has already cleared them. The
netlists of the notch round are those of ``make synth-small`` and ``make
synth-large`` in the Results above, which miss the clock. Those of commit
70a5bdb come from the same targets run for these tests (``SYNTH_THREADS=2``), which passed with a
worst path slack of +30.0 ps (small) and +113.9 ps (large) and +33 ps and
+3 ps by the layout estimate. The tests run every netlist at zero delay, so
timing does not show here. Commit 70a5bdb is the final RTL but for the notch
cascade's single interrupt pulse (commit 1b23507, four flops and an OR in the
sample input, which ``one_channel`` leaves off). On the final RTL
``reset_x`` of both builds and ``track`` of the small build were repeated, on
the netlists of the final synthesis in the Results. The large tracking run and
the equivalence proofs below were not.

The top-level testbench holds the input FIFO for two calibration tests
(``cal_late_marker`` and ``cal_late_marker_next``) by forcing
``fifo_rd_ready`` inside ``g_band[b].u_sample_in``, and the flat netlist has
no such name. The gate-level makefile therefore defines ``JSH_GATE``, which
leaves that force out of the testbench, so those two tests are not run at
gate level. A test that raises the hold in such a build stops with an error
instead of running without it. The runs above marked as a testbench copy were
made before this guard, on a copy of the tree outside the repository with the
force taken out by hand.

Equivalence
-----------

``make synth-equiv-large`` and ``make synth-equiv-small`` synthesize a build
again, keeping the inner stages, and prove the netlist equal to the RTL, with
the macros compared at their pins. Registers need not pair one to one, and
the RTL may power up in any state. Two settings are looser than a proof of a
single unit:

* An x of the RTL may stand for any value in the netlist. This is needed
  because the references of both builds have a constant x (``x Const``, the
  default of 57 case statements) and an index that can leave its array
  (``x Index``, in the sample input's ``leave_need[ahead_r]`` on the branch
  of its select that is not taken).
* Glitches and clock crossings are not checked, because the design has more
  than one clock.

The proof stops without an answer after ``EQUIV_BUDGET_S`` seconds of wall
time (1,800 by default), and the target then fails. A whole build of
commit 70a5bdb needed more than that on a loaded machine, so its runs below
set a longer budget on the command line.

``make synth-equiv`` does the same for one unit alone (``EQUIV_UNIT`` and
``EQUIV_SOURCES``, ``jsh_tic_gen`` by default) against ``syn/unit.sdc``,
without either exception. The check was shown to fail on a copy of the
``jsh_tic_gen`` netlist with one NAND gate changed to an AND gate.

.. list-table:: Equivalence runs
   :header-rows: 1

   * - Target
     - Netlist
     - Result
     - Time (s)
   * - ``make synth-equiv-small SYNTH_THREADS=2``
     - small build, 136,820 cells, tracking path and meander unit
     - equal
     - 173
   * - ``make synth-equiv-large SYNTH_THREADS=2``
     - large build, 296,538 cells, tracking path and meander unit
     - equal
     - 225
   * - ``make synth-equiv``
     - ``jsh_tic_gen``, 1,126 cells
     - equal
     - 2
   * - ``make synth-equiv EQUIV_UNIT=jsh_cordic`` with its ``EQUIV_SOURCES``
     - ``jsh_cordic``, 8,972 cells
     - equal
     - 6
   * - ``make synth-equiv-large SYNTH_THREADS=2``
     - large build, 452,910 cells, RTL of the 150 ps round
     - equal
     - about 1,800 on a loaded machine
   * - ``make synth-equiv-small SYNTH_THREADS=2``
     - small build, 275,476 cells, RTL of the 150 ps round
     - equal
     - about 1,100 on a loaded machine
   * - ``make synth-equiv-large SYNTH_THREADS=2``
     - large build, 471,661 cells, merged RTL of the release
     - equal
     - about 1,550 on a loaded machine
   * - ``make synth-equiv-small SYNTH_THREADS=2``
     - small build, 291,786 cells, merged RTL of the release
     - equal
     - about 1,050 on a loaded machine
   * - ``make synth-equiv EQUIV_UNIT=jsh_sample_ring`` with ``EQUIV_SOURCES="rtl/jsh_pkg.sv rtl/common/jsh_ram_sp.sv rtl/jsh_sample_ring.sv"``
     - ``jsh_sample_ring``, two ``fakeram_256x64`` macros
     - equal
     - about 60
   * - ``make synth-equiv-small SYNTH_THREADS=2``
     - small build, 330,550 cells, final RTL of the notch round (commit
       251f44d)
     - no answer within the budget of 1,800 s (``INCONCLUSIVE``), so not
       proved
     - 2,213 on a loaded machine
   * - ``make synth-equiv-large SYNTH_THREADS=2``
     - large build, 541,283 cells, final RTL of the notch round
     - equal
     - 2,833 on a loaded machine
   * - ``make synth-equiv-small SYNTH_THREADS=2 EQUIV_BUDGET_S=7200``
     - small build, 332,574 cells, commit 70a5bdb
     - equal
     - 2,338 on a loaded machine
   * - ``make synth-equiv-large SYNTH_THREADS=2 EQUIV_BUDGET_S=6600``
     - large build, 545,316 cells, commit 70a5bdb
     - equal
     - 3,066 on a loaded machine
   * - ``make synth-equiv``
     - ``jsh_tic_gen``, commit 590ac50
     - equal
     - 5
   * - ``make synth-equiv-small SYNTH_THREADS=2 EQUIV_BUDGET_S=7200``
     - small build, 381,554 cells, commit 590ac50
     - equal, proof 779 s and 12.4 GB at most
     - 858
   * - ``make synth-equiv-large SYNTH_THREADS=2 EQUIV_BUDGET_S=7200``
     - large build, 639,965 cells, commit 590ac50
     - equal, proof 1,628 s and 11.4 GB at most
     - 1,793

The synthesis inside both runs on the final RTL of the notch round gave the
same cells and slacks as ``make synth``. The small check ran at a lower
priority for about 20 of its 30 minutes, to leave the machine to the
gate-level tracking test, and the references of both builds have a constant
x (``x Const``).

On commit 70a5bdb both builds are proved equal. The proof took 2,112 s of
wall time for the small build and 2,752 s for the large one, with 2,794 s
and 4,856 s of processor time on two threads and up to 10.9 GB and 12.0 GB
of memory, and the synthesis before it took 224 s and 310 s. Each synthesis
wrote the same netlist, byte for byte, as the ``make synth-small`` or ``make
synth-large`` run of the gate-level tests, so the netlists simulated there
are the ones proved here. The references again have a constant x.

The times include synthesis. The first two whole-build runs were made before
the acquisition front, the FFT correlator and the calibration units were
merged, and the two after the ``jsh_cordic`` row on the whole design. The
``jsh_cordic`` run was made on the CORDIC before its input registers were
added. The reference of a unit with macros now reads the macro Liberty files,
so that each macro is a box with the pins of the netlist's macro. Without
them the reference of ``jsh_sample_ring`` stopped at the missing
``fakeram_256x64`` module and the check gave no answer.

``make pnr`` proves each routed netlist (``6_final.v``) equal to its unit's
RTL with ``tools/equiv_netlist.sh``, in the same way as ``make synth-equiv``,
with the hints of the unit's synthesis. Where the reference reports an x of
the RTL (``jsh_corr_lane`` has a constant x), an x may stand for any value,
as in the whole-build check.
