Common modules
==============

The units of Silverton-PMC share a small set of building blocks in ``rtl/common``. They are the only place where RAM macros, synchronizers and credit counters are written, so a unit never instantiates a macro or a raw synchronizer itself. Every sequential module takes ``clk`` and the active-low asynchronous reset ``rst_n``, except the RAM wrappers, which hold no control state that needs a reset, and the reset synchronizer, whose reset is its input. Parameters are ``int unsigned``. An index or address width is ``$clog2`` of the count, and it is at least 1 bit when the count is 1.

Each module with a handshake or a state invariant has a checker in ``dv/chk``. The bind file ``dv/chk/slv_common_binds.sv`` binds the checkers by module name, so every instance in the design is checked when you compile it with ``dv/chk/chk.f``.

RAM wrappers
------------

``slv_ram_1p`` is a one-port RAM and ``slv_ram_1r1w`` has one read port and one write port on the same clock. Read data appears in the cycle after the read and holds until the next read. Neither wrapper resets its contents, so you must write a word before you rely on reading it.

.. list-table:: ``slv_ram_1p`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``WORDS``
     - 64
     - Number of words
   * - ``WIDTH``
     - 32
     - Bits per word

.. list-table:: ``slv_ram_1p`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``ram_ce``
     - in
     - 1
     - Access enable
   * - ``ram_we``
     - in
     - 1
     - Write when ``ram_ce`` is high, otherwise read
   * - ``ram_addr``
     - in
     - ``$clog2(WORDS)``
     - Word address, below ``WORDS``
   * - ``ram_wdata``
     - in
     - ``WIDTH``
     - Write data
   * - ``ram_rdata``
     - out
     - ``WIDTH``
     - Read data, registered

``slv_ram_1r1w`` has the same parameters (``WIDTH`` defaults to 64).

.. list-table:: ``slv_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock for both ports
   * - ``ram_ren``
     - in
     - 1
     - Read enable
   * - ``ram_raddr``
     - in
     - ``$clog2(WORDS)``
     - Read address, below ``WORDS``
   * - ``ram_rdata``
     - out
     - ``WIDTH``
     - Read data, registered
   * - ``ram_wen``
     - in
     - 1
     - Write enable
   * - ``ram_waddr``
     - in
     - ``$clog2(WORDS)``
     - Write address, below ``WORDS``
   * - ``ram_wdata``
     - in
     - ``WIDTH``
     - Write data

A read and a write of the same address in one cycle are not allowed on ``slv_ram_1r1w``, because the regfile macros leave the result undefined. The simulation model returns X for such a read, and the checker fails on it. A word written in one cycle can be read in the next.

Implementation
~~~~~~~~~~~~~~

An array of more than 4,096 bits is built from ASAP7 macros when ``SLV_ASAP7_MACROS`` is defined, as it must be for synthesis, because the flow refuses a memory of more than 4,096 bits. ``slv_ram_1r1w`` also places an array of 1,024 to 4,096 bits in macros when each regfile tile holds at least 512 of its bits. A 64 x 64 regfile takes 229 um², and 512 bits of flops with their write enables and read mux take about 350 um². Moving the host port's 2 Kbit RWD buffer into four regfiles removed 1,411 um² of standard cells a port and added 917 um² of macros (``make area``, reduced build). Smaller arrays are flops in every build. Without the define, every array is a plain behavioral array for simulation.

The wrapper picks the macro from ``WORDS`` and ``WIDTH`` alone. It takes the macro that needs the fewest tiles and, between equal counts, the smaller macro. A shape of more than 4,096 bits is refused with an elaboration error when it needs more than 16 tiles or when the tiles would be less than half full. A smaller shape that needs more tiles than that stays in flops. The check runs in both builds, so an unsupported shape fails in simulation and lint as well as in synthesis. Tiles are arranged in rows of words and columns of bits. Address bits above the macro's own address select the row, and the row number of a read is registered to steer the output mux in the next cycle. When ``WIDTH`` is not a multiple of the macro width, the last column is padded with zeros and its spare outputs are ignored. Regfile write masks are tied high.

.. list-table:: Macros the wrappers can place
   :header-rows: 1

   * - Wrapper
     - Macros
   * - ``slv_ram_1p``
     - ``fakeram7_2048x39``, ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram7_128x64``, ``fakeram7_256x32``
   * - ``slv_ram_1r1w``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``

.. list-table:: Arrays of the design and their tiling
   :header-rows: 1

   * - Array
     - Wrapper and shape
     - Macro
     - Tiles per array
   * - Block table
     - ``slv_ram_1p`` 2048 x 39
     - ``fakeram7_2048x39``
     - 1
   * - Snoop filter half
     - ``slv_ram_1p`` 1024 x 256
     - ``fakeram7_256x256``
     - 4 (four rows)
   * - Snoop filter half, reduced build
     - ``slv_ram_1p`` 64 x 256
     - ``fakeram7_64x256``
     - 1
   * - Data buffer bank
     - ``slv_ram_1r1w`` 64 x 256
     - ``fakeregfile_64x64``
     - 4 (four columns)
   * - Tracker payload
     - ``slv_ram_1r1w`` 128 x 67
     - ``fakeregfile_128x64``
     - 2 (two columns)
   * - Tracker payload, reduced build
     - ``slv_ram_1r1w`` 32 x 67
     - ``fakeregfile_64x64``
     - 2 (two columns)
   * - Host port RWD buffer
     - ``slv_ram_1r1w`` 8 x 256
     - ``fakeregfile_64x64``
     - 4 (four columns)

The macro path assumes that a macro's read output holds its value from one read to the next, including through writes on the one-port macros. The ASAP7 fake macros have timing views and no functional model, so this is an assumption about the macro and not a property of the wrapper. If a macro does not hold its output, the wrapper needs a ``WIDTH``-bit hold register per instance.

The wrappers never contain macro models. To lint the macro path, compile with ``+define+SLV_ASAP7_MACROS`` and ``dv/stubs/asap7_macro_stubs.sv``, which contains empty modules with the macro pins. The test of the macro path uses the simulation models in ``dv/unit/common/asap7_macro_models.sv``.

FIFO
----

``slv_fifo`` is a flop FIFO with valid/ready on both sides. Data accepted in one cycle appears at the output in the next, with no bypass. ``in_ready`` is high whenever the FIFO is not full and does not depend on ``out_ready``, so a full FIFO accepts nothing in a cycle in which it is also popped. Any ``DEPTH`` from 1 up is supported. The storage is flops, so keep ``WIDTH`` x ``DEPTH`` at or below 4,096 bits.

.. list-table:: ``slv_fifo`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``WIDTH``
     - 8
     - Bits per entry
   * - ``DEPTH``
     - 2
     - Number of entries

.. list-table:: ``slv_fifo`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and reset
   * - ``in_valid``
     - in
     - 1
     - Input data valid
   * - ``in_ready``
     - out
     - 1
     - FIFO not full
   * - ``in_data``
     - in
     - ``WIDTH``
     - Input data
   * - ``out_valid``
     - out
     - 1
     - FIFO not empty
   * - ``out_ready``
     - in
     - 1
     - Consumer takes ``out_data``
   * - ``out_data``
     - out
     - ``WIDTH``
     - Oldest entry, held until taken
   * - ``fifo_count``
     - out
     - ``$clog2(DEPTH+1)``
     - Entries held

Round-robin arbiter
-------------------

``slv_rr_arb`` grants one of ``N`` requesters. The grant is combinational from ``arb_req`` and a registered pointer, which holds the index of the last winner. The request vector is doubled, the lower copy is masked to the requesters above the last winner, and a find-first-set tree over the double vector picks the winner, which is folded back to ``N`` bits. The pointer moves to the winner only in a cycle in which ``arb_advance`` is high, so you can hold a grant over several cycles without losing your turn. After reset, requester 0 has the highest priority. A requester that stays asserted is granted before ``N`` advances have gone to others.

.. list-table:: ``slv_rr_arb`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and reset
   * - ``arb_req``
     - in
     - ``N``
     - Requests
   * - ``arb_advance``
     - in
     - 1
     - Move the pointer past this cycle's winner
   * - ``arb_grant``
     - out
     - ``N``
     - One-hot grant
   * - ``arb_grant_idx``
     - out
     - ``$clog2(N)``
     - Index of the granted requester, meaningful while ``arb_grant_valid`` is high
   * - ``arb_grant_valid``
     - out
     - 1
     - Any request present

The single parameter ``N`` (default 4) may be 1.

Find first set
--------------

``slv_ffs`` returns the lowest set bit of ``ffs_in``. It is a binary tree of pairs, and its depth grows with ``$clog2(N)`` rather than with ``N``. Inputs that are not a power of two are padded with zeros. When no bit is set, ``ffs_valid`` and ``ffs_onehot`` are zero and ``ffs_idx`` has no meaning.

.. list-table:: ``slv_ffs`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``ffs_in``
     - in
     - ``N``
     - Vector to search
   * - ``ffs_valid``
     - out
     - 1
     - Any bit set
   * - ``ffs_idx``
     - out
     - ``$clog2(N)``
     - Index of the lowest set bit
   * - ``ffs_onehot``
     - out
     - ``N``
     - Lowest set bit alone

Index-only pick
---------------

``slv_ffs_index`` and ``slv_rr_pick`` give the same index and valid outputs as ``slv_ffs`` and ``slv_rr_arb``, without the one-hot vector. Use them where a pick is only read by its index, such as a RAM read address. The find-first tree merges pairs upward and takes the lower half's index when that half has a request, so no one-hot vector is built on the way. Because every module is mapped on its own, an unused one-hot output still costs its cells, and the index-only forms leave it out. At 128 requesters ``slv_rr_pick`` maps to 1,130 cells where ``slv_rr_arb`` maps to 1,682, and ``slv_ffs_index`` to 397 cells where ``slv_ffs`` maps to 602.

``formal/slv_pick_equiv.sby`` proves by induction that each index-only form gives the same outputs as its full form, and that both round-robin pointers stay equal, at 4, 8, 16, 32, 64 and 128 requesters. When no bit is set, ``ffs_idx`` is all ones in both forms.

.. list-table:: ``slv_rr_pick`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and reset
   * - ``pick_req``
     - in
     - ``N``
     - Requests
   * - ``pick_advance``
     - in
     - 1
     - Move the pointer past this cycle's winner
   * - ``pick_idx``
     - out
     - ``$clog2(N)``
     - Index of the picked requester, meaningful while ``pick_valid`` is high
   * - ``pick_valid``
     - out
     - 1
     - Any request present

``slv_ffs_index`` has the ports of ``slv_ffs`` without ``ffs_onehot``.

Credit channel
--------------

A credit channel has a receiver, ``slv_credit_rx``, beside the buffers and a sender, ``slv_credit_tx``, beside the transmitter. The receiver returns credits on ``crd_return``, one a cycle. The sender counts them and spends one for every message.

After reset the receiver owes the sender ``CREDITS`` credits and returns them one a cycle, starting in the first cycle after reset. Every buffer freed adds one credit to the debt. ``crd_free_count`` is the number freed in a cycle, and a credit can be returned at the earliest in the next cycle. The total returned since the last initialisation never exceeds ``CREDITS`` plus the buffers freed since then.

``crd_init`` restarts the channel for a port reset. While it is high the receiver returns nothing, ignores frees and reloads its debt to ``CREDITS``. After it falls, the full count is returned again, one a cycle. You must hold ``crd_init`` until every buffer of the channel is free, because a buffer freed after the fall is counted on top of the full count. Drive the sender's ``crd_init`` in the same cycles, so that it also restarts from zero.

.. list-table:: ``slv_credit_rx`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CREDITS``
     - 8
     - Buffers behind the channel
   * - ``FREE_W``
     - 2
     - Width of ``crd_free_count``

.. list-table:: ``slv_credit_rx`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and reset
   * - ``crd_init``
     - in
     - 1
     - Port reset in progress
   * - ``crd_free_count``
     - in
     - ``FREE_W``
     - Buffers freed this cycle
   * - ``crd_return``
     - out
     - 1
     - One credit returned, a strobe

The sender's count clears to zero at reset and while ``crd_init`` is high, when returns are ignored. ``crd_available`` is high when the count is above zero. A message may be sent only in a cycle in which ``crd_available`` is high, and a returned credit can be spent from the next cycle on. A return and a send in one cycle leave the count unchanged.

.. list-table:: ``slv_credit_tx`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and reset
   * - ``crd_init``
     - in
     - 1
     - Port reset in progress
   * - ``crd_return``
     - in
     - 1
     - One credit returned by the receiver
   * - ``crd_consume``
     - in
     - 1
     - One message sent
   * - ``crd_available``
     - out
     - 1
     - At least one credit held
   * - ``crd_count``
     - out
     - ``$clog2(MAX_CREDITS+1)``
     - Credits held

The single parameter ``MAX_CREDITS`` (default 8) is the most credits the sender can hold.

Reset synchronizer
------------------

``slv_reset_sync`` is the wrapper for reset synchronizers. Its output falls as soon as ``rst_n_in`` falls and rises on the second rising clock edge after ``rst_n_in`` rises.

.. list-table:: ``slv_reset_sync`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock of the domain being reset
   * - ``rst_n_in``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``rst_n_out``
     - out
     - 1
     - Synchronized reset, active low

Checkers
--------

.. list-table:: Checked rules
   :header-rows: 1

   * - Checker
     - Rules
   * - ``slv_fifo_chk``
     - ``fifo_count`` never exceeds ``DEPTH`` and follows every push and pop. ``in_ready`` is high exactly when the FIFO is not full and ``out_valid`` exactly when it is not empty. ``out_data`` and ``out_valid`` hold while ``out_ready`` is low.
   * - ``slv_rr_arb_chk``
     - The grant is one-hot or zero, a subset of the requests, and matches ``arb_grant_idx``. ``arb_grant_valid`` is high exactly when a request is present. A waiting requester is passed over fewer than ``N`` times. ``dv/chk/slv_trk_binds.sv`` also binds it to every ``slv_rr_pick``, with the grant decoded from ``pick_idx``.
   * - ``slv_rr_bound_chk``
     - Bound by the data buffer banks and the memory ports on their own request and grant vectors, so that it does not depend on the arbiter's ``arb_advance``. The data buffer checker binds it to each DRS pick lane, where a pick held back in the cycle of a poison record does not count as a grant. A requester is passed over at most ``N`` - 1 times before its own grant, counting the grants to others in cycles where it asks. A grant made while it does not ask starts the count again. ``formal/slv_rr_bound.sby`` proves the bound for ``slv_rr_arb`` with its pointer moving on every grant, at 2, 3, 4 and 12 requesters.
   * - ``slv_credit_rx_chk``
     - Returns since the last initialisation never exceed ``CREDITS`` plus frees. Frees never exceed the credits returned. Nothing is returned while ``crd_init`` is high.
   * - ``slv_credit_tx_chk``
     - A send has a credit. The count never exceeds ``MAX_CREDITS``, never wraps and follows every return and send.
   * - ``slv_ram_1p_chk``
     - The address is known and below ``WORDS`` on every access. Read data holds between reads.
   * - ``slv_ram_1r1w_chk``
     - Both addresses are known and below ``WORDS`` when used. A read and a write never meet on one address. Read data holds between reads.

The FIFO checker has a parameter ``IN_HOLD``. When it is set, the checker also requires the sender to hold ``in_valid`` and ``in_data`` until ``in_ready``. The bind file leaves it clear, because the logic in front of many FIFOs may withdraw an offer. Where your protocol requires the sender to hold its offer, bind a second ``slv_fifo_chk`` with ``IN_HOLD`` set to that FIFO instance.

The checks for unknown values (``$isunknown``) only have an effect in a four-state simulator. Verilator is a two-state simulator, so they cannot fail there.

Tests
-----

The unit tests are listed in ``dv/unit/common/tests.list`` and run with assertions and the checker binds on. Each test compares the modules with a model of its own in the testbench on fixed seeds and resets in mid-traffic.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Modules and cases
   * - ``common_ram``
     - ``slv_ram_1p`` at 1 x 8, 24 x 12, 64 x 256 and 2048 x 39, ``slv_ram_1r1w`` at 5 x 3, 32 x 64, 64 x 256 and 128 x 64, behavioral path
   * - ``common_ram_macros``
     - The same wrappers on the macro path for every array of the tiling table, plus padded and partial-row shapes (512 x 200, 640 x 40, 200 x 100), a small 16 x 60 array and a 4 x 512 array whose tiles would hold less than 512 bits each (both kept in flops), with a count of the tiles placed
   * - ``common_fifo``
     - ``slv_fifo`` at depths 1, 2, 3, 4, 5 and 8, one case with the held-offer rule checked
   * - ``common_arb``
     - ``slv_ffs`` at 1, 2, 5, 64 and 128 bits, ``slv_rr_arb`` at 1, 2, 3, 8 and 13 requesters
   * - ``common_credit``
     - A channel of ``slv_credit_rx`` and ``slv_credit_tx`` at 1, 7, 16 and 64 credits with port resets through ``crd_init``, and ``slv_reset_sync`` under random reset pulses
