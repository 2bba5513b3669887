Common library
==============

Every unit builds its memories, FIFOs and clock crossings from the modules in
``rtl/common``. RAMs and synchronizers only appear behind these wrappers, so the
mapping to PDK macros and the synchronizer cells can change in one place.

RAM wrappers
------------

``jsh_ram_sp`` is a single-port RAM and ``jsh_ram_1r1w`` has one read port and
one write port on one clock. Both take ``DEPTH`` and ``WIDTH`` and read with a
latency of one cycle. Neither has a reset, so a unit must not read a word it has
not written.

.. list-table:: ``jsh_ram_sp`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_clk``
     - in
     - Clock
   * - ``i_en``
     - in
     - Access this cycle (read, or read and write)
   * - ``i_we``
     - in
     - Write ``i_wdata`` to ``i_addr`` (with ``i_en``)
   * - ``i_addr``
     - in
     - Word address, below ``DEPTH``
   * - ``i_wdata``
     - in
     - Write data
   * - ``o_rdata``
     - out
     - Word read by the last access, one cycle later

.. list-table:: ``jsh_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_clk``
     - in
     - Clock
   * - ``i_we``, ``i_waddr``, ``i_wdata``
     - in
     - Write port
   * - ``i_re``, ``i_raddr``
     - in
     - Read port
   * - ``o_rdata``
     - out
     - Word read by the last read, one cycle later

The rules a unit may rely on:

* A write cycle of ``jsh_ram_sp`` also reads, and returns the old word of that
  address (read first).
* A read of ``jsh_ram_1r1w`` at the address written in the same cycle returns
  the old word. The new word can be read from the next cycle on.
* ``o_rdata`` holds its value until the next read.

An array of up to 4,096 bits is built from flops. A larger one is tiled from
the ASAP7 platform macros, in width by columns and in depth by rows. The row of
a read is registered and selects the output word. Unused columns and rows are
left in place, so a shape that fits the macros well saves area.

.. list-table:: Macro mapping above 4,096 bits
   :header-rows: 1

   * - Wrapper
     - Condition
     - Macro
     - Example
   * - ``jsh_ram_sp``
     - ``DEPTH`` of 2,048 or more
     - ``fakeram7_2048x39``
     - 20,480 x 16 uses 10 rows of 1 column
   * - ``jsh_ram_sp``
     - ``WIDTH`` up to 32
     - ``fakeram7_256x32``
     - 300 x 20 uses 2 rows
   * - ``jsh_ram_sp``
     - otherwise
     - ``fakeram_256x64``
     - the 256 x 64 ring bank is one macro
   * - ``jsh_ram_1r1w``
     - ``DEPTH`` up to 64
     - ``fakeregfile_64x64``
     - 48 x 532 contexts use 9 columns
   * - ``jsh_ram_1r1w``
     - otherwise
     - ``fakeregfile_128x64``
     - the 512 x 64 record FIFO uses 4 rows

The register-file macros have a write mask, which the wrapper ties to all ones.
``rtl/macros`` holds our own behavioural models of these five macros with the
platform's module and pin names. They are listed in ``rtl/sim_macros.f`` for
simulation and lint only, and synthesis takes the macros from their Liberty
files.

Synchronizer
------------

``jsh_sync`` carries a level into another clock domain through ``STAGES`` flops
(two by default) and resets to ``RESET_VALUE``. Each bit is synchronized on its
own, so a bus must be Gray coded or held stable until it has settled.

Synchronous FIFO
----------------

``jsh_sync_fifo`` has valid/ready handshakes on both sides and holds
``DEPTH`` words. ``o_ready``, ``o_valid`` and ``o_data`` come from registers,
and ``o_count`` gives the number of words held, which a producer can use to
push a group of words only when all of them fit.

.. list-table:: ``jsh_sync_fifo`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock and synchronous reset
   * - ``i_valid``, ``i_data``, ``o_ready``
     - in, in, out
     - Push side, a word moves when valid and ready are both high
   * - ``o_valid``, ``o_data``, ``i_ready``
     - out, out, in
     - Pop side
   * - ``o_count``
     - out
     - Words held, 0 to ``DEPTH``

Without ``USE_RAM`` the words are flops and a word pushed into an empty FIFO is
valid at the output in the next cycle. With ``USE_RAM`` the words sit in a
``jsh_ram_1r1w`` of ``DEPTH`` words and the first word takes three cycles to
reach the output. A skid register catches the word still coming out of the RAM
when the consumer stalls, so the FIFO takes one push and one pop in every cycle.
This needs ``DEPTH`` of at least 4. We use it for the event FIFO (128 words of
an event) and the record FIFO (512 x 64 bits).

A reset empties the FIFO. ``o_ready`` and ``o_valid`` are low while
``i_rst_n`` is low and in the first cycle after it, so no word moves then.

Asynchronous FIFO
-----------------

``jsh_async_fifo`` crosses ``WIDTH``-bit words from a write clock to a read
clock. ``DEPTH`` is a power of two and at least 4. The pointers cross as Gray
codes through ``jsh_sync``, and the words sit in a flop array that the read side
reads through a mux, so ``o_rdata`` is valid together with ``o_rvalid``.

.. list-table:: ``jsh_async_fifo`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_wclk``, ``i_wrst_n``
     - in
     - Write clock and its synchronous reset
   * - ``i_wsync_rst_n``
     - in
     - Synchronous reset of the write side's synchronizers alone
   * - ``i_wvalid``, ``i_wdata``, ``o_wready``
     - in, in, out
     - Write handshake
   * - ``o_wfull``
     - out
     - FIFO full as the write side sees it
   * - ``o_wflush``
     - out
     - Write side held by a reset of either side
   * - ``i_rclk``, ``i_rrst_n``
     - in
     - Read clock and its synchronous reset
   * - ``o_rvalid``, ``o_rdata``, ``i_rready``
     - out, out, in
     - Read handshake
   * - ``o_rempty``
     - out
     - FIFO empty as the read side sees it
   * - ``o_rflush``
     - out
     - Read side held by a reset of either side

The write side accepts a word when ``o_wready`` is high, that is when the FIFO
is not full and the side is not held. A producer that cannot wait, such as an
ADC, can tell a full FIFO (``o_wfull``) from a flush (``o_wflush``) and count
only the first as a drop.

Reset of one side
~~~~~~~~~~~~~~~~~

A reset of either side alone flushes the FIFO. Each side runs a small
handshake (``jsh_reset_handshake``) with the other. A local reset starts an
episode in which the side raises ``busy`` and holds itself. It then raises a
request and waits until the other side has echoed it, and drops the request
and waits until the echo has gone low again. Only then does ``busy`` fall. The
other side holds itself while it sees ``busy``. Because the episode lasts until
the echo has been seen, even a one-cycle reset holds both sides at a common
moment, with both pointers at zero, and the FIFO is empty afterwards. A reset
during an episode starts it over.

Note these consequences for a unit:

* A held side accepts nothing. This covers its own reset, the first cycle after
  it, the rest of its episode, and the other side's episode.
* The other side learns of a reset after two or three of its own clock cycles.
  Words it accepts in that window are flushed with the rest.
* The episode ends about six cycles of each clock after the reset is released.
  Both clocks must run for it to end.

The synchronizers inside the handshake reset to one. A local reset can
therefore only delay an episode or hold a side longer, and never makes the
other side look as if it had answered.

The write side has two resets. ``i_wrst_n`` resets its handshake state, its
pointers and the full flag, and holds the side. ``i_wsync_rst_n`` resets only
its synchronizers (the three of the handshake and the read pointer's). It
must be low only while ``i_wrst_n`` is low, and it must be low at the last
edge of every ``i_wrst_n`` reset, so that each episode starts from
synchronizers at one. The read side uses ``i_rrst_n`` for both.

The second reset is there for a reset port that must not reach a synchronizer
flop (Synthesis, Clock crossings). The sample input registers ``i_adc_rst_n``
once, drives ``i_wrst_n`` with the port and the copy together and
``i_wsync_rst_n`` with the copy. The write side is then held from the first
edge at which the port reads low, even if the copy still has its power-up
value, and is released one edge after the port rises. At such a first edge the
synchronizers are not yet reset and shift once, so the read side can see one
more echo value that means nothing. This is harmless, because the write side is
busy from that edge on and starts its episode again at the next edge.

Reset history for assertions
----------------------------

``jsh_reset_seen`` tells the concurrent assertions of a module when to hold
off around a core reset. Each module whose assertions need it instantiates it
in its own ``ifndef SYNTHESIS`` section, and the whole file is inside
``ifndef SYNTHESIS`` too, so synthesis never reads it.

.. list-table:: ``jsh_reset_seen`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock and synchronous reset of the module that checks
   * - ``o_reset_done``
     - out
     - Reset high now and at the edge before
   * - ``o_past_valid``
     - out
     - ``o_reset_done`` and the reset also high two edges before

A property goes in ``disable iff (!reset_done)`` when it looks at one edge
only, because the values it samples at the first edge in reset date from
before the reset. A property that uses ``$past``, ``|=>`` or ``$stable`` goes
in ``disable iff (!past_valid)`` instead, so that a reset of a single edge
never compares a value from before the reset with one after it. For example,
with the reset low only at edge 10, ``o_reset_done`` is low at edges 10 and 11
and ``o_past_valid`` at edges 10 to 12. Properties of another clock domain,
such as those of the generator on the ADC clock, keep their own reset there.

Tests
-----

``dv/unit/common`` has one testbench per module, each run over three seeds by
``make test`` (lines ``common_*`` of ``dv/tests.list``). The RAM testbenches
compare random traffic with a reference array in flops and in every macro
shape, including the old word on a write and on a same-address read. The
synchronous FIFO testbench runs random rates, resets of one to three cycles in
mid-traffic with an access in the first cycle after each, a fill to ``DEPTH``
and a stretch of one push and one pop per cycle, in flop and RAM builds up to
the record and event FIFO sizes. The asynchronous FIFO testbench runs the write
clock slower than, faster than and close to the read clock, with resets of each
side in mid-traffic. It gives the write side a reset and a copy of it
registered once, the two together on ``i_wrst_n`` and the copy on
``i_wsync_rst_n``. It checks that no word is lost, repeated, reordered or left
over after a flush, that a side accepts nothing in its own reset and the cycle
after, and that it accepts nothing once the other side has been in reset for
four of its cycles. On the write side it also checks that ``o_wready`` is high
exactly when neither ``o_wfull`` nor ``o_wflush`` is, and that ``o_wfull``
never shows before ``DEPTH`` words have been accepted since the last flush.
