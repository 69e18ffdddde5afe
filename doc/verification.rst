Verification
============

The top-level testbench drives every port of ``slv_top`` from bus-functional
models and checks each response against an untimed reference model. The
reference model and the tests are written from the Interface specification and
the Register reference only. Unit testbenches live beside their units in
``dv/unit/`` and are described there.

Testbench
---------

The testbench top is ``slv_tb`` in ``dv/tb/slv_tb.sv``. It instantiates the
device, one host model per host port, one AXI4 memory model per memory port and
a control interface that carries the clock, the global reset, APB and the
link-side port reset requests. The tests are methods of the class
``slv_tb_tests``, which holds the APB requester, the fabric manager tasks and
the final verdict.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - What it does
   * - Host model
     - ``dv/tb/slv_tb_host.sv``
     - Counts the device's credit strobes from zero after every reset and sends
       only while it holds a credit. Draws free tags at random or last freed
       first, and may reuse a tag in the cycle after its response. Grants the
       device 16 NDR, 16 DRS and 8 BISNP credits, one per cycle with random
       gaps and random periods of withholding. Holds NDR, DRS and BISNP ready
       low at random. Answers BIInv with BIAck. Can send a duplicate tag or a
       request without a credit on purpose.
   * - Memory model
     - ``dv/tb/slv_tb_mem.sv``
     - Fixed latency (80 cycles, ``+latency=N``), one data bus per port
       shared by R and W that moves one beat a cycle, with the two beats of a
       line kept together as one DDR burst in either direction, random ready on AR, AW and W, random gaps between R and B bursts
       that vanish once two bursts are waiting, both R beats of a burst back to
       back, bursts returned in random order across IDs (``+mem_in_order`` keeps
       order). Sparse storage in which an absent line reads as zero. Read data
       is taken at the AR handshake and a write takes effect at its B
       handshake, which is the widest window that AXI4 allows.
   * - Error injection
     - ``dv/tb/slv_tb_mem.sv``
     - SLVERR on one or both R beats for a set of channel lines, BRESP SLVERR
       (and no store) for another set, poison stored from ``aw.user[0]`` and
       returned as SLVERR.
   * - APB requester
     - ``dv/tb/slv_tb_apb.svh``
     - One transfer at a time. Every register task fails the test on ``pslverr``.
   * - Fabric manager tasks
     - ``dv/tb/slv_tb_env.svh``
     - Commands with their result event, decoder range commits with the commit
       result and a read-back of the range registers, QoS settings, event log
       and error record draining.
   * - Traffic source
     - ``dv/tb/slv_tb_private_gen.svh``
     - Random private traffic of one host at a set read share, with unknown
       opcodes, decode errors, access errors, poisoned writes and WrBack mixed
       in at set rates. It keeps the host rule that no request for a line is
       sent while a WrBack of that line awaits its NDR.

The memory model and the host model fail the test on any protocol violation
they see. The memory model checks ``len``, ``size``, ``burst``, ``cache``,
``prot``, ``qos``, ``lock``, the line alignment, an all-ones ``w.strb``, exactly
two W beats with ``last`` on the second, that a tracker ID (``ras`` clear) is
not reused before its burst completes, that its entry and slot exist, and that
valid and payload stay stable until the handshake. Scrub and sanitize IDs may
repeat, because their entry and slot fields carry no meaning. The host model
checks that ready is high whenever the host offers a message it holds a credit
for, that the device never grants more than 8 REQ, 4 RWD or 4 BIRSP credits,
that the device never sends without one of the link's credits, that DRS beats
of one line are adjacent with ``last`` on the second and poison on both, and
that nothing is sent while the port is in reset.

Reference model
---------------

The reference model (``dv/model/``) is a set of classes in ``slv_model_pkg``.

.. list-table::
   :header-rows: 1

   * - Class
     - Holds
   * - ``slv_model``
     - The predictions and checks of every request, response and memory
       access, the injection sets and the counts of checks that ran
   * - ``slv_model_blocks``
     - The block table (state, owners, mode, epoch) and the interleave of each
       group, and the result of every fabric manager command in the order of
       checks of the Register reference
   * - ``slv_model_ranges``
     - The four decoder ranges of each host
   * - ``slv_model_map``
     - The channel interleave mapping in both directions
   * - ``slv_model_line``
     - The history of one device line: its writes and its outstanding reads
   * - ``slv_model_write``
     - One write with its issue and NDR cycles, and whether it surely took
       effect

At the transfer of a request the model decides the set of legal outcomes. The
opcode, decoder and access checks give the status of a refused request. While
a command on the block is between its APB write and its result event, the
outcomes of both the old and the new state are legal. A request that may
succeed is recorded on its device line.

The specification leaves the order between channels and hosts free, so a read
may return any value that some legal order allows. A write is surely before
another when its NDR preceded the other's request transfer, or when both come
from one host. A read may return the zeros of the block's current epoch or any
write of the same epoch sent before the read was answered, except a value
overwritten by a write that surely took effect and whose NDR preceded the
read's request transfer. Poisoned values match any poisoned DRS. A write that
ended in ``STATUS_WRITE_ERR``, or whose response a reset discarded, may or may
not have taken effect, so it never hides an older value. Every ADD and MOVE
starts a new epoch of zeros. Writes that no outstanding or later read can
return are dropped.

Every AR must match a host read of that channel line that may succeed, and
every write response must match a host write of that channel line with the
same data and poison. A write's NDR must follow its memory write response and
carry ``STATUS_WRITE_ERR`` exactly when BRESP was SLVERR. A sanitize write must
fall into a block whose command is running, must be zero, and every line of a
block that needs sanitizing must be written before the command's result. At the
end of a test the event log and error records are compared with what the run
caused: one DUP_TAG, CREDIT_OVERRUN and PORT_RESET event per occurrence and
host, one RANGE_REFUSED event per refused commit, one POISON_READ record per
SLVERR read burst, one WRITE record per SLVERR write response and one PROTOCOL
record per duplicate tag or overrun.

Running
-------

The tests are listed in ``dv/tests.list`` and run by ``make test``. To run one
test by hand, build and start it as::

   verilator --binary --assert --timing --x-assign unique --x-initial unique \
     -Wno-fatal -f dv/tb/tb_full_small.f --top-module slv_tb -Mdir build/dv/full_small
   build/dv/full_small/Vslv_tb +verilator+rand+reset+2 +verilator+seed+1 +test=private_random +seed=1

``+verbose`` prints every command, event and error record. ``+requests=N``,
``+dups=N`` and ``+overruns=N`` change the load of ``private_random``. A test
prints its progress every 20,000 cycles and ends with a line that starts with
``PASS`` or ``FAIL``. A test passes only if no check failed, every check it
needs ran at least once and it checked its minimum number of transactions. The
watchdog fails a test when a host with work outstanding makes no progress for
20,000 cycles (``+watchdog=N``) and prints what was outstanding.

.. list-table::
   :header-rows: 1

   * - File list
     - Build
   * - ``dv/tb/tb_full.f``
     - Full size, 256 MB blocks
   * - ``dv/tb/tb_full_small.f``
     - Full size, 64 KB blocks (``BLOCK_SHIFT`` 16)
   * - ``dv/tb/tb_reduced.f``
     - Reduced build, 256 MB blocks
   * - ``dv/tb/tb_reduced_small.f``
     - Reduced build, 64 KB blocks

Most tests use 64 KB blocks, because every ADD after a global reset sanitizes
its block and a 256 MB block takes millions of cycles. ``sanitize_full_block``
sanitizes one 256 MB block.

Test plan
---------

Status is the result of the last run of each test on the RTL as it stood at
that run. The tests that fail on a disagreement between the design and the
specification are marked ``xfail:`` in ``dv/tests.list`` and listed under Known
issues.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``private_accept``
     - Eight hosts, 2:1 reads to writes over private blocks, 4-way interleave,
       backpressure everywhere, then single reads on an idle device
     - Every response and memory access, delivery of at least 1.8 lines a
       cycle over 12,000 steady cycles, idle added latency of at most 14 cycles
     - passes
   * - ``private_random_*``
     - Random interleave per group (1, 2 and 4 ways, every granule), decode,
       access and opcode errors, poisoned reads and writes, write errors,
       duplicate tags, credit overrun, WrBack, a block shared by two hosts,
       tags reused last freed first, full and reduced builds
     - Every response, memory access, event and error record, and that every
       injected error happened
     - fails (known issue 1)
   * - ``tag_reuse``
     - Tag reused in the cycle after its response, on REQ and RWD and across
       them, then random traffic that reuses the last freed tag
     - The reuse transfers in the next cycle and is answered
     - passes
   * - ``read_after_write``
     - A read sent after the write's memory write response while the write's
       NDR is held back, from the writer and from a second owner
     - Read returns the new data while the NDR is still held
     - passes
   * - ``one_token_two_pipes``
     - One token and requests in both pipelines, a host streaming into one
       pipeline at a quarter token a cycle
     - Second grant waits a token period, the other pipeline is answered within
       1,000 cycles, grants never exceed the rate plus one burst
     - passes
   * - ``interleave_refused``
     - SET_INTERLEAVE with an assigned block in the group, every refused
       command, release of a group and a new interleave, full and reduced
     - Result codes, data unchanged by refused commands, zeros after release
     - passes
   * - ``move_mid_traffic``
     - MOVE from host 0 to host 1 while host 0 streams to the block
     - Host 0 completes or is refused, is refused after the result, host 1 reads
       zeros and its own data
     - fails (known issue 2)
   * - ``add_after_reset``
     - Block written, global reset with memory kept, ADD to another host
     - Sanitize of every line, zeros read
     - passes
   * - ``reset_mid_traffic``
     - Global reset under traffic, a request with the first credit, reads
       streamed while the block is added, traffic again
     - First request transfers with the first credit, reads after the block is
       ready return zeros, recovery
     - passes
   * - ``port_reset_64``
     - Link and register port resets with 64 tags outstanding while the other
       hosts run, then full traffic
     - Full credits afterwards, PORT_RESET_ACTIVE, load class 0 on an idle
       device with thresholds 4, 8 and 12, events
     - passes
   * - ``port_reset_first_access``
     - Link and register port resets, a read or write with the first credit
     - First credit within one cycle, eight credits in eight cycles, request
       answered correctly
     - passes
   * - ``range_refused``
     - HPA overlap, DPA overlap and bad bounds on commit
     - Commit result, RANGE_REFUSED event with range and reason, interrupt
       status, range unchanged, decode through the old range
     - passes
   * - ``sanitize_full_block``
     - ADD of a 256 MB block after reset, 4-way interleave
     - Every line written with zeros, random lines read as zeros
     - ends at its 30,000-cycle limit (known issue 3)

Coherent traffic
~~~~~~~~~~~~~~~~

The coherent tests run hosts that cache lines of shared-coherent blocks in
the states INVALID, SHARED, EXCLUSIVE and MODIFIED and obey every host rule
of the interface specification. They answer BIInv (with a WrBack first for a
modified line), store random data to owned lines and check every BISNP
address and tag. The reference model keeps the current value of each coherent
line and checks every RdS and RdE response and every host copy against it. On
every BISNP it checks that no earlier response to that host for that line is
still to come.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Status
   * - ``coherent_random_s1``, ``_s2``, ``coherent_random_reduced_s1``
     - Random RdNC, RdS, RdE and WrBack from every host on a few shared lines,
       mixed with private traffic, full and reduced builds
     - passes
   * - ``coherent_owner_sharers``
     - RdNC, RdS and RdE against an owner and against sharers
     - passes
   * - ``coherent_cross_wrback``
     - A WrBack crossing the BIInv of another host's RdE (finding R6)
     - passes
   * - ``coherent_illegal_wrback``
     - WrBack from a host that does not own the line: access error, nothing
       written
     - passes
   * - ``coherent_wrnc_refused``
     - WrNC to a shared-coherent block refused
     - passes
   * - ``coherent_bisnp_order``
     - A BISNP never overtakes an earlier response to the same host
     - passes
   * - ``coherent_same_offset``, ``_reduced``
     - Lines of several blocks at one offset
     - passes
   * - ``coherent_evict_rde``, ``_reduced``
     - A filter eviction during an ownership request
     - passes
   * - ``coherent_table_full``, ``_reduced``
     - The back-invalidate table full of dirty owners (finding R3)
     - passes
   * - ``coherent_evict_same_hash_reduced``
     - An eviction whose victim has its requester's line hash (finding R2)
     - passes
   * - ``coherent_evict_older_read``, ``_reduced``
     - An older RdNC of the victim when its eviction starts (case S1)
     - passes
   * - ``coherent_evict_emptied_way``
     - A WrBack empties a way marked for eviction (case S2)
     - passes
   * - ``coherent_bi_port_reset``
     - A back-invalidate sent to a host whose port is in reset
     - passes
   * - ``coherent_port_reset_64``, ``_reduced``
     - Port reset with 64 tags outstanding, coherent ones among them, then
       traffic that would meet a stale filter entry (finding R7)
     - passes
   * - ``coherent_release``, ``_reduced``
     - RELEASE of a shared block under traffic, flushed before it is
       sanitized, and the next owner reads zeros
     - passes

The snoop filter has a unit testbench of its own in ``dv/unit/sf``. It plays
the tracker and the hosts at the filter's ports, and its reference model
keeps each line's holders by the filter actions of the interface
specification. Its tests cover hits, misses, evictions, WrBack legal through
the filter or the table, illegal WrBack, a full table, an eviction whose
victim shares its requester's hash, a marked way, the port-reset walk, the
block flush, the clear after reset and random traffic, at full size on both
pipelines, at reduced size, with one pipeline, with 16 sets and with 64 KB
blocks.

Measured figures
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Measured by
   * - Aggregate delivery
     - at least 1.8 lines a cycle
     - 1.864 lines a cycle
     - ``make test TESTS=private_accept``
   * - Idle added latency
     - at most 14 cycles
     - 13 cycles
     - ``make test TESTS=private_accept``

Known issues
------------

#. After a REQ message sent without a credit is accepted, the port returns a
   credit for it, and the next REQ that the host sends with that credit waits
   with ready low. The specification allows ready low only for the message
   without a credit.
#. Requests that a host transferred before the MOVE command was written are
   answered with ``STATUS_ACCESS_ERR``. The specification lets only requests
   accepted after the block became REVOKING be refused.
#. ``sanitize_full_block`` writes 4,194,304 lines, which takes at least
   2,097,152 cycles. The test list caps it at 30,000 cycles (``+max_cycles``)
   so that the testbench's cycle limit ends it, and it has not run to its
   end.

The following are not covered by the top-level tests: patrol
scrub, decoder range writes under traffic, the interrupt output, the load class
beyond the idle check, and the host and tag fields of error records.
