Design overview
===============

Jinsha-GNSS tracks GLONASS L1OF and L2OF FDMA signals. Samples of each band
pass a pulse blanker and an adaptive CW notch and enter a ring in SRAM, and time-shared correlator lanes walk every active
channel through that ring in blocks of 256 samples. Each lane turns a block of
one channel into correlator sums and, at the channel's code epochs, into dump
events. The dumps flow through one ordered event chain (loop processor, then
meander and time-mark unit, then measurement unit) that closes the tracking
loops and writes records to system memory.

.. code-block:: text

   ADC b --> sample input b --> pulse blanker b --> CW notch b --> ring b ----+
   (async FIFO, format, index)  (AGC, blank flags)                (flags)     |  blocks of 256 samples
                                           v
   host cmds --> lane scheduler ----> correlator lanes (NUM_LANES)
                  ^  context RAM          |  dumps, TIC latches
                  |                       v
                  |  words          event FIFO --> loop processor --> meander and
                  +---------- slot NCO bank <--- updates      |       time mark
                                                              v           |
                                          measurement unit <--------------+
                                            | records
                                            v
   AXI4-Lite --> host registers        AXI4 master --> system memory

Units
-----

==========================  =======================  ================================================
Unit                        Module                   Job
==========================  =======================  ================================================
Sample input                ``jsh_sample_in``        Async FIFO, formatting, AGC counters, ring, index
Pulse blanker               ``jsh_blanker``          Pulse detection, pre- and post-blanking, blank
                                                     flags, in the sample input
CW notch                    ``jsh_notch_cascade``    Two adaptive notch sections per band, in the
                                                     sample input
Lane scheduler              ``jsh_lane_sched``       Commands, admission, context RAM, dispatch
Correlator lane             ``jsh_corr_lane``        NCOs, code generator, wipe-off, E/P/L/N sums
Event FIFO                  ``jsh_event_merge``      Merge of scheduler and lane events
Slot NCO bank               ``jsh_nco_bank``         Slot tables, words, code aiding, bias tables
Loop processor              ``jsh_loop_proc``        Discriminators, loop filters, locks, C/N0
Meander and time mark       ``jsh_meander``          Symbol sync, symbols, time mark, string epochs
Measurement                 ``jsh_meas``             TICs, records, record FIFO and ring writer
Host interface              ``jsh_host_regs``        AXI4-Lite registers and interrupts
AXI master                  ``jsh_axi_master``       Write arbitration and readback reads
Calibration generator       ``jsh_cal_gen``          Test signal on the DAC outputs, one per band
Calibration sequencer       ``jsh_cal_seq``          Calibration runs, bias table commits
Acquisition front           ``jsh_acq_front``        Snapshot capture, readback, mixing, resampling
FFT correlator              ``jsh_fft_corr``         Code and Doppler search, CFAR, top four peaks
FFT                         ``jsh_fft``              1,024-point SDF FFT, three in the correlator
==========================  =======================  ================================================

Acquisition runs beside tracking and shares only the sample input tap, the slot
tables and the AXI master with it. A capture writes a snapshot of one band to
system memory, and a search reads it back slot by slot, so a search never
holds up a lane.

Time base
---------

Every time-related quantity is a sample index of one band. Block boundaries,
code epochs, TICs, channel starts and stops, and the block at which an NCO
update takes effect are all sample indices, and commands are judged against the
band's writer position. So every dump and record follows from the sample stream
and the stamped commands, and the reference model reproduces them without any
knowledge of internal timing. The arithmetic is given in the tracking
arithmetic chapter, and the ports, registers and records in the interface
specification.

Throughput
----------

A lane correlates one sample per core cycle and spends at most 8 cycles
switching between blocks. The large build has four lanes, so 1,332 MS/s of
capacity against 960 MS/s for 48 channels at 20 MS/s. The admission rule keeps
the load under 90% of the capacity, and the lag guard stops a channel before
the writer can overwrite a block it has not read.
