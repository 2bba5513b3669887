Interface specification
=======================

This chapter defines everything that can be seen at the ports and registers of
``jsh_top``. A testbench and a reference model can be written from it together
with the unit chapters, which pin the arithmetic. Types, widths and register
offsets are also given in the package ``jsh_pkg``, and the C header
``include/jsh_regs.h`` gives the same offsets to software.

Builds
------

One source gives two builds. The build is selected when the package is
compiled: the define ``JSH_SMALL`` gives the small build, and its absence the
large build. Each build has its own file list in ``rtl/``.

======================  ===========  ===========
Parameter               Large        Small
======================  ===========  ===========
``NUM_BANDS``           2 (L1, L2)   1 (L1)
``NUM_CHANNELS``        48           14
``NUM_LANES``           4            1
======================  ===========  ===========

Band 0 is L1 and band 1 is L2. Ports that exist per band are arrays of
``NUM_BANDS`` entries.

Ports
-----

Every port is synchronous to the clock named in the table. Resets are
synchronous and active low.

Clocks, resets, ADC and DAC
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================  ====  ==============  ==========  ==========================================
Port                        Dir   Width           Clock       Meaning
==========================  ====  ==============  ==========  ==========================================
``i_clk``                   in    1                           Core clock, 333 MHz
``i_rst_n``                 in    1               ``i_clk``   Core reset
``i_adc_clk[b]``            in    NUM_BANDS                   ADC sample clock of band b, up to 40 MHz
``i_adc_rst_n[b]``          in    NUM_BANDS       ADC b       ADC-side reset of band b
``i_adc_valid[b]``          in    NUM_BANDS       ADC b       A sample is present in this cycle
``i_adc_i[b]``              in    NUM_BANDS x 4   ADC b       I code, right-aligned to the band's width
``i_adc_q[b]``              in    NUM_BANDS x 4   ADC b       Q code, right-aligned to the band's width
``o_dac_i[b]``              out   NUM_BANDS x 10  ADC b       Calibration signal, two's complement
``o_dac_q[b]``              out   NUM_BANDS x 10  ADC b       Calibration signal, two's complement
``o_irq``                   out   1               ``i_clk``   Level interrupt
==========================  ====  ==============  ==========  ==========================================

AXI4-Lite slave (registers)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slave runs on ``i_clk`` with a 16-bit byte address and 32-bit data. The
ports are ``i_axil_awaddr``, ``i_axil_awvalid``, ``o_axil_awready``,
``i_axil_wdata``, ``i_axil_wstrb``, ``i_axil_wvalid``, ``o_axil_wready``,
``o_axil_bresp``, ``o_axil_bvalid``, ``i_axil_bready``, ``i_axil_araddr``,
``i_axil_arvalid``, ``o_axil_arready``, ``o_axil_rdata``, ``o_axil_rresp``,
``o_axil_rvalid`` and ``i_axil_rready``. Protection bits are not used.

AXI4 master (system memory)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The master runs on ``i_clk`` with a 40-bit byte address, 64-bit data and
4-bit IDs. Write ports are ``o_axi_awid``, ``o_axi_awaddr``, ``o_axi_awlen``,
``o_axi_awsize``, ``o_axi_awburst``, ``o_axi_awvalid``, ``i_axi_awready``,
``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``, ``o_axi_wvalid``,
``i_axi_wready``, ``i_axi_bid``, ``i_axi_bresp``, ``i_axi_bvalid`` and
``o_axi_bready``. Read ports are ``o_axi_arid``, ``o_axi_araddr``,
``o_axi_arlen``, ``o_axi_arsize``, ``o_axi_arburst``, ``o_axi_arvalid``,
``i_axi_arready``, ``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``,
``i_axi_rlast``, ``i_axi_rvalid`` and ``o_axi_rready``. Bursts are INCR with
``awsize`` and ``arsize`` of 3 (8 bytes), all byte strobes set, and never cross
a 4 KB boundary.

=====  =====================  =====================================
ID     Source                 Direction
=====  =====================  =====================================
0      Snapshot capture       write
1      Record ring            write
2      Acquisition results    write
3      Snapshot readback      read
=====  =====================  =====================================

Writes are arbitrated with capture first, then records, then results, at
burst granularity. Write data follows the order of the accepted addresses.
Responses of different IDs may return in any order.

Sample input and time base
--------------------------

Each ADC cycle with ``i_adc_valid`` high delivers one complex sample. The band
control register sets the width n (1 to 4 bits) and the encoding, and the
codes occupy bits n-1 to 0 of ``i_adc_i`` and ``i_adc_q``. Each component is
converted to the canonical value v, an odd integer:

==================  ===============================  ===========================
Encoding            Raw code r (n bits)              Value v
==================  ===============================  ===========================
sign-magnitude      sign s = r[n-1], magnitude m     (1 - 2s)(2m + 1)
two's complement    x = signed(r)                    2x + 1
offset binary       x = r - 2^(n-1)                  2x + 1
==================  ===============================  ===========================

Bits of ``i_adc_i`` and ``i_adc_q`` above the band's width are ignored.
For n = 1 the three encodings give v = +1 for r = 0 (sign-magnitude and
two's complement) and v = -1 for r = 0 (offset binary). The canonical code
stored in the ring is c = (v - 1) / 2 as a 4-bit two's complement number, so
v = 2c + 1 and v ranges over -15 to +15 for 4-bit input.

The band sample index counts the samples that leave the input FIFO on the core
side. It is 48 bits wide, starts at 0 after a core reset and never jumps back.
Block b of a band covers samples 256b to 256b + 255. The writer block W of a
band is the block that contains the next sample to be written into the ring,
so blocks below W are complete and may be read by lanes. Every stamped command
below is judged against W at the moment the command is executed.

When the input FIFO is full, the ADC side drops the sample and counts it. The
count (16 bits, saturating) travels with the next sample that enters the
FIFO, and the core advances the sample index by exactly that count before the
sample is written. The band then sets its sticky overrun flag and stops every
running channel of the band with status ``INPUT_LOST``. Ring positions of the
dropped samples keep their old contents, and the host must not start a
channel on a block that contains them. The calibration sequencer can start a
batch on such a block after an overrun. The first dump of those channels,
which lies before the window, then holds the ring's old contents, and the
solve is not affected. A saturated count leaves the index short, which the
overrun flag reports.

The time-base generation of a band (8 bits, 0 after a core reset) counts
breaks of its time base. A drop report or an ADC reset starts a break when the
band has delivered at least ``RING_SAMPLES`` (4,096) samples since the
previous report or ADC reset, or since the core reset. A break increments the
generation and raises ``IRQ_TIMEBASE_Bb``. A report or ADC reset that does
not start a break belongs to the break already under way. It still stops the
band's channels, but it leaves the generation alone. A long overrun reports
on nearly every sample that gets through, so stepping on each report would
wrap the 8-bit value within a few microseconds, while records of the old time
base can still be in the chip or unread in the ring. With the rule, two
generation values that are 256 apart lie at least 2^20 samples apart (26 ms at
40 MS/s). For example, an overrun of 500 reports followed after 1,000 clean
samples by another overrun steps the generation once, and a third overrun
after a further 5,000 clean samples steps it again.

Registers
---------

Every register is 32 bits at a 4-byte aligned address. An access to an
address outside the map, or to a register of a band or channel that the build
does not have, returns SLVERR, and reads return 0. Fields not named read 0 and
ignore writes. Reset values are 0 unless given. A write that a unit refuses
(the write-locked and admission rules below) returns SLVERR, leaves the
register unchanged, records the refusal in ``REFUSAL`` and raises
``IRQ_CMD_REFUSED``. Byte strobes other than all ones are treated as a full
write.

Host window (0x0000)
~~~~~~~~~~~~~~~~~~~~

==========  ==============  ====  ===========================================================
Offset      Name            Acc   Fields
==========  ==============  ====  ===========================================================
0x0000      ``ID``          RO    0x4A534801
0x0004      ``BUILD``       RO    [3:0] NUM_BANDS, [7:4] NUM_LANES, [15:8] NUM_CHANNELS
0x0008      ``IRQ_STATUS``  W1C   One bit per interrupt source (table below)
0x000C      ``IRQ_ENABLE``  RW    Same bits; ``o_irq`` is the OR of status AND enable
0x0010      ``REFUSAL``     RO    [3:0] code of the last refused write, [31:16] its address
0x0014      ``SCRATCH``     RW    Free for software
==========  ==============  ====  ===========================================================

===  ======================  ===================================================
Bit  Name                    Set when
===  ======================  ===================================================
0    ``CMD_REFUSED``         A command or register write is refused
1    ``CH_ERROR_STOP``       A channel stops with LOST, OVERRUN or INPUT_LOST
2    ``TIMEBASE_B0``         Band 0 time-base generation increments
3    ``TIMEBASE_B1``         Band 1 time-base generation increments
4    ``REC_DROP``            A record is dropped
5    ``REC_AXI_ERROR``       The record writer stops on an error response
6    ``REC_THRESHOLD``       The write pointer advances with fill at or above threshold
7    ``SYMBOL_OVERFLOW``     The symbol FIFO overflows
8    ``ACQ_DONE``            A search or capture completes
9    ``ACQ_ERROR``           A capture or search is aborted
10   ``CAL_DONE``            A calibration run that committed its tables ends
11   ``CAL_ABORT``           A calibration run that was aborted ends
12   ``BIAS_COMMITTED``      A bias table commit takes effect at its TIC
13   ``NOTCH_B0``            A notch section of band 0 detects a tone
14   ``NOTCH_B1``            A notch section of band 1 detects a tone
15   ``BLANK_B0``            The pulse blanker of band 0 releases (Maximum length)
16   ``BLANK_B1``            The pulse blanker of band 1 releases
===  ======================  ===================================================

A status bit that is set in the same cycle as a write of one to it stays set.

Input window (0x0400 + 0x100 x band)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============  ===================  ====  ===================================================================
Offset        Name                 Acc   Fields
============  ===================  ====  ===================================================================
0x00          ``IN_CTRL``          RW    [1:0] width minus one, [3:2] encoding (0 sign-magnitude, 1 two's complement, 2 offset binary); reset width 2 bits, sign-magnitude
0x08          ``IN_INDEX_LO``      RO    Sample index [31:0]; a read captures [47:32] for ``IN_INDEX_HI``
0x0C          ``IN_INDEX_HI``      RO    Sample index [47:32] captured by the last ``IN_INDEX_LO`` read
0x10          ``IN_STATUS``        RW    [0] overrun, sticky, write one to clear; [1] ADC side in reset; [15:8] time-base generation
0x14          ``IN_DROPPED``       RO    Total dropped samples, saturating at 2^32 - 1
0x18          ``IN_AGC_WINDOW``    RW    AGC window length in samples, reset 65536, minimum 256
0x20-0x2C     ``IN_AGC_I0..3``     RO    I counts of the last complete window in magnitude bins 0 to 3
0x30-0x3C     ``IN_AGC_Q0..3``     RO    Q counts, same bins
0x40          ``NOTCH_GAIN``       RW    [11:0] staged cascade gain G, units 2^-8, reset 256
0x44          ``NOTCH_AT_LO``      RW    Sample of the next commit [31:0]
0x48          ``NOTCH_AT_HI``      RW    [15:0] sample of the next commit [47:32]
0x4C          ``NOTCH_COMMIT``     WO    Any value commits the staged settings at ``NOTCH_AT``; reads 0
0x50          ``NOTCH_STATUS``     RO    [0] commit pending; [1] the last sample out of the cascade was
                                         notched; [2] it lay in the calibration interval; [5:4] detector
                                         state of sections 1 and 0
0x54          ``NOTCH_SATURATED``  RO    Samples with a clamped component, saturating at 2^32 - 1
0x60 + 0x20s  ``NOTCH_CTRL[s]``    RW    Staged settings of section s: [1:0] mode (0 off, 1 fixed, 2
                                         adaptive, 3 automatic); [7:4] K, 2 to 15; [12:8] step shift M; [16]
                                         keep w at a commit; [23:20] window L, 8 to 15; [31:24] threshold T,
                                         units 2^-8. Reset: off, K 5, M 3, keep 0, L 12, T 128
0x64 + 0x20s  ``NOTCH_FREQ[s]``    RW    Staged start or fixed frequency of section s, cycles per sample x
                                         2^32
0x68 + 0x20s  ``NOTCH_W[s]``       RO    Frequency w in force in section s
0x6C + 0x20s  ``NOTCH_PIN[s]``     RO    Mean input power of the last complete window, units 2^-8 of v^2
0x70 + 0x20s  ``NOTCH_POUT[s]``    RO    Mean output power of the last complete window, same units
0xA0          ``BLANK_CTRL``       RW    Staged blanker settings: [0] enable; [6:4] window L, 2 to 5; [12:8]
                                         pre-blank P; [20:16] mean shift A, 4 to 16; [31:24] threshold
                                         ratio R, units 1/16. Reset: off, L 4, P 15, A 16, R 48
0xA4          ``BLANK_POST``       RW    [9:0] staged post-blank Q, reset 32
0xA8          ``BLANK_MAXLEN``     RW    [15:0] staged maximum run length X, 1 to 65,535, reset 4,096
0xAC          ``BLANK_MEAN``       RW    Mean m loaded by the first commit after a core reset, units 2^-22
                                         of v^2, reset 0x0200_0000 (8.0)
0xB0          ``BLANK_LEVEL``      RO    Mean m in force
0xB4          ``BLANK_COUNT``      RO    Samples flagged, modulo 2^32
0xB8          ``BLANK_PULSES``     RO    Detector rises, modulo 2^32
0xBC          ``BLANK_STATUS``     RO    [0] enabled; [1] detector d of the last sample in; [2] flag of
                                         the last sample out; [3] released (continuous interference)
============  ===================  ====  ===================================================================

The AGC bins count the canonical magnitude m = (abs(v) - 1) / 2 in bins m = 0,
m = 1, m = 2 to 3 and m = 4 to 7. They count the samples that leave the pulse
blanker unflagged, ahead of the CW notch, and a window closes after
``IN_AGC_WINDOW`` such samples.

Pulse blanker. Each band has a pulse blanker between the format stage and the
CW notch, specified in the Pulse blanker chapter. Its settings are staging
registers committed by ``NOTCH_COMMIT`` with the notch settings. A value
written outside the range of a field is stored as the nearest end of the
range, and the register reads back what is stored. A ``NOTCH_COMMIT`` write
is refused with CONFIG_REJECTED when ``BLANK_CTRL`` bit 0 is set and the
band's width is 1 bit, after the BUSY and COMMIT_LATE checks. A write of
``IN_CTRL`` with width 1 bit is refused with CONFIG_REJECTED while
``BLANK_CTRL`` bit 0 is set, while a pending commit carries an enable, or
while the blanker is enabled.

CW notch. Each band has two notch sections (s = 0 and 1) between the format
stage and the ring, specified in the CW notch chapter. A K below 2 written to
``NOTCH_CTRL`` is stored as 2 and an L below 8 as 8, and the register reads
back the stored values. The notch registers are staging registers and act only through a
commit. A ``NOTCH_COMMIT`` write is refused with COMMIT_LATE when ``NOTCH_AT``
is below ``IN_INDEX`` at the moment it is judged, and with BUSY while a commit
of the band is pending. An accepted commit applies the staged settings from the
first sample whose index is at or above ``NOTCH_AT`` and clears
``NOTCH_STATUS`` bit 0 there. ``NOTCH_W``, ``NOTCH_PIN``, ``NOTCH_POUT`` and
the detector bits show the state after the last sample that the section
processed.

NCO window (0x0800 + 0x200 x band)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ====================  ====  ============================================================
Offset          Name                  Acc   Fields
==============  ====================  ====  ============================================================
0x000           ``NCO_BASE``          RW    Carrier word of slot number 0, cycles per sample x 2^32
0x004           ``NCO_SPACING``       RW    Carrier word spacing between slot numbers
0x008           ``NCO_FIRST_SLOT``    RW    [4:0] signed slot number of slot index 0, reset -7
0x00C           ``NCO_CHIP_RATE``     RW    Code word at zero Doppler, chips per sample x 2^32
0x010           ``NCO_BIAS_STATUS``   RO    [0] commit pending, [31:8] low bits of the pending commit's TIC number
0x014           ``NCO_COMMIT``        WO    Commit the staged tables from this TIC number on
0x040 + 4i      ``NCO_RATIO[i]``      RW    Code-to-carrier ratio of slot index i, unsigned, units 2^-40
0x080 + 4i      ``NCO_CODE_BIAS[i]``  RW    Staged code bias, [15:0] signed, units 2^-16 chip
0x0C0 + 4i      ``NCO_CARR_BIAS[i]``  RW    Staged carrier bias, [15:0] signed, units 2^-16 cycle
0x100 + 4i      ``NCO_CODE_ACT[i]``   RO    Code bias of the newest committed table
0x140 + 4i      ``NCO_CARR_ACT[i]``   RO    Carrier bias of the newest committed table
==============  ====================  ====  ============================================================

The slot number of slot index i (0 to 13) is ``NCO_FIRST_SLOT`` + i. Its
carrier word is ``NCO_BASE`` + slot number x ``NCO_SPACING`` modulo 2^32.
``NCO_BASE``, ``NCO_SPACING``, ``NCO_FIRST_SLOT`` and ``NCO_CHIP_RATE`` are
write-locked while any channel of the band is active, and ``NCO_RATIO[i]``
while any active channel of the band uses slot index i. Staged biases can be
written at any time except while a commit of the band is pending, when the
write is refused with WRITE_LOCKED.

Bias commit. A write of T to ``NCO_COMMIT`` makes the staged tables of the
band the table used by every record of TIC T and later. It is refused with
BAD_ARG when T is above 2^32 - 3, because ``TIC_COUNT`` never exceeds
2^32 - 1 and such a commit would stay pending or keep the band busy, with
COMMIT_LATE when T is below the band's ``TIC_COUNT`` (the writer has already
written the TIC sample) or the band's TIC is not enabled, and with BUSY while
the previous commit's TIC T' has not been followed by TIC T' + 1, that is
until ``TIC_COUNT`` exceeds T' + 1. Every record of one TIC therefore uses one
table. When ``TIC_COUNT`` passes T, ``IRQ_BIAS_COMMITTED`` is raised and the
commit is no longer pending.

Scheduler window (0x1000)
~~~~~~~~~~~~~~~~~~~~~~~~~

Channels are started, stopped and updated by commands. Software writes the
staging registers, then ``CMD``. The write response of ``CMD`` returns once
the command has been judged, and ``CMD_RESULT`` then holds the outcome. A
``CMD`` write always completes with OKAY, also when the command is refused.
A refusal raises ``IRQ_CMD_REFUSED``.

==========  ===================  ====  ==========================================================================
Offset      Name                 Acc   Fields
==========  ===================  ====  ==========================================================================
0x00        ``CMD``              WO    [3:0] op (1 start, 2 stop, 3 update), [13:8] channel
0x04        ``CMD_RESULT``       RO    [3:0] result code, [7:4] op, [13:8] channel, [23:16] generation of the channel after the command
0x08        ``CMD_CFG``          RW    [0] band, [7:4] slot index, [9:8] profile, [13:12] mode (0 closed loop, 1 open loop, 2 calibration), [31:16] half spacing, units 2^-16 chip
0x0C        ``CMD_BLOCK_LO``     RW    Start, stop or apply block [31:0]
0x10        ``CMD_BLOCK_HI``     RW    Block [39:32]
0x14        ``CMD_DOPPLER``      RW    Carrier Doppler word, signed, cycles per sample x 2^32
0x18        ``CMD_CODE_CORR``    RW    Code word correction, signed, chips per sample x 2^32
0x1C        ``CMD_CODE_CHIP``    RW    [8:0] chip index at the start sample, 0 to 510
0x20        ``CMD_CODE_FRAC``    RW    Chip fraction at the start sample, units 2^-32 chip
0x24        ``CMD_CARR_FRAC``    RW    Carrier phase at the start sample, units 2^-32 cycle
0x30        ``ACTIVE_LO``        RO    Active channels [31:0]
0x34        ``ACTIVE_HI``        RO    Active channels [47:32]
0x38        ``LOAD_KHZ``         RO    Sum of the sample rates of all admitted channels, kHz
0x3C        ``MAX_LAG``          RW    Largest lag in blocks seen by the lag guard since last written
0x40        ``BAND_KHZ0``        RW    Band 0 sample rate, kHz, reset 20000
0x44        ``BAND_KHZ1``        RW    Band 1 sample rate, kHz, reset 20000
0x48        ``CORE_KHZ``         RW    Core clock, kHz, reset 333000
0x4C        ``UPDATE_DELAY``     RW    [3:0] loop update delay in blocks, reset 2, write-locked while any channel is active or draining
==========  ===================  ====  ==========================================================================

Result codes (``cmd_result_e``):

====  ====================  =========================================================================
Code  Name                  Meaning
====  ====================  =========================================================================
0     OK                    Accepted
1     CONFIG_REJECTED       Admission would exceed the lane budget
2     START_LATE            Start block + 14 < W
3     STOP_LATE             Stop block < W
4     BUSY                  Channel active or draining, or a commit or update not yet settled
5     WRITE_LOCKED          A table in use was written (register writes only)
6     UPDATE_LATE           Apply block < W
7     COMMIT_LATE           The named TIC sample is already written (bias commit)
8     BAD_ARG               Channel, band, slot, mode or chip index out of range, or an update of a closed-loop channel
9     NOT_ACTIVE            Stop or update of a channel that is not active
10    RATE_MISMATCH         ``ACQ_RATE`` does not match the snapshot's ``ACQ_CAP_KHZ`` (acquisition search)
====  ====================  =========================================================================

Checks are made in the order of the table, so a command that fails several
rules reports the first of them (BAD_ARG before all others). W is the writer
block of the channel's band.

Admission. Let L be the sum of the band sample rates of all admitted
channels (a channel is admitted from its accepted start until its stop event
has left the event chain). A start is refused with CONFIG_REJECTED when
10 x (L + rate of its band) > 9 x NUM_LANES x ``CORE_KHZ``. A write of
``BAND_KHZx`` or ``CORE_KHZ`` is refused in the same way when the new value
would make 10 x L > 9 x NUM_LANES x ``CORE_KHZ``. For example the large build
at 333000 kHz admits 48 channels at 20 MS/s (10 x 960000 <= 9 x 4 x 333000),
and the small build admits 14 channels at 21.4 MS/s but not at 21.5 MS/s.

Start. The channel must be idle (BUSY otherwise). It starts at sample 256 x
start block with the staged code phase, carrier fraction (carrier cycle count
0), and the words of the NCO chapter computed from ``CMD_DOPPLER`` and
``CMD_CODE_CORR``. Its generation increments. The start event enters the event
chain when the command is accepted. A start block in the future is allowed.

Stop. The channel runs every block below the stop block, and its stop event
carries sample 256 x stop block. A stop block below the start block of a
channel that has not yet run a block stops it at its start block, with sample
256 x start block. A second stop while one is pending replaces
it if both are accepted.

Update. Only for open-loop and calibration channels. The new words take
effect at the first sample of the apply block. A pending update whose apply
block is at or above W is replaced. A pending update whose apply block is below
W but that has not yet been taken by a lane refuses the new update with BUSY,
which software avoids by spacing updates more than 16 blocks apart.

Loop window (0x1800)
~~~~~~~~~~~~~~~~~~~~

The loop profile registers (four profiles at 0x000 + 0x40 x p) and the
thresholds at 0x100 are defined in the loop processor chapter. Per channel,
two read-only words sit at 0x200 + 8 x ch: ``LOOP_CH_STATE`` (state, locks,
C/N0) and ``LOOP_CH_DOPPLER`` (the Doppler word of the last update). A profile
is write-locked while an active channel uses it.

Measurement window (0x1C00)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====================  ====  ===========================================================
Offset              Name                   Acc   Fields
==================  =====================  ====  ===========================================================
0x00                ``MEAS_CTRL``          RW    [0] record writer enable, [1] dump records, [2] status records
0x04                ``RING_BASE_LO``       RW    Ring base [31:0], 64-byte aligned
0x08                ``RING_BASE_HI``       RW    Ring base [39:32]
0x0C                ``RING_SIZE``          RW    Ring size in bytes, multiple of 64, 128 to 2^24
0x10                ``RING_WR``            RO    Hardware write offset in bytes
0x14                ``RING_RD``            RW    Host read offset in bytes
0x18                ``RING_THRESHOLD``     RW    [24:0] fill in bytes that raises ``REC_THRESHOLD``, 0 disables
0x1C                ``REC_DROPPED``        RO    Records dropped, saturating
0x20                ``REC_STATUS``         RW    [0] writer stopped on error, write one to clear and resume; [3:2] BRESP that stopped it
0x40 + 0x20 x b     ``TIC_PERIOD``         RW    TIC period of band b in samples, 4352 to 2^32 - 1
0x44 + 0x20 x b     ``TIC_BASE_LO``        RW    Sample of TIC 0 of band b [31:0]
0x48 + 0x20 x b     ``TIC_BASE_HI``        RW    Sample of TIC 0 [47:32]
0x4C + 0x20 x b     ``TIC_COUNT``          RO    Number of TICs the writer has passed
0x50 + 0x20 x b     ``TIC_CTRL``           RW    [0] enable
==================  =====================  ====  ===========================================================

``RING_BASE``, ``RING_SIZE`` and the TIC registers of a band are write-locked
while the writer or that band's TIC is enabled. A ``RING_SIZE`` write outside
128 to 2^24 is refused with BAD_ARG, and so is a ``MEAS_CTRL`` write that sets
bit 0 while ``RING_SIZE`` is below 128, as it is at its reset value 0.
Enabling a TIC whose base sample lies in a block below the band's W, or below
the band's sample index right after its latest overrun, is refused with
START_LATE.

Writing 0 to ``TIC_CTRL`` stops the band's TIC sequence, and writing 1 while
it is off starts a new sequence at TIC 0. A sequence passes a TIC when the
band's sample index is above the TIC sample in a cycle in which ``TIC_CTRL``
is 1. Neither write takes anything from the TICs already passed. Each still
gets its TIC record, and every channel active at its sample gets its
measurement record, also when the TIC is counted after the write or its lane
runs that block after it. A stopped sequence goes on counting the TICs it has
passed, on the period it was started with, so ``TIC_COUNT`` can still rise
after the clear. Two restarts are refused, because the lanes could not be
shown every TIC they still need. A base in or below the block of the band's
last passed TIC, counted or not, gets START_LATE. While the TICs that one jump
of the index passed are still being counted, only the first of them not yet
counted is taken for this, and a later base that no other START_LATE rule
refuses gets BUSY. A restart gets BUSY while the stopped sequence has a passed
TIC still to count, and while the TIC passed before the previous restart is
still at or above the block of the band's sample index less 16 and the stopped
sequence has passed a TIC too.

Meander window (0x2000)
~~~~~~~~~~~~~~~~~~~~~~~

==============  ====================  ====  ==================================================================
Offset          Name                  Acc   Fields
==============  ====================  ====  ==================================================================
0x000           ``MTM_SYNC``          RW    [15:0] minimum count, [23:16] margin, [31:24] ratio (2^-4); reset 0x1410_00C8
0x004           ``MTM_PATTERN``       RW    [29:0] time-mark pattern, bit 29 first; reset 0x3E37_5096
0x008           ``MTM_MARK``          RW    [4:0] error tolerance, [11:8] miss limit in string lock; reset 0x0000_0203
0x00C           ``MTM_COH``           RW    [4p+3:4p] coherent length in ms after symbol sync for profile p; reset 0x0000_AAAA
0x010           ``MTM_FIFO``          RO    Pops the oldest symbol FIFO entry, 0 when empty
0x014           ``MTM_FIFO_STATUS``   RW    [8:0] level, [16] overflow, sticky, write one to clear
0x100 + 4 ch    ``MTM_CH``            RO    [0] symbol sync, [1] string lock, [2] polarity, [3] candidate, [7:4] symbol phase,
                                            [11:8] returns to bit sync, [12] cause of the last return (1 string limit)
==============  ====================  ====  ==================================================================

The first four registers are write-locked while any channel runs in the unit.
The meander and time mark chapter defines the fields, the FIFO entry and the
rules.

Acquisition window (0x2400)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window runs from 0x2400 to 0x27FF. Offsets not in the table answer
SLVERR. Writes to read-only registers are ignored and answered OKAY. The
capture and search rules, their refusals and the status codes are in the
Acquisition chapter.

==========  =====================  ====  ==========================================================================
Offset      Name                   Acc   Fields
==========  =====================  ====  ==========================================================================
0x00        ``ACQ_CMD``            WO    [1:0] op (1 capture, 2 search, 3 capture abort); op 0 does nothing
0x04        ``ACQ_STATUS``         RO    [1:0] capture state, [2] capture draining, [3] capture waiting, [6:4] capture abort cause, [9:8] search state, [13:12] search cause, [14] search draining
0x08        ``ACQ_CAP_CFG``        RW    [0] band, [12:8] length in ms (1 to 20), reset 0x0000_0100 (band 0, 1 ms)
0x0C        ``ACQ_CAP_KHZ``        RW    [15:0] band sample rate, kHz (8000 to 40000), reset 20000
0x10        ``ACQ_CAP_START_LO``   RW    Start sample S [31:0]
0x14        ``ACQ_CAP_START_HI``   RW    [15:0] start sample S [47:32]
0x18        ``ACQ_CAP_ADDR_LO``    RW    Snapshot address [31:0]; bits 6:0 read 0 (128-byte aligned)
0x1C        ``ACQ_CAP_ADDR_HI``    RW    [7:0] snapshot address [39:32]
0x20        ``ACQ_CAP_COUNT``      RO    Samples taken into the capture buffer by the current or last capture
0x24        ``ACQ_SLOT_MASK``      RW    [13:0] slot indices to search
0x28        ``ACQ_DOPPLER``        RW    [7:0] Doppler centre, signed, units 500 Hz; [15:8] half-width in 500 Hz rows (10 to 80), reset 0x0000_0A00 (0 Hz, 5 kHz)
0x2C        ``ACQ_NC``             RW    [4:0] noncoherent length in 1 ms blocks (1 to the snapshot length), reset 1
0x30        ``ACQ_CFAR``           RW    [15:0] CFAR factor alpha, units 2^-8
0x34        ``ACQ_RESULT_LO``      RW    Result table address [31:0]; bits 5:0 read 0 (64-byte aligned)
0x38        ``ACQ_RESULT_HI``      RW    [7:0] result table address [39:32]
0x3C        ``ACQ_RATE``           RW    Resampler rate R, output samples per input sample x 2^32, reset 0x0D1B7176 (20 MS/s)
0x40        ``ACQ_SHIFT``          RW    [4:0] resampler output shift, reset 14
==========  =====================  ====  ==========================================================================

A write of ``ACQ_CMD`` that is refused follows the rule for refused register
writes above, with the result codes of the command table (BAD_ARG, START_LATE,
RATE_MISMATCH, BUSY, NOT_ACTIVE). An accepted ``ACQ_CMD`` write answers OKAY. The other
registers never refuse a write, and every value is checked when a command
reads it.

A capture writes the snapshot from ``ACQ_CAP_ADDR`` upwards on AXI ID 0, one
byte per sample, in 16-beat bursts (Acquisition, Capture). A search writes one
record of eight 64-bit words per slot of the mask at ``ACQ_RESULT`` + 64 x slot
index, as one 8-beat burst on AXI ID 2 once the slot is done, and raises
``IRQ_ACQ_DONE`` after the response of the last one. The record holds the
slot's four peaks with their code cell, Doppler row, power and the row sum of
their row, and the number of the slot's baseband samples that the front
clipped (Acquisition, Result table). A clipped count well above the few that
noise gives calls for a higher ``ACQ_SHIFT``. A capture or search that ends on an
error raises ``IRQ_ACQ_ERROR`` and gives its cause in ``ACQ_STATUS``.


Calibration window (0x2800)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CAL_CMD`` is shared by the bands. Each band has a block of registers at
0x040 + 0x40 x band and a block of discriminator curves at 0x100 + 0x80 x
band, with one c1 and one c3 for each slot index i (0 to 13). Accesses to a
band past the build and to holes answer SLVERR with read data 0. As in every
window, address bits 1:0 are ignored, so an unaligned address reaches the
aligned register. For example, ``CAL_CURVE_C3[5]`` of band 1 is at 0x1D4.

====================  ======================  ====  ==============================================================
Offset                Name                    Acc   Fields
====================  ======================  ====  ==============================================================
0x000                 ``CAL_CMD``             WO    [1:0] op (1 start, 2 abort), [4] band
0x040 + 0x40 b        ``CAL_CHANNELS``        RW    [5:0] ``CAL_BASE``, first reserved channel; [11:8]
                                                    ``CAL_COUNT``, channels per batch, 1 to 14; [31:16] half
                                                    spacing, units 2^-16 chip. Reset: 0, 14, 1638 (0.05 chip)
0x04C + 0x40 b        ``CAL_LATENCY``         RW    [7:0] loopback delay in samples
0x050 + 0x40 b        ``CAL_TIMEOUT``         RW    Timeout in core cycles, reset 8325000 (25 ms at 333 MHz)
0x054 + 0x40 b        ``CAL_STATUS``          RO    [2:0] phase, [3] S1 seen, [7:4] outcome of the last run,
                                                    [11:8] batch, [13:12] reserved, [29:16] slots solved
0x058 + 0x40 b        ``CAL_S0_LO``           RO    S0 [31:0]
0x05C + 0x40 b        ``CAL_S0_HI``           RO    S0 [47:32]
0x060 + 0x40 b        ``CAL_S1_LO``           RO    S1 [31:0]
0x064 + 0x40 b        ``CAL_S1_HI``           RO    S1 [47:32]
0x068 + 0x40 b        ``CAL_COMMIT_TIC``      RO    T of the last accepted commit
0x06C + 0x40 b        ``CAL_BATCH_BLOCK_LO``  RO    Start block of the running or last batch [31:0]
0x070 + 0x40 b        ``CAL_BATCH_BLOCK_HI``  RO    Start block [39:32]
0x074 + 0x40 b        ``CAL_END_LO``          RO    End of the calibration interval [31:0], reset 0xFFFF_FFFF
0x078 + 0x40 b        ``CAL_END_HI``          RO    End [47:32], reset 0x0000_FFFF
0x07C + 0x40 b        ``CAL_WINDOW``          RW    [7:0] epochs of each batch's window, 10 to 160 in steps of
                                                    10, reset 20
0x100 + 0x80 b + 4 i  ``CAL_CURVE_C1[i]``     RW    c1 of slot index i, signed, units 2^-16 chip, reset -62259
0x140 + 0x80 b + 4 i  ``CAL_CURVE_C3[i]``     RW    c3 of slot index i, signed, units 2^-16 chip, reset 0
====================  ======================  ====  ==============================================================

The phase in ``CAL_STATUS`` is 0 idle, 1 waiting for S0, 2 batch running
(channels started or starting), 3 between batches, 4 committing and 5
stopping (channels, generator and S1). The outcome is 0 before the first run,
1 done, and otherwise the code of the abort cause (Bias calibration,
Aborts): 2 host, 3 channel, 4 ADC reset, 5 input lost, 6 timeout, 7 start, 8 marker. The solved mask has one bit per
slot index and is cleared when a run starts. S0, S1, the commit TIC, the batch
block and the end keep their values until the next run sets them.

A write of ``CAL_CMD`` answers once it is judged. A start is checked in this
order and refused with the first code that applies:

==================  ===================================================================
Code                Refused when
==================  ===================================================================
BAD_ARG             Band past the build, ``CAL_COUNT`` of 0 or above 14,
                    ``CAL_BASE`` + ``CAL_COUNT`` above the channels of the build,
                    reserved channels that overlap those of the other band while it runs,
                    ``CAL_WINDOW`` not a multiple of 10 from 10 to 160, or ``CAL_COUNT``
                    above 10 with ``CAL_WINDOW`` not a multiple of 20
CONFIG_REJECTED     10 x (L + ``CAL_COUNT`` x ``BAND_KHZ``) > 9 x NUM_LANES x
                    ``CORE_KHZ``, with L the admitted load of the scheduler
BUSY                A run of the band is in progress, its generator does not yet read
                    off or has not yet seen its enable low (for example in the first
                    cycles after a core reset), or a reserved channel is not idle
COMMIT_LATE         The band's TIC is not enabled
==================  ===================================================================

An abort of a band without a run is accepted and does nothing, an op other
than 1 or 2 is refused with BAD_ARG, and a read of ``CAL_CMD`` returns 0. ``CAL_CHANNELS``, ``CAL_WINDOW``, the curve
registers, ``CAL_LATENCY`` and ``CAL_TIMEOUT`` of a band are write-locked
(WRITE_LOCKED) while a run of the band is in progress.

A run ends with ``IRQ_CAL_DONE`` when it has committed its tables, or with
``IRQ_CAL_ABORT`` when it was aborted, in both cases once the stop commands of
its channels are answered, its generator reads off and the interval end is
known. Each of those channels stays active until W reaches its stop block,
which W does not do while the sample stream is paused, and a new start of the
band is refused with BUSY until they are idle. The sequence, the start
arithmetic and the abort causes are given in the bias calibration chapter.

Channel window (0x4000 + 0x20 x channel)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========  ================  ====  ===========================================================
Offset      Name              Acc   Fields
==========  ================  ====  ===========================================================
0x00        ``CH_STATE``      RO    [1:0] 0 idle, 1 active, 2 draining; [7:4] last stop reason; [15:8] generation
0x04        ``CH_CFG``        RO    Configuration of the current or last run, layout of ``CMD_CFG``
0x08        ``CH_BLOCK_LO``   RO    Next block of the channel [31:0]
0x0C        ``CH_BLOCK_HI``   RO    Next block [39:32]
==========  ================  ====  ===========================================================

Stop reasons (``stop_reason_e``): 1 host, 2 LOST, 3 OVERRUN, 4 INPUT_LOST,
5 calibration done, 6 calibration abort.

Records
-------

Records are sequences of 64-bit words written to the record ring in system
memory. Word 0 is the header. Bits that a layout below does not name are 0.

==========  =======  ====================================================
Bits        Field    Meaning
==========  =======  ====================================================
[63:56]     type     1 TIC, 2 measurement, 3 dump, 4 string epoch, 5 status
[55:48]     channel  Channel, 0xFF for a TIC record
[47:44]     length   Words including the header
[43:40]     flags    [0] band, [1] coasted, [2] start (status record) or blanked (measurement and dump records), [3] notched at the TIC (measurement record)
[39:32]     tbgen    Time-base generation of the band
[31:0]      seq      Record sequence number
==========  =======  ====================================================

Flag 1 (coasted) is set on the dump record of a dump that the loop processor
coasted, in the calibration interval or for blanking. Flag 2 of a dump record
is set when the dump was coasted for blanking, and flag 2 of a measurement
record when the channel's last dump before the latch was (Loop processor,
Coasting). Status and TIC records carry 0 in flags 1 and 3, and flag 2 only as
the start bit of a status record.

The sequence number counts every record formed, whether written or dropped,
so a gap shows a drop. It starts at 0 after a core reset.

TIC record (type 1, 6 words). Word 1 holds [31:0] the TIC number, [39:32]
band 0 generation and [47:40] band 1 generation. Words 2 and 3 hold the sample
indices of band 0 and band 1 in [47:0], captured in the same core cycle. Word
4 holds the TIC sample in [47:0]. Word 5 holds in [31:0] the number of samples
of the TIC's band that the pulse blanker flagged with an index from the
previous TIC sample of the band (from the core reset for the first) up to this
TIC sample, this one excluded, modulo 2^32 (Pulse blanker, Counters and
status). It is formed once the band's writer has passed the TIC sample and
the count of word 5 is known, so TIC records of one band reach the ring in TIC
order. On the
small build the band 1 fields are 0.

Measurement record (type 2, 8 words), one per active channel and TIC:

=====  ==========================================================================================
Word   Contents
=====  ==========================================================================================
1      [63:32] TIC number, [31:16] C/N0 (2^-8 dB-Hz), [15:8] channel generation, [7:4] slot index, [3:2] tracking state, [1] phase lock, [0] code lock
2      Raw carrier phase: [63:32] cycles, [31:0] fraction (2^-32 cycle)
3      Raw code phase: [63:41] epoch count [22:0], [40:32] chip index, [31:0] fraction (2^-32 chip)
4      [63:32] carrier word, [31:0] code word in force at the TIC sample
5      [63:32] TIC number of the bias table used, [31:16] code bias, [15:0] carrier bias
6      Corrected carrier phase: word 2 minus the carrier bias times 2^16, 64-bit two's complement
7      Corrected code phase: word 3 minus the code bias times 2^16, in the layout of word 3
=====  ==========================================================================================

The corrected code phase treats word 3 as the position epoch x 511 + chip +
fraction. A borrow below chip 0 gives chip 510 of the previous epoch, and a
carry past chip 510 gives chip 0 of the next.

Dump record (type 3, 8 words), one per epoch when dump records are enabled:
word 1 holds [63:32] epoch count, [31:16] the flagged samples of the epoch
(the dump event's two half counts added, saturating at 65,535) and [15:8]
generation, word 2 the epoch
sample in [47:0], and words 3 to 7 the E, P, L, N and first-half P pairs with
I in [63:32] and Q in [31:0], each sign-extended.

String epoch record (type 4, 2 words), one per time mark accepted by the
meander unit: word 1 holds [47:0] the string epoch (the sample of the dump
that completes the mark), [48] the polarity, [49] string lock after the mark
and [63:56] the channel generation. When dump records are enabled the dump
record of the same dump comes first.

Status record (type 5, 2 words), at each start and stop when status records
are enabled: flag 2 is set for a start, and word 1 holds [63:60] the stop
reason and [47:0] the sample of the event.

A record is written into the record FIFO whole or not at all. It is dropped
and counted when the FIFO lacks room for it or the writer is stopped. While
the writer is disabled (``MEAS_CTRL`` bit 0 clear) no record is formed. The
writer copies records into the ring as 64-bit words at ``RING_BASE`` +
``RING_WR``, wrapping at ``RING_SIZE``, and advances ``RING_WR`` past a record
only after every write of that record has a response. A record is written only
when the ring has room for it with one 8-byte word left free, so ``RING_WR``
equals ``RING_RD`` only when the ring is empty. A record that does not fit
waits in the FIFO until the host has read enough. The longest records
(measurement and dump) have 8 words, so every ring size that the registers
accept holds any record. Records of one channel appear in sample order, and the
order across channels is free.

Events inside the chain
-----------------------

The events between lanes, scheduler and the chain stages are internal but the
reference model reproduces their contents, so they are defined here. Their
layout is ``event_t`` in the package.

* Start: written when a start is accepted, with the start sample, the apply
  block set to the start block, and ``start_payload_t`` (staged Doppler and
  code correction, the words of the start and the half spacing) in the low
  bits of the payload.
* Dump: written by the lane when the chip index wraps to 0. The sample is the
  first sample of the new epoch, the epoch field its count, and the apply block
  is the block of that sample plus 1 plus ``UPDATE_DELAY``. Its ``blank``
  field (``blank_counts_t``) holds the samples of the epoch and the flagged
  samples among them, counted separately for the first half (the samples
  whose prompt enters H) and the second half (the rest). The field is 0 in
  other events.
* Latch: written by the lane for the TIC sample of the channel's band, with
  the NCO state at the start of that sample.
* Stop: written when the channel reaches its stop block, or at once for an
  error stop, with the sample 256 x the channel's next block. Its epoch,
  apply block and payload are zero.

Events of one channel enter the chain in sample order. On a tie a dump comes
before a latch at the same sample. Every stage of the chain is on the core
reset, so no event moves while it is low, and a stage's ready may read high in
reset.

Resets
------

A core reset alone resets all core logic, register contents, sample indices,
time-base generations, channel generations and record sequence numbers. While
it lasts, the calibration generators are held off. ``i_rst_n`` is also the
reset of the AXI4 master and the AXI4-Lite slave. AXI4 has one reset for both
ends of an interface, and transfers in flight at the reset are lost (Host
interface), so the interconnect ports and the memory side must be reset with
the core. The AXI ports present no valid and accept no transfer from the
first clock edge at which ``i_rst_n`` is sampled low until the first edge at
which it is sampled high. Before that first edge in reset they keep their last
values.

The pulse blanker of a band returns to its reset settings (disabled) on a
core reset, with its window, delay line, counters and release cleared. An
ADC reset is an input break for it (Pulse blanker, Segments), and it keeps
its settings and mean. The samples in its delay line at a core reset are
lost with the rest of the core pipeline.

The CW notch cascade of a band returns to its reset settings (both sections
off) on a core reset, and keeps its settings, frequencies and detector states
through an ADC reset, which clears its filter memories (CW notch, Input
breaks).

An ADC reset of band b alone flushes that band's FIFO and turns its generator
off. The core then stops the band's running channels with INPUT_LOST and
aborts a calibration of the band. When the reset starts a break of the band's
time base, it also increments the time-base generation and raises
``IRQ_TIMEBASE_Bb``. The sample index continues without a jump, because
samples lost during the reset cannot be counted.

At power-up each band's ADC reset must be low at the first edge of its ADC
clock, whether that clock runs during the core reset or starts later. The
FIFO's write side is then held from that edge on. Before its first ADC reset
the band's ADC side holds whatever state it powered up in.

Each input FIFO runs a reset handshake between its two clocks. Its ADC side
drops the samples offered while either reset is low, on the first 10 ADC edges
after the release of an ADC reset and on up to 7 ADC edges after the release
of a core reset, without counting them and without moving the sample index.
These counts hold for every ADC clock from 8 to 40 MHz with the core clock at
333 MHz.

Requests that meet
------------------

* A register write and read pending together on the AXI4-Lite slave are served
  write first.
* A command and a lane write-back on the same channel in one cycle: the
  command is judged on the state before the write-back.
* A host stop and a LOST stop of one channel: the earlier stop block wins, and
  on a tie the reason is LOST, whichever of the two reaches the scheduler
  first.
* A command of the calibration sequencer and a host ``CMD`` waiting for the
  scheduler in the same cycle: the sequencer's command is judged first.
* A calibration commit and a host access to the NCO window in the same cycle:
  the host access is taken, and the commit waits a cycle.
* A write of one to an interrupt status bit in the cycle it is set leaves it set.
* A ``NOTCH_COMMIT`` write and the sample at which the band's pending commit
  takes effect, in the same cycle: the write is judged on the state before, so
  it is refused with BUSY.
* A notch commit and the calibration interval on one sample: the commit takes
  effect and the sample is bypassed. A commit and an input break on one sample:
  both clear the sections, and the commit's settings apply.
* A commit and an input break on one sample: both start a blanker segment,
  and the commit's settings apply. A commit and the calibration interval on
  one sample: the commit takes effect and the blanker passes the sample.
* A ``NOTCH_COMMIT`` write that enables the blanker and an ``IN_CTRL`` write
  of width 1 bit: the one judged second is refused with CONFIG_REJECTED.
* A notch commit and the last sample of a detection window on one sample: the
  commit acts first, so the old window never closes and its powers are not
  published.
* Records of different channels reach the ring in a free order.
* Responses of different AXI IDs may return in any order.
