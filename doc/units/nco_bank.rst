Slot NCO bank
=============

The slot NCO bank (``jsh_nco_bank``) holds the slot tables and bias tables of
every band and turns a Doppler word D and a code correction C into a channel's
carrier and code words. The scheduler asks it for start words and host
updates, and the loop processor sends it one update per closed-loop dump. The
measurement unit looks up the bias table in force for a TIC. The word formulas
are those of the tracking arithmetic chapter, and the registers those of the
NCO window in the interface specification.

======================  ========================================================
Module                  Contents
======================  ========================================================
``jsh_nco_bank``        Register window, slot tables, request arbitration
``jsh_nco_words``       Seven-stage word pipeline with the shared multiplier
``jsh_bias_table``      Staged and committed bias tables of one band
======================  ========================================================

Ports
-----

==========================  ====  ========================  ==============================================
Port                        Dir   Type                      Meaning
==========================  ====  ========================  ==============================================
``i_reg_req``               in    ``reg_req_t``             NCO window access, held until the response
``o_reg_rsp``               out   ``reg_rsp_t``             One response pulse per access
``i_sreq_valid``            in    1                         Scheduler request (start words, host update)
``i_sreq``                  in    ``word_req_t``            Source and update
``o_sreq_ready``            out   1                         Scheduler request taken
``i_lupd_valid``            in    1                         Loop update
``i_lupd``                  in    ``nco_update_t``          Update
``o_lupd_ready``            out   1                         Loop update taken
``o_wrsp_valid``            out   1                         Words, always taken by the scheduler
``o_wrsp``                  out   ``word_rsp_t``            Words with the fields of the request
``i_bias_req``              in    ``bias_req_t``            Band, slot and TIC of a record
``o_bias_rsp``              out   ``bias_rsp_t``            Biases and table TIC, one cycle later
``i_band_active[b]``        in    NUM_BANDS                 A channel of band b is active
``i_slot_in_use[b][i]``     in    NUM_BANDS x 14            An active channel of band b uses slot index i
``i_tic_count[b]``          in    NUM_BANDS x 32            ``TIC_COUNT`` of band b
``i_tic_enabled[b]``        in    NUM_BANDS                 TIC of band b enabled
``o_irq_bias_committed``    out   1                         Pulse when a pending commit takes effect
==========================  ====  ========================  ==============================================

Words
-----

A request takes the slot table values of its band and slot as it enters the
pipeline and leaves seven cycles later. One request enters per cycle. When both
sources wait, they are served in turn, so neither waits more than one cycle
for the other. The pipeline keeps order, so responses come in request order
for each source. A response carries ``src``, ``ch``, ``gen``, ``doppler``,
``apply_block`` and ``stop`` of its request unchanged, and its source is
``WSRC_LOOP`` for a loop update. A request with source ``WSRC_CAL``, the start
of a reserved channel by the calibration sequencer, takes the ratio as 0, so
its code word is the chip rate plus C and its Doppler (the test signal's
carrier offset) aids no code.

The product D x ratio is signed by unsigned and exact in 64 bits. We multiply
D as an unsigned word and subtract 2^32 x ratio for a negative D, which leaves
bits [63:32] of the signed product. Both words are split into 16-bit halves and
the ratio halves again into bytes, so stage 1 forms eight 16 x 8 pieces. Each
half of D and of the ratio is registered twice in stage 0, once for each half
of the other operand, so that every operand bit drives about 16 gates. Only
bits [63:40] of the product are kept, sign-extended to 32 bits, which is the
arithmetic shift of the formula.

=====  ======================================================================
Stage  Work
=====  ======================================================================
0      Operands: D, C, base, spacing, slot number, chip rate, ratio, and the
       multiplier's own copies of D and the ratio
1      Eight 16 x 8 pieces, slot number x spacing (6 x 32 bits),
       base + D, chip rate + C
2      Carrier word, pieces joined into four 16 x 16 partial products,
       ratio taken for the sign correction when D is negative
3      Sum of the two middle products, high product less the correction
4      Carry of the low and middle products into bit 32
5      Bits [63:32] of the product, [63:40] kept
6      Code word: chip rate + C + sign-extended bits [63:40]
=====  ======================================================================

The slot number is ``NCO_FIRST_SLOT`` (5-bit signed) plus the slot index. For
example with the reset value -7, slot index 13 is slot number 6. A slot index
above 13 reads a ratio of 0 and biases of 0, and the scheduler refuses such a
start with BAD_ARG before it gets here.

Registers
---------

The bank answers an access in the cycle after it is seen. A request that is
still valid in its response cycle is taken as the same request, so the host
must drop it or present the next one in the cycle after the response. Bits
[10:9] of the address select the band and bits [8:0] the register, so the
bank decodes the full address and the window offset alike.

An access answers with an error when the band is past the build, the address
is not 4-byte aligned or no register sits at the offset (the holes between
groups, and slot offsets for indices 14 and 15). Reads of
``NCO_FIRST_SLOT`` return [4:0], reads of the bias registers return [15:0]
with the upper bits zero, and a read of ``NCO_COMMIT`` returns 0. Writes to
read-only registers are ignored and answered without error.

A refused write answers with ``refused`` set and the result code in
``rdata[3:0]``, and leaves every register unchanged:

=========================================  ===================================================
Write                                      Refused with
=========================================  ===================================================
Base, spacing, first slot, chip rate       WRITE_LOCKED while ``i_band_active`` of the band
``NCO_RATIO[i]``                           WRITE_LOCKED while ``i_slot_in_use`` of the band
                                           and slot i
Staged code or carrier bias                WRITE_LOCKED while a commit of the band is pending
``NCO_COMMIT`` of TIC T                    BAD_ARG when T > 2^32 - 3, otherwise BUSY while
                                           ``TIC_COUNT`` <= T' + 1, where T' is the band's
                                           last accepted commit, and otherwise
                                           COMMIT_LATE when the TIC is not enabled or
                                           T < ``TIC_COUNT``
=========================================  ===================================================

BAD_ARG is checked first and BUSY before COMMIT_LATE, in the order of the
result code table. The commits of the calibration sequencer name
``TIC_COUNT`` + 1 and are not judged for BAD_ARG. A pending commit shows in
``NCO_BIAS_STATUS`` with bit 0 set and T[23:0] in [31:8]. When it is not
pending the register reads 0.

Bias tables
-----------

Each band has a staged table, written by the host, and two committed banks,
each with the TIC from which it is used. At reset both banks hold zeros with
TIC 0. An accepted commit of TIC T copies the staged table into the older bank
in one cycle, gives it TIC T and makes it the newest. The commit is pending
until ``TIC_COUNT`` exceeds T, and in that cycle ``o_irq_bias_committed``
pulses once. ``NCO_CODE_ACT[i]`` and ``NCO_CARR_ACT[i]`` show the newest bank,
so they show a pending table as soon as its commit is accepted.

A lookup of TIC t returns the newest bank if its TIC is at or below t, and the
older bank otherwise, with ``table_tic`` set to the TIC of the bank used. The
response is registered and follows the request by one cycle, with no valid
bit.

For example, with commits accepted at T = 10 and later at T = 13, a lookup of
TIC 12 returns the table of TIC 10, and a lookup of TIC 13 or later the table
of TIC 13. The bank of TIC 10 is replaced only by the next commit after 13,
which BUSY holds off until ``TIC_COUNT`` reaches 15. By then TIC 12 and
earlier passed the writer at least two TIC periods (34 blocks) ago, and lanes
are never more than 16 blocks behind it, so no record of those TICs is still
being formed. Lookups of TICs below the older bank's TIC are therefore never
made, and two banks are enough.

Assertions
----------

The bank asserts a one-cycle register response, one grant at a time, sources
served in turn while both wait, and requests held stable until taken. Each bias
table asserts that a commit is accepted only when neither busy nor late, that
no staged write happens while a commit is pending, and that the older bank's
TIC never exceeds the newest one's.

Verification
------------

The testbench in ``dv/unit/nco`` keeps its own model of the registers, the
word formulas (64-bit signed arithmetic) and the commit history. It runs for
seeds 1 to 3 with ``make -C dv/unit/nco bank``, and on the small build with
``bank_small``. It covers:

* register reset values, read-back of every register and errors for holes,
  slot offsets past 13, unaligned addresses and missing bands, each with read
  data 0 (including unaligned offsets inside the ratio and bias groups and
  band 0's registers seen through a missing band),
* word formulas for random base, spacing, first slot, chip rate and ratios,
  random D and C, and D of -2^31, 2^31 - 1 and -1, against request order per
  source, with both sources at full rate and at random rates,
* write locks for the band tables and for single slots, with the locked
  registers unchanged,
* commit rules (not enabled, late, exactly at ``TIC_COUNT``, busy until
  ``TIC_COUNT`` exceeds T' + 1, T of 2^32 - 2 and 2^32 - 1 refused with
  BAD_ARG, also while a commit is pending), staged writes refused while
  pending, the status and active registers, and one interrupt per commit,
* a bias lookup in every cycle of the commit phase, for TICs from the older
  bank's TIC on, against the newest table whose TIC is at or below the lookup,
* a reset in mid-traffic and a register read in the first cycle after it.
