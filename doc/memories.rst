Memories and FIFOs
==================

Every RAM of the block sits behind one of two wrappers, ``tdy_ram_1p`` and
``tdy_ram_1r1w``. Queues of control words use the flip-flop FIFO ``tdy_fifo``,
or ``tdy_fifo_ram`` when they hold more than 4,096 bits. The wrappers hide the
difference between the simulation model and the ASAP7 macros, so a unit never
instantiates a macro itself.

RAMs of one port
----------------

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Size
     - Organisation
     - Wrapper
   * - Replay buffer
     - ``tdy_dll``
     - 16 KB (32 KB on even ports)
     - 512 x 256 bit (512 x 512 bit)
     - ``tdy_ram_1p``
   * - Replay start table
     - ``tdy_dll``
     - 5,120 bit
     - 512 x 10 bit
     - ``tdy_ram_1r1w``
   * - Receive buffer
     - ``tdy_rxq``
     - 32 KB (even ports), 16 KB (odd ports)
     - 512 or 256 x 512 bit
     - ``tdy_ram_1r1w``
   * - Read-return buffer
     - ``tdy_inb``
     - 64 KB
     - 1,024 x 512 bit
     - ``tdy_ram_1r1w``
   * - Completion buffer
     - ``tdy_cpl``
     - 4 KB
     - 64 x 512 bit
     - ``tdy_ram_1r1w``
   * - Transmit posted FIFO
     - ``tdy_ord_tx``
     - 2 KB
     - 32 x 512 bit
     - ``tdy_ram_1r1w``
   * - Write staging buffer
     - ``tdy_inb``
     - 1 KB
     - 16 x 512 bit
     - ``tdy_ram_1r1w``
   * - Transmit completion data
     - ``tdy_ord_tx``
     - 1 KB
     - 16 x 512 bit
     - ``tdy_ram_1r1w``
   * - Read request queue
     - ``tdy_inb``
     - 20,864 bit
     - 128 x 163 bit
     - ``tdy_ram_1r1w`` in ``tdy_fifo_ram``

The sizes are parameters of the units. The layout build uses two ports with
every buffer at 4 KB. The read request queue has one entry per read slot in
every build.

Wrapper behaviour
-----------------

Both wrappers register their read data, so ``o_rdata`` carries the addressed
word in the cycle after the read. It is only valid in that one cycle. The
macros drive their outputs unknown when not read, so a unit that needs the word
later must capture it.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Access per cycle
     - Read latency
     - Notes
   * - ``tdy_ram_1p``
     - one read or one write (``i_en``, ``i_we``, ``i_addr``)
     - 1 cycle
     - no write mask, because the ``fakeram7`` macros have none.
       ``o_rdata`` is not defined after a write.
   * - ``tdy_ram_1r1w``
     - one write and one read (``i_we``/``i_waddr``, ``i_re``/``i_raddr``)
     - 1 cycle
     - a read of the address being written in the same cycle returns the
       old word

Neither wrapper has a reset, and the contents after reset are unknown. Units
must track which lines hold data.

Macro mapping
-------------

Arrays of at most 4,096 bits stay as flip-flops in every build. Larger arrays
map to ASAP7 macros when ``SYNTHESIS`` is defined (the OpenROAD flow defines it
for its slang front end). Defining ``TDY_RAM_MACROS`` selects the same mapping
in simulation, using the behavioural models in ``rtl/macros`` under the macro
names. The flow reads the macros as black boxes from their Liberty views, so
those models never reach the netlist.

The wrappers tile the array in width and depth. Unused bits of the last column
are written with zeros and dropped on read. The upper address bits select the
row (chip enable for ``tdy_ram_1p``, read and write enables for
``tdy_ram_1r1w``), and the row of the last read is registered to select the
output.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Array shape
     - Macro
     - Tiles (columns x rows)
   * - ``tdy_ram_1p``
     - width >= 128, depth <= 64
     - ``fakeram7_64x256``
     - ceil(W/256) x 1
   * - ``tdy_ram_1p``
     - width >= 128, depth > 64
     - ``fakeram7_256x256``
     - ceil(W/256) x ceil(D/256)
   * - ``tdy_ram_1p``
     - width < 128
     - ``fakeram7_128x64``
     - ceil(W/64) x ceil(D/128)
   * - ``tdy_ram_1r1w``
     - depth <= 32
     - ``fakeregfile_32x46``
     - ceil(W/46) x 1
   * - ``tdy_ram_1r1w``
     - 32 < depth <= 64
     - ``fakeregfile_64x64``
     - ceil(W/64) x 1
   * - ``tdy_ram_1r1w``
     - depth > 64
     - ``fakeregfile_128x64``
     - ceil(W/64) x ceil(D/128)

This gives the following macros per port. The layout build sets every buffer
to 4 KB (64 x 512 bit, or 128 x 256 bit for the replay buffer of an odd port).

.. list-table::
   :header-rows: 1

   * - RAM
     - Full size
     - Layout build
   * - Replay buffer
     - 2 x ``fakeram7_256x256`` (two rows), 4 on even ports (two columns,
       two rows)
     - 1 x ``fakeram7_256x256`` (half the words used), 2 x
       ``fakeram7_64x256`` on even ports
   * - Replay start table
     - 4 x ``fakeregfile_128x64`` (four rows, 54 bits unused)
     - flip-flops
   * - Receive buffer
     - 32 x ``fakeregfile_128x64`` (8 columns, 4 rows) on the even ports,
       16 x ``fakeregfile_128x64`` (8 columns, 2 rows) on the odd ports
     - 8 x ``fakeregfile_64x64``
   * - Read-return buffer
     - 64 x ``fakeregfile_128x64`` (8 columns, 8 rows)
     - 8 x ``fakeregfile_64x64``
   * - Completion buffer
     - 8 x ``fakeregfile_64x64``
     - 8 x ``fakeregfile_64x64``
   * - Transmit posted FIFO
     - 12 x ``fakeregfile_32x46`` (40 bits unused)
     - 8 x ``fakeregfile_64x64``
   * - Write staging buffer
     - 12 x ``fakeregfile_32x46`` (half the words unused)
     - 8 x ``fakeregfile_64x64``
   * - Transmit completion data
     - 12 x ``fakeregfile_32x46`` (half the words unused)
     - 8 x ``fakeregfile_64x64``
   * - Read request queue
     - 3 x ``fakeregfile_128x64`` (29 bits unused)
     - 3 x ``fakeregfile_128x64``

The refusal queue of ``tdy_axi_out_refq`` (one per block) has two arrays
above 4,096 bits, the queue head (256 x 17 bit) and the link words (256 x 25
bit). Each maps to 2 x ``fakeregfile_128x64`` (two rows, 39 bits unused or
more). Its newest-entry and queue-tail tables (256 x 8 bit each) stay
flip-flops.

The Verilog models shipped with the platform do not match the ``fakeregfile``
Liberty and LEF views, which have separate read and write ports (``rclk``,
``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``,
``wdata_in``, ``wmask_in``). The wrapper connects to the Liberty pins, ties both
clocks to ``i_clk`` and ties ``wmask_in`` high. The platform ``fakeram7`` models
also OR new data into the old word on a write, so our own models in
``rtl/macros`` are used in simulation instead.

The macros do not document what a read of the word being written returns. Our
model returns the old word, matching the flip-flop path. No unit should depend
on it, and the transmit posted FIFO never reads a line in the cycle it is
written.

FIFO
----

``tdy_fifo`` keeps ``DEPTH`` words of ``WIDTH`` bits in flip-flops. Any depth of
at least one is allowed, and it does not need to be a power of two. Pointers
wrap at ``DEPTH``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_push_valid``, ``i_push_data``, ``o_push_ready``
     - in, in, out
     - a word is written when valid and ready are both high
   * - ``o_pop_valid``, ``o_pop_data``, ``i_pop_ready``
     - out, out, in
     - the oldest word, removed when valid and ready are both high
   * - ``i_flush``
     - in
     - synchronous clear of every word
   * - ``o_count``
     - out
     - words held, from 0 to ``DEPTH``

``o_push_ready`` is low whenever the FIFO is full, even if a word is popped in
the same cycle. This keeps the ready path free of the pop side, so a full FIFO
takes one idle cycle before it accepts again. Push and pop in the same cycle
are allowed at any other fill level, so a FIFO that is never full runs at one
word per cycle. The pop data is a multiplexer of the flip-flops, not a register.

A pop in the flush cycle completes normally and its word is delivered. A push
in the flush cycle is dropped. After reset the FIFO is empty, and the words
themselves are not reset. Note that ``o_push_ready`` stays high while
``i_rst_n`` is low and pushes are lost, so a unit that exposes a FIFO input as
its own port must hold its ready low in reset itself.

A ``tdy_fifo`` whose ``WIDTH x DEPTH`` is above 4,096 bits stops elaboration.
The check is a ``$fatal`` together with an instance of a module that does not
exist, because Verilator runs with ``-Wno-fatal`` in the unit scripts and would
only warn on the ``$fatal``. Verilator, slang and Yosys all stop on it.

``tdy_fifo_ram`` has the ports and the flush and ready rules of ``tdy_fifo``
and keeps its words in a ``tdy_ram_1r1w`` of ``DEPTH`` words. A ``tdy_fifo`` of
three words after the RAM holds the words read ahead, so the pop data still
comes from flip-flops. A word pushed while the RAM and the read in flight are
empty goes straight to that output stage, so an empty queue passes a word in
one cycle like ``tdy_fifo``. Otherwise a word needs three cycles from push to
pop. A read is issued while the output stage and the read in flight hold fewer
than three words, which keeps one word per cycle without a path from
``i_pop_ready`` to the RAM.

Queues held in flip-flops are kept small by storing only what is used. The
completion queue of ``tdy_rxq`` has one entry per line of its region up to
the flip-flop limit, and the completion region has infinite data credits, so
its entries leave out the credit count (29 instead of 38 bits). That is
3,857 bits for the 133 lines of the odd ports, and 4,089 bits for 141 of the
268 lines of the even ports (Inbound receive path, Regions).

Verification
------------

``dv/unit/common`` checks the FIFO at depths 1, 3, 4, 5 and 16 and
``tdy_fifo_ram`` at depths 5, 32 and 150 against a queue model with random
push, pop and flush, and both RAM wrappers against array
models at the shapes of the table above, including read-during-write on the two
port RAM. The same testbench is built twice, once with flip-flops and once with
``TDY_RAM_MACROS`` so the tiling and the macro models are exercised.

.. code-block:: sh

   verilator --binary --assert -j 8 --top-module tb_common -Mdir /tmp/build_tx/common \
     rtl/macros/*.sv rtl/tdy_fifo.sv rtl/tdy_fifo_ram.sv rtl/tdy_ram_1p.sv rtl/tdy_ram_1r1w.sv \
     dv/unit/common/tb_common.sv && /tmp/build_tx/common/Vtb_common +verilator+seed+1

Add ``-DTDY_RAM_MACROS`` for the macro build. The ``inb_rd`` unit test is
also built both ways, so the read-return buffer (1,024 x 512 bit, eight rows
of macros) and the read request queue run on the macro models under the
read path's own traffic. The assertions in ``tdy_fifo``
check the count bounds, that nothing is pushed when full or popped when empty,
and that the count agrees with the pointers. For ``tdy_fifo_ram`` the model
accepts a word up to two cycles late on the pop side and flags a longer wait.
Its assertions check that the count is the sum of the RAM, the read in flight
and the output stage, and that a read always finds room in the output stage.
