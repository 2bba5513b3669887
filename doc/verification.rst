Verification plan
=================

We verify Jinsha-GNSS against its specification, not against its RTL. The
reference model is a set of SystemVerilog classes written from the interface
specification, the tracking arithmetic and the unit chapters, and it
reproduces every correlator dump and record bit for bit from the samples that
entered the design and the stamped register writes. The top-level testbench
is class-based and constrained-random. It drives the ADC ports, the register
slave and a memory model behind the AXI master, and a scoreboard compares
what reaches memory with the model. Only the hardest units get a testbench of
their own.

Every test prints PASS or FAIL, exits nonzero on failure and has a cycle
watchdog that fails it when it stops making progress. Each test runs on fixed
seeds, so a failure can be replayed, and covers at most 20 ms of signal.
``make test``, which CI runs, takes the entries of the test list flagged
``ci`` and ``known-issue``, and ``make test-full`` takes every entry. An entry
marked as a known issue runs and is reported but fails neither target, and the
known-issues list gives its reason.

Test list
---------

Each entry of ``dv/tests.list`` gives a test's name, its flag, a wall-clock
limit in seconds and the command. A third flag, ``full``, marks extra seeds,
long statistical sweeps, figure runs and large-build repeats of small-build
tests. These must pass like a ``ci`` entry, but only ``make test-full`` runs
them. Together they take nearly half of the list's simulation time, and they
add seeds, figures and a second build to what the ``ci`` entries already
check. We keep in ``make test`` at least one top-level test of every feature,
at least one unit test of every unit, every test that the Design review names
for a fault, and every test that guards a fault found and fixed. No entry
leaves the list. The runner starts the entries with the longest limit first,
so that a long test does not start near the end and hold up the run.

=========================================  =====================================================
Entries flagged ``full``                   Why they run only in ``make test-full``
=========================================  =====================================================
``top_constrained_small_5`` to ``_24``,    More seeds of ``constrained``. ``make test`` keeps
``top_constrained_large_3`` to ``_16``     seeds 1 to 4 of the small build and 1 and 2 of the
                                           large one, seed 2 because it showed the fixed
                                           prompt-power threshold
``top_cal_*_seed2`` and ``_seed3`` at 2,   Use case 3 on seeds 2 and 3, figure runs of the
3 and 4 bits on both builds, and           residual table below. Seed 1 of every width stays,
``top_cal_width1_small_seed2``             and ``top_cal_width1_small_seed3`` stays a known issue
``top_cal_width3_large``,                  The large build's residuals at 3 and 4 bits.
``top_cal_width4_large``                   ``top_cal_run_large`` keeps the large build's
                                           calibration in ``make test``
``top_cal_batch40_small_seed2``            Second seed of the batched run at 40 MS/s
``loop_jitter_seeds``                      Seeds 3 to 16 of the jitter runs, a figure run of use
                                           case 5. ``loop_jitter`` runs seeds 1 and 2
``meander_uc4_dumps_seeds``                Dump-level string-time figures over seeds 1 to 8.
                                           ``meander_uc4_dumps`` and ``_small`` stay
``notch_figures``                          Suppression and convergence figures on the RTL.
                                           ``notch_convergence`` judges the convergence
``top_cal_commit_late_large``,             Large-build repeats of calibration tests whose
``top_cal_late_marker_next_large`` and     small-build runs stay. The large build keeps every
``top_cal_regs_large``                     calibration test that the Design review names, so
                                           both bands still calibrate side by side in ``make
                                           test``, and ``top_cal_late_marker_next_small`` keeps
                                           the late-marker guard
``top_notch_*_large`` but                  Large-build repeats of the notch tests. The large
``top_notch_commit_large``                 build keeps ``top_notch_commit_large``, which the
                                           Design review names
``top_closed_loop_large``,                 Large-build repeats of tracking and reset tests whose
``top_random_large``,                      small-build runs stay. The large build keeps the
``err_reset_core_large``,                  tests where both bands, 48 channels or 4 lanes
``err_reset_core_inflight_large``          matter (``all_channels``, ``acq_tracking``,
                                           admission, the record path, the overrun and ADC
                                           reset of L2, random start, the long overrun, the
                                           registers and ``constrained`` seeds 1 and 2) and
                                           those that the Design review names
``top_acq_20ms_small``                     ``top_acq_strong_small`` also captures 20 ms and
                                           searches them in 20 blocks with the whole RAM as
                                           one half, and ``top_acq_antipodal_small`` searches
                                           the same pair of satellites in 10 blocks
``fft_corr_verilator``,                    ``make coverage`` builds the same testbenches in
``meander_verilator``                      Verilator and runs them in CI under the same pass
                                           rule: case ``found`` with its check script
                                           (``fft_corr_found``), and ``random`` on seed 2, the
                                           seed of ``meander_random`` (``meander_random``)
``blanker_noise_2bit``, ``_3bit``,         Pulse blanker figure runs of 2 to 20 minutes each.
``_4bit``, ``top_blank_loss_small``,       The blanker cases in ``make test`` check the same
``acq_detect_blanked``,                    paths on shorter runs
``acq_corr_rtl_blanked``
=========================================  =====================================================

The runner prints the wall time and the CPU time (user and system, over all
processes of the entry) of every entry, and the sum of the CPU times. On a
shared machine the CPU time moves far less with the load than the wall time.
Pinned to two cores (``taskset -c 0,1``, so the runner and ``make coverage``
take two jobs each), ``.ci/run`` on a clean clone of commit adee429 with an
empty HOME passed every check in 83 minutes, inside the 120 that CI allows.
Its tests took 99 CPU-minutes by the runner's sum, the coverage runs 1,538 s
of wall time, and the whole run about 165 CPU-minutes. The other six cores of
the machine were busy with other work. The heaviest groups of entries, from an
earlier measurement of part of the list:

=====================================  ===============  =====================================
Entry or group                         CPU time         Note
=====================================  ===============  =====================================
Top-level tests, small build           48 min           measured entries only
Calibration tests, small build         27 min           measured entries only, 90 to 113 s
                                                        for 20 ms of test signal
Top-level tests, large build           18 min           measured entries only
Calibration tests, large build         21 min           every entry
``fft_detect`` unit                    13 min           measured entries only
``reg_back_to_back_verilator``         163 s            426 s with optimized C++
Truth script of a band                 about 60 s       once per arguments and run, 9 times
                                                        in ``make test`` instead of 41
=====================================  ===============  =====================================

The Verilator entries compile their C++ without optimization, since their runs
are short. The Design review names every large-build calibration test that
had been flagged ``full`` before (``top_cal_abort_timeout_large``,
``_abort_adc_reset_large``, ``_abort_overrun_large``, ``_reset_start_large``
and ``_late_marker_large``), so they run in ``make test`` again, as does
``top_meander_switch_large`` (``top_meander_switch``). Together they took 10
CPU-minutes.

CI starts the proofs and the mutants first and runs them beside lint, the
tests, elaboration and coverage. Pinned to two cores of a shared machine under
a load of 13 to 38 on 8 cores, ``make formal`` took 21 minutes. Its longest
task is the cover task of ``sched_ring`` (21 minutes, smtbmc to depth 25),
ahead of the BMC of ``acq_pingpong`` (12 minutes) and that of ``sched_ring``
(11 minutes), and by sby's count its tasks used 34 minutes of CPU. On the same
two cores ``make lint`` took 87 s and ``make elab`` 7 s. ``make mutants``,
one mutant at a time, took 393 s before M33 named ``fft_corr_near``, which
saves about 160 s of it.

Unit tests
----------

==================  ===========================================================================
Unit                What its testbench checks
==================  ===========================================================================
Common library      FIFOs and RAM wrappers under random traffic with backpressure on both
                    sides, and a reset of either side of the async FIFO in mid-traffic with an
                    access in the first cycle after it
Sample input        Formatting of every width and encoding, AGC bins, ring banking, FIFO
                    overrun counting and the sample index
Pulse blanker       Every tapped sample, ring flag and register against the model,
                    through pulse edges, merged runs, releases, level steps, breaks, resets,
                    commits and the 1-bit refusals (Pulse blanker, below)
Correlator lane     Dumps, first-half prompt and TIC latches of one channel against a
                    sample-by-sample model, for spacings from 0.05 to 1 chip
Slot NCO bank       Word formulas, pending updates and their apply block, bias commits
Lane scheduler      Commands and their result codes, admission, dispatch order, the update
                    gate and the lag guard, with a formal proof that no sample is lost,
                    repeated or reordered per channel at small sizes
Loop processor      Pull-in from 250 Hz and 400 Hz with data and meander on, PLL jitter at
                    35 and 45 dB-Hz against the thermal-noise formula, pull-in from
                    acquisition errors at 30 to 39 dB-Hz, over several profiles and through
                    the switch to 10 ms windows, loss of lock after a 100 Hz step, C/N0 from
                    30 to 60 dB-Hz, the frequency and phase lock on noise alone, and
                    blanking bursts on a channel in PLL at 40 and 35 dB-Hz (Loop processor,
                    Blanking bursts)
Measurement, host   Records of every type, record FIFO drops, ring wrap, TIC generation,
                    interrupts and the register slave
Acquisition front   Snapshot layout, every abort cause and refusal, resets, and tone searches
                    at 8, 16.368 and 40 MS/s whose blocks match a NumPy model exactly, alone
                    and together with the FFT correlator
Meander, string     Every annotation, switch, FIFO entry and register answer against the
time                chapter model on sample-level dumps of 25 to 45 dB-Hz, and the symbol
                    phase and every string epoch against the truth (String time, below)
==================  ===========================================================================

The unit testbenches share a few classes in ``dv/unit/lib``. ``jsh_reg_driver``
makes requests on the internal register bus through ``jsh_reg_if`` and keeps
the request low for a cycle after each response, as the units assert. It can
drive from the falling edge or from the caller's rising edge and sample on
either edge, so each testbench keeps the bus timing it was written with.
``jsh_wsrc_mem`` is the memory behind one write source of the AXI master
(``jsh_wsrc_if``), with random ready, held address or data channels, in-order
responses after a random delay, and SLVERR on a chosen response or on an
address window. ``jsh_axil_driver`` is a host on the AXI4-Lite port
(``jsh_axil_if``) with random delays on each channel, or with the response
ready held high. The measurement, meander, use-case-4, scheduler, NCO bank,
loop, calibration sequencer and sample input testbenches use the register
driver, and the host register and calibration top testbenches the AXI4-Lite
master. The FFT correlator testbench uses the memory and the acquisition
front testbench the driver, whose own memory is a full AXI4 model with reads.
The meander testbench takes its expectations from the meander model of
``dv/model``, as the use-case-4 testbench does.

Top-level tracking tests
------------------------

These tests compare every dump record and measurement record with the model:

* one channel of one band from ADC to records on the small build,
* 48 channels at 20 MS/s on the large build and 14 on the small build, with
  zero overruns,
* two antipodal satellites sharing one slot, an NCO update landing on a code
  epoch, 16.368 MS/s (a non-integer number of samples per chip), 8 and 40
  MS/s, and 1-bit and 4-bit samples in every encoding.

Constrained-random runs
~~~~~~~~~~~~~~~~~~~~~~~

``constrained`` draws its whole run from the seed. The band, channel plan and
run configuration classes of the testbench hold the random fields and their
constraints. The solver only sees scalars, and ``post_randomize`` turns the
drawn numbers into channel plans, satellites and their symbol strings. Each
used band draws these fields:

=================  ==========================================================================
Field              Range
=================  ==========================================================================
Sample rate        8 to 40 MS/s in 1 kHz steps. 8, 16.368 and 40 MS/s and the rates with a
                   whole number of samples per chip (8.176 and 20.44 MS/s) are drawn more
                   often, and all other rates give a non-integer number.
ADC format         1 to 4 bits in each encoding, with random values on the bits above the
                   width
IF                 An offset of the whole band from the radio plan that keeps every slot
                   carrier and its Doppler within 95% of fs/2
Slot range         ``NCO_FIRST_SLOT`` from -9 to -5. Satellites sit on slots that both the
                   radio plan (-7 to +6) and the 14 slot indices hold.
Doppler            Uniform within +-5, +-10, +-20 or +-40 kHz
=================  ==========================================================================

The run draws the rest:

=================  ==========================================================================
Field              Range
=================  ==========================================================================
Channel count      Below the admission limit of the drawn rates and core clock by 1 to 4, at
                   it, or past it by 1 to 4, at most the build's channels. Channels are
                   numbered at random over the build, and bands alternate.
Core clock         ``CORE_KHZ`` of 333,000, or 200,000 to 333,000, which moves the limit
Channel            Open loop or closed loop (3 to 2), profile 0 to 3, half spacing 1,638 to
                   32,768 (a spacing of 0.05 to 1 chip), start 2 to 12 blocks ahead. One
                   channel in seven starts 0.25 to 10 chips off its code, and closed loops
                   start up to 30 Hz off the Doppler.
Satellites         One per channel on a free slot, C/N0 38 to 52 dB-Hz, random code,
                   carrier, Doppler rate (+-50 Hz/s) and symbol position. In half of the
                   runs the first two satellites of band 0 share a slot (antipodal).
Loop profiles      The PLL gains of each profile at 75% to 125% of the 10 Hz profile
Meander            Symbol sync minimum count 1, 8 or 200, and a coherent length of 1, 2, 5 or
                   10 ms for each profile
TIC                Period 550 to 2,000 us, first TIC 3 to 20 blocks ahead
Records            Dump and status records each on or off
Memory             ``AWREADY`` and ``WREADY`` high in 20% to 100% of cycles, write responses
                   delayed by up to 30 cycles
Fault              None, both write readies held low for 1,500 to 6,000 cycles, SLVERR or
                   DECERR on record writes until the writer stops, or an ADC reset of one
                   band with samples offered through it and in the first cycle after it
Refusals           Up to eight commands that break a rule, and up to two ``BAND_KHZ`` or
                   ``CORE_KHZ`` writes that would break the admission rule
Length             1.5 to 4 ms of signal, 2 ms when more than 16 channels run. One run in
                   seven lasts 10 to 14 ms with at most four channels.
=================  ==========================================================================

Every start is judged against the admission rule in the order of the plan, so
a start past the limit must be refused with CONFIG_REJECTED and ``LOAD_KHZ``
must equal the sum of the admitted rates after every start. Each refusal
probe computes its code from the result table in table order, for example a
start of an active channel gives BUSY, or CONFIG_REJECTED when one more
channel of its band would break the rule. Every refused command must raise
``IRQ_CMD_REFUSED``, and every refused register write must answer SLVERR,
keep its register and name itself in ``REFUSAL``. After an ADC reset the
band's channels must stop with INPUT_LOST within the allowed blocks, and they
start again on their satellites. Drops are allowed only in runs whose fault
can make them, and ``REC_DROPPED`` must then equal the records that the model
formed and memory lacks. At the end every symbol FIFO entry must match the
model and ``LOAD_KHZ`` must read 0. Open-loop channels on their satellite at
44 dB-Hz or more must show more prompt power than the noise arm's, summed over
their dumps after the first, by a factor that grows with the number of those
dumps. At 44 dB-Hz on a 1-bit band at 39.1 MS/s next to 15 satellites of 52
dB-Hz, one dump is expected to give 16.1 times the noise arm's power, but the
noise arm of one dump is an exponential variable, so a fixed factor of 4 fails
such a channel weighed on one dump 4% of the time. The factor is the one that
the channel reaches with probability 1 - 10^-5
(``dv/scripts/power_check.py``): 0.46 for one dump, 2.66 for four and 6.01 for
sixteen or more.

The test list holds seeds 1 to 24 of the small build and 1 to 16 of the large
build (``top_constrained_small_N`` and ``top_constrained_large_N``).
``make test`` runs seeds 1 to 4 and 1 and 2 of them, and ``make test-full``
runs all. A seed that
fails stays in the list as a known issue until the fault is fixed. All 40
passed. Run two at a time on a loaded machine with the test list's commands,
compile included, they took 3,922 s in all: 2,026 s for the small build (84 s
a seed) and 1,896 s for the large build (119 s a seed).

Corner cases
~~~~~~~~~~~~

=======================================  ====================================================
Corner case                              Tests
=======================================  ====================================================
Two antipodal satellites in one slot     ``shared_slot`` (both builds), ``acq_antipodal``,
                                         and ``constrained`` seeds that draw it
NCO update on a code epoch               ``update_on_epoch`` (both builds)
Non-integer samples per chip             ``rate_16368``, ``rate_8``, ``rate_40`` and nearly
                                         every ``constrained`` seed
Data transition on a meander edge        ``meander_edge`` and ``meander_uc4_edge`` on the
                                         meander unit. At the top level every scenario puts
                                         its data edges on meander edges, so every tracking
                                         test has them in its dumps.
Time mark with a flipped symbol          ``meander_mark_flip``, ``meander_uc4_flip`` and
                                         ``meander_uc4_flip_tol0`` on the meander unit. A
                                         mark lies 1.7 s into a string and no top-level test
                                         reaches one.
=======================================  ====================================================

Error, limit and reset tests
----------------------------

These tests run at the top level in the same testbench. Wherever a run goes on
after the error, every record that reached memory is still compared with the
model. Every record the model formed must then be either in memory or counted
in ``REC_DROPPED``, and ``REC_DROPPED`` can never be below the sequence gaps.
Where the design stops channels on its own (INPUT_LOST), the model takes the
stop block from ``CH_BLOCK``, the reason must match, and the block must lie
within 15 blocks below the writer block at the break. Records formed near a
break of the time base may carry the old or the new generation, and later ones
must carry the new one. Each test runs on the small build, and on the large
build where a second band or four lanes change what is checked (the test list
names them ``_small`` and ``_large``).

============================  ==================================================================================
Test                          Stimulus and checks
============================  ==================================================================================
``err_admission``             Starts channels up to the admission limit at rates just inside and just outside it
                              (small build 14 channels at 21.4 MS/s accepted, 21.5 MS/s refused for the 14th;
                              large build 48 channels at 24.975 MS/s accepted, 24.976 MS/s refused). Rate and
                              core clock writes that would break the rule are refused. ``LOAD_KHZ`` follows
                              every start and drops back after the stop events leave the chain.
``err_cmd_results``           Every result code from a directed command, the order of the checks when a command
                              breaks several rules, ``CMD_RESULT`` fields, ``REFUSAL``, ``IRQ_CMD_REFUSED``,
                              locked tables (slot words, ratios, profiles, ring and TIC registers) and SLVERR
                              with read data 0 for unmapped addresses, absent bands and channels, and the
                              reserved windows.
``err_update_late``           Host updates of an open-loop channel timed to land within a few cycles of a block
                              edge, with apply blocks around W. An update is refused with UPDATE_LATE only when
                              its block is below W, and every accepted update takes effect exactly at its block.
``err_bias_commit``           Bias commits mid-run with TICs every 1 ms. Every measurement record of a TIC uses
                              one table, the commit's table from its TIC on. COMMIT_LATE below ``TIC_COUNT`` or
                              with the TIC off, BUSY for a second commit, WRITE_LOCKED for a staged write while a
                              commit is pending, ``IRQ_BIAS_COMMITTED`` and the pending bit.
``err_record_stall``          Full traffic with dump records on, and ``AWREADY`` held low for 300 us. Tracking
                              goes on, no channel stops, dumps stay bit-exact, dropped records are counted and
                              raise ``IRQ_REC_DROP``.
``err_record_slverr``         Full traffic and SLVERR on record writes. The writer stops with ``REC_STATUS`` and
                              ``IRQ_REC_AXI_ERROR``, later records are dropped and counted, no channel stops,
                              and after the host clears the status the writer resumes at the right offset.
``err_ring_full``             A small ring that the host does not drain. Records wait, then drop whole.
                              ``RING_WR`` never reaches ``RING_RD``, ``IRQ_REC_THRESHOLD`` rises at the threshold,
                              and writing resumes once the host advances ``RING_RD``.
``err_restart``               Channels stopped and restarted on another slot while their dumps are in the
                              chain and a block is on a lane. BUSY until the stop event has left the chain, the
                              generation increments, and nothing of the old run reaches the new one.
``err_stop_tic``              Host stops with stop blocks just before, on and just after the block of a TIC
                              sample, on three seeds with different traffic. Latch records exist exactly for
                              the TICs below the stop sample.
``err_fifo_overrun``          The ADC clock of one band runs faster than the core clock for a short burst. Drops
                              are counted, the index advances by exactly the count, the overrun flag and the
                              time-base generation are set, the band's channels stop with INPUT_LOST, the other
                              band runs on bit-exact, and new channels on later blocks are bit-exact.
``cmd_edges``                 Starts at W - 14, W - 6 and W and a stop at W are accepted. Commands staged on or
                              above W and sent once the writer has passed are refused as late. An update while
                              the last one waits below W for its lane gets BUSY, a start at W - 14 at the block
                              edge stops with OVERRUN at its start block, and a stop of an idle channel leaves
                              ``REFUSAL`` alone.
``input_drops``               The FIFO's read side is held until one sample drops (``IN_DROPPED`` 1, index
                              exact), then for 66,000 ADC cycles: ``IN_DROPPED`` rises by exactly 65,535, the
                              index falls short by the drops above that, and the generation steps each time.
``err_reset_adc``             An ADC reset of one band alone in mid-traffic. The band's channels stop with
                              INPUT_LOST, its generation increments with ``IRQ_TIMEBASE_Bb``, the index goes on
                              without a jump, a sample offered in the first cycle after the reset is not taken,
                              and the other band runs on bit-exact.
``err_overrun_long``          An overrun of more than 400 drop reports, a second one well within a ring of
                              samples after it and a third after more than a ring of clean samples. The
                              generation steps once for the first two and once for the third, and
                              ``IRQ_TIMEBASE_Bb`` rises on each step only. New channels afterwards are
                              bit-exact.
``reg_back_to_back``          AXI4-Lite writes and reads to a register of every unit window, the holes and a
                              missing band, with each valid held from one request into the next, alone and
                              with writes and reads waiting together. Every response and read value matches
                              the register fields. It also runs in Verilator (``reg_back_to_back_verilator``).
``err_reset_core``            A core reset in mid-traffic with a record write waiting for ``AWREADY``. No AXI
                              valid or ready from the first edge in reset up to the first edge out of it, a register
                              access in the first cycle after the reset completes once allowed, every register reads
                              its reset value, and a new run after the reset is bit-exact from sequence number 0.
``err_reset_core_inflight``   The same checks with slow write data and late write responses, so that the reset
                              finds a burst half written and a response owed. The memory model forgets both at
                              the reset.
``err_reset_pulse``           A core reset low at a single clock edge, with channels running, the lanes on the
                              last block that reached the ring and a record write waiting for ``AWREADY``. The
                              ADC streams stop 600 ns before it, because the samples that so short a reset lets
                              through the input FIFO are not specified. No assertion may fire, and the checks of
                              ``err_reset_core`` follow.
``err_stop_tie``              Closed-loop channels on noise go LOST at the end of their first C/N0 period, with a
                              host stop on the apply block of that LOST update, at update delays of 0, 1 and 3.
                              The host stop comes right after the start, two blocks ahead of the writer, or once
                              ``LOOP_CH_STATE`` reads LOST, and every channel must stop with reason LOST there.
``err_random_init``           The design starts from a random two-state value in every flop and memory. After
                              reset every register that configuration does not touch reads its reset value, and
                              a short tracking run is bit-exact. Assertions are off until the core reset has been
                              applied, because the RAM wrappers have no reset and can see any enable and address
                              from a random start (the blanker's flag flops and the meander's state RAM did)
``err_adc_late_clock``        Power-up from a random start state with both ADC clocks stopped and a core reset
                              of three cycles. Each band in turn then has its ADC reset driven low, its clock
                              started at 40 MHz, the reset held for four edges and released, and a sample is
                              offered on every edge from the first. The samples of the edges in reset and of
                              the first 10 edges after the release must be dropped uncounted. Channels started
                              on block 0 must be bit-exact from the first sample taken, which is the one of the
                              11th edge, and the index must end at the count from that sample on. After the
                              power-up ``IN_STATUS``, ``IN_DROPPED`` and ``IRQ_STATUS`` must read 0, and no
                              assertion may fire. Seeds 1 to 6 on each build. The test's own checks see only
                              the ports, so a write side that is not held at the first ADC edge shows only in
                              the input FIFO's pointer assertions, as a step from the pointers' power-up values
``tic_clear``                 The ADC stream is held with W two blocks past TIC 2, a channel is started at
                              W - 14 and ``TIC_CTRL`` is cleared at once, so the lane still has the block of the
                              passed TIC to run. The channel must give the measurement record of TIC 2, and
                              ``TIC_COUNT`` keeps 3. Both builds, channel 23 on the large one.
``tic_restart``               The same with a new grid written and enabled right after the clear, TIC 0 at
                              W + 1, and once more from TIC 1 of that grid with TIC 0 at W + 2. Each late channel
                              must give the records of the passed TIC and of TICs 0 and 1 of the new grid.
``tic_enable_edge``           The stream is held with ``IN_INDEX`` 1 to 31 samples into a block, so W lies one
                              block below the block of the index. A TIC based in block W - 1 is refused with
                              START_LATE and one based in block W is accepted.
``ring_min``                  The writer enabled on the reset ring size of 0 and on a 64-byte ring, each of
                              which cannot hold an 8-word record and the free word, must be refused with
                              BAD_ARG (for 64 bytes either at ``RING_SIZE`` or at the enable). A 128-byte ring
                              then takes every record or counts it in ``REC_DROPPED``.
``tic_restart_pass``          Under a pulse train that the blanker flags, ``TIC_CTRL`` is cleared, a new grid
                              written and the TIC enabled 0 to 60 core cycles (steps of 4) after ``TIC_COUNT``
                              steps for TIC 0, 16 times. Every TIC record, word 5 included, and every
                              measurement record must match the model.
``tic_behind_tap``            Under the same pulse train, the stream is held with ``IN_INDEX`` and the tap in
                              block W and a TIC enabled with its base 200 to 220 samples behind the tap. Word 5
                              of TIC 0 and of TIC 1 must match the model.
``tic_clear_at_tap``          The stream is held with TIC 1 (sample 6644) passed and its header waiting for the
                              tap. The TIC is restarted on sample 6658, 14 samples are let in and ``TIC_CTRL``
                              is cleared while the restart still waits, with ``TIC_COUNT`` at 0. The new TIC 0
                              must be counted after the clear and get its TIC record and a measurement record
                              from each of three open-loop channels, with ``REC_DROPPED`` 0.
``tic_restart_twice``         The same with TIC 2 (sample 11252) passed. A second restart while the new TIC 0
                              waits gets BUSY, and START_LATE with its base in that TIC's block. A restart then
                              gets BUSY with ``IN_INDEX`` in block 59, where TIC 2 is still in view, and is
                              accepted in block 60.
``tic_clear_jump``            The input FIFO's read side is held until an overrun moves the index past TICs 2
                              to 13 (period 4382) in one step, and ``TIC_CTRL`` is cleared and ``TIC_PERIOD``
                              written before the tap reaches the jump. A restart then gets BUSY. It is the
                              band's first, so only the TICs still to count can refuse it. ``TIC_COUNT`` must
                              rise from 3 to 14 and every TIC get its record on its own sample. Band 1 on the
                              large build.
============================  ==================================================================================

Some error cases cannot be reached at the top level within these rules:

* A C/N0 period lasts at least 50 ms, so within the 20 ms of signal a
  top-level test may cover no record carries a C/N0 or code lock and no LOST
  stop can occur. The top-level tests compare these fields as 0. C/N0, code
  lock and LOST are checked only by the loop processor testbench, and LOST
  stops near a TIC by neither.
* A saturated drop count needs the core to read nothing for 65,535 ADC cycles.
  ``input_drops`` holds the FIFO's read side from the testbench for that
  long, so it runs on the RTL only.
* The testbench always writes with all byte strobes set, so the rule that other
  strobes act as a full write is not exercised at the top level.
* ``o_irq`` is not observed at the top level. The tests read ``IRQ_STATUS``.
* A lane that abandons a block because the writer overtook it cannot be
  provoked at an admitted load. The lane testbench covers it
  (``lane_abandon``).

String time
-----------

Use case 4 is judged in a unit testbench of the meander unit
(``dv/unit/meander_uc4``), because a string lasts 2 s and a top-level test
covers at most 20 ms. A NumPy script (``dv/scripts/gen_strings.py``) writes the
truth of each seed: 50 bit/s random data with the meander and a time mark at
the end of every string, one satellite per C/N0 at a random string position and
carrier phase near 0 or half a cycle. The testbench turns the truth into 1 ms
dumps in one of two ways:

* Sample level (the default). The truth is sampled at 8 MS/s with 2 bits in
  Gaussian noise, and the model's channel and loop classes turn the samples
  into dumps and loop annotations. The channels run open loop on the truth's
  NCO words, so no closed PLL is involved.
* Dump level (``+DUMP_LEVEL``). Each prompt is the truth symbol at the
  carrier phase with a jitter of 0.1 rad rms, in Gaussian noise scaled to the
  C/N0 over 1 ms. It is cheap enough for two satellites per C/N0 and six
  strings, and it drives the phase-lock flag of the loop annotation on and off.

The chapter model (``jsh_mtm_model``, written from the Meander and time mark
chapter alone) judges every forwarded event, annotation, switch, symbol FIFO
entry and register read bit for bit. The truth judges the model: every sync
switch must name the true symbol phase, every accepted mark must lie on a true
string boundary with the true polarity, and every mark within tolerance whose
first symbol follows a sync dump must be accepted. A return to bit sync on the
true phase is counted as false, and the marks it then misses still count. The
testbench's README lists the remaining checks.

The figures are 60 seeds of 10 s of the sample-level source with the reset
settings (``make -C dv/unit/meander_uc4 -j2 sweep``). Bounds are one-sided 95%
Clopper-Pearson limits, and a tracked string is 2 s after sync.

======  ================  =========  =====  =====  =========  ======================  ===================
C/N0    Sync within (ms)  Expected   Found  False  Miss rate  False epochs per        Symbol errors
                                                              tracked string          in string lock
======  ================  =========  =====  =====  =========  ======================  ===================
25      681 to 7,305      238        238    0      <= 0.013   0 of 243, <= 0.013      283 of 29,246
30      253 to 659        274        274    0      <= 0.011   0 of 286, <= 0.011      1 of 37,349
35      201 to 361        285        285    0      <= 0.011   0 of 292, <= 0.011      0 of 38,172
40      201 to 302        283        283    0      <= 0.011   0 of 293, <= 0.011      0 of 38,845
45      201 to 331        277        277    0      <= 0.011   0 of 292, <= 0.011      0 of 38,514
======  ================  =========  =====  =====  =========  ======================  ===================

Over all five C/N0 values that is 1,357 of 1,357 string epochs with no false
one, a miss rate of at most 0.0023 and at most 0.0022 false epochs per tracked
string. Every channel found the true symbol phase. At 25 dB-Hz sync can take
most of a run (7.3 s on one seed), so a slow channel judges only one or two
marks. The unit with the sync check and the phase-lock bit gave the same
result for every channel, so no channel returned to bit sync.

The dump-level figures are seeds 1 to 8 of 12 s with two satellites per C/N0
and 80% output readiness (``make -C dv/unit/meander_uc4 dumps_seeds``).

======  ================  =========  =====  =====  ======================  ===================
C/N0    Sync within (ms)  Expected   Found  False  False epochs per        Symbol errors
                                                   tracked string          in string lock
======  ================  =========  =====  =====  ======================  ===================
25      606 to 3,222      82         82     0      0 of 85                 63 of 11,696
30      294 to 678        91         91     0      0 of 92                 0 of 13,475
35      207 to 351        91         91     0      0 of 93                 0 of 13,396
40      201 to 301        90         90     0      0 of 94                 0 of 13,506
45      201 to 274        91         91     0      0 of 94                 0 of 13,392
======  ================  =========  =====  =====  ======================  ===================

That is 445 of 445 string epochs and no false one in 458 tracked strings
(bounds 0.0068 and 0.0066), and no channel returned to bit sync.

CI runs seeds 1 to 4 of the sweep (``meander_uc4``) and seed 1 of the
dump-level source on the large build and seed 9 on the small one
(``meander_uc4_dumps``, ``meander_uc4_dumps_small``), and ``make test-full``
adds the eight dump-level seeds (``meander_uc4_dumps_seeds``). CI also runs the corner cases of the
README: a data transition on every meander edge, a flipped mark symbol at
tolerance 3 and 0, inverted prompts, a restart in mid-string, misses in lock,
coasted, LOST and calibration dumps, FIFO overflow, epochs near 2^32 with the
wrap after string lock (``meander_uc4_epoch_wrap``) and at the sync dump
(``meander_uc4_wrap_sync``), a 5 ms jump of the symbol timing that the
histogram check must catch (``meander_uc4_phase_jump``), the string limit
(``meander_uc4_string_limit``) and a core reset in traffic.

At the top level 20 ms of signal reaches symbol sync only with a low minimum
count. ``meander_switch`` (minimum 8, margin 1, 5 ms after sync) and
``meander_sync_min`` (minimum 1, 10 ms after sync) show that the switch
reaches the loop processor, that the loop's longer windows and every record
and NCO update after them match the model, and that the FIFO entries read
through AXI-Lite match. ``meander_window`` checks the register window through
AXI-Lite. Only the unit testbenches show the time mark, string epochs and
string lock, polarity, pairing and data bits, misses in lock, FIFO overflow,
coasted, LOST and calibration dumps, restarts, the sync decision at the
reset settings, the return to bit sync and the phase lock of FIFO entries. The model forms string epoch records at the top level, but no
top-level test can reach a mark, so the record's layout is checked only by
``meander_string_record`` on the record former.

Calibration tests
-----------------

The calibration tests loop the DAC outputs of each band back into the band's
ADC inputs through a front-end model (``jsh_cal_loopback``). It checks every
DAC sample against the test signal of the Bias calibration chapter, takes S0
and S1 from the first and last sample of each run, and puts DAC sample k into
ADC sample S0 + ``CAL_LATENCY`` + k. Each slot passes its own fractional-delay
filter, a 17-tap windowed sinc that keeps the band within +-fs/2, with a
delay drawn from 0 to 20 ns. One filter on the sum could not give the slots
separate delays, because the code spectra of neighbouring slots overlap, so
the model splits the DAC sample into its slots by the formulas of the
chapter, which the check above has just confirmed. Complex noise sets the
C/N0 of every slot (80 dB-Hz), and the sum is quantized to the band's width
and encoding with a step scaled to the power of the slots of one batch, as an
AGC would set it. The loopback latency is drawn per seed from 9 to 40 samples.
The loopback also knows the run's last sample KEND, so a generator that stops
by itself is told from one that stops early.

The truth script ``dv/scripts/cal_truth.py`` draws the delays from the seed,
writes the filter taps, and fits c1 and c3 of every slot as software would.
All 14 slots sweep a common delay over the front end's range of 0 to 20 ns
at 1 ns steps, with four noise draws at each delay, through the same
loopback, ADC and noise, and each slot gets the least-squares cubic through
its own mean ratios, rounded to the register units. It then runs the test's own
delays over 16 noise draws with those coefficients and writes the residual
the test should see and its spread. It fits for the batch size and window of
the test (``COUNT`` and ``WINDOW``, 14 and 20 unless given) and for the half
spacing of the whole number of samples nearest 0.025 chip, and writes all
three into the truth file, from which the test takes them. The make target
runs it before the simulator, for example::

  make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=large SEED=1
  make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=small WIDTH=4
  make -C dv/tb -f tests/cal.mk cal TEST=cal_batch40 BUILD=small RATE=40e6 COUNT=7 WINDOW=10

The script takes about a minute of CPU time per band, and most calibration
tests call it with the same arguments. Its files are therefore kept in a
cache folder that the test runner shares among the tests of a run, under a
key made of the script's text, the text of the table generator it imports and
its arguments. A test that finds the files of its key takes them, and a lock
makes it wait while another test writes them. Outside the runner each run
keeps its own cache in its build folder.

The model forms the generator words of the run (carrier offsets and
batches) from the slot table, starts the reserved channels of every batch at
the block before its window with the phases taken back to it, sums and solves
each window of ``CAL_WINDOW`` dumps, and predicts both tables and every dump,
measurement and status record of the calibration channels. The testbench
checks ``CAL_BATCH_BLOCK`` of every batch against the model. It takes from the
design only what the chapter leaves to timing: the stop block of each reserved
channel (which must lie after its window's closing dump and at most one block
past the writer), the moment a later batch starts and the TIC of the commit. The stop
block comes from the channel's stop status record, because the sequencer
restarts the channels for the next batch within a few cycles of their stop,
far inside one poll of the testbench. A later batch is seen in the batch field
of ``CAL_STATUS``. The
model applies the commit before it runs any channel past that TIC's sample.
Dumps of tracking channels whose epoch overlaps [S0, S1 + ``CAL_LATENCY`` +
1) are coasted in the model and compared with their flag.

========================  ==================================================================================
Test                      Stimulus and checks
========================  ==================================================================================
``cal_exact``             One run on every band of the build at 20 MS/s and 2 bits. Every DAC sample, S0,
                          S1 and the interval end, every record of the calibration channels and both
                          tables (staged and committed) against the model. The residuals are printed.
``cal_run``               The same run with the residuals judged: code bias within 1 ns of the truth and
                          carrier bias within 0.01 cycle on every slot (Bias calibration, Budget).
``cal_width1``,           ``cal_run`` at 1, 3 and 4 bits on both builds, the curves fitted for that
``cal_width3``,           width.
``cal_width4``
``cal_regs``              The per-slot curve registers of every band: reset values, two rounds of
                          distinct values (both ends of the signed range included) read back, SLVERR with
                          read data 0 at the removed per-band offsets 0x044 and 0x048, at the holes of the
                          curve block and past the last band, every curve of a running band refused
                          WRITE_LOCKED and kept while the other band's stay writable, and open again after
                          a host abort.
``cal_unaligned``         Reads and writes at unaligned addresses of ``CAL_CURVE_C1[5]``,
                          ``CAL_CURVE_C3[9]`` and ``CAL_LATENCY`` reach the aligned registers only.
``cal_tracking``          Ten tracking channels (five closed loop) on both bands of the large build next
                          to a run on each band. Every record bit-exact with the model, the channels still
                          active after the run, and at least 15 coasted dumps per channel with one that
                          ends after the interval.
``cal_commit_busy``       A host commit pending when the run commits. The run retries until the bank takes
                          it and commits two TICs after the host's, and the records and tables are bit-exact.
``cal_second_run``        A run that commits, with its tables checked, then a second start while the ADC
                          strobe is paused, so that the generator cannot be enabled, and a host abort.
                          The second run shows phase 1 with no slot solved and ends with outcome HOST,
                          and S0, S1, the interval end, ``CAL_COMMIT_TIC`` and the tables keep the first
                          run's values.
``cal_second_commit``     A start aborted in the same way before its enable, then a run that commits
                          bit-exact tables.
``cal_batch40``           The small build at 40 MS/s with ``CAL_COUNT`` = 7 and ``CAL_WINDOW`` = 10, two
                          batches, the block of each against the model, records and tables bit-exact,
                          residuals judged.
``cal_abort_channel``     A host stop of one reserved channel in mid-run: outcome CHANNEL,
                          ``IRQ_CAL_ABORT``, host tables unchanged (staged and committed), no commit
                          pending, the other reserved channels stopped with reason 6, S1 seen, and the
                          generator silent afterwards.
``cal_abort_band``        The same host stop on band 0 while band 1 runs on (large build), with the model
                          running the calibration channels of both bands. The aborted channels' records
                          match up to the stop blocks of reason 6 (which must lie past the index the model
                          had reached and at most one block past the writer), and band 1 commits
                          bit-exact tables.
``cal_abort_timeout``     ``CAL_TIMEOUT`` of 5 ms: outcome TIMEOUT with the same checks.
                          On the large build, this and the other abort tests and ``cal_refused``
                          run band 1 beside band 0, which must end done or on a host abort with its
                          own S0, S1 and interval end.
``cal_commit_late``       The band's TIC turned off after 10 ms, so every commit is refused COMMIT_LATE until
                          a 21 ms timeout: outcome TIMEOUT with the same checks.
``cal_abort_adc_reset``   An ADC reset in mid-run: DAC at 0 during the reset, a sample offered in the first
                          cycle after it is not taken, outcome ADC_RESET with S1 not seen, tables unchanged.
``cal_abort_overrun``     The ADC clock runs faster than the core clock as the run starts: outcome
                          INPUT_LOST, tables unchanged, the generator silent afterwards.
``cal_refused``           Starts refused with BAD_ARG (count 0, windows of 15, 170 and, for 14 slots, 10
                          epochs, channels past the build, op 3, band 1 on the small build), CONFIG_REJECTED, BUSY (a reserved channel active) and COMMIT_LATE
                          (TIC off), each with ``REFUSAL``, ``IRQ_CMD_REFUSED`` and the generator off. During
                          a run the band's registers are write-locked and a second start is refused. A host
                          abort then ends the run with outcome HOST, and an abort without a run is accepted.
``cal_core_reset``        A core reset in mid-run: the DAC keeps moving until the generator stops within
                          four ADC edges, a read of ``CAL_STATUS`` offered in the first cycle after the reset
                          returns 0, every calibration register reads its reset value (``CAL_WINDOW``
                          included), and a new run starts.
``cal_reset_start``       An ADC reset in mid-run, then a core reset of three cycles while the ADC reset
                          holds. A ``CAL_CMD`` start in the first cycle after the core reset is refused with
                          BUSY, and once the ADC reset ends a start is taken and the generator runs.
``cal_late_marker``       A host abort while the input FIFO is held and the ADC strobe paused, so that the
                          run's last marker waits in the FIFO behind three of its samples and arrives after
                          the run has ended: outcome HOST, S1 not seen, and after the release the late
                          marker changes neither ``CAL_S1`` nor the S1 bit, and no sample is dropped.
``cal_late_marker_next``  The same abort on channels 0 to 6, and the next run, on channels 7 to 13, is
                          started before the FIFO is released. It must take its own first sample as S0:
                          ``CAL_S0``, ``CAL_S1``, the interval end and its first batch block against the
                          loopback.
``cal_coast_next``        A run that times out 0.3 ms after its batch starts. Once it reads idle, a
                          tracking channel starts at a block inside its interval and the next run is
                          started. The channel's first dump lies inside the old interval and must be
                          coasted, the new run's S0 must lie 8,192 samples or more past the old end,
                          and the records are bit-exact.
========================  ==================================================================================

``make -C dv/tb -f tests/cal.mk cal_model`` runs the model alone on the
loopback's samples and compares each slot's residual with the truth script's
expected one within five times the pooled spread, which checks the model's
fixed-point solve against the script's floating point.

The generator and the sequencer also have unit tests in the test list
(``cal_gen``, ``cal_seq``, ``cal_seq_small``, ``cal_top_small`` and
``cal_top_large``), which the Bias calibration chapter describes. On the
carrier-offset signal ``cal_gen`` compared 42,034 and 41,626 DAC samples of
seven runs each (seeds 1 and 2) with no difference, two of the runs ending by
themselves at KEND, and ``cal_seq`` and ``cal_seq_small`` pass on both seeds
with every start block, phase, Doppler and configuration word checked and the
late-marker guard holding the generator off until the guard sample.
``make -j4 -f dv/scripts/cal_truth.mk cal_truth_table`` prints the truth
table of the chapter, the release 1.0 signal beside the new one, and
``cal_truth_variants`` the 2-bit variants of the curve fit, spacing, batches
and delay filters.

Acquisition
-----------

The acquisition part of the reference model is written from the Acquisition
chapter alone. ``jsh_acq_fft`` runs the in-place FFT and inverse FFT
algorithms of the chapter with their rounding, ``jsh_acq_corr`` forms the code
spectrum, the products, both inverse transforms, the cell powers, the
accumulation, CFAR, the local maxima, the row top four, the merge and the
result record, ``jsh_acq_front_model`` builds the snapshot image and does the
mixing, resampling and half-bin rotation, and ``jsh_acq_model`` runs a whole
search. A second implementation of the same arithmetic in NumPy
(``dv/scripts/acq_fixed.py`` and ``acq_front.py``) runs the many trials of the
detection statistics, and the two are compared word for word.

=======================  ==========================================================================
Test                     What it checks
=======================  ==========================================================================
``acq_fft_model``        ``jsh_fft`` against ``jsh_acq_fft`` in six builds (forward and inverse at
                         ``SCALE`` 3FF, 3F0, 0FF and 000, each with inputs at the edge of the
                         overflow contract), frames back to back and with gaps, a reset in the
                         middle of a frame and a frame in the first cycle after it. Every output,
                         ``o_index``, ``o_last`` and the latency of 1,050 cycles are checked, and
                         every output is also within the error bound of the chapter of an exact
                         DFT in double precision, which checks both orders
``acq_model_numpy``      The model against the NumPy twin on eight slot searches (39 dB-Hz, noise
                         alone, 60 dB-Hz, 50 and 41 dB-Hz in one slot), every record word
``acq_front_numpy``      The front model against the NumPy front at 8, 16.368 and 40 MS/s, every
                         baseband and rotated sample, and the search of that snapshot finds its
                         satellite
``acq_corr_rtl``         ``jsh_fft_corr`` through its ports on the same eight trials as one search,
                         with a behavioural front that serves the blocks as the chapter times
                         them and a memory with random backpressure. Every record word equals the
                         model, and the model equals NumPy
``acq_corr_rtl_error``   An error response on the third record: ``o_error``, no later record,
                         every slot taken is released
``acq_corr_rtl_stats``   The first 28 trials at 39 dB-Hz and 28 noise-only trials of ``detect``,
                         in four searches of 14 slots, every record word equal on design, model
                         and NumPy
``acq_corr_rtl_chain``   The same for the first 14 trials at 39 dB-Hz and 14 noise-only trials of
                         ``detect_chain``
``fft_corr_near``        The merge at its limits on ``jsh_fft_corr``. Signals in rows 0 and 2 with
                         peaks exactly 4 cells apart, on either side and across the wrap, leave
                         one entry, and peaks 5 cells apart leave two
``acq_detect_short``     ``detect`` with 60 trials per point, judged by the 95% intervals, and
                         ``acq_detect_centre_short`` the same of ``detect_centre``
``acq_tone``             A CW tone 10 dB below, at and 5 dB above the baseband noise, on a bin and
                         0.1, 0.25 and 0.5 bin off: the loss of a 45 dB-Hz satellite at most 1 dB,
                         a 39.5 dB-Hz satellite found, and no entry at a wrong cell (Acquisition,
                         Narrowband interference)
=======================  ==========================================================================

Detection statistics
~~~~~~~~~~~~~~~~~~~~

Each trial is one slot search of 10 blocks and 21 rows (+/-5 kHz in 500 Hz
rows), 43,008 cells. A signal trial places one satellite at a code phase,
Doppler (+/-5 kHz), carrier phase and position in its 10 ms symbol, with data
and meander. ``detect`` draws the code phase and Doppler uniformly, and
``detect_centre`` puts the code phase on a cell and the Doppler on a row. A
satellite is detected when a reported entry lies within two cells and 500 Hz
of its truth.

The baseband of both is made the way the chip makes it. Complex Gaussian
noise and the satellite are drawn at 20 MS/s as an ideal mixer would deliver
them, then scaled and rounded to mixed samples so that the baseband noise
comes out at 32 LSB rms per part. The samples go through the front's taps,
``ACQ_SHIFT`` = 14 and the clamp, and the rotated blocks through the front's
rotation (Acquisition, Resampling and Block reads). ``detect_chain`` starts
one step earlier, with 2-bit samples at 20 MS/s through the front's mixing as
well. ``detect_lowpass`` and ``detect_centre_lowpass`` low pass filter the
baseband at 480 kHz instead, decimate it from 16 times the rate and quantize
it to 8 bits, as the trials did before, and are kept for comparison only.

The theory curves are the noncentral chi-square with 20 degrees of freedom at
the same threshold, once for a signal in the centre of a cell and row (the
curve of a cell, or ideal curve) and once averaged over uniform placement
between cells and rows (``dv/scripts/acq_theory.py``). The placed curve takes
the loss of a signal off its cell from the correlation of the trials' own
band-limited baseband with the correlator's code frame, and off its row from
the 1 ms block. ``detect_centre`` is judged against the curve of a cell and
``detect`` against the placed curve, each within 1 dB at Pd 0.9. The Pd 0.9
point is read by linear interpolation between whole dB-Hz points.

The threshold is set for 1e-4 false alarms per slot search (``cfar_alpha`` =
1,042, 4.07 times the row mean), so that the requirement of 1e-3 is met with
margin. The slot rate is counted directly over whole noise-only searches. The
per-cell rate of the same searches is counted at twelve levels up to the
threshold and compared with the chi-square tail, and times 43,008 it gives the
union bound on the slot rate.

The long runs judge their estimates. The short forms of the test list
(``acq_detect_short`` and ``acq_detect_centre_short``, seed 2, 60 trials a
point and 60 noise-only searches) judge the same three figures by their 95%
intervals, so that chance alone rarely fails a design that meets them. A
short run fails when the upper end of the Clopper-Pearson interval of Pd at
39 dB-Hz is below 0.9, when the lower end of the interval of the false-alarm
rate is above 1e-3, or when the Pd 0.9 point is more than 1 dB from its curve
even on the curve through the upper ends of the intervals of every point (or,
the other way, through the lower ends). Each run prints its estimate beside the interval. At 60 trials a point
the interval of the Pd 0.9 point spans about +/-0.5 dB, which is why the
estimate alone failed ``acq_detect_centre_short`` on a design that the long
runs put near the limit. The limit stays at the requirement's 1 dB, so a short
run lets a design pass that is a little past it, and fails one whose estimate
lies about 1.5 dB or more from its curve.

The runs below were made on the front's arithmetic with the Kaiser kernel,
each with ``DETECT_CN0='36 37 38 39' DETECT_TRIALS=200 NOISE_TRIALS=100``:
``make -C dv/unit/fft_detect detect_centre`` with ``CENTRE_SEED`` 3 and 5 and
``make -C dv/unit/fft_detect detect`` with ``DETECT_SEED`` 1 and 5. The
margin of 0.2 dB that the kernel was chosen for, +0.8 dB on both seeds, was
reached by one seed of each placement, and ``detect_centre`` on seed 5
printed FAIL at +1.10 dB. Both seeds of a
placement taken together give 400 trials a point, counted from the same
runs.

=============================================  =============================  ===========================================
Figure                                         Result                         Measured by
=============================================  =============================  ===========================================
On a cell and row: Pd at 36, 37, 38 and        0.610, 0.890, 0.990, 1.000     ``detect_centre``, seed 3
39 dB-Hz                                       (seed 3), 0.590, 0.840,        and seed 5
                                               0.980, 1.000 (seed 5)
On a cell and row: Pd 0.9 point against the    37.10 dB-Hz, +0.77 dB (seed    the same
curve of a cell (36.33 dB-Hz)                  3), 37.43 dB-Hz, +1.10 dB
                                               (seed 5), +0.97 dB on both
Uniform: Pd at 36, 37, 38 and 39 dB-Hz         0.465, 0.780, 0.980, 1.000     ``detect``, seed 1 and seed 5
                                               (seed 1), 0.550, 0.810,
                                               0.975, 0.995 (seed 5)
Uniform: Pd 0.9 point against the placed       37.60 dB-Hz, +0.83 dB (seed    the same
curve through the front (36.77 dB-Hz)          1), 37.55 dB-Hz, +0.78 dB
                                               (seed 5), +0.81 dB on both,
                                               +1.25 dB on both from the
                                               curve of a cell
False alarms per slot search                   0 in 300 noise-only searches   the four runs (seed 5 shares its noise-only
                                               (threshold for 1e-4)           searches between the two placements)
Uniform, 2-bit samples through the whole       Pd 0.975 at 39 dB-Hz, Pd 0.9   ``make -C dv/unit/fft_detect detect_chain``
front                                          at 37.97 dB-Hz, +1.20 dB from  (seed 1, 200 trials a point, prints FAIL)
                                               the placed curve, 0 false
                                               alarms in 200 searches
On a cell, ideal lowpass at 480 kHz, for       0.610, 0.870, 0.970, 1.000,    ``make -C dv/unit/fft_detect detect_centre_lowpass``
comparison                                     Pd 0.9 at 37.30 dB-Hz, +0.97   as above, seed 3
                                               dB
Uniform, ideal lowpass at 480 kHz, for         0.465, 0.810, 0.970, 1.000,    ``make -C dv/unit/fft_detect detect_lowpass``
comparison                                     Pd 0.9 at 37.56 dB-Hz, +0.79   as above, seed 1
                                               dB from its placed curve
Short run, uniform (60 trials a point)         +0.61 dB, interval [+0.11,     ``acq_detect_short`` (passes)
                                               +1.17] dB
Short run, on a cell (60 trials a point)       +1.12 dB, interval [+0.62,     ``acq_detect_centre_short`` (passes)
                                               +1.62] dB
=============================================  =============================  ===========================================

The two seeds on a cell lie 0.33 dB apart, which shows how far a reading at
200 trials a point can move from seed to seed. The comparison run with the
ideal lowpass read +0.97 dB on seed 3, where the front read +0.77 dB, and
+0.79 dB on seed 1 with uniform placement, where the front read +0.83 dB.
Each pair places the same satellites in different noise, so the differences
lie within that spread, and the loss breakdown below compares the two bands
more closely. The per-cell tail of the noise-only searches of ``detect`` on
seed 1 lies within 5% of the chi-square tail down to 3e-4 per cell and below
it further out (22% below at 1.1e-5, from 48 cells). The 300 searches cannot
show 1e-3 per slot search by themselves, and the union bound of the tail
gives it.

The loss of a satellite on a cell and row adds up as below (``make -C
dv/unit/fft_detect losses``, 60 trials). The first two parts are calculated
over one code period in floating point, from the weight that every input
sample at 20 MS/s gets in the correlation. The other two are measured on the
fixed-point arithmetic as the mean cell power over the noise, in one row at
45 dB-Hz over 10 blocks, with every variant on the same noise (about 0.05 dB
of spread).

==================================  =======  ===============================================
Part                                Loss     Cause
==================================  =======  ===============================================
Baseband through the front          0.46 dB  Code power outside the band and noise folded
                                             through the kernel's transition, with a
                                             matched local code. The Hann kernel lost
                                             0.51 dB and an ideal lowpass at 480 kHz loses
                                             0.45 dB the same way
Code frame of the correlator        0.00 dB  Made from the same taps. A code frame of whole
                                             chips would lose 0.35 dB more
Bin excision                        0.05 dB  Noise bins above the threshold (one in 3,000)
                                             and those loud in two blocks in a row
Data and meander                    0.41 dB  One symbol boundary inside the 10 blocks
All, fixed point                    0.92 dB
==================================  =======  ===============================================

The curve of a cell moved by 0.92 dB reaches Pd 0.9 at 37.24 dB-Hz, +0.91 dB,
but the linear interpolation between whole dB-Hz points that ``acq_detect.py``
uses reads that curve 0.13 dB late, at 37.37 dB-Hz. The reading that
``detect_centre`` can be expected to give is therefore +1.04 dB, just past
the requirement, while the arithmetic itself stays within it. In these trials
the symbol boundary is always the meander flip in the middle of a data bit,
because every trial starts in the first symbol of its bit. A flip at a
uniform place in one block of ten costs 0.30 dB by calculation.

The placed curve of ``acq_theory.py`` takes the correlation of the band-limited
baseband through the front with the code frame, which loses 0.29 dB a quarter
sample (half a cell) from its peak, where the sharp correlation triangle loses
1.16 dB. It reaches Pd 0.9 at 36.77 dB-Hz, 0.44 dB from the curve of a cell,
and the verdicts of ``detect`` and ``acq_detect_short`` use it.

The many trials run on the NumPy twin only. On this arithmetic the design
agreed with the model and the twin on every record word of the 56 trials of
``acq_corr_rtl_stats``, the 28 of ``acq_corr_rtl_chain`` and the eight of
``acq_corr_rtl``, and the model with the twin on those of ``acq_model_numpy``
and on the front's baseband of ``acq_front_numpy`` (``dv/run_tests``, all
passed).

Top-level acquisition tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of the top-level testbench guide (``acq_*``) compare every capture
beat and every result word with the model and check every satellite against
its truth. With the present resampler taps and code frame all 21 tests whose
names start with ``top_acq`` passed on seed 1 (``dv/run_tests``), and so did
the unit tests of the front (``acq_front_*``) and of the correlator
(``fft_corr_*`` and the ``acq_*`` tests of its testbench). Before the 13-bit
limit eight of them also passed on seed 2 or 3 by hand, and ``acq_slots`` passed in the Verilator
build of the testbench (``make -C dv/tb verilate``), which were not repeated.
``acq_strong`` found the 60 dB-Hz satellite and the 39 dB-Hz one in the next
slot in their cells, and ``acq_rate_mismatch`` saw every wrong rate word
refused with RATE_MISMATCH. Every
satellite of a searched slot above the test's C/N0 floor was found in its
cell, the two satellites sharing a slot included, and the 48 channels of
``acq_tracking`` kept every record bit-exact through the capture and the
search.

Four more tests take the corners that the covergroups asked for, on the small
build. ``acq_host_abort`` aborts a running capture from the host and checks
cause 5, the count that stops moving and the whole bursts in memory, with
NOT_ACTIVE in ``REFUSAL`` for an abort before and after. ``acq_decerr``
answers DECERR first on the capture bursts (cause 4) and then on the result
bursts (search cause 1). In ``acq_gap`` a short overrun steps the generation
just before a capture command, and a second one within the same break drops
samples while the capture runs (cause 2). ``acq_three`` puts three 46 dB-Hz
satellites into one slot, reads ``ACQ_STATUS`` while the search runs and
``IRQ_STATUS`` after it, and requires all three entries in the slot's record.

=======================================================  ===============  ==========================================
Figure                                                   Result           Measured by
=======================================================  ===============  ==========================================
Use case 2 search, 14 slots, +/-5 kHz in 500 Hz rows,    3,098,557        ``make -C dv/tb run TEST=acq_throughput BUILD=small``
10 ms snapshot, search command to the done interrupt,    cycles, 9.30 ms
reads 200 cycles late with a beat in 90% of cycles
Correlator alone, 14 slots of 21 rows of 10 blocks,      3,013,869        ``make -C dv/unit/fft_detect rtl_stats``
start to ``o_done``, with a front that never waits       cycles, 9.05 ms
=======================================================  ===============  ==========================================

The ADC reset tests offer samples all through the reset and one in the first
ADC cycle after it. The sample index afterwards must lie at most 16 samples
below the count of samples driven before the reset, and never above it, and
the snapshot taken afterwards is bit-exact.

CW notch
--------

The notch model (``dv/model/jsh_notch_model.svh``) is written from the CW notch
chapter alone. It checks itself against the NumPy fixed-point model of
``dv/scripts/notch_truth.py`` on two exported vector files of 4,000 samples
each, with commits, breaks, a calibration interval, detector rises and
saturation (``notch_model``). In the top-level model the band's ring samples
are the notched stream. The cascade runs only when a channel or a snapshot
check reads a sample, so every commit and calibration interval that covers a
sample is known by then. The model judges each ``NOTCH_COMMIT`` write from
what it knows of ``IN_INDEX`` and checks the design's answer, and a test that
commits too close to the index to judge fails.

The unit testbench (``dv/unit/notch``) drives ``jsh_sample_in`` with
synthesized noise and tones and compares every tapped sample and its notch
flag with the model. With the ADC paused it compares ``NOTCH_W``,
``NOTCH_PIN``, ``NOTCH_POUT``, ``NOTCH_STATUS``, ``NOTCH_SATURATED``, the
staging registers and the interrupt pulses.

=====================  ==========================================================================
Test                   Stimulus and checks
=====================  ==========================================================================
``notch_passthrough``  Both sections off at 4 and 2 bits, and both in use inside a calibration
                       interval: the band's stream unchanged
``notch_fixed``        Two tones, two fixed sections, a new gain and pole at a second commit,
                       then the tone pairs (below)
``notch_adapt``        Two tones, adaptive sections at 4 bits (M 3) and 2 bits (M 0, K 4 and 6),
                       then the tone pairs
``notch_automatic``    A tone switched on, off and on again: detector rises and falls, the
                       interrupt, the output equal to the input while clear; no tone at 2 bits;
                       then the tone pairs with both detectors set
``notch_double_rise``  Two tones of 15 dB, both sections adaptive with T 192, so both detectors
                       rise on one sample, in two rounds: one interrupt pulse per such sample
``notch_convergence``  Starts at -0.45 to 0.3 of the sample rate from a 12 dB tone, K 4 and 5
``notch_saturation``   G 4,095 and 64 on a 4-bit band with a tone
``notch_commit``       Two commits in mid-stream, a late commit (COMMIT_LATE), a commit while one
                       is pending (BUSY), staging writes while pending, K and L below their minimum
``notch_bypass``       An interval whose end is set late, a commit inside an interval, and an
                       interval ended by an ADC reset
``notch_break``        Overruns of 60 and 200 samples and an ADC reset while both sections adapt
``notch_core_reset``   A core reset in mid-traffic, with a read in the first cycle after it
``notch_figures``      Suppression and convergence on the RTL (below)
=====================  ==========================================================================

The tone pairs catch a table or quadrant fault that tones in the first and
third quadrants of w miss. Each pair puts a section on each of two tones, of 15
and 10 dB at 4 bits with G 320, first in the second and fourth quadrants
(0.3712 and -0.1187 cycles per sample) and then within half a table step of
each quadrant boundary (0.2504, -0.0004, 0.4996 and -0.2496). An adapting
section starts 0.01 from its tone, which puts the starts at the boundaries on
the other side of them. Besides the bit-exact stream, each tone's line must
drop by at least 20 dB from the input to the tap, and ``NOTCH_W`` read from the
design must end within 50 kHz of the tone (at 20 MS/s). On seed 1 the lines
dropped by 43.0 to 69.2 dB with fixed sections and by 27.6 to 54.3 dB with
adapting ones, and the least over seeds 1 to 5 was 26.3 dB
(``make -C dv/unit/notch fixed``, ``adapt`` and ``automatic``).

The interrupt pulses must equal the samples on which the model has a rising
detector, as the chapter asks, in every case. A sample on which both detectors
rise gives one pulse. ``notch_double_rise`` has two such samples on seed 1,
and ``notch_fixed`` and ``notch_adapt`` one each.

Every case passes on seed 1 with bit-exact streams. Before
the tone pairs and the exact interrupt count, all cases but ``convergence`` and
``figures`` also passed in the Verilator build of the testbench, and on those
nine runs Verilator counted 154 of 154 lines and 58 of 60 branches of
``jsh_notch`` and 144 of 145 lines and 50 of 52 branches of
``jsh_notch_cascade``, taken by hand with the reader and exclusions of the
coverage script. Of the cases with tone pairs, ``fixed``, ``adapt`` and
``automatic`` pass in the Verilator build (``python3 dv/coverage/coverage.py
notch_fixed notch_adapt notch_automatic``) and leave no line of ``jsh_notch``
unhit. ``make coverage`` runs eight notch cases in the Verilator build
(``fixed``, ``adapt``, ``automatic``, ``saturation``, ``commit``, ``bypass``,
``break`` and ``core_reset``), and ``passthrough``, ``double_rise``,
``convergence`` and ``figures`` run only in the simulator.

The top-level tests (``jsh_notch_tests.svh``) put CW tones into band 0 and
track six satellites through its cascade, with every record and dump against
the model. Each checks the cascade's registers against the model at the end
and that measurement records with and without the notch flag arrived.

==========================  =====================================================================
Test                        Stimulus and checks
==========================  =====================================================================
``notch_adaptive_4bit``     One tone 15 dB over the noise, adaptive section, 4 bits, G 320
``notch_automatic_4bit``    Two tones, automatic sections
``notch_adaptive_2bit``     Two tones, adaptive sections, 2 bits, G 640
``notch_automatic_2bit``    One tone, automatic section
``notch_slot_centre``       A tone on the centre of a tracked satellite's slot
``notch_commit``            Settings changed in mid-traffic, a late commit and a commit while one
                            is pending, both refused with their codes in ``REFUSAL``
``notch_adc_reset``         An ADC reset in mid-run with a read of ``NOTCH_W`` in the first core
                            cycle after it; channels stop with INPUT_LOST and restart
``notch_core_reset``        The core reset test with the notch adapting, then the notch registers
                            at their reset values
``notch_cal``               A calibration run while the section adapts: the interval is bypassed,
                            the tables match the model, and the cascade notches afterwards
``notch_corners``           Two tones under automatic sections until both detect, then the tones
                            stop and both let go. A commit naming the first sample after an ADC
                            reset puts section 0 in fixed mode at that sample. No channel runs
``notch_cal_commit``        ``notch_cal`` with a second commit that lands inside the calibration
                            interval
``notch_acq``               The tone of ``tone_clipped`` (13 dB over the baseband noise of a
                            45 dB-Hz satellite's slot) with the section adapting before the
                            capture: every satellite in its cell and no entry away from one
==========================  =====================================================================

``notch_cal_adc_reset`` aborts a calibration run by an ADC reset while the
section adapts. The abort tests leave the run out of the model, so the test
hands the model the interval from ``CAL_S0`` and ``CAL_END``, and the cascade's
registers must then match it after the run.

All eleven pass on the small build and the first nine on the large one
(``dv/run_tests top_notch_``, seed 1), with every record and dump bit-exact. In
``notch_acq`` every satellite was found in its cell with no entry away from a
satellite, and the section sat 1.5 kHz from the tone at the capture. The same
search without the notch was not run at the top level.

The figures below are those of the chapter's Figures section, at 20 MS/s with
one section in use.

=====================================  ================================  =======================================
Figure                                 Result                            Measured by
=====================================  ================================  =======================================
Tone suppression, 4 bits               48.3 to 62.6 dB (10 to 20 dB)     ``make -C dv/unit/notch figures_truth``
Tone suppression, 2 bits               47.2 to 64.7 dB                   ``make -C dv/unit/notch figures_truth``
Convergence, start within 2.5 MHz      0.45 ms at most                   ``make -C dv/unit/notch figures_truth``
Convergence, any start, K 4, 10 dB     13.7 ms at most                   ``make -C dv/unit/notch figures_truth``
C/N0 loss, K 5, 4 bits, G 320          2.44 / 0.84 / 0.17 / 0.16 dB      ``make -C dv/unit/notch figures_truth``
C/N0 loss, K 5, 2 bits, G 640          2.31 / 1.01 / 0.27 / 0.19 dB      ``make -C dv/unit/notch figures_truth``
Convergence on the RTL, 12 dB tone     0.17 ms from 2.5 MHz (K 5),       ``make -C dv/unit/notch convergence``
                                       1.94 ms from 9 MHz (K 4)
Suppression at the requantized tap     49.6 / 49.3 dB at 4 bits, 42.0 /  ``make -C dv/unit/notch figures``
on the RTL, 10 / 20 dB tones           30.3 dB at 2 bits
=====================================  ================================  =======================================

The C/N0 losses are at 0, 250, 562.5 and 1,125 kHz from the carrier, against
theory values of 2.42, 0.78, 0.09 and 0.03 dB. At the section output y they
are within 0.05 dB of theory at both widths, so the rest is the
requantization. The same script shows the gains that the chapter warns
against: G 256 loses 0.51 dB at 4 bits where theory says 2.42 dB, and G 512
loses 28.1 dB at 2 bits. With a tone 20 dB over the noise, three of eight far
starts hold on a clipping product of the tone (Known issues). The tap shows
the suppression only after the requantization, which at 2 bits and a 20 dB
tone leaves 30.3 dB, so ``notch_figures`` reports it without judging it. It
judges the convergence against 2 ms, and ``notch_convergence`` judges its
starts against 2 ms within 2.5 MHz and 20 ms beyond.

The notch mutants (M48 to M51) are all killed (``python3 dv/mutants/mutants.py
run M48 M49 M50 M51``), and so is M46 of the loop processor, which leaves the state
RAM's read enable off for register reads, by the register test of
``loop_large``. M48, a reset value of the cascade, was killed by an
assertion of ``jsh_notch`` while the testbench's own comparisons of
``notch_commit`` passed. M51 was not drawn but written for the tone pairs. It
takes the sign of cos in the coefficient from w[31] alone, which is wrong in
the second and fourth quadrants. ``notch_fixed``, ``notch_adapt`` and
``notch_automatic`` passed with it before the tone pairs, and each fails with
it now, on the stream, on the drop of the lines (2.3 dB or less for every tone
but those next to a quarter or three quarters) and, when adapting, on
``NOTCH_W``. The notch therefore has four rows against its share of three,
since drawn rows leave the table only when they no longer build or lose their
line.

Pulse blanker
-------------

The blanker model (``dv/model/jsh_blanker_model.svh``) follows the Order of
the steps of the Pulse blanker chapter one step at a time, with its own
32-entry delay line, segments, release, counters and pending commits. In the
band model it runs ahead of the notch cascade, and a sample leaves it only
when 32 later samples have entered, so a channel of the model never takes the
last 32 samples of a band, just as a lane of the design cannot. The lanes of
the model zero the wipe-off of a flagged sample and count the half-epochs,
the loop model coasts for blanking and carries the ``blanked`` annotation,
and the dump, measurement and TIC records and the snapshot image follow the
interface chapter. The model self-test (``tb_model_selftest``) checks the
blanker against values worked out by hand: a leading edge with P = 2^L - 1
(the detector rises on the fourth pulse sample, one sample after a window sum
equal to the threshold), two runs that merge into one of 24 samples, a
release after X = 20 and after X = 10 inside a pulse (with the mean held up
to the release and moved on the next sample), and a break inside a run and
inside a post-blank.

The unit testbench (``dv/unit/blanker``) drives ``jsh_sample_in`` with noise,
tones and trains of pulses. It marks every ADC sample, so the marker output
names each sample and its index at the format stage, and the model takes its
input from there, with the drops of an overrun and the break after an ADC
reset. Every tapped sample (codes, index, blank flag and notch flag) is
compared with the model, lane 0 reads words of complete blocks and compares
their codes and ``o_rd_flags`` with the taps. The blanked counts of the TIC
records are taken by the measurement unit from the tap flags, so they are
checked in the measurement testbench and at the top level. With the ADC paused the testbench compares
``BLANK_CTRL``, ``BLANK_POST``, ``BLANK_MAXLEN``, ``BLANK_MEAN``,
``BLANK_LEVEL``, ``BLANK_COUNT``, ``BLANK_PULSES``, ``BLANK_STATUS``, the AGC
bins, ``NOTCH_STATUS`` and the count of ``o_blank_irq`` pulses. The chapter
leaves ``BLANK_LEVEL`` open before the first commit after a core reset, so it
is compared only after one. Every pulse sample that belongs to a pulse of at
least 32 samples within one segment must carry a would-be flag in the model,
which checks the leading edges. ``jsh_blanker_coverage`` holds the
covergroups of blanker states, refusals and meetings, sampled from the model
at the end of each case and of every top-level test.

==========================  =====================================================================
Test                        Stimulus and checks
==========================  =====================================================================
``blanker_edges``           30 dB pulses of 40 samples for L 2 to 5 with P = 2^L - 1, then P 31
                            and Q 300
``blanker_merge``           Pulse bursts that P and Q join into one run, released at X 300 with
                            ``BLANK_STATUS`` read while released, the same below X, a second
                            release at X 100
``blanker_level_step``      A 6 dB step of the noise and later a tone 6 dB over the noise: one
                            release each, recovery, and pulses flagged afterwards
``blanker_breaks``          Three overruns and three ADC resets inside runs of 400-sample pulses
``blanker_resets``          An ADC reset and a core reset in traffic, each with a read in the
                            first cycle after it, and the mean loaded by the first commit only
``blanker_commits``         Eight commits of random settings in traffic, BUSY, a late commit, a
                            commit on the first sample after an ADC reset and one inside the
                            calibration interval
``blanker_one_bit``         ``IN_CTRL`` of 1 bit after a staged enable, a commit of an enable at
                            1 bit, the width refused with an enable pending and in force,
                            COMMIT_LATE and BUSY ahead of CONFIG_REJECTED
``blanker_regs``            Reset values, field clamps and read-only writes
``blanker_notch_pulses``    An adaptive notch section on an 8 dB tone, first alone, then with a
                            train of 30 dB pulses of 80 samples (about 4% of the time) blanked
``blanker_bypass``          Calibration intervals that start and end inside pulses, and one
                            across a release
``blanker_noise_*``         Noise alone at 2, 3 and 4 bits, 16 million samples each, reset
                            settings with the enable set: blanked share at most 1e-4 (Blanker
                            figures, below)
``loop_model_blank``        The loop model check with blank counts in the dumps (none, a few,
                            exactly half, just over half, a whole first or second half, a whole
                            epoch with zero accumulators), every update and annotation against
                            the model
``loop_blank_burst``        A closed loop in PLL at 40 and 35 dB-Hz through two wholly flagged
                            epochs, eight half-flagged epochs and 10% and 60% pulse trains, with
                            the coasting rule, the locks and the phase error after each burst
                            checked (seeds 1 to 3). ``loop_blank_burst_sweep`` runs seeds 4 to
                            19 with a 1 s train at 10%
==========================  =====================================================================

The blanker cases pass on the merged RTL on seeds 1 to 5 (``bypass`` on
seeds 1 to 3), and ``edges``,
``breaks``, ``commits``, ``merge``, ``one_bit`` and ``resets`` also on the
small build (seed 1). ``loop_model_blank`` and ``_small``, the loop processor
against the model with blank counts in its dumps, are ``ci`` entries of the
test list. The notch section keeps the tone out as well with the train
blanked as without it:

=========================================  ===========================  =======================================
Figure                                     Result                       Measured by
=========================================  ===========================  =======================================
Tone suppression at the tap, 8 dB tone,    53.9 dB alone, 53.9 dB with  ``make -C dv/unit/blanker notch_pulses``
4 bits, G 320, unflagged samples only      the pulse train blanked
=========================================  ===========================  =======================================

Top-level blanker tests
~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests run the blanker in the whole design, with pulse trains
from the scenario generator (``--pulses``) or added by the test. Every record
is compared with the model, including word 5 of each TIC record, and the test
reads ``BLANK_LEVEL``, ``BLANK_COUNT``, ``BLANK_PULSES``, ``BLANK_STATUS`` and
``IRQ_BLANK_Bb`` with the ADC held and compares them with the model, in
mid-run and at the end. Pulses are 30 dB over the noise, which saturates the
ADC, and the first commit loads ``BLANK_MEAN`` with the noise level of the
band. Every top-level test samples the blanker covergroups from the model at
its end, as it does the notch covergroups.

========================  ==================================================================
Test                      Stimulus and checks
========================  ==================================================================
``blank_train``           Small build: L1 at 4 bits with 2 us pulses every 40 us and 10 us
                          pulses every 200 us (jitter 4 and 20 us), 4 channels, 2 of them
                          closed loop. Large build: L1 at 2 bits with 2 us every 50 us, and
                          L2 at 4 bits with radar trains of 5 us every 100 us and 20 us
                          every 400 us, 6 channels. Each pulse driven after the commit
                          gives one detector rise (overlapping pulses of two trains one)
``blank_burst``           A 2 ms burst with X = 65,535 over 4 channels, 3 ms after the starts:
                          dumps with both halves and with one half flagged, coasted with flags
                          1 and 2, measurement records with flag 2, no release, and the
                          closed loops keep their state and locks and end within 30 Hz of the
                          satellite's Doppler
``blank_notch``           4 us pulses every 80 us over an 8 dB tone that an adaptive section
                          holds, the cascade's registers against the model as well
``blank_cal``             3 us pulses every 60 us through a calibration run: no sample
                          flagged inside the interval, pulses flagged before and after it,
                          the tables against the model
``blank_acq``             10 us pulses every 200 us through a 4 ms capture: the snapshot's
                          flag beats, a search that finds every satellite
``blank_release``         400 us of interference against X = 2,000: ``BLANK_STATUS`` bit 3
                          read while released, ``IRQ_BLANK_B0`` raised once, then a train of
                          5 us pulses blanked after the release ends
========================  ==================================================================

The seven run on seed 1 as ``ci`` entries of the test list, so ``make test``
fails unless every record, word 5 of the TIC records included, the blanker
registers, the notch registers and the calibration tables match the model.
In ``blank_burst`` the model counts 4 dumps with both halves flagged
and 4 with one half, and the 8 dump records coasted for blanking carry flags
1 and 2. In ``blank_train`` 113 of 119 pulses on the small build and 78 of
78 (L1) and 47 of 48 (L2) on the large build raised the detector. Both bands
short of a rise carry two trains, whose overlapping pulses rise once, and the
test allows 20% fewer rises for that without counting the overlaps.
``blank_cal`` flags 1,767 samples before the interval and 2,708 after it,
none inside, and ``blank_release`` reads ``BLANK_STATUS`` 0xB 280 us into
the interference. Run two at a time with the test list's commands, compile
included, the seven took 30 s to 195 s each.

Blanker figures
~~~~~~~~~~~~~~~

The figures of the Pulse blanker chapter come from runs of their own, which
the test list flags ``full``.

For the blanked share on noise alone, the ``noise`` case of the blanker
testbench drives complex Gaussian noise quantized at 4 bits with 3 (v units)
per component, at 3 bits with 2 and at 2 bits with 1, so that the outer
levels of each width are used about as often. ``BLANK_CTRL``, ``BLANK_POST``
and ``BLANK_MAXLEN`` keep their reset values with the enable set.
``BLANK_MEAN`` is staged at the mean power of the quantized noise (18.667,
8.663 and 2.728), so the first commit starts the mean where it would settle
anyway. After 2^17 samples (two time constants) the case reads
``BLANK_COUNT`` and ``BLANK_PULSES``, runs the samples asked for, reads both
again and divides the difference by the samples tapped in between. Every
sample is compared with the model as in the other cases. The flags come in
runs of one detection each (P + Q and the detector's own samples, 40 to 50),
so they are not independent, and the 95% upper bound is the one-sided
Poisson bound on the detections times the mean run. The case fails when that
bound is above 1e-4. The simulator of the unit tests is the fastest build
that runs the case: 2 million samples took 17 s there with the compile,
against 73 s of CPU time for the run alone in a Verilator build of the same
testbench (default optimization, 10 minutes to build), and a thread limit of
one changed nothing. A run of 16 million samples takes about 2 minutes.

=====  ===========  ===========  =======  ==========  =========  ===========  ================================================================
Width  Noise        Samples      Flagged  Detections  Fraction   95% bound    Measured by
=====  ===========  ===========  =======  ==========  =========  ===========  ================================================================
4      3 v          16,000,006   0        0           0          1.18e-5      ``make -C dv/unit/blanker noise WIDTH=4 SAMPLES=16000000``
3      2 v          16,000,006   0        0           0          1.18e-5      ``make -C dv/unit/blanker noise WIDTH=3 SAMPLES=16000000``
2      1 v          16,000,006   0        0           0          1.18e-5      ``make -C dv/unit/blanker noise WIDTH=2 SAMPLES=16000000``
=====  ===========  ===========  =======  ==========  =========  ===========  ================================================================

These runs use the reset ratio R = 48. With the earlier reset value of 40
(2.5 times the mean) the same runs flagged 1.11e-4, 4.69e-5 and 1.24e-5 of
the samples at 4, 3 and 2 bits (41, 19 and 4 detections), which missed the
target at 4 bits. The counts agreed with the statistics of the detector: the
chance that the sum of 16 quantized noise powers passes 2.5 times their mean
is 5.1e-6 at 4 bits, 3.0e-6 at 3 bits and 9.7e-7 at 2 bits (the distribution
of p convolved 16 times), and neighbouring windows pass together, about two
to a detection.

The C/N0 loss is measured at the top level by ``make -C dv/tb -f
tests/blank.mk loss SEEDS="1 2 3 4"``. Each seed runs the ``blank_loss`` test
three times on the small build with the same scenario and the same noise: 14
open-loop channels on the truth of 40 dB-Hz satellites, 4 bits at 20 MS/s
with 3 (v units) of noise per component, 20 ms of signal and dump records on.
The first run has no pulses and the blanker off, the second a pulse train and
the blanker on, the third the same train and the blanker off. The blanker
runs at its reset settings with the enable set and ``BLANK_MEAN`` at 18.667.
``dv/scripts/pulse_train.py`` draws the train from the seed: pulses of 2 to
20 us of uniform length, each a tone of random frequency and phase 30 dB over
the noise power per sample (it saturates the ADC), gaps that keep the duty at
10% on average, and the first pulse at 1 ms. The testbench writes every dump
record that matched the model to a file, and ``dv/scripts/blank_loss.py``
takes the epochs that lie wholly inside the train, the same in all three runs
(18 per channel), and estimates each channel's C/N0 as 10 log10((PS - NS) /
NS x 1000) from the prompt power PS and noise-arm power NS summed over them.
The loss is the estimate of the first run less that of the others. b is
``BLANK_COUNT`` at the end of the blanker run over the samples from the first
pulse to the index at that moment. b is above the duty because P and Q add
47 samples to each pulse.

====  ============  ===========  =========================  ============
Seed  b             Predicted    Loss with the blanker      Loss without
====  ============  ===========  =========================  ============
1     0.1242        0.58 dB      0.63 dB                    5.15 dB
2     0.1298        0.60 dB      0.59 dB                    6.00 dB
3     0.1321        0.62 dB      0.83 dB                    8.39 dB
4     0.1265        0.59 dB      0.49 dB                    6.83 dB
Mean  0.1282        0.60 dB      0.64 dB (standard error    6.59 dB
                                 0.09 dB over 56 channels)
====  ============  ===========  =========================  ============

These are the runs at the reset ratio R = 48. At the earlier reset value of
40 the same runs gave b of 0.1244 to 0.1324 and losses of 0.63, 0.59, 0.84
and 0.52 dB, the same mean.

The mean loss with the blanker lies 0.04 dB above 10 log10(1 / (1 - b)),
well within the target of 0.5 dB. Every record of these runs equals the
model, word 5 of the TIC records included, and the figures read the same
before and after the retiming of the blanker's ratio product and mean step.
An earlier testbench, which drew its noise differently, read 0.43, 0.60, 0.22
and 0.88 dB on the same target (mean 0.53 dB), so a seed moves by a few
tenths of a dB and the mean of four by about 0.1 dB. With ``JOBS=3`` the
target took 11 minutes.

For Pd through the snapshot's flags, ``make -C dv/unit/fft_detect
detect_blanked`` runs the detection trials of ``detect`` (Gaussian samples
at 20 MS/s through the front's resampling and rotation) with 5% of the
mixer's input flagged in runs of 2 to 20 us, drawn per trial from its seed. A
flagged sample is taken as 0 before mixing (Acquisition, Mixing), so its mixed
sample is 0 as well. The run is judged on Pd at 39 dB-Hz, on wraps and on
false alarms, and the Pd 0.9 point is reported only. The trials are those of
the acquisition testbench after the rework of the detection trials through
the front's resampler. ``make -C dv/unit/fft_detect rtl_stats_blanked``
passes the first 14 trials at 39 dB-Hz and 14 noise-only trials of that run
through ``jsh_fft_corr``, and every record word equals the model and NumPy.
Pd stays above 0.9 down to 38 dB-Hz, so the run does not bracket the 0.9
point.

=========================================  =====================================  ==========================================
Figure                                     Result                                 Measured by
=========================================  =====================================  ==========================================
Pd at 39 dB-Hz, 5% of the samples flagged  0.997 (299 of 300), 95% interval       ``make -C dv/unit/fft_detect detect_blanked``
                                           0.982 to 1.000
Pd at 38 dB-Hz, the same                   0.933 (280 of 300), 95% interval       the same
                                           0.899 to 0.959
False alarms per slot search, the same     0 of 200                               the same
=========================================  =====================================  ==========================================

Invariants
----------

The scoreboard checks these in every top-level test, every
``constrained`` seed included:

* no sample is lost, repeated or reordered per channel, which the bit-exact
  dumps and the phases of the measurement records show,
* the NCO phase is the exact integral of the commanded words,
* all channels of a band latch on the same sample index,
* records of one channel arrive in sample order, and sequence gaps equal
  ``REC_DROPPED``,
* no record of a run reaches memory after that run's stop.

A dump sums every sample of its epoch with the code and carrier of that
sample, so a lost, repeated or reordered sample changes it. For the second
invariant the scoreboard integrates the start words and every accepted update
of the run in 64-bit arithmetic. The epoch sample of every dump must be the
first sample at which the integral reaches the epoch, and the carrier and code
phases of every measurement record must equal the integral at the TIC sample.
The TIC sample comes from the band's TIC grid, so a channel that latched on
any other sample fails the same comparison, and every TIC record must give
that sample too.

The RTL carries concurrent assertions on its handshakes, FIFOs and
invariants, and the testbench interfaces assert the AXI rules (requests held
until taken, INCR bursts of 8-byte beats with all strobes, no burst across
4 KB, nothing valid or accepted from the first edge in reset up to the first edge out
of it).

Each property of the proofs below also stands in the RTL as a concurrent
assertion, so every simulation checks it at the full size of the build:

==========================  ========================  ==================================================
Module                      Assertion                 What it checks
==========================  ========================  ==================================================
``jsh_async_fifo``          ``a_read_in_order``       A shadow number per entry, counted from the last
                                                      flush, arrives at the read side in sequence
``jsh_event_merge``         ``a_merge_in_order``      The head event equals the oldest granted event
                                                      of a shadow queue
``jsh_event_merge``         ``a_merge_nothing_lost``  The shadow queue holds as many events as the FIFO
                                                      level says
``jsh_cal_port_owner``      ``a_one_owner``,          At most one owner, and the owner keeps the port
                            ``a_owner_kept``          until its answer
``jsh_acq_front``           ``a_fill_half_unread``    No block of the half being filled is streamed
``jsh_acq_bb_ram``          ``a_no_collision``        No RAM half is written and read in one cycle
``jsh_acq_bb_ram``          ``a_block_samples``       Every block is ``FFT_N`` samples, and only its
                                                      last one is flagged
``jsh_sync_fifo`` (RAM)     ``a_stage_sum``,          The count is the sum of the head, skid, RAM read
                            ``a_ram_addresses``,      and RAM words, the write address leads the read
                            ``a_ram_count_range``,    address by the RAM words, a skid word has a head
                            ``a_skid_needs_head``,    word before it, and ready means room
                            ``a_ready_with_room``
==========================  ========================  ==================================================

The ``jsh_sync_fifo`` assertions are the lemmas of the event merge proof. They
are written as one clocked expression each and stand in a block that both
simulation and the prover read (``FORMAL`` or not ``SYNTHESIS``).

Proofs
------

``make formal`` runs SymbiYosys on a harness per block in ``formal/``. Each
harness instantiates the RTL at a small size, drives its inputs freely within
the rules the block relies on (written as ``assume property``), and states
each property as one clocked expression. Every harness also has cover
statements that must be reached, so an over-constrained environment fails
the target instead of passing it. Yosys reads the RTL with ``SYNTHESIS``
defined, which leaves the simulation assertions out. A proof counts only when
sby reports PASS for every task of the folder.

The unbounded proofs use PDR (``abc pdr``) or k-induction (``smtbmc``), and
k-induction rests on lemmas: assertions that hold in every reachable state
and are strong enough that any run of k steps satisfying them stays correct.
Where neither closed, the property is checked by bounded model checking
(``abc bmc3``) to the depth in the table, which means no counterexample exists
within that many clock steps from reset, and nothing is claimed beyond it.

==================  ======================================  ============================  ==========================
Harness             Property                                Size                          Method and depth
==================  ======================================  ============================  ==========================
``sched_ring``      Blocks of a run dispatched once, in     2 channels, 2 lanes, 1 band   BMC, 25 steps
                    order and complete in the ring, one
                    lane per channel, a stop carries the
                    first block not run
``sched_ring``      A start only on an idle channel,        as above                      PDR, unbounded
                    channel numbers inside the build
``async_fifo``      Every word read is the next one         4 entries of 5 bits, two      BMC, 48 steps of the
                    written since the last flush (nothing   free clocks, a reset of       global clock
                    lost, repeated or reordered)            either side at any time
``async_fifo``      as above                                as above                      k-induction, unbounded
                                                                                          (depth 8)
``event_merge``     Each source's events leave in the       Scheduler and one lane, 4     k-induction, unbounded
                    order they were taken, and every        entries                       (depth 12)
                    accepted event is in the FIFO until it
                    leaves
``cal_port_owner``  At most one owner, the owner keeps the  3 requesters                  PDR, unbounded
                    port until its answer
``acq_pingpong``    No block of the half being filled is    Small build, the front's      BMC, 120 steps
                    streamed, and no RAM half is written    slot control and baseband
                    and read in one cycle                   RAM
``acq_pingpong``    as above, and every block streams       as above, with 16-sample      PDR, unbounded
                    ``FFT_N`` samples with the last one     blocks
                    flagged
==================  ======================================  ============================  ==========================

The async FIFO harness runs both clocks as free inputs (``multiclock on``),
so every ratio and phase of the two clocks is covered, and each side's reset
can rise at any edge of its own clock. The write side gets its resets as the
sample input gives them: the reset and a copy registered once, which has no
initial value, for its state, and the copy alone for its synchronizers. The writer sends its own sequence
number, which resets with the flush, and the reader checks it, so the check
does not depend on the data. The event merge harness does the same with a
sequence number per source in the ``epoch`` field.

The induction tasks of the async FIFO (``prove`` and ``prove_cover``) read the
harness with ``JSH_FV_INDUCTION`` defined, which adds the lemmas and one
assumption. The lemmas say that:

* each pointer's Gray register matches its binary one, and the writer's and
  reader's sequence numbers match their pointers,
* a side that was held at its last edge has its pointer, its copy of the
  other pointer and its number at zero, and a side that was in reset at one
  of its last two edges is in ``HS_FLUSH`` with its synchronizers at one,
* the write side's synchronizers are reset at its first edge only when the
  copy powers up low, and otherwise at its second, while its state is held
  from the first, and after an edge at which only the state was reset the
  next edge resets the synchronizers too,
* a side that runs before the other side's first edge samples frozen values,
  so it stays in ``HS_FLUSH`` or ``HS_REQ`` and never finishes its episode,
  and its stages still hold such samples for two edges after that,
* a request that the other side has sampled comes with busy in the same
  stage, and once a side in an episode has seen the other side's echo move,
  the other side has sampled it busy,
* a side in ``HS_DROP`` whose answer has started back has a peer that was
  held at its last edge,
* the reader's words, from its pointer up to each synchronized write
  pointer, carry consecutive numbers from its own, and the writer never runs
  more than 4 words ahead of the oldest read pointer it knows,
* with both sides free and no busy in flight, the stages line up from the
  oldest read pointer to the write pointer, and the writer's number equals
  the reader's plus the level,
* at the tail of an episode, while one side still sees the other busy, the
  pointers are back at zero and the writer's words run from number 0.

The assumption makes every step move a clock. A step with no edge changes no
flop, so leaving it out loses no run, and without it k steps of induction
could be k copies of one state. Some of the lemmas need their own history,
which the harness keeps in a few registers per side: the hold and reset at
the last edge, whether the last two edges were out of synchronizer reset, and
whether each synchronizer stage was sampled after the other side's
synchronizers were first reset. The read side also notes the samples taken
after the write side's first edge, from which on the write side's echo
moves. The
environment is the one of the ``bmc`` task, free start included. With these,
8 steps of induction close in about 10 seconds, and ``prove_cover`` reaches a
full FIFO, words read after a reset of either side and words read after a
power-up with the copy high at the first write edge. As a check, five
deliberate test bugs were put into copies of the RTL (the peer's busy left
out of the hold, a full flag that inverts only the top pointer bit, a
handshake that leaves ``HS_REQ`` or ``HS_DROP`` without its answer, and an
acknowledge synchronizer that resets to zero), and ``prove`` did not pass on
any of them. Comparing the read pointer with the first synchronizer stage
instead of the second still proves, because the model has no metastability.

The event merge proof takes the ``jsh_sync_fifo`` lemmas (above) and one of
the harness, which walks the FIFO's stages from the head (head register, skid
register, the RAM word being read, then the RAM words from the read address)
and requires each source's numbers in them to run on from the next number
expected at the head, with as many of them as the source has in flight. With
these, 12 steps of induction close in about three minutes. Without the stage
lemma, PDR had not closed after 10 minutes, because a state with a wrong word
deep in the RAM and the head stalled satisfies every other assertion for any
number of steps.

The ping-pong harness keeps the front's slot control and the whole baseband
RAM, and replaces the registers, the capture, the readback, the mixer, the
resampler and the RAM macros by stand-ins (``acq_stubs.sv``) whose outputs
are free. It assumes what the real blocks guarantee: a search starts only
while none runs, the resampler writes only the slot being filled and inside
its length, and the correlator asks only for blocks of the slot it holds,
takes a slot only after releasing the last one, releases a slot, reports an
error or ends the search only once every block it asked for has streamed, is
done only after the last slot of the search, and asks for nothing after an
error. The rules on taking a slot, on ending a search or reporting an error,
on done and on requests after an error were added one by one, each after the
prover showed a trace without it in which a fill and a block read of the same
half overlap. Two of the traces show what the front relies on. It ends a search on the correlator's
done or error without waiting for the baseband RAM to finish streaming, and
it starts a fill in the cycle the search ends if the correlator reports done
while slots remain, so a correlator that broke these rules would let a fill
run into the next search.

A 1,024-sample block does not end within 120 steps, so at the shipped size the
prover never sees a block finish while the other half fills, nor a released
half being filled again. The second pair of tasks (``short_prove`` and
``short_cover``) therefore reads the same RTL with ``JSH_FV_FFT_LOG2`` set to
4. The acquisition package then derives ``FFT_N`` (16), ``ACQ_HALF_SAMPLES``
and ``BB_ADDR_W`` from it, and nothing else changes. Only the proof sets this
define, and both shipped builds read the 1,024-sample values. At 16 samples
the cover trace of ``c_refill`` takes a slot, streams two whole blocks from
it, releases it and starts the next fill of the same half at step 62, and PDR
proves the three assertions for every depth in about 20 seconds. The
rotation table still holds the 1,024-point values, which does not matter here
because the harness checks no sample data.

Coverage
--------

``make coverage`` builds the top-level testbench of each build and the unit
testbenches below in Verilator with line and branch coverage
(``--coverage-line``) and the user cover points and covergroups
(``--coverage-user``), runs them side by side on ``COVERAGE_JOBS`` jobs (all
cores by default), and reads the coverage data that Verilator writes for
every run (``dv/coverage/coverage.py``). Lines, branches and covergroup bins
all come from that data, so the target needs nothing from ``make test`` and
can run before it or beside it. A line or branch counts as hit when any run
hit it in any instance of its module. The report gives lines and branches per
unit and in total, prints the hits of every covergroup bin, and leaves the
lines and branches not hit in ``uncovered.txt`` in its work folder. The
target is 90% of the lines and 90% of the branches in every unit of the
shipped RTL. The CW notch files (``rtl/jsh_notch*.sv``) are built with the
sample input and counted in its unit. The pulse blanker (``rtl/jsh_blanker.sv``)
is built with the sample input as well, but it is reported as a unit of its
own, so its lines are not averaged away in the larger sample input. Its
register block (``rtl/jsh_sample_in_regs.sv``) counts in the sample input.

The target fails when Verilator is missing, a build fails, a run fails or
prints no PASS line, a coverage file has a line it cannot read, a file of
either build's file list has no coverage data, a unit or the total is below
90%, or the covergroup bins fail (Cover points, below).

The C++ is compiled without optimization. The unoptimized top-level builds
take 190 s (small) and 283 s (large) of CPU time, while with Verilator's
default optimization the compiler had not finished the testbench's class file
of the small build after 9 minutes. A run passes under the same rule as in
the test list (exit 0, a PASS line and no FAIL line).

The runs are listed in ``coverage.py``. A unit run names its build and its
plus arguments (``RUNS``), and a top-level test is named as it stands in the
test list (``TOP_TESTS``), so adding one is one line. The script takes the
build, test, seed and plus arguments from the test's entry, and for a
calibration test it first has ``tests/cal.mk`` write the truth files
(target ``cal_truth``). A test that needs the simulator's random start state
(``tests/errors.mk``) cannot run this way and is refused.

=====================================  ==========================================================
Run                                    Testbench and arguments
=====================================  ==========================================================
``top_random_small``                   Top level, small build, ``random``, seed 7, 2 ms of signal
``top_registers_large``                Top level, large build, ``reg_back_to_back``, seed 1
``top_constrained_small_1``,           Top-level tests of the test list, each with the build,
``err_cmd_results_small``,             seed and plus arguments of its entry there
``err_admission_small``,
``err_record_slverr_small``,
``top_acq_abort_write_error_small``
``sched``                              Lane scheduler, large build
``loop_smoke``,                        Loop processor, ``smoke`` and ``cal``, seed 1
``loop_cal``
``meander_random``                     Meander and time-mark unit, ``random``, seed 2
``lane_edges``,                        Correlator lane, ``edges`` and ``abandon``
``lane_abandon``
``nco``                                Slot NCO bank
``meas``                               Measurement unit
``host_regs``,                         Register slave and AXI master
``axi_master``
``sample_in_overrun``,                 Sample input, ``overrun`` and ``regs``
``sample_in_regs``
``notch_fixed``,                       CW notch testbench against its model, one case a run.
``notch_adapt``,                       It samples the notch covergroups as the top level does
``notch_automatic``,
``notch_saturation``,
``notch_commit``,
``notch_bypass``,
``notch_break``,
``notch_core_reset``
``blanker_edges``,                     Pulse blanker testbench against its model, one case a
``blanker_merge``,                     run, ``edges``, ``merge``, ``level_step``, ``breaks``,
``blanker_level_step``,                ``resets``, ``commits``, ``one_bit``, ``regs``,
``blanker_breaks``,                    ``notch_pulses`` and ``bypass``. It samples the blanker
``blanker_resets``,                    covergroups at the end of each case, as the top level
``blanker_commits``,                   does
``blanker_one_bit``,
``blanker_regs``,
``blanker_notch_pulses``,
``blanker_bypass``
``acq_front_capture``,                 Acquisition front, ``capture``, ``aborts``, ``refusals``,
``acq_front_aborts``,                  ``resets`` and ``search_errors``, and the tone search
``acq_front_refusals``,                ``search_16_late`` with its stimulus script run first
``acq_front_resets``,
``acq_front_search_errors``,
``acq_front_search_16_late``
``fft_corr_found``                     FFT correlator, case ``found``, checked by its script
``cal_seq``, ``cal_gen``               Calibration sequencer, and generator checked by its script
``async_fifo``,                        Common library FIFOs
``sync_fifo``
=====================================  ==========================================================

The five top-level tests were chosen for the bins that only they reach, and
each top-level test costs 5 to 9 minutes of CPU time under Verilator, so the
list stops there. ``top_meander_switch_small`` was tried and left out after
it had taken 13.5 minutes of CPU time without finishing.

The eight short directed tests of the list (``top_cmd_edges_small`` and the
seven after it) were tried as coverage runs on the small build, and each was
to join if it took less than about 2 minutes of CPU time. None did, so none
is in the list, and the bins they aim at stay in ``dv/coverage/unhit.txt``
under the test's name. Two failed under Verilator before their end, and the
others were stopped once they had passed 2 minutes:

===============================  ==========================================================
Test                             Under Verilator (small build, seed 1)
===============================  ==========================================================
``top_cmd_edges_small``          Failed at 0.98 ms of 2 ms after 263 s of wall time: an
                                 update accepted where the model expects BUSY
``top_acq_host_abort_small``     Failed at 0.48 ms after 124 s of wall time: snapshot beat
                                 8 read as 0 after the host abort
``top_acq_decerr_small``         Stopped unfinished after 198 s of CPU time
``top_acq_three_small``          Stopped unfinished after 183 s of CPU time
``top_input_drops_small``        Stopped unfinished after 133 s of CPU time
``top_notch_corners_small``      Stopped unfinished after 132 s of CPU time
``top_acq_gap_small``            Stopped unfinished after 133 s of CPU time
``top_notch_cal_commit_small``   Stopped unfinished after 131 s of CPU time, after 72 s
                                 for its truth files
===============================  ==========================================================

Both failures came from checks written before the pulse blanker. The snapshot
check of ``top_acq_host_abort_small`` now follows the layout with flag beats,
the update check of ``top_cmd_edges_small`` judges against W behind the
blanker's 32 samples, and both pass in the simulator. All eight are ``ci``
entries of the test list, and none of them was run in the simulator for this
comparison.

The target could not be timed on an idle machine, because the machine was
shared with other jobs (a load of 30 to 40 on 8 cores). We measured the CPU time of every step
instead and add them up:

========================================  ================================================
Step                                      CPU time
========================================  ================================================
Top-level builds, small and large         190 s and 283 s, measured on one job each
15 unit builds                            about 1,100 s, from their wall time of 1,518 s
                                          on one job under load, scaled by the ratio of
                                          CPU to wall time of three builds timed the same
                                          way (0.65 to 0.75)
Pulse blanker build                       about 55 s, from its wall time of 76 s on one
                                          job under load, scaled the same way
Five top-level tests of the list          518 s (``constrained``), 479 s, 444 s, 370 s,
                                          281 s
``top_random_small``,                     342 s and 14 s
``top_registers_large``
31 unit runs                              253 s
10 pulse blanker runs                     113 s (``notch_pulses`` 26 s, ``level_step``
                                          23 s, the others 1 to 15 s)
Total                                     about 4,470 s (75 minutes)
========================================  ================================================

In ``.ci/run`` pinned to two cores (Test list) the runs took 1,538 s. On 8
idle cores the longest chain is the small top-level build (about a minute on
four jobs) followed by the ``constrained`` run (about 9 minutes),
while the rest runs beside it, so ``make coverage`` should take about 10 to
11 minutes. On 2 cores the total divided by two gives about 37 minutes, and
about 40 with the gaps of the schedule. The blanker adds about 3 minutes of
CPU time, which runs beside the top-level tests and leaves the longest chain
as it was. On this machine with ``make
coverage``'s script on two jobs (``coverage.py --jobs 2 --reuse``, the builds
kept from the timing above) the runs took 44 minutes of wall time, 13.5
minutes of CPU time of which went to the meander run that was then left out.


Every exclusion stands in ``dv/coverage/exclusions.txt`` with its reason. It
excludes the simulation models of the PDK macros, the assertion blocks
(``ifndef SYNTHESIS``) with the counters that only assertions read, and the
case items of the generated constant tables (their ``default`` arms
included), whose words a run reads as the signal decides. The logic around
each table stays measured, and so does every other ``default`` arm.

The figures below come from ``make coverage`` in ``.ci/run`` on a clean clone
of commit 7cb62ab with 8 jobs, whose runs took 640 s on a loaded machine.

=======================  ===================  ===================
Unit                     Lines                Branches
=======================  ===================  ===================
Common library           155 of 156, 99.4%    66 of 66, 100%
Sample input             742 of 743, 99.9%    242 of 248, 97.6%
Pulse blanker            180 of 184, 97.8%    69 of 70, 98.6%
Lane scheduler           949 of 979, 96.9%    221 of 242, 91.3%
Correlator lane          355 of 355, 100%     136 of 138, 98.6%
Slot NCO bank            252 of 261, 96.6%    93 of 102, 91.2%
Loop processor           933 of 958, 97.4%    319 of 332, 96.1%
Meander and time mark    403 of 431, 93.5%    174 of 186, 93.5%
Measurement              682 of 697, 97.8%    203 of 210, 96.7%
Host interface           222 of 222, 100%     82 of 82, 100%
Acquisition front        923 of 934, 98.8%    252 of 256, 98.4%
FFT correlator           661 of 677, 97.6%    192 of 200, 96.0%
Calibration              893 of 919, 97.2%    265 of 270, 98.1%
Top and event chain      52 of 52, 100%       18 of 18, 100%
Total                    7,402 of 7,568,      2,332 of 2,420,
                         97.8%                96.4%
=======================  ===================  ===================

The lowest unit figures are 93.5% of lines (meander and time mark) and 91.2%
of branches (slot NCO bank). The blanker's own runs reach its figures above
without a top-level blanker test. What they miss is the case arms of the
window function ``window_end`` (lines 85 to 88 of ``jsh_blanker.sv``) and the
first branch of ``ring_need``, which Verilator records inside the functions.
``jsh_loop_calc.sv`` holds only continuous assignments and instances, on
which Verilator places no point, so it is excluded with that reason and its
submodules are measured.

The sample input counts the notch files since they joined its build. An
earlier partial run put calibration at 86.5% of its
branches, with much of ``jsh_cal_config`` unhit. That run read
``jsh_cal_config.sv`` while the file was being pipelined, so its coverage
data and the source it was matched against came from different versions. On
the pipelined RTL ``coverage.py cal_seq cal_gen loop_cal`` alone gives the
calibration figures above, with every line and branch of ``jsh_cal_config``
hit, so no calibration run was added.

Every unit reaches 90%. The acquisition front read 82.8% and 77.8% before,
because its runs only captured, aborted and refused, and the search path
(readback, mixer, resampler and baseband RAM) ran in none of them. Its runs
now also take the resets, the search errors and one tone search, whose
stimulus script runs before the simulation and whose plus arguments it
prints. Without the tone search the front reads 93.4% and 93.2%, and each of
four tone searches tried added the same lines, so one is kept. No top-level
test was added to the run list for these lines, because the front's unit runs
reach the figure above. The tone search runs without the sample comparison
of ``acq_check.py``, since Verilator prints the signed member ``i`` of
``bb_sample_t`` with the bits of ``q`` above it (788 for a sample of 20 with
``q`` of 3). The testbench's own checks of the search still run, and ``make
test`` runs the comparison in the simulator. The ``random`` run's time limit
is now 1800 s, so that a loaded machine does not fail it.

Cover points
------------

The covergroups of the top-level testbench (``dv/tb/jsh_coverage.svh``) are
sampled from what the testbench sees at the ports and in memory: register
writes and reads with their responses, records taken from the ring, write
bursts and their responses at the memory model, and the reset and valid
ports. Nothing is sampled inside the design. A block of a command is judged
against the writer block that the host read last, so the edge bins count a
command whose staged block had that relation when the host decided it. The
configuration covergroups are sampled only by ``constrained``. Every cross is
a plain cross of two coverpoints.

The bins are counted by Verilator alone. The simulator of ``make test`` runs
the same covergroups but reports only how many bins of a covergroup are hit,
so its runs count for no bin. Every coverage run writes its own coverage
file, and the script reads each covergroup bin there and sums its hits over
the runs. Verilator 5.052 records the covergroups as follows, which we found
on a small covergroup of every construct below before relying on it:

===============================  ===========================================  ====================================
Construct                        In Verilator's coverage file                 In ``make coverage``
===============================  ===========================================  ====================================
Bin of values, ranges,           One point per bin (``t=covergroup``), named  A goal, hit at one hit or more
wildcards or a transition        ``group.point.bin``
Array bins (``bits[]``)          One point per value, named by index          A goal each
                                 (``bits[0]``)
Cross of coverpoints             One point per pair of bins, the names        A goal each
                                 joined by ``_x_`` (``late_x_refused``)
``iff`` on a coverpoint or       Applied                                      As recorded
cross
Instances of one covergroup      One point per bin of the type, the hits of   As recorded
                                 all instances summed (``per_instance``
                                 has no effect)
Covergroup in a class            Prefix ``__vlAnonCG_`` on the group name     Prefix dropped
``ignore_bins``,                 Recorded with ``bin_type`` ``ignore``,       Not goals, and a hit of an illegal
``illegal_bins``, ``default``    ``illegal`` or ``default``                   bin fails the target
Automatic bins                   ``auto_0`` to ``auto_63`` of an integer,     Goals, so an enum coverpoint needs
                                 and of an enum one per value of its width,   explicit bins
                                 named or not
Cross bins or ``binsof``         Ignored with a ``COVERIGN`` warning, the     Fails the target
                                 cross left plain
Array bins of a fixed count      Ignored with a ``COVERIGN`` warning, one     Fails the target
(``b[4]``)                       bin per value instead
``option.at_least``              Not recorded, so one hit counts              Fails the target
Covergroup that no run creates   Not in the file at all                       Fails the target
``get_coverage()``               Returns 0                                    Not used
===============================  ===========================================  ====================================

The script therefore reads the ``COVERIGN`` warnings of every build log and
fails on each one, since the bins in the data would then differ from the
declaration. It also lists the covergroups declared in ``dv`` and fails on
one that no run created or that sets ``at_least``. These checks are on names
and warnings only, and every hit comes from Verilator.

A new covergroup is counted without a change to the script. It is declared
in a file of ``dv``, created by the environment or a unit testbench that one
of the runs builds, and sampled with ``sample()``. Its bins then appear in the
coverage data, and the target fails while any of them is neither hit, nor
excluded as impossible, nor listed in ``dv/coverage/unhit.txt``.

The CW notch covergroups (``dv/tb/jsh_notch_coverage.svh``) follow the same
rule. The environment creates them with ``jsh_coverage`` in every top-level
test, and at the end of the run it samples the cascade of every band as far
as the model ran it, together with the model's judgement of every notch
commit. The notch unit testbench creates and samples the same class at the
end of each case, so its eight coverage runs count for these bins too. A
notch test samples at the end of its scenario, before its closing checks,
and the closing checks then sample nothing more. A tracking test without a
notch samples both sections in mode off and the stream passed through, and a
test that reads no samples (``reg_back_to_back``) samples nothing of the
notch.

The blanker covergroups (``dv/tb/jsh_blanker_coverage.svh``) are sampled in
the same place, from every band's blanker model and the model's answers to
``NOTCH_COMMIT`` and ``IN_CTRL``. The refusal group has one coverpoint over
the register and its answer instead of a cross with ignored bins, because the
script does not count cross bins and stopped at that declaration.

Bins that no test can hit stand in ``dv/coverage/exclusions.txt`` with the
reason, and bins that a run could hit but no run of ``make coverage`` does
stand in ``dv/coverage/unhit.txt`` with the reason (bin pattern | reason).
Any other bin left at 0 fails the target, and an entry of ``unhit.txt`` whose
bins the runs do hit is named in the report.

The cover points of the plan map to covergroups as follows, and the new ones
cover the acquisition front, the FFT correlator, calibration and the meander
unit:

=============================  ============================================================  ==========================================
Cover point                    Bins                                                          Covergroup
=============================  ============================================================  ==========================================
Command result                 Every result code for start, stop and update                  ``start_result``, ``stop_result``,
                                                                                             ``update_result``
Start block against W          start + 14 = W (accepted), start + 14 < W, start above W      ``command_block``
Stop and apply blocks          Block = W (accepted), block = W - 1 (late)                    ``command_block``
Commit against ``TIC_COUNT``   T = ``TIC_COUNT`` (accepted), T = ``TIC_COUNT`` - 1, commit   ``bias_commit``
                               while pending
Admission                      Start refused at the limit, accepted one step below, rate     ``admission``
                               write refused
Stop meets LOST                Host and LOST stop of one channel on the same block           ``channel_events``
Stop near a TIC                TIC sample in the block before, at and after the stop block   ``channel_events``
Dump meets latch               Dump and TIC latch on the same sample                         ``record`` (``dump_on_tic_sample``)
Update on an epoch             Apply block that holds a code epoch start                     ``record`` (``epoch_in_update_block``)
Record drop                    FIFO full, writer stopped                                     ``record_path``
Ring                           Full (write waits), wrap inside a record, threshold reached   ``record_path``, ``interrupt``
AXI write                      ``AWREADY`` stall over 1,000 cycles, SLVERR, DECERR           ``axi_write``
Input FIFO                     Overrun with a count of 1, a count over 1, a saturated count  ``input_fifo``
Reset in traffic               Core reset, ADC reset of each band, access in the first       ``reset_in_traffic``
                               cycle after each
Restart                        Start refused with BUSY while draining, then accepted         ``channel_events``
Acquisition front              Capture states, every abort cause, search states and errors   ``acq_status``, ``refusal``
FFT correlator                 CFAR pass and fail (0 to 4 entries), two entries in one row,  ``acq_result``
                               neighbouring rows apart in code
Calibration                    Every phase, every outcome and abort code, batch counts,      ``cal_status``, ``refusal``
                               S1 seen
Meander                        Symbol sync, string lock and unlock, polarity, candidate,     ``meander``, ``window_switch``
                               FIFO entries, FIFO full and overflow, window switch by
                               coherent length
Run configuration              Every random field of ``constrained``                         ``band_config``, ``run_config``,
                                                                                             ``channel_config``
=============================  ============================================================  ==========================================

The covergroups and what each samples:

======================  ==================================
Covergroup              Sampled from
======================  ==================================
``acq_result``          Acquisition result bursts (ID 2)
                        in memory
``acq_status``          ``ACQ_STATUS`` reads
``admission``           ``CMD_RESULT``, ``LOAD_KHZ`` and
                        ``REFUSAL`` reads
``axi_write``           Write bursts and their responses
                        at the memory, ``AWREADY`` stalls
``band_config``         Each used band of a
                        ``constrained`` run
``bias_commit``         ``NCO_COMMIT`` writes against the
                        last ``TIC_COUNT`` read,
                        ``REFUSAL``
``cal_status``          ``CAL_STATUS`` reads
``channel_config``      Each channel plan of a
                        ``constrained`` run
``channel_events``      ``CMD_RESULT`` of starts and
                        stops, TIC grid from the register
                        writes
``command_block``       Staged block against the writer
                        block of the last ``IN_INDEX_LO``
                        read, at ``CMD_RESULT``
``input_fifo``          ``IN_STATUS`` and ``IN_DROPPED``
                        reads. A rise of exactly 65,535
                        between two reads counts as a
                        saturated report
``interrupt``           Set bits of ``IRQ_STATUS`` reads
``meander``             ``MTM_CH``, ``MTM_FIFO`` and
                        ``MTM_FIFO_STATUS`` reads
``record``              Records taken from the ring
``record_path``         ``REC_STATUS``, ``REC_DROPPED``,
                        ``IRQ_STATUS`` reads, ring fill
                        and records across the ring end
``refusal``             ``REFUSAL`` reads, code and window
                        of the address
``reset_in_traffic``    Reset ports, and valids in the
                        first cycle after each reset
``run_config``          Each ``constrained`` run
``start_result``        ``CMD_RESULT`` read after a start
``stop_result``         ``CMD_RESULT`` read after a stop
``update_result``       ``CMD_RESULT`` read after an
                        update
``window_switch``       First ``MTM_CH`` read with symbol
                        sync, coherent length of the
                        channel's profile
======================  ==================================

Array bins are named by their index, so ``bits[0]`` of ``adc_width`` is a
width of 1 bit, and a cross bin joins its two bins with ``_x_``
(``late_x_refused``).

Three bins of ``command_block`` cannot occur and are excluded:
``late_x_accepted`` of starts, ``one_below_x_accepted`` of stops and
``below_x_accepted`` of updates. A command is judged against the writer block
that the host read last, and the writer never moves back, so a block below
that read is below the writer when the command arrives too. The refused
crosses of the other blocks occur when the writer passes the staged block
between the host's read and its command, which ``cmd_edges`` arranges.

The runs hit 167 of the 341 bins (``make coverage``). Three cannot occur, and
the other 171 are listed in ``dv/coverage/unhit.txt`` with their reasons.
Most belong to calibration, the acquisition searches, the second band of the
large build and the meander, whose tests run 10 to 20 ms of signal, and 54
are bins of ``band_config`` and ``run_config``, which only the other
``constrained`` seeds draw. The bins that the eight directed tests aim at are
listed under the test's name, with why ``make coverage`` does not run it
(Coverage, above). The tests named there were picked from what each test sets
out to do, because the simulator gives no per-bin hits for a single test.
The eight notch cases hit 30 of the 31 notch bins, and
``commit_meets.with_break`` stays because ``notch_break`` does not reach it in
its Verilator run. The ten blanker cases hit all 13 blanker bins, so no
blanker bin is listed.

Mutants
-------

``dv/mutants/mutants.py`` draws one-line faults across the units' RTL (51 rows today),
half in control logic, on lines picked with ``shuf`` from a fixed seed. Each
fault comes from a fixed list of operators (invert a condition, swap == and
!=, swap < and <=, swap + and -, drop a term, stuck reset value, off-by-one
constant, flip a bit, swap & and \|). The table lists the id, file, line, old
and new text and the test that should catch each one, and states that these
are deliberate test bugs. ``mutants.py run`` applies each fault to a copy of
the tree and runs its test there. A fault counts as killed only when the test
ran and failed (a cycle watchdog counts), and a build error or a wall-clock
time-out does not. A unit's share joins ``make mutants`` once the unit's own
tests pass.

Status
------

Every entry of the test list runs with ``make test-full``, and every entry
but those flagged ``full`` with ``make test`` (Test list, above). The unit tests of the
common library, the sample input, the correlator lane, the lane scheduler, the
slot NCO bank, the loop processor, the measurement unit and the host interface
pass. ``loop_jitter_short`` is a listed known issue and passes on its two seeds.

Every error, limit and reset test above ran against the wired design on seed
1 (``make test``), and the timing-sensitive ones also on seeds 2 to 4 by hand.
All of them pass on both builds, ``err_reset_core`` included, except two tests
written against faults found at the ports, which failed on the design they
were written on. There ``err_reset_pulse`` failed on both builds, with
assertions of the scheduler, the AXI master, the sample input, the blanker and
the ring firing one cycle after the release, and ``err_stop_tie`` failed at an
update delay of 0, where both channels stopped with reason HOST at the tie. At
delays of 1 and 3 it stopped every channel with LOST. The register slave and
the master drive their valid and ready outputs from registers that the
synchronous reset clears, so the ports are quiet from the first clock edge in
reset, and the testbench checks them from that edge on. Its own hold checks
end at an edge that samples the reset, which only a reset of a single edge
shows.

The mutants of the landed units were run with ``mutants.py run``. Of 25 rows,
19 were killed by their unit tests in the first run. The six survivors were run
again after new checks were added, and five of them are now killed:

* M11 (slot NCO bank) by the check that an error answer carries read data 0,
  on reads of a missing band and of unaligned offsets next to live registers.
* M14 (asynchronous FIFO) by the check that the write side never shows full
  before it has accepted ``DEPTH`` words since its last flush.
* M16 (record writer) by a record that first lacks one word of room and then
  fits with exactly one word to spare.
* M21 and M23 (loop processor) by ``loop_model``, which runs the loop
  processor against the reference model and compares every update and
  annotation bit-exactly. M21 shows on a C/N0 period whose prompt and noise
  powers are equal, and M23 through the CORDIC magnitude of the late arm.

Each new unit drew its share when its own tests first passed: M32 to M34
(FFT correlator), M35 and M36 (FFT), M37 to M39 (meander and time mark), M40
to M42 (acquisition front) and M43 to M45 (calibration). A run of
``make mutants`` on the table of 48 rows in this round killed 45. M33, which
narrows the merge's near test on one side, had survived since the band-limited
code frame changed the correlation shapes, and ``fft_corr_near``, which places
candidates exactly at the near distance on both sides and across the wrap, now
kills it (``python3 dv/mutants/mutants.py run M33``). M51 is a hand-written
row for the notch quadrants (CW notch, above). M45 (generator)
is killed by ``cal_gen``, M44 (sequencer) by ``cal_seq``, and M43, which let a
batch start without waiting for its channels to be idle, by ``cal_seq`` once
its batched run made the releases slow.

Two rows are waived as equivalent. M10 resets the bias table's newest-bank
pointer to 1, which only swaps two banks that both hold zeros with TIC 0, and
sby proves on the table and its mutated copy that every output agrees after a
reset (``mutant_m10_equiv``). M41 changes the reset value of the resampler's
output sample register, which is read only with its valid, so its reset value
never reaches the baseband RAM. A proof of that on the resampler decided the
valid, index and done outputs but not the sample within 12 minutes, so this
waiver rests on the reasoning. M13 left the table when a change of the RAM
wrapper removed its line.

The pulse blanker drew its share of three once its unit tests passed, from
``jsh_blanker`` and from ``jsh_sample_in_regs``, which holds the blanker's
staging registers and its 1-bit refusals. Each row now names the test that
killed it in its first run:

=====  ==============================  =====================================  ===================
Row    Line                            Fault                                  Killed by
=====  ==============================  =====================================  ===================
M52    ``jsh_blanker.sv`` 304          No commit ever loads the mean from     ``blanker_edges``
                                       ``BLANK_MEAN``
M53    ``jsh_sample_in_regs.sv`` 214   Every read answered with 0, and the    ``blanker_regs``
                                       refusal code lost
M54    ``jsh_blanker.sv`` 390          The blanker never releases             ``blanker_merge``
=====  ==============================  =====================================  ===================

M54 passes ``blanker_edges``, because no run of flags there reaches the
maximum length, and ``blanker_merge`` catches it at its release at X 300.

The RTL changes of the blanker's round moved the lines of M01, M02 and M04
(ring) and M48 to M51 (notch) but removed none, so these rows took their new
line numbers only and no row left the table.
Every row of the units whose files changed (input, lane, loop, meas, notch,
acq_front and blanker, 27 rows) was run again with ``mutants.py run``, and
every one is killed except M41, which survives as waived. M48 is
still killed by the assertion of ``jsh_notch`` alone. A run of
``make mutants`` on the table of 51 rows then killed 49, and M10 and M41
survived as waived. It took 209 s with one mutant at a time, under a load of
about 33 on 8 cores.

``loop_model_full`` is the same comparison with the frequency lock included.
It passes, since the metric step of the frequency lock takes the metric and
its target as signed values. The lanes of both comparisons also run with noise
up to the signal level, which moves the spread metrics of the frequency lock
about their thresholds, and some lives lose the carrier in PLL, so that phase
lock is cleared through the loss count. The proofs (Proofs, above) run in CI as ``make
formal``, and ``make coverage`` measures line and branch coverage (Coverage,
above).

The calibration tests ran against the design of the carrier-offset signal
with a curve for every slot, on seed 1 unless a seed is named. Every run is
20.000 ms of test signal from S0 to S1, which each test checks. The DAC check,
both tables and every record of ``cal_exact``, ``cal_run``, the width tests,
``cal_tracking`` and ``cal_batch40`` agree with the model bit for bit on the
builds they were run on. ``cal_batch40`` runs two batches of seven with
windows of 10 epochs and checks both batch blocks. Its model had once seen no
commit, because the testbench read a stop block only from a channel that was
idle when polled, and the second batch had already restarted the channels.
``cal_late_marker_next`` failed on main with the first run's last marker as
``CAL_S0`` and the second run's first marker as ``CAL_S1``, and passes with the
late-marker guard.
``cal_coast_next`` was written against a fault found at the ports and failed
on both builds of the design it was written on, with the first dump of the
tracking channel (sample 6,440, inside an interval that ended at 6,560 on the
small build and 6,566 on the large) not coasted.

The worst code residual of the 14 slots of a band, against the truth script's
expectation for band 0 of the same seed (worst mean residual and the worst
that noise alone gives), is given below. Every row was measured with the
curves fitted over the front end's delays of 0 to 20 ns (Bias calibration,
Curves).

======================  =============  =============  ===============  ==============  ====================================================================
Build and front end     L1 code (ns)   L2 code (ns)   Carrier (cycle)  Truth (ns)      Measured by
======================  =============  =============  ===============  ==============  ====================================================================
Small, 20 MS/s, 1 bit   2.61                          0.0027           2.58 / 1.02     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width1 BUILD=small WIDTH=1``
Small, 20 MS/s, 2 bits  0.57                          0.0015           0.35 / 0.59     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=small``
Small, 20 MS/s, 3 bits  0.32                          0.0009           0.26 / 0.42     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=small WIDTH=3``
Small, 20 MS/s, 4 bits  0.33                          0.0007           0.12 / 0.32     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=small WIDTH=4``
Small, 1 bit, seed 2    0.87                          0.0032           0.77 / 0.85     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width1 BUILD=small WIDTH=1 SEED=2``
Small, 1 bit, seed 3    2.22                          0.0026           1.41 / 0.99     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width1 BUILD=small WIDTH=1 SEED=3``
Small, 2 bits, seed 2   0.76                          0.0019           0.29 / 0.60     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=small SEED=2``
Small, 2 bits, seed 3   0.79                          0.0013           0.44 / 0.65     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=small SEED=3``
Small, 4 bits, seed 2   0.31                          0.0008           0.15 / 0.31     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=small WIDTH=4 SEED=2``
Small, 4 bits, seed 3   0.41                          0.0008           0.10 / 0.35     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=small WIDTH=4 SEED=3``
Small, 3 bits, seed 2   0.45                          0.0008           0.18 / 0.44     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=small WIDTH=3 SEED=2``
Small, 3 bits, seed 3   0.39                          0.0007           0.16 / 0.45     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=small WIDTH=3 SEED=3``
Small, 40 MS/s, 2 bits  0.46                          0.0006           0.22 / 0.52     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_batch40 BUILD=small RATE=40e6 COUNT=7 WINDOW=10``
Small, 40 MS/s, seed 2  0.54                          0.0008           0.22 / 0.46     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_batch40 BUILD=small RATE=40e6 COUNT=7 WINDOW=10 SEED=2``
Large, 20 MS/s, 1 bit   2.35           1.44           0.0030 / 0.0028  2.58 / 1.02     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width1 BUILD=large WIDTH=1``
Large, 20 MS/s, 2 bits  0.60           0.78           0.0015 / 0.0014  0.35 / 0.59     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=large``
Large, 20 MS/s, 3 bits  0.37           0.41           0.0010 / 0.0008  0.26 / 0.42     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=large WIDTH=3``
Large, 20 MS/s, 4 bits  0.39           0.41           0.0008 / 0.0006  0.12 / 0.32     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=large WIDTH=4``
Large, 2 bits, seed 2   0.44           0.85           0.0016 / 0.0015  0.29 / 0.60     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=large SEED=2``
Large, 2 bits, seed 3   0.54           0.65           0.0013 / 0.0015  0.44 / 0.65     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_run BUILD=large SEED=3``
Large, 3 bits, seed 2   0.50           0.37           0.0007 / 0.0010  0.18 / 0.44     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=large WIDTH=3 SEED=2``
Large, 3 bits, seed 3   0.38           0.45           0.0010 / 0.0007  0.16 / 0.45     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width3 BUILD=large WIDTH=3 SEED=3``
Large, 4 bits, seed 2   0.29           0.24           0.0006 / 0.0009  0.15 / 0.31     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=large WIDTH=4 SEED=2``
Large, 4 bits, seed 3   0.29           0.31           0.0007 / 0.0008  0.10 / 0.35     ``make -C dv/tb -f tests/cal.mk cal TEST=cal_width4 BUILD=large WIDTH=4 SEED=3``
======================  =============  =============  ===============  ==============  ====================================================================

Release 1.0 read 5.93, 3.45, 2.19 and 1.06 ns on seed 1 of the small build at
1 to 4 bits. 1 ns on every slot is met at 2, 3 and 4 bits on every run at
20 MS/s, and the carrier residual is within 0.0032 cycle at every width. At
40 MS/s in two batches it is met on both seeds with a half spacing of one
sample (837, 0.026 chip), where a spacing of two samples read 1.39 and
1.22 ns. That spacing is below the 0.05 to 1 chip that the lane's random
tests draw from, and only these two tests run it, with every table and
record bit-exact with the model. At 1 bit the truth script's mean
alone is above 1 ns on seeds 1 and 3 of the small build, and seed 2 passes
with 0.87 ns. At 2 bits the truth script puts the chance that one run misses
at 0.08 on L1 and 0.06 on L2, so the runs above do not prove every seed
(Known issues).
