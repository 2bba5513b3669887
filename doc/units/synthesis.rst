Synthesis
=========

Both builds are synthesized whole and flat at the ASAP7 slow corner and timed
against ``syn/constraints.sdc``, with the core clock at 3.0 ns and the ADC
clocks at 25 ns. Because a build takes about a minute, we do not split the
design into units for timing, although layout is done unit by unit (Layout).
The README of the ``tools`` folder names the tool behind each step and its
version.

Running it
----------

``make synth`` runs ``synth-large`` and then ``synth-small``. Use ``make -k
synth`` to get the second when the first fails. Each target writes its netlist
and reports to ``$(BUILD_DIR)/synth/<build>``, and none of it is committed.
``SYNTH_THREADS`` sets the number of threads (4 by default).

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
   * - Timing aim
     - 98.5% of the clock period (``tools/synth.tcl``)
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

Synthesis gives two views of setup timing, and a run must pass both.

The layout estimate adds wires, a clock tree and the buffers that layout will
put on wide nets. Synthesis trades every picosecond past its aim for area, so
with the full period as its aim the estimate would come out just positive and
leave nothing for layout. The project sets the aim a little short of the
period (Settings), and the estimate then keeps what the aim leaves, about
45 ps of the core clock.

The path timing takes ideal clocks and wires by fan-out and leaves wide nets
unbuffered, so it is harsher on a register that drives 50 to 100 loads. We
count a negative slack here as a failure as well, to keep some margin for
layout, where real wires only add delay.

On top of that we want 150 ps of path slack on every endpoint. Whenever the
RTL changes, synthesis rebuilds its adders for the estimate, and the path
timing of an unchanged path can move by up to about 100 ps from one run to
the next. A path with little to spare can therefore turn up as failing after
an unrelated edit. ``reports/endpoints.txt`` and ``reports/units.txt`` list
the endpoints under that margin, and the Known issues chapter says where it
is missed.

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

The worst crossing of each direction is given with the Results below. In
both builds the worst path from the core to the ADC side ends in the busy
synchronizer of the write-side handshake (``u_sync_busy``), and the worst
path the other way in the FIFO word ``a_word_r``.

Results
-------

.. table:: Whole design, commit 7cb62ab (``make synth-large SYNTH_THREADS=4`` and ``make synth-small SYNTH_THREADS=4``)

   =======================================  =====================================  ========
   Figure                                   Large                                  Small
   =======================================  =====================================  ========
   Worst path slack, ``core_clk`` (ps)      +139.2                                 +98.8
   Endpoints under 150 ps                   2                                      3
   Setup slack by the layout estimate (ps)  +73                                    +93
   Cells (macros included)                  640,335                                381,409
   Registers                                133,619                                78,020
   Area (um²)                               135,859.6                              96,812.7
   Worst crossing slack, core to ADC (ps)   +2,836.4 / +2,833.3 (band 0 / band 1)  +2,834.1
   Crossing endpoints, core to ADC          540 / 540                              540
   Worst crossing slack, ADC to core (ps)   +2,679.0 / +2,679.1                    +2,658.0
   Crossing endpoints, ADC to core          35 / 35                                35
   =======================================  =====================================  ========

Both targets pass. No endpoint fails, every line of the constraints was
applied, every crossing is timed by its bound, and no path runs between the
two ADC clocks.

Paths near the clock
~~~~~~~~~~~~~~~~~~~~

The endpoints under 150 ps of the same run, by register:

=====  ===========================================  ===============================  =========  ==================
Build  Register                                     Start of the worst path          Endpoints  Slack (ps)
=====  ===========================================  ===============================  =========  ==================
Large  ``u_lane_sched.u_cmd.u_admit.query_low_r``   ``u_admit.query_count_r``        1          +139.2
Large  ``u_lane_sched.u_cmd.u_admit.query_high_r``  ``u_admit.query_count_r``        1          +139.8
Small  ``g_band[0].u_sample_in.index_r``            ``index_r`` itself               3          +98.8, +116.9,
                                                                                                +137.2
=====  ===========================================  ===============================  =========  ==================

Paths closed in the RTL
-----------------------

We close a late path in the RTL at its cause and leave the clock and the
constraints alone. The table lists what the RTL does on its hard paths.
Where a technique moved a latency or the timing of an event, the table says
so, and the unit chapters give the detail.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - What the RTL does
   * - ``jsh_sched_admit``
     - Admitted load (``load_product_r``)
     - Kept copies of the channel counts, one per group of rate bits.
       Count x rate is formed as two partial products split at count bit 3
       and added a cycle later. ``LOAD_KHZ`` trails the counts by four
       cycles.
   * - ``jsh_sched_admit``
     - Band rate check of a ``BAND_KHZx`` write
     - The count is selected into kept copies in ``S_CAPTURE``, and
       ``S_ADM_A`` forms the same split product.
   * - ``jsh_sched_admit``
     - Candidate load
     - The operands, already ten times the load, the rate or the product, are
       selected into registers in ``S_ADM_B`` and added in ``S_ADM_C``. A
       command still reaches ``S_DECIDE`` four cycles after ``S_CAPTURE``.
   * - ``jsh_sched_admit``
     - Calibration query
     - The count is taken into kept copies, and count x rate is the same
       split product (``query_low_r``, ``query_high_r``). The low half of
       the sum with the load is added a step ahead with its carry. The query
       still ends after five steps.
   * - ``jsh_sched_regs``
     - Lag samples (``max_lag_r``)
     - The sample is registered before the compare, and ``MAX_LAG`` follows
       the lag guard one cycle later.
   * - ``jsh_sched_rr``, ``jsh_lane_sched``
     - Round-robin pick and the picked fields
     - The lowest request is found in groups of eight with a look-ahead over
       the groups. The fields are taken a cycle after the pick through its
       registered one-hot select (``a_pick_fields_stable``).
   * - ``jsh_sched_events``
     - Stop events
     - A stop is chosen a cycle ahead and fires only if its channel is still
       due. The event slot takes a new event only once it is empty, which
       costs one idle cycle between a start and a stop event.
   * - ``jsh_lane_sched``, ``jsh_sched_chan``
     - Word response (``pend_valid_r``)
     - The channel of the NCO word response is decoded into a one-hot hit
       in ``jsh_lane_sched`` and registered beside the response.
   * - ``jsh_cordic``
     - Iteration stages (``x_r``, ``y_r``)
     - Five kept copies of the sign of y, and adds written as a + (b ^ s) +
       s. Each iteration takes two stages, the low halves and then the high
       halves with the registered carries. The operands are registered ahead
       of the pre-rotation. A result is usable 36 cycles after issue.
   * - ``jsh_nco_words``
     - Doppler times ratio
     - D is multiplied as an unsigned word in eight 16 x 8 pieces over five
       stages, with its own copies of each half of D and of the ratio, and
       2^32 x ratio is taken off later for a negative D. The words leave
       seven cycles after the request.
   * - ``jsh_lane_dp``
     - Carrier phase (``carr_cycles_r``)
     - The cycle count takes the carry of the fraction a sample late through
       ``carr_step_r`` (Correlator lane, Sample pipeline).
   * - ``jsh_corr_lane``
     - Lane context (``slot_ctx_r``)
     - The accumulators are saved a cycle after the block ends
       (``a_acc_save_alone``), and the NCO state in the cycle after the last
       sample.
   * - ``jsh_rec_writer``
     - Fill check and free count (``free_r``)
     - Both ring distances are registered and the sign picks one a cycle
       later. The free count subtracts the admit pointer and one as an add of
       its complement.
   * - ``jsh_rec_former``
     - Corrected carrier (``words_r``)
     - Both high words are formed in ``F_BIAS``, and the borrow only selects.
   * - ``jsh_meas``
     - Register window (``tic_period_r``, ``tic_base_r``, ``ring_base_r``)
     - The request is registered before it is decoded, and the answer comes
       two cycles after the request. The base and period registers have
       write enables of their own with only the checks that apply to them.
   * - ``jsh_bias_table``
     - Busy bound (``busy_until_r``)
     - The bound is formed a cycle after the commit, from the bank that the
       commit wrote (``a_fresh_busy``).
   * - ``jsh_sync_fifo``
     - Count, ready, head and skid data
     - Sums and compares are formed from the count and the handshakes pick
       one. The data registers take the pop without the reset mask, which
       keeps the reset port off their enables.
   * - ``jsh_fft_corr_mul``
     - Complex product
     - Each of the code and phase products has its own copy of both
       operands, marked keep so that synthesis does not join the copies.
   * - ``jsh_fft_twiddle``
     - Twiddle products
     - Each of the four products has its own copy of both operands, kept
       apart in synthesis.
   * - ``jsh_fft_corr_peak``
     - CFAR threshold
     - alpha x S is formed from twelve 8 x 8 byte products over three more
       stages.
   * - ``jsh_acq_resampler``
     - Stages 5 and 6
     - The finished accumulator is decoded a stage early, the rounding offset
       is added to the early taps in stage 5, and the stage 6 sum loads in
       every cycle without the valid as its enable.
   * - ``jsh_acq_regs``
     - Rate check
     - R x kHz is taken as four 16 x 8 products.
   * - ``jsh_notch``, ``jsh_notch_rom``
     - Coefficients (``cos_t_r``, ``sin_t_r``)
     - The table holds magnitudes, and the quadrant signs are applied a
       stage later.
   * - ``jsh_notch``
     - Products of x, the prediction a xp and the squares of y
     - Each is taken as two 18 x 9 halves that the next stage adds.
   * - ``jsh_notch``
     - Step (``step_r``)
     - The two differences of the gradient products are formed in the
       product stage, whose operands hold from the cycle before, so the step
       cycle keeps one add, the shift by M and the select.
   * - ``jsh_loop_window``
     - Switch epochs (``sw_epoch_r``) and the other switch fields
     - The one-hot of the event's channel is registered when the event is
       taken, and drives both the array reads and the write enables
       (``a_event_hot``).
   * - ``jsh_blanker``
     - R x m and the candidate mean
     - R times each byte of m is formed in cycle 1 and summed in cycle 2.
       The mean step is shifted in cycle 2 and added in cycle 3.
   * - ``jsh_cal_config``
     - Shift-and-add products (``term_r``)
     - Each partial product is selected into ``term_r`` a step before it is
       added, the sign bit's term as the complement with a carry in.
   * - ``jsh_cal_phase``
     - Code and carrier products
     - The low half of K goes in by bytes, and the Newman phase is picked a
       stage early.
   * - ``jsh_host_regs``, ``jsh_axi_master``
     - Handshake outputs
     - Every valid and ready comes straight from a flop on the synchronous
       reset. No path runs from the reset port to an output port.

The judge of the lane scheduler takes the channel state in ``S_CAPTURE`` and
acts on it in ``S_DECIDE``. A longer window between the two lets more stop
events pass unseen. The judge therefore compares its snapshot with the live
channel state in the deciding step and judges again when it moved.

The sign of each y decides the direction of the next CORDIC iteration, so
the CORDIC cannot take its carry an iteration later the way the lane's
carrier phase does. A carry select on the high half of a one-stage add gave
no gain. We stop at two stages per iteration, because each further stage
would add 16 cycles to every CORDIC pass of a loop window (Loop processor,
CORDIC).

Layout
------

Both builds are well past 40,000 cells, the size above which the design is
laid out in parts, so ``make pnr`` lays it out unit by unit. Each instance of
``jsh_top`` is synthesized on its own at the large build's sizes and taken
through the OpenROAD flow scripts for ASAP7, from floorplan to routing and
GDS. A unit that is itself past 40,000 cells at those sizes is laid out at
the small build's sizes (``JSH_SMALL``), where it keeps every feature with
fewer channels. ``syn/layout.mk`` lists the units and their sizes.

``make pnr`` runs every unit, and ``make pnr-<unit>`` one of them (for
example ``make pnr-host_regs``). Use ``make -j2 pnr`` for two at a time. Each
unit writes to ``$(BUILD_DIR)/pnr/<unit>``: ``synth/`` with the netlist and
the stages that the equivalence check uses, ``flow/`` with the flow's
results, logs and reports, and ``equiv/`` with the proof of the routed
netlist. Each run takes these steps and stops at the first that fails:

#. Synthesis of the unit against ``syn/layout.sdc``, as for the whole design.
#. The flow, from the synthesized netlist, with ``syn/config.mk``.
#. Equivalence of the routed netlist (``6_final.v``) with the unit's RTL, as
   in ``make synth-equiv`` and with the hints of the unit's synthesis
   (``tools/equiv_netlist.sh``).
#. ``syn/check_layout.py``, which reads the sign-off report and the router's
   DRC report and prints the figures of the Layout results.

.. list-table:: Layout settings (``syn/config.mk`` and ``syn/layout.mk``)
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
   * - Hold repair
     - The flow's own, and for the units of ``LAYOUT_HOLD_UNITS`` a second
       repair after the clock tree with a budget of half the unit's cells
       (``syn/layout_hold.tcl``)

The platform's macro LEFs run their M4 supply rails to 0.048 um from the
left and right edges, where the M4 signal pins sit, so a wire that reaches
such a pin lies within the end-of-line keep-out of a rail. The router could
not reach those pins without DRC violations. ``syn/macro_lef.py`` therefore
writes a copy of each macro LEF into the unit's build folder with the M4
rails starting 0.120 um from each edge, clear of the M4 obstruction's edge at
0.1 um, and the flow reads these copies. Pins, sizes, obstructions and the
Liberty files are unchanged.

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

Every unit was laid out with ``make pnr-<unit> SYNTH_THREADS=2`` on the
commit in the table, with the scripts as committed. Each proof was run on the
routed netlist against the RTL it ships with, which for the FFT correlator
differs from today's only in its assertions and in new items of the
acquisition package. Cells are counted after synthesis and after layout
(buffers, hold cells and the clock tree included, fill and tap cells not).
Every unit in the table has every net routed, no router DRC violation and no
negative setup or hold slack at either corner.

.. table:: Layout of each unit (``make pnr-<unit>``)

   ===================  =====  ===========  =========================  ======  ===================  =================
   Unit                 Sizes  Laid out on  Cells, synthesis / layout  Macros  Setup WC / BC (ps)   Hold WC / BC (ps)
   ===================  =====  ===========  =========================  ======  ===================  =================
   ``jsh_host_regs``    large  adf61ed      2,234 / 3,244              0       +1,290.0 / +1,562.5  +23.3 / +26.7
   ``jsh_axi_master``   large  adf61ed      1,000 / 1,668              0       +326.3 / +464.1      +4.7 / +9.6
   ``jsh_cal_gen``      large  590ac50      5,888 / 7,126              0       +1,659.4 / +1,733.2  +53.3 / +10.7
   ``jsh_event_merge``  large  590ac50      4,193 / 13,532             8       +71.7 / +351.5       +77.0 / +40.1
   ``jsh_corr_lane``    large  bb660c1      22,921 / 31,532            0       +145.8 / +1,018.8    +49.0 / +27.5
   ``jsh_nco_bank``     large  bb660c1      26,826 / 32,954            0       +457.0 / +529.6      +40.9 / +23.1
   ``jsh_cal_seq``      large  df6d4c8      39,956 / 51,798            0       +273.3 / +563.5      +51.4 / +20.3
   ``jsh_sample_in``    large  0ed81f5      66,983 / 72,468            2       +317.6 / +490.2      +58.8 / +26.3
   ``jsh_meas``         large  0ed81f5      34,745 / 44,202            4       +136.6 / +423.6      +57.9 / +13.8
   ``jsh_meander``      large  adf61ed      15,743 / 23,424            9       +940.9 / +1,412.6    +44.9 / +16.3
   ``jsh_acq_front``    large  df6d4c8      37,540 / 48,353            11      +61.3 / +347.9       +49.7 / +23.8
   ``jsh_loop_proc``    large  0ed81f5      47,027 / 61,650            13      +188.5 / +392.6      +65.1 / +14.3
   ``jsh_lane_sched``   small  39016a3      34,556 / 53,610            9       +81.8 / +352.5       +36.8 / +2.1
   ``jsh_fft_corr``     small  0baca10      92,937 / 103,172           34      +120.8 / +356.7      +45.6 / +7.4
   ===================  =====  ===========  =========================  ======  ===================  =================

The lane scheduler and the FFT correlator are laid out at the small build's
sizes, because each is past 40,000 cells at the large build's. The
correlator stays past the limit even at the small sizes, since its
transforms and buffers do not shrink with the channel count. The sample
input, which holds the CW notch and the pulse blanker of its band, and the
loop processor are past the limit at the large sizes and are laid out at
them all the same.

The tightest units at WC are the acquisition front, whose worst path runs
from the reset port through its buffer tree, the event merge and the lane
scheduler. The event merge is the one unit in ``LAYOUT_HOLD_UNITS``. Every
event input reaches the write pins of its eight macros through one gate, and
each such path needs more hold buffers against the 50 ps minimum input delay
than the flow's own repair may add.

The references of the acquisition front, the calibration sequencer, the FFT
correlator, the lane scheduler, the loop processor, the measurement unit, the
sample input and the correlator lane have a constant x (``x Const`` in the
findings), so in their proofs an x of the RTL was free to take any value.
The sample input's reference also reads an array at an index that can leave
it (``x Index``). ``jsh_cal_gen`` and ``jsh_sample_in`` have two clocks, so
their proofs do not check glitches or clock crossings. The proof of
``jsh_cal_gen`` took 543 s and that of the sample input about 100 s, from the
job file to the verdict, and the others between 4 s and 318 s
(``jsh_fft_corr``).

The two units with an ADC side meet every crossing bound and have their
marker ports timed against ``adc_clk`` at both corners:

.. list-table:: Crossings and marker ports in layout, commits 0ed81f5 (sample input) and 590ac50 (calibration generator) (``crossings.txt`` of ``make pnr-sample_in`` and ``make pnr-cal_gen``)
   :header-rows: 1

   * - Unit
     - Paths (endpoints)
     - Bound
     - Worst slack WC / BC (ps)
   * - ``jsh_sample_in``
     - Read pointer and write-side handshake into the ADC domain (7)
     - 3 ns
     - +2,867.4 / +2,939.1
   * - ``jsh_sample_in``
     - Write pointer, read-side handshake and ADC live level into the core
       domain (8)
     - 25 ns
     - +24,797.9 / +24,907.4
   * - ``jsh_sample_in``
     - FIFO word ``a_word_r`` (25)
     - 3 ns
     - +2,690.8 / +2,855.9
   * - ``jsh_sample_in``
     - ``i_cal_marker`` into the FIFO, setup and hold
     - Input delay 10 ns and 0.5 ns on ``adc_clk``
     - Setup +14,974.0 / +14,994.8, hold +466.7 / +474.9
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
record compared with the model) on the netlist. Since the runs are at zero
delay, timing does not show in them.

The top-level testbench holds the input FIFO for two calibration tests
(``cal_late_marker`` and ``cal_late_marker_next``) by forcing
``fifo_rd_ready`` inside ``g_band[b].u_sample_in``, and the flat netlist has
no such name. The gate-level makefile therefore defines ``JSH_GATE``, which
leaves that force out of the testbench, so those two tests are not run at
gate level. A test that raises the hold in such a build stops with an error
instead of running without it.

.. table:: Gate-level runs, netlists of commit 7cb62ab (``make synth-small SYNTH_THREADS=4`` and ``make synth-large SYNTH_THREADS=4``, those of the Results)

   =======================  =======================================================================  ========
   Run                      Result                                                                   Time (s)
   =======================  =======================================================================  ========
   ``reset_x BUILD=small``  pass, 20 data bits unknown at first                                      untimed
   ``reset_x BUILD=large``  pass, 40 data bits unknown at first                                      untimed
   ``track BUILD=small``    pass, 11 records, 0 mismatches, 1,032,477 core cycles as in the RTL run  1,765
   ``track BUILD=large``    pass, 11 records, 0 mismatches, 1,032,477 core cycles as in the RTL run  3,777
   =======================  =======================================================================  ========

The track runs shared a loaded machine. In the ``reset_x`` runs all 11
control outputs were known from the first cycle of the reset on. They come
from registers cleared by the synchronous reset, and the test samples on the
falling clock edge, by which time the first rising edge has cleared them.

Equivalence
-----------

``make synth-equiv-large`` and ``make synth-equiv-small`` synthesize a build
again, keeping the inner stages, and prove the netlist equal to the RTL, with
the macros compared at their pins. Registers need not pair one to one, and
the RTL may power up in any state. Two settings are looser than a proof of a
single unit:

* An x of the RTL may stand for any value in the netlist. This is needed
  because the references of both builds have a constant x (``x Const``, the
  defaults of case statements) and an index that can leave its array
  (``x Index``, in the sample input's ``leave_need[ahead_r]`` on the branch
  of its select that is not taken).
* Glitches and clock crossings are not checked, because the design has more
  than one clock.

The proof stops without an answer after ``EQUIV_BUDGET_S`` seconds of wall
time (1,800 by default), and the target then fails. Because the large proof
comes close to the default, the whole-build runs below set a longer budget on
the command line.

``make synth-equiv`` does the same for one unit alone (``EQUIV_UNIT`` and
``EQUIV_SOURCES``, ``jsh_tic_gen`` by default) against ``syn/unit.sdc``,
without either exception. The check was shown to fail on a copy of the
``jsh_tic_gen`` netlist with one NAND gate changed to an AND gate. The
reference of a unit with macros reads the macro Liberty files, so that each
macro is a box with the pins of the netlist's macro. Without them the
reference stops at the missing macro module and the check gives no answer.

.. table:: Equivalence runs, commit 7cb62ab

   ==============================================================  ==========================  =====================================  ========
   Target                                                          Netlist                     Result                                 Time (s)
   ==============================================================  ==========================  =====================================  ========
   ``make synth-equiv``                                            ``jsh_tic_gen``             equal                                  untimed
   ``make synth-equiv-small SYNTH_THREADS=3 EQUIV_BUDGET_S=7200``  small build, 381,409 cells  equal, proof 1,292 s, 12.6 GB at most   1,451
   ``make synth-equiv-large SYNTH_THREADS=3 EQUIV_BUDGET_S=7200``  large build, 640,335 cells  equal, proof 1,044 s, 11.7 GB at most   1,212
   ==============================================================  ==========================  =====================================  ========

The times include synthesis, whose netlists are those of the Results, and
the runs shared a loaded machine.
