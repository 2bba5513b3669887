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
     - Worst setup slack of each clock, failing endpoints, cells, registers,
       area, total negative slack, run time
   * - ``reports/estimate_note.txt``
     - Cells, area and slack by the layout estimate
   * - ``reports/failing_paths.txt``
     - The full path to the worst bit of each register that misses setup
   * - ``reports/worst_paths.txt``
     - The 20 worst paths in full
   * - ``reports/endpoints.txt``
     - The 200 worst endpoints, one line each
   * - ``reports/paths_<clock>.txt``
     - The 5 worst paths launched by each clock
   * - ``reports/cells.txt``
     - Count and area of every cell and macro

Two slacks
----------

Synthesis gives two views of setup timing, and the run must pass both.

The layout estimate adds wires, a clock tree and the buffers that layout will
put on wide nets. It is the figure that synthesis aims at, trading any spare
time for area, so it tends to come out just positive.

The path timing takes ideal clocks and wires by fan-out, and leaves wide nets
unbuffered. It is harsher on a register that drives 50 to 100 loads, and that
is where both builds miss today. We count such a path as failing, to keep
some margin for layout, where real wires only add delay.

``make synth`` fails when either view shows negative setup slack on any clock,
when a clock launches no timed path, or when the constraints have a line that
synthesis could not apply. All reports are written first. Hold is not timed by
synthesis. It is checked after layout at the fast corner.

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

.. list-table:: Whole design, final RTL
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 454,310
     - 274,919
   * - Registers
     - 94,356
     - 55,445
   * - Area (um²)
     - 108,288
     - 80,934
   * - Worst path slack, ``core_clk`` (ps)
     - -56.7
     - +50.9
   * - Setup slack by the layout estimate (ps)
     - +10
     - +12

The large build still misses the path timing on the final RTL, by 56.7 ps in
the complex product of the FFT correlator, and the paths that fail move from
run to run among the correlator's product, the resampler's rounding stage,
the CORDIC stages and the bias table, all within about 100 ps of the clock.
The best large-build figure of these runs is +28.3 ps, on the RTL before
the last three fixes. The small build passes on the final RTL. These runs used
``make synth-large`` and ``make synth-small`` with two to four threads. The
figures further down are those of the tracking path with the meander unit,
before the new units were merged.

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
   * - ``jsh_lane_sched`` ``stop_lag_writer_r``, ``jsh_sched_chan``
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

Equivalence
-----------

``make synth-equiv-large`` and ``make synth-equiv-small`` synthesize a build
again, keeping the inner stages, and prove the netlist equal to the RTL, with
the macros compared at their pins. Registers need not pair one to one, and
the RTL may power up in any state. Two settings are looser than a proof of a
single unit:

* An x of the RTL may stand for any value in the netlist. This was needed
  when the runs below were made, because the RTL then read some arrays past
  their end. The elaboration check now reports no such read.
* Glitches and clock crossings are not checked, because the design has more
  than one clock.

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

The times include synthesis. The whole-build runs were made before the
acquisition front, the FFT correlator and the calibration units were merged,
and have not been repeated on the whole design. The ``jsh_cordic`` run was
made on the CORDIC before its input registers were added. Equivalence
of the routed netlists belongs to ``make pnr``.
