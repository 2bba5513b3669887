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

.. list-table:: Both builds at the slow corner (``make synth-large`` and ``make synth-small``)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cells (macros included)
     - 261,160
     - 121,260
   * - Registers
     - 59,314
     - 27,539
   * - Area (um²)
     - 48,596
     - 26,437
   * - Macros
     - 4 fakeram_256x64, 11 fakeregfile_128x64, 21 fakeregfile_64x64
     - 2 fakeram_256x64, 4 fakeregfile_128x64, 28 fakeregfile_64x64
   * - Setup slack by the layout estimate (ps)
     - +116
     - +25
   * - Worst path slack, ``core_clk`` (ps)
     - −84.9
     - −134.9
   * - Worst path slack, ``adc_clk0`` (ps)
     - +14,376
     - +14,232
   * - Worst path slack, ``adc_clk1`` (ps)
     - +14,317
     - (no band 1)
   * - Failing endpoints, total negative slack (ps)
     - 25, −654
     - 10, −699
   * - Run time with 4 threads (s)
     - 60
     - 19

Both builds therefore fail ``make synth`` on the core clock. The ADC domains
hold little more than the write side of the sample FIFO and its drop counter,
and have more than half of their period to spare.

Failing paths
-------------

Every failing path ends in one of the six places below. Most start at a
register with a fan-out of 40 to 160 and end in a 38 to 48 bit carry chain in
the same cycle. The slacks are of the large build unless noted.

.. list-table::
   :header-rows: 1

   * - Endpoint
     - Start
     - Slack (ps)
     - RTL
   * - ``u_lane_sched.u_cmd.load_product_r[0][36]`` (and ``[1]``)
     - ``u_lane_sched.band_count_r[0][2]``
     - −84.9 (small −134.9)
     - ``jsh_sched_cmd.sv``, admitted load
   * - ``u_lane_sched.u_cmd.new_product_r[37]``
     - ``u_lane_sched.band_count_r[0][2]``
     - −70.2 (small −111.0)
     - ``jsh_sched_cmd.sv``, state ``S_ADM_A``
   * - ``u_lane_sched.u_cmd.candidate_r[38]``
     - ``u_lane_sched.u_cmd.kind_r[2]``
     - −16.8
     - ``jsh_sched_cmd.sv``, state ``S_ADM_B``
   * - ``u_loop_proc.u_cordic.y_r[7][36]`` and 9 more ``x_r`` and ``y_r`` stages
     - ``u_loop_proc.u_cordic.y_r[6][37]``
     - −48.7 (small −32.6)
     - ``jsh_cordic.sv``, iteration stages
   * - ``u_nco_bank.u_words.s1_high_high_r[31]``
     - ``u_nco_bank.u_words.pass_r[0][58]``
     - −16.7
     - ``jsh_nco_words.sv``, stage 1
   * - ``u_meas.g_tic[0].u_tic_gen.tic_next_r[79]`` (small only)
     - ``g_band[0].u_sample_in.index_r[9]``
     - −43.0
     - ``jsh_tic_gen.sv``, lane view

Admitted load (``load_product_r``)
  Each band's channel count (6 bits) is multiplied by the band's sample rate in
  kHz (32 bits) into 48 bits, every cycle. Bit 2 of the count reaches a net of
  55 loads in the partial products, ahead of a 38-bit ripple sum. The count changes only on
  a start or a stop, so the product could take a second cycle (multiply,
  register, then sum) if ``load_r`` may lag by one more cycle.

Band rate check (``new_product_r``)
  The same 6 by 32 bit product, but the count is first selected by
  ``reg_band_r``. The select and the product share one cycle. Selecting the
  count into a register in ``S_CAPTURE`` takes the select off the path, if
  the count cannot change in that cycle.

Candidate load (``candidate_r``)
  ``kind_r`` is decoded into a select of the two 48-bit operands (fan-out about
  60), followed by the 48-bit add. Selecting the operands into registers in
  ``S_ADM_A`` leaves the add alone in ``S_ADM_B``, at the cost of a one-cycle
  older ``load_r``, which the designer has to judge.

CORDIC stages (``x_r``, ``y_r``)
  The sign of ``y_r[i]`` picks add or subtract for both 38-bit words of the
  next stage and fans out to about 160 gates, which costs 0.6 ns before the
  carry chain starts. A registered copy of the sign for each word, written
  with ``y_r[i]``, halves the fan-out. The copies need a keep attribute,
  because synthesis merges equal registers. Copying registers by fan-out as a
  synthesis setting was tried on the large build and made the worst path
  worse (−307 ps, on the admission products).

Word pipeline (``s1_high_high_r``)
  The sign bit of the Doppler word (``pass_r[0]``, bit 58) drives 43 loads
  into a 16 by 17 bit signed product. A kept register copy of the high
  Doppler half at stage 0 would take most of that load.

TIC lane view (``tic_next_r``)
  ``prev_block + GUARD_BLOCKS`` is added and then compared with the writer
  block, and the result selects 48 + 32 bits, all in one cycle. The sum
  depends on ``prev_r`` alone, so it can be registered whenever ``prev_r`` is
  written, which keeps the behaviour cycle for cycle.

Equivalence
-----------

``make synth-equiv-large`` and ``make synth-equiv-small`` synthesize a build
again, keeping the inner stages, and prove the netlist equal to the RTL, with
the macros compared at their pins. Registers need not pair one to one, and
the RTL may power up in any state. Two settings are looser than a proof of a
single unit:

* An x of the RTL may stand for any value in the netlist. The RTL reads some
  arrays past their end (for example ``i_ch_state`` in ``jsh_sched_cmd`` with
  a 4-bit index into 14 channels in the small build), where simulation
  gives x.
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
   * - ``make synth-equiv-small``
     - small build, 121,260 cells
     - equal
     - 128
   * - ``make synth-equiv-large``
     - large build, 261,160 cells
     - equal
     - 235
   * - ``make synth-equiv``
     - ``jsh_tic_gen``, 1,126 cells
     - equal
     - 2
   * - ``make synth-equiv EQUIV_UNIT=jsh_cordic`` with its ``EQUIV_SOURCES``
     - ``jsh_cordic``, 9,310 cells
     - equal
     - 9

The times include synthesis. Equivalence of the routed netlists belongs to
``make pnr``.
