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
link-side port reset requests. The tests are methods of a chain of classes,
one file an area, from ``slv_tb_tests`` (``dv/tb/slv_tb_tests.svh``) to
``slv_tb_reset_tests`` (``dv/tb/slv_tb_reset_tests.svh``), which the top
instantiates. The base class ``slv_tb_env`` holds the APB requester, the
fabric manager tasks and the final verdict.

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
       low at random. Answers BIInv with BIAck. Can send a duplicate tag on
       REQ or RWD, or a REQ or RWD message without a credit, on purpose. An
       overrun message waits for the credit that the device returns for it
       and spends that credit. Can send a different header on RWD beat 1,
       which the device must ignore. Counts DRS beats, RWD beats and NDR
       messages for the rate figures. A test can hold back the link's grants
       of one channel until a chosen cycle and read how many credits of each
       channel the device holds. After a port reset, fails on a BISNP for a
       line that the host has not asked for with RdS or RdE since the reset
       ended.
   * - Memory model
     - ``dv/tb/slv_tb_mem.sv``
     - Fixed latency (80 cycles, ``+latency=N``), one data bus per port
       shared by R and W that moves one beat a cycle and never puts a W beat
       between the two beats of a read, random ready on AR, AW and W, random gaps between R and B bursts
       that vanish once two bursts are waiting, both R beats of a burst back to
       back, bursts returned in random order across IDs (``+mem_in_order`` keeps
       order). Sparse storage in which an absent line reads as zero. A test
       can place lines in storage before it starts traffic (``preload``), for
       example old data that a sanitize must overwrite. Read data is taken at
       the AR handshake and a write takes effect at its B handshake, which is
       the widest window that AXI4 allows. A test can hold every R and B
       response of chosen ports and release them so that the B handshake and
       the last R beat of each port fall in one chosen cycle. A test can also
       fail every host AR or AW of a channel line while a host write of that
       line, or for an AW a host read of it, is outstanding, because the
       memory may complete the two in either order. While a test asks for it,
       the model keeps the cycle, port and address of every host B handshake
       and last R beat.
   * - Error injection
     - ``dv/tb/slv_tb_mem.sv``
     - SLVERR on one or both R beats for a set of channel lines, BRESP SLVERR
       (and no store) for another set, poison stored from ``aw.user[0]`` and
       returned as SLVERR. A test can set ``error_resp`` to DECERR to answer
       every injected error with DECERR instead, choose which R beat carries
       the error, and put idle cycles between the two R beats of a burst.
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

Besides the checkers of the units, every top-level build binds three checkers
that look across units (all in ``dv/chk/chk.f``). The owner-set checker
(``dv/chk/slv_owner_chk.sv``, bound into ``slv_top``) follows commands,
sanitizes and the writer of every slot. A block starts a new tenure with
each sanitize. The checker fails the run when a DRS beat carries a block's
data to a host outside the owner set of the tenure in which the line was
read, when a host write reaches memory from a host that does not own the
block in its current tenure, or when a host read or write reaches a block
between the start of its sanitize and the command's result. The filter
inclusion checker (``dv/chk/slv_sf_inclusion_chk.sv``, bound into each
``slv_sf``) keeps the holders and owners of every line from the filter's
grants, BIAcks, accepted WrBacks and port resets. It fails when a grant
leaves another host with a conflicting copy, when an owned line has a second
holder once no BIInv for it is waiting, and when a BIInv goes out twice for
one line, to the host whose read caused it or outside the host's ranges.
The grant checker (``dv/chk/slv_grant_trk_chk.sv``, bound into ``slv_top``)
queues the REQ and RWD grants of each pipeline. It fails when a tracker
allocation is not the oldest grant of its pipeline or names another host,
when a grant waits more than 8 cycles for its allocation, and when a host
with a grant on its way has ``hport_sf_host_busy`` low.
Among the checkers of the units, the flush walker checker
(``dv/chk/slv_sf_walk_chk.sv``, bound into each ``slv_sf_walk`` and also
built into the filter's unit testbench) keeps the
sets that the filter reported as still holding lines of the flushed block. It
fails when the flush is done while such a set has not been visited again, and
when a walker operation is granted in the cycle of a report.

The bound checkers run in every cycle of every top-level test, so they are
written to cost little in Verilator. A check that concerns one entry, slot or
tag compares against the table only in a cycle in which an event names it.
The tracker checkers search the entries only for a host that takes an NDR or a
DRS in that cycle, the filter inclusion checker compares the pending BIInvs and
the reads in progress only for a host that takes a BIInv, and the host port
checker looks for the oldest response inside only when a BISNP transfers.
Entry states are decoded once into bit vectors, and counts of set bits use
``$countones``. The round-robin checker (``dv/chk/slv_rr_arb_chk.sv``) updates
its wait counts only on an advance or when a counted request leaves, and flags
a count that reaches N as it is written, so the bound is still checked in every
cycle. Verilator copies every signal that a concurrent assertion reads in every
cycle, so an assertion reads a small signal that selects the indexed element
(the owner set of one block, for example) rather than the whole array. When you
add a checker, keep to these rules, and compare the run time of a random test
before and after with ``perf record`` on the test's executable.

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
   * - ``slv_model_coherent``
     - The current value of every shared-coherent line and each host's copy
   * - ``slv_model_load``
     - The bounds of the load class and the bursts each host and pipeline
       holds in memory
   * - ``slv_model_ras``
     - The patrol scrub walk, and the error records that scrub reads and
       sanitize writes must leave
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

A request that is still in flight when a command on its block is written
may complete or get ``STATUS_ACCESS_ERR``, as Where requests meet in the
Interface specification allows for any request that reaches the device
before the result. At the command's APB write the model adds
``STATUS_ACCESS_ERR`` to the legal outcomes of every such request. If the
new owner set also lets the request succeed, the request is recorded on its
line in the new epoch, and a write that had not yet reached memory no
longer surely takes effect.

A host in the owner sets before and after a MOVE may be served in either
epoch, so its reads may return a value of either epoch and its writes never
surely take effect. A command written while a command on the same block
runs waits in the queue, and the model predicts its result from the state
that the running command leaves. Until the first of the two results, a
request to that block may meet the old state, the state between the two
commands or the final one.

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
block that needs sanitizing must be written before the command's result. No
host read or write may reach memory in a block between its first and its last
sanitize write.

In the QoS and load class tests the model also checks the load class of every
NDR and of each DRS beat. It counts the requests accepted at the host ports
and not yet answered, and the tracker bursts between their address handshake
and their last R beat or B. The occupancy that the device compares with the
thresholds cannot be smaller than the bursts in memory. It cannot be larger
than twice the outstanding requests less the bursts in memory, because every
entry in use belongs to an unanswered request and a queued memory request
holds an entry that is not in memory. In the cycle in which the host model
first sees an NDR or a DRS beat offered, the class must lie between the
classes of these two bounds, taken over that cycle and the 4 before it
(``+load_lag=N``), because the device registers the total and the class on
their way to the ports and stamps the class as the message enters its output
register. Each beat of a DRS line is checked against its own offer. The
message must then stay unchanged while the link holds ready low, so a held
message keeps the class of its offer. The reference model checks the last
message of each response once more at its transfer, over the bounds from 4
cycles before that message's offer to the transfer. After a port reset the
upper bound is dropped, because the ports do not show when the abandoned
requests end inside the device. A message first seen while its port's reset
is active is not checked, because the reset withdraws it.

Once a test has programmed the scrub registers, every scrub AR must read the
next device line of the walk. The walk goes through the programmed range in
order, skips every block that is not ASSIGNED or has a command running, and
wraps to the first line. Only one scrub read may be outstanding. Clearing
ENABLE puts the walk back at its first line, and after that only a read
already on its way (within 32 cycles) may still appear.

At the end of a test the event log and error records are compared with what
the run caused: one DUP_TAG, CREDIT_OVERRUN, PORT_RESET and BAD_BIRSP event
per occurrence and host, one RANGE_REFUSED event per refused commit, one
POISON_READ record per SLVERR read burst, one WRITE record per SLVERR write
response and one PROTOCOL record per duplicate tag, overrun or bad BIRSP. The
RAS tests also match every record's fields: host and tag for POISON_READ,
WRITE and PROTOCOL records of host requests, and memory port and channel line
for SCRUB records and for failed sanitize writes, whose WRITE record names the
first line of the block on that port.

Running
-------

The tests are listed in ``dv/tests.list`` and run by ``make test``. To run one
test by hand, build and start it as::

   verilator --binary --assert --timing --x-assign unique --x-initial unique \
     -Wno-fatal -f dv/tb/tb_full_small.f --top-module slv_tb -Mdir build/dv/full_small
   build/dv/full_small/Vslv_tb +verilator+rand+reset+2 +verilator+seed+1 +test=private_random +seed=1

``+verbose`` prints every command, event and error record. ``+requests=N``,
``+dups=N`` and ``+overruns=N`` change the load of ``private_random``.
``+commands=N`` sets the number of commands of ``capacity_random`` and its
``_refusals`` and ``_coherent`` variants,
``+ways=N`` limits ``interleave_traffic`` to one interleave width, and
``+private_issue=N`` sets the issue rate of the private hosts of
``coherent_private_mix`` (12 by default) and ``coherent_private_split`` (8 by
default) in percent. ``+mem_fill`` makes a memory line that was never
written read stale data in place of zeros. ``+max_cycles=N`` caps the cycle
limit of any test. A test prints its progress every 20,000 cycles and ends with a line
that starts with ``PASS`` or ``FAIL``. A test passes only if no check failed,
every check it needs ran at least once and it checked its minimum number of
transactions. The watchdog fails a test when a host with work outstanding makes
no progress for 20,000 cycles (``+watchdog=N``) and prints what was
outstanding.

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
   * - ``dv/tb/tb_regs_header.f``
     - C header check alone (top ``slv_regs_header_tb``)

Most tests use 64 KB blocks, because every ADD after a global reset sanitizes
its block and a 256 MB block takes millions of cycles. ``sanitize_full_block``
sanitizes one 256 MB block.

Test plan
---------

Status is the result of the last run of each test on the RTL as it stood at
that run. The tests that fail on a disagreement between the design and the
specification are marked ``xfail:`` in ``dv/tests.list`` and listed under
Known issues. A test and its ``_reduced`` twin share a row, and so do the
seeds of one test.

CI runs the tests of ``dv/tests.list`` (``make test``). A test that needs more
time than CI allows is listed in ``dv/tests_long.list`` instead, which
``make test-long`` runs and every release runs beside ``make test``. The
tables below list the tests of both lists. Tests outside CI, at the end of
this section, says which tests are in the long list and why, and
Specification items in CI names the CI test that keeps each feature, target
and directed case of the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``private_accept``
     - Eight hosts, 2:1 reads to writes over private blocks, 4-way interleave,
       then single reads on an idle device. Memory AR and AW are ready in 75%
       of cycles, and a lone due R or B is held back in 20%. W is ready in
       90% of the cycles in which it may take the data bus. An R burst keeps
       the bus from its first beat to its second. Otherwise a due R burst
       that is not held back takes the bus unless W is ready and has just
       moved a write's first beat or waits with the bus last given to R, so
       R and W take turns by burst while both wait and W is ready. The bus
       idles only when neither has a beat that the memory lets move, or when
       the device leaves an R beat untaken or is late with a write's second
       beat. Host NDR and DRS are ready in 85% of cycles. The link skips a
       credit grant in 20% of cycles and holds its grants for 1 to 100 cycles
       at a chance of 0.3% a cycle
     - Every response and memory access, delivery of at least 1.8 lines a
       cycle over 12,000 steady cycles, idle added latency of at most 14 cycles
     - passes
   * - ``private_random_s1`` to ``_s4``, ``_s21``,
       ``private_random_reduced_s1``, ``_s2``, ``_s22``
     - Random interleave per group (1, 2 and 4 ways, every granule), decode,
       access and opcode errors, poisoned reads and writes, write errors,
       duplicate tags, credit overrun, WrBack, a block shared by two hosts,
       tags reused last freed first, full and reduced builds, memory
       latencies of 4 (``_s21``) and 250 cycles (``_reduced_s22``) and
       in-order memory (``_s3``)
     - Every response, memory access, event and error record, and that every
       injected error happened
     - passes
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
   * - ``completion_burst``, ``_reduced``
     - Every memory port hands over a write response and a last read beat
       for lines of one pipeline in the same cycle. A WrNC of one of those
       lines waits behind the held write, and a read of the line, or a third
       WrNC and then a read, reaches the host port 8 cycles before to 2 cycles
       after the burst. Each port in turn carries the line, in both
       pipelines.
     - The burst happened on every port in every round, and the same-line
       request met it at every offset of the window. No host AR or AW of a
       line goes out while a write of that line is outstanding at memory.
       Every read matches the reference model, every tag is answered once,
       and the last write of the line in allocation order is read back.
     - passes
   * - ``completion_storm``, ``_reduced``
     - For at least 800 cycles in each pipeline, and until the pipeline has
       answered 1,000 requests, every memory port's read data and write
       responses for lines of that pipeline are held for 40 cycles and then
       released together for 24. Random hosts, each sending in 80% of
       the turns at a random rate, read and write hot lines of a block that
       every host owns (so reads and writes of one line from several hosts
       chain behind each other), cooler lines of that block and lines of
       their own blocks. Four reads on the drained device follow.
     - More than two host completions reach the pipeline's lines in one cycle
       at the memory ports (the test logs the largest number). No host AR or
       AW of a line goes out while a write of that line is outstanding at
       memory. Every response matches the reference model and every tag is
       answered once. The idle added latency, measured as ``private_accept``
       measures it, is at most 14 cycles.
     - passes
   * - ``one_token_two_pipes``
     - One token and requests in both pipelines, a host streaming into one
       pipeline at a quarter token a cycle
     - Second grant waits a token period, the other pipeline is answered within
       1,000 cycles, grants never exceed the rate plus one burst
     - passes
   * - ``interleave_refused``, ``_reduced``
     - SET_INTERLEAVE with an assigned block in the group, every refused
       command, release of a group and a new interleave, full and reduced
     - Result codes, data unchanged by refused commands, zeros after release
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
   * - ``coherent_random_s1`` to ``_s3``, ``coherent_random_reduced_s1``,
       ``_s2``, ``_s23``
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
   * - ``coherent_evict_held_read``, ``_reduced``
     - An RdS and an RdNC wait for a table entry when a miss evicts their line, whose owner writes it back late
     - passes
   * - ``coherent_bi_port_reset``
     - A back-invalidate sent to a host whose port is in reset
     - passes
   * - ``coherent_port_reset_64``, ``_reduced``
     - Port reset with 64 tags outstanding, coherent ones among them, then
       traffic that would meet a stale filter entry (finding R7)
     - passes
   * - ``coherent_port_reset_pulse``, ``_reduced``
     - A link reset request of one cycle on an idle port whose host holds
       five lines, then another host takes the lines with RdE and the reset
       host must receive no BIInv
     - passes
   * - ``coherent_port_reset_inflight``, ``_reduced``
     - A port reset requested 0 to 23 cycles after an RdS, then another host
       takes the line with RdE and the reset host must receive no BIInv
     - passes
   * - ``coherent_port_reset_sweep``, ``_reduced``
     - Link reset requests of 1, 2, 3 and 6 cycles and ``PORT_RESET`` writes
       of 3 and 6 cycles, 0 to 23 cycles after the host's last RdS or RdE (0
       to 7 at full size) and on an idle port, after a WrBack, a modified
       line and a burst of reads. The other host then takes every line with
       RdE. No BIInv may reach the reset host, the data must match the
       reference model, and the credits and the abandoned tag come back
     - passes
   * - ``coherent_port_reset_random_s1`` to ``_s3``, ``_reduced_s1`` to
       ``_s3``
     - Port resets of random hosts every 50 to 1,200 cycles under coherent
       traffic, requested for 1 to 40 cycles from the link, ``PORT_RESET`` or
       both, some on two hosts at once and some a few cycles after a read or
       a fill. Every reset's earlier lines are audited for BIInvs, and
       responses, credits and tags are checked
     - passes, except ``_s3`` (see Known issues)
   * - ``coherent_release``, ``_reduced``
     - RELEASE of a shared block under traffic, flushed before it is
       sanitized, and the next owner reads zeros
     - passes
   * - ``coherent_flush_revisit``, ``_reduced``
     - Six rounds of RELEASE and ADD of a shared block. Before each RELEASE
       the owners hold two lines in each of two neighbouring sets of a
       filter half, for 16 pairs of sets in each half, some shared and some
       modified, and during it both hosts read lines of a second shared
       block at random gaps of 1 to 9 cycles. At full size a 64 KB block has
       one line in a set, so only the reduced build holds two.

       The test checks that, when the first sanitize write of the block is
       offered at a memory port, no host holds a line of the block and every
       BIInv of it is answered. Every command ends DONE, and the lines read
       as zeros after the last ADD.
     - passes
   * - ``drs_take_burst``, ``_reduced``
     - Four fresh lines of one pipeline per host, each given a value of its
       own by an RdE, a store and a WrBack. The device's DRS credits are
       spent and the link's grants held, then every host reads its lines with
       RdS and RdE while memory holds the data. Behind each read, the next
       host sends RdE for the line (and stores and writes back once it is
       answered) and the host after it sends RdS. Memory releases the data
       on every port in one cycle, and every host gets its DRS credits in one
       cycle. Two rounds in each pipeline. In the reduced build the last RdS
       comes from the first reader, which sends it once its own read is
       answered.

       The test checks that every host port accepts a DRS line of the burst
       in the same cycle, and it logs how many ports accept one in each
       cycle. Each read returns its line's value, every later request
       completes after the earlier read's data, and no BIInv reaches a reader
       before that data (the test logs how many readers received one after
       it). Every fill and copy matches the reference model.
     - fails (see Known issues)

The snoop filter has a unit testbench of its own in ``dv/unit/sf``. It plays
the tracker and the hosts at the filter's ports, and its reference model
keeps each line's holders by the filter actions of the interface
specification. Its tests cover hits, misses, evictions, WrBack legal through
the filter or the table, illegal WrBack, a full table, an eviction whose
victim shares its requester's hash, a marked way, the port-reset walk, the
block flush, a flush whose last operations are still in the set pipeline
when the table empties (``flush_drain``), a flush in which two neighbouring
sets each need a second visit and a lookup takes the slot after the first
report (``flush_revisit``), the clear after reset and random traffic. Each parameter set of ``slv_sf`` is its own model, because every
parameter below changes the RTL.

.. list-table::
   :header-rows: 1

   * - Top
     - Parameters
     - List
     - Why it is built
   * - ``slv_sf_tb_full``
     - 8 hosts, 1,024 sets, 16 table entries, pipeline 0, 256 MB blocks
     - CI
     - The filter half of the full build. The mutant rows of the filter name
       its tests.
   * - ``slv_sf_tb_reduced``
     - 2 hosts, 64 sets, 4 table entries, pipeline 0, 256 MB blocks
     - CI
     - The filter half of the reduced build, with a table small enough to
       fill
   * - ``slv_sf_tb_single``
     - One pipeline, 2 hosts, 64 sets, 8 table entries
     - CI
     - The only build whose line addresses carry no pipeline bit, as in the
       filter inclusion proof
   * - ``slv_sf_tb_tiny``
     - 2 hosts, 16 sets, 4 table entries, pipeline 1
     - CI
     - The fewest sets a way holds, and pipeline index 1, which sets the
       pipeline bit of every line rebuilt from a way and of every
       back-invalidate tag
   * - ``slv_sf_tb_full_pipe1``
     - As ``slv_sf_tb_full``, pipeline 1
     - long
     - Pipeline 1 is in ``slv_sf_tb_tiny``, and the full size in
       ``slv_sf_tb_full``. Both halves at full size run in every top-level
       test of the full build.
   * - ``slv_sf_tb_reduced_block16``
     - As ``slv_sf_tb_reduced``, 64 KB blocks
     - CI
     - Its evictions reach the case of an eviction that finds no record
       (``OP_EVICT`` in ``slv_sf_decide``), which no other filter unit build
       reaches.
   * - ``slv_sf_tb_block16``
     - As ``slv_sf_tb_full``, 64 KB blocks
     - long
     - The filter half of ``dv/tb/tb_full_small.f``, which most top-level
       tests run

Dynamic capacity
~~~~~~~~~~~~~~~~

Most of these tests run fabric manager commands while hosts send to the
blocks that the commands change. The model accepts a completion or
``STATUS_ACCESS_ERR`` for every request in flight at a command, and the tests
require ``STATUS_ACCESS_ERR`` for every request of a losing host sent after
the result.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``move_mid_traffic``, ``_reduced``
     - MOVE from host 0 to host 1 while both send to the block (host 1 reads
       only) and every host runs traffic
     - Host 0 has requests in flight at the command, which complete or are
       refused, and its requests after the result are refused. Every host
       completes requests while the MOVE runs. Host 1 reads zeros from every
       line and then its own data, and host 0 is refused.
     - passes
   * - ``move_drain_all``, ``_reduced``
     - MOVE from host 0 to host 1 with every host sending, on a block
       interleaved over every memory port. When the command is written, host
       0 has requests of the block in both pipelines on every port in each
       place where one can wait: writes at 3,000 cycles of memory latency,
       writes whose NDR it does not take, reads whose data has no DRS credit,
       and a write and a read sent behind a write of the same line. Its later
       requests wait at the grant stage behind a slow token rate. The held places are let go
       while the drain runs.
     - The checks of ``move_mid_traffic``. Each of the four directed places
       held requests in both pipelines at the command, and each directed
       request completes or is refused.
       No host write lands on a line after its sanitize write, no host AR or
       AW of a line goes out while a write of it is outstanding, and host 1
       reads zeros from every line.
     - passes
   * - ``add_after_reset``
     - Block written, global reset with memory kept, ADD to another host
     - Sanitize of every line, zeros read
     - passes
   * - ``release_add_private``, ``_reduced``
     - RELEASE of a private block under traffic from its two owners, then ADD
       to another host while the others keep sending to it. At full size the
       gaining host reads the block all along.
     - In-flight requests of both owners complete or are refused, later ones
       are refused, the gaining host reads zeros from every line after the
       ADD and then its own writes
     - passes
   * - ``release_add_coherent``, ``_reduced``
     - RELEASE of a shared-coherent block under coherent traffic with dirty
       copies that only the flush writes back, then ADD to another owner
     - A WrBack for every dirty copy, former owners refused, the gaining host
       reads zeros with RdNC and RdS
     - passes
   * - ``cmd_quiesce``, ``_reduced``
     - Two RELEASEs written back to back while a rate-limited host has
       requests waiting at the grant stage and drains its responses slowly
     - STATUS.DCM_BUSY and CMD_COUNT while the first runs, the second block's
       sanitize starts after the first block's ends, every request in flight
       completes or is refused
     - passes
   * - ``cmd_queue_full``, ``_reduced``
     - Four commands queued behind a running RELEASE under traffic, a fifth
       written to the full queue
     - CMD_COUNT after every write, one QUEUE_FULL result for the fifth,
       sanitizes in command order, the refused block still free
     - passes
   * - ``interleave_traffic_1way``, ``_2way``, ``_4way``, ``_reduced``
     - SET_INTERLEAVE of a group to each width and every granule, tried first
       with blocks of the group assigned, then traffic through each new mode
     - ``CMD_ERR_GROUP_BUSY`` while a block is assigned, every response and
       memory access through the new mapping
     - passes
   * - ``interleave_sanitize``, ``_reduced``
     - Memory filled with stale data before the reset (``+mem_fill``). Block
       255 and the last block are each added at one way, written, released,
       set to four ways (two in the reduced build) and added again
     - A sanitize write of every line on the second ADD, zeros read from
       every line
     - passes
   * - ``range_coherent_refused``, ``_reduced``
     - Range commits (enabling, disabling and malformed) of the owner of a
       shared-coherent block, commits of another host, a commit after the
       RELEASE
     - ``RANGE_HOST_COHERENT`` and its event and interrupt status, the old
       range still decodes, the other host's overlap checks, the commit after
       the release accepted
     - passes
   * - ``capacity_random_s1`` to ``_s3``, ``capacity_random_reduced_s1``,
       ``_s2``, ``_s22``
     - 40 commands on a pool of blocks that every host reaches, mostly those
       that the block's state allows, some at random and some with unknown
       opcodes, under random traffic from every host
     - Every response, memory access, sanitize and command result, then a
       read by every host of every block of the pool
     - passes
   * - ``capacity_random_refusals_s1`` to ``_s3``,
       ``capacity_random_refusals_reduced_s1``, ``_s2``
     - 32 steps on the pool and traffic of ``capacity_random``. Each step is
       one of these: MOVE to the owner set the block already has, MOVE to an
       owner set that keeps some of the owners, ADD of an assigned block,
       RELEASE or MOVE of a free block, ADD or MOVE whose owner mask names no
       host of the build, a command written behind a sanitizing command on
       the same block, a command on another block while one runs, and four
       commands queued behind a running one followed by a write to the full
       queue.
     - Each result event against the model and against the result that the
       Register reference gives for the block's state, CMD_COUNT while
       commands wait, one ``QUEUE_FULL`` event for the write to the full
       queue and no other effect of it, every response, memory access and
       sanitize, then a read by every host of every block of the pool
     - passes
   * - ``capacity_random_coherent_s1`` to ``_s3``,
       ``capacity_random_coherent_reduced_s1``, ``_s2``
     - 16 commands on shared-coherent blocks that every host reads and
       writes through its cache (RdNC, RdS, RdE, WrBack, BIInv answered),
       owner or not. Most are ADD, RELEASE and MOVE that the state allows,
       half of the MOVEs keep some owners, and the rest are random or name no
       host. Coherent traffic runs through each RELEASE. Before an ADD or
       MOVE new coherent requests stop, so only the requests in flight meet
       the command.
     - Every response against the memory image and the coherent view of the
       model, the WrBacks that the flush draws, command results, zeros read
       with RdS or RdE by a new owner, ``STATUS_ACCESS_ERR`` for a host
       outside the new owner set, the read-back of each assigned block at the
       end
     - passes
   * - ``sanitize_full_block``
     - ADD of a 256 MB block after reset, 4-way interleave, old data placed on
       256 lines over the whole block
     - One sanitize write per line, the sampled lines read as zeros. The RAS
       unit tests ``ras_sanitize_full_block`` and
       ``ras_sanitize_full_block_1way`` in ``dv/unit/ras`` write a whole
       256 MB block at the unit's own ports and check that every line is
       written once.
     - passes in ``make test-long`` (the ADD took 2,097,189 cycles against a
       floor of 2,097,152, and the run ended at cycle 2,100,029), and the
       unit tests pass

QoS and load class
~~~~~~~~~~~~~~~~~~

The reference model checks the load class of every response in these tests.
A share is counted per pipeline from the requests (REQ and RWD) that each host
transfers, each in the pipeline of its line. In any window this count differs
from the pipeline's grants to the host only by the change in the host's queue
for that pipeline, which holds at most 12 requests (8 REQ and 4 RWD credits).
A host's grants in a pipeline can be no more than its requests for that
pipeline, so in the share tests every saturating host has a request ready in
every cycle and alternates its lines between the two pipelines on each
channel. The ports do not show whether a host's queue for one pipeline ran
empty while its other queue held its credits. Rates are counted twice: from
the credits each host receives, and from the bursts (AR and AW) of each
host's private blocks at the memory ports, which the reference model assigns
to hosts by block owner.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``qos_weighted_share``, ``_s2`` to ``_s8``,
       ``qos_weighted_share_reduced``, ``_reduced_s2`` to ``_reduced_s4``
     - Every host saturating both pipelines at weights 1 to 4 (1 and 3 in the
       reduced build), 2:1 reads to writes
     - In each pipeline, each host gets at least 90% of its weighted share in
       every 8,192-cycle window over 40,960 cycles
     - passes at full size on seeds 1 to 8 (worst host 99.3%) and reduced on
       seeds 1 to 4 (worst host 99.4%)
   * - ``qos_rate_limit``, ``_reduced``
     - Regulated hosts at several rates and bursts, reads only or mixed, whose
       traffic is switched on and off, among saturating unregulated hosts, in
       two settings
     - Over every interval of ``T`` cycles, the bursts of a regulated host at
       the memory ports are at most ``rate x T + burst + 1`` plus the tokens
       of 14 cycles (``+path_delay=N``), because a grant made just before an
       interval can reach memory inside it. The 14 cycles are the idle added
       latency target, which bounds the path from port to memory on an idle
       device. Beside this, the credits the host receives may exceed its rate
       by no more than its burst plus one token, the tokens of the 16 cycles
       a REQ credit takes to return (``+credit_delay=N``) and, for a host
       that writes, the 4 RWD credits of its port. Each host reaches at least
       half of its rate.
     - passes reduced (worst excess at the memory ports 17.25 against 20.50),
       fails at full size (see Known issues). With the expected rate halved in
       a copy of the test, the reduced run failed on every regulated host.
   * - ``qos_min_reserve``, ``_reduced``
     - Host 0, and later half of the hosts, stop taking responses and hold
       their tags, while the others saturate with QOS_MIN minimums at a
       500-cycle memory latency
     - Each host reaches its minimum of bursts in memory in every pipeline. At
       full size host 4's minimum of 8 entries exceeds its weighted share of
       7.9 entries (weight 1 of 15, 118 entries), so the hosts whose minimums
       lie within their shares (1, 2, 3, 5, 6 and 7) must each get 90% of
       their weighted share among their own weights, in each pipeline and
       every 8,192-cycle window of 10,000 cycles. The reduced build has one
       such host, so it checks minimums only.
     - passes at full size (worst host 96.2%) and reduced
   * - ``qos_min_within_share``, ``_reduced``
     - Every host saturating at weights 1 to 4 (1 and 3 reduced) with
       minimums of 4 to 16 entries and 5 to 20 slots (5 and 18 entries, 6 and
       20 slots reduced), each within its weighted share of both pools, at a
       200-cycle memory latency that keeps the pools full
     - In each pipeline, each host gets at least 90% of its weighted share in
       every 8,192-cycle window over 32,768 cycles, and each reaches its
       minimum of bursts in memory in every pipeline
     - passes at full size (worst host 98.8%) and reduced (worst host 99.0%)
   * - ``qos_min_light_host``, ``_reduced``
     - Host 0 at weight 1 with a minimum of 8 entries and slots (6 reduced)
       reads with at most 4 requests outstanding, so it always holds fewer
       entries and slots than its minimum, while the other hosts saturate
       both pools at a 500-cycle memory latency
     - Every request of host 0 reaches its memory port within one arbitration
       round of every host, one grant a cycle, plus the 14-cycle idle added
       latency target after its transfer (34 cycles at full size, 18
       reduced). A request that waits for an earlier request of the host to
       the same line is left out, because requests to a line take effect in
       allocation order.
     - passes at full size (at most 12 cycles against 34) and reduced (at
       most 12 cycles against 18)
   * - ``qos_min_refused``, ``_reduced``
     - QOS_MIN writes that reach both limits of the Register reference exactly,
       pass them by an entry, a slot or both, and lower and raise single hosts
     - QOS_MIN read back, IRQ_STATUS.QOS_REFUSED, one QOS_REFUSED event with
       host, value and the pools passed for each refused write
     - passes
   * - ``qos_min_unused``, ``_slots``, ``_reduced``, ``_reduced_slots``
     - On an idle device with no block assigned, hosts 1 to 6 write minimums
       of 16 entries each and host 7 of 22 (118 in all), or 16 slots each and
       24 for host 7 (120 in all). The reduced build writes 26 entries or 28
       slots for host 1. Host 0 has no minimum and sends one
       RdNC outside its decoder ranges to each pipeline. The last host's
       minimum is then raised to the limit and host 0 reads again.
     - Each write past the limit of 117 entries or 119 slots (25 and 27
       reduced) is refused, as in ``qos_min_refused``. Each read of host 0
       gets an NDR with STATUS_DECODE_ERR within one round of every host at
       weight 1 plus the 14-cycle idle added latency target after its
       transfer (22 cycles at full size, 16 reduced).
     - passes (8 or 9 cycles in every row)
   * - ``qos_min_random_s1`` to ``_s3``, ``_s5``, ``qos_min_random_reduced_s1``
       to ``_s3``, ``_s5``, ``qos_min_random_over_s4``,
       ``qos_min_random_over_reduced_s4``
     - Four random settings of the entry and slot minimums per run, half of
       them summing exactly to the limit, with one host often left without a
       minimum. The settings are written lowest first, three of them under
       traffic, and each run also writes a sum past the limit. Hosts flood,
       send lightly or stay idle, with reads and writes, unmapped addresses,
       access errors and bad opcodes, at memory latencies of 80 to 250
       cycles. The ``_over`` rows draw every sum one past the limit.
     - Every write past the limit is refused with its event and IRQ bit, every
       response matches the reference model, a light host below both of its
       minimums is answered within a bound derived in the test from the
       weights, the memory latency and the memory bus (1,296 cycles at full
       size, 604 reduced), and every request is answered within the
       20,000-cycle watchdog horizon
     - passes (at most 546 cycles against 1,296 at full size and 408 against
       604 reduced for hosts below their minimums)
   * - ``load_class_random``, ``_s2``, ``load_class_random_reduced``,
       ``_reduced_s2``, ``_reduced_s22``, ``_reduced_s30``
     - Twelve rounds of traffic from a random set of hosts with random
       outstanding limits and ready, and idle gaps between them
     - Load class of every response, each of the four classes seen
     - fails in ``_reduced_s22`` at a 250-cycle memory latency (known issue
       7), passes otherwise
   * - ``load_class_held``, ``_reduced``
     - A response held by its link from an idle device until the device is
       busy, and from a busy device until it is idle, then idle reads
     - Each DRS beat and NDR carries a class within the bounds of its own
       first offer, so the first beat held from the idle device carries
       class 0 when it leaves the busy device
     - passes
   * - ``load_class_stalled``, ``_reduced``
     - Host 0 holds an NDR and the first beat of a DRS line, both offered by
       an idle device, while reads held in memory load the device. It then
       takes them, holds the second beat and the NDR of a refused write, both
       offered under load, until the load has drained, then reads on the idle
       device.
     - Each held message waits at least 16 cycles and carries the class of its
       offer, where the reference model's bounds allow exactly one class,
       different from the one at its transfer. The idle reads carry class 0
     - passes
   * - ``qos_rate_interval``, ``_reduced``
     - Host 0 alone, regulated with a burst of 1 at rates of 3, 33, 64, 100
       and 255, reading lines of one pipeline and then of both in turn at a
       16-cycle memory latency
     - At each rate, each of 120 intervals between host 0's REQ credit returns
       (40 at a rate of 3) is ``ceil(256 / QOS_RATE)`` cycles
     - passes
   * - ``qos_burst_zero``, ``_reduced``
     - Host 2 (host 1 in the reduced build) has QOS_BURST written 0 and then
       QOS_RATE 5 on the idle device, reads both back and sends one RdNC
       outside its decoder ranges. It then saturates from an empty bucket at
       QOS_BURST 0 and rates of 5, 64, 256 and 384 for 8,192 cycles each, at
       a 16-cycle memory latency. At 5 and 64 it reads its own lines in both
       pipelines. From 256 it also reads outside its ranges and writes,
       because reads alone would fill its DRS channel at one grant every two
       cycles.
     - The RdNC gets an NDR with ``STATUS_DECODE_ERR`` within the 52 cycles
       of one token plus one round of every host and the 14-cycle idle added
       latency target (74 cycles at full size, 68 reduced). A read that is
       never answered is failed by the watchdog. At each rate the host's
       credits and memory bursts keep to the bounds of ``qos_rate_limit``
       for a burst of 1, and its grants, counted as credits, are one every
       ``ceil(256 / QOS_RATE)`` cycles to within one grant plus the grants of
       the 16-cycle REQ credit delay and, with writes, the 4 RWD credits.
       With reads alone, every interval between its REQ credit returns is
       ``ceil(256 / QOS_RATE)`` cycles.
     - passes (NDR 53 cycles after the transfer, 157, 2,048, 8,192 and 8,192
       grants against 157.5, 2,048, 8,192 and 8,192). With QOS_BURST written
       2 instead of 0 in a copy of the test, the full-size run failed at a
       rate of 5 (160 grants, 127 of 159 intervals of 51 cycles) and at 384
       (11,006 grants).
   * - ``qos_bucket_edges``, ``_reduced``
     - Hosts 0 to 3 (0 and 1 reduced, in two turns) read with their traffic
       switched on and off at QOS_RATE 1 and then 0xFFFF, with QOS_BURST 0,
       1, 2 and 0xFFFF. Host 0's QOS_BURST is lowered from 64 to 0 at
       QOS_RATE 16 while its bucket is full and its requests wait behind
       pools that the other hosts fill with reads held in memory. Host 0's
       QOS_RATE of 8 is written 0 and back while its requests wait for
       tokens, at once and for 600 cycles, at QOS_BURST 4 and 0. Host 0 at
       QOS_WEIGHT 0 reads at QOS_RATE 16 (burst 4) and 8 (burst 0) beside
       unregulated hosts that saturate both pipelines, with a minimum of 16
       entries and slots and, at rate 8, without one. Host 0 sends one read
       to a pipeline while its queue for the other pipeline is kept full, at
       QOS_BURST 0 and QOS_RATE 16 and 1.
     - Every response against the reference model. Grants as in
       ``qos_rate_limit`` with a QOS_BURST of 0 taken as 1, counted from 16
       cycles after a lowered burst, and after a QOS_RATE of 0 from when the
       reads granted before the rate came back have reached memory. Beside
       saturating hosts the memory ports allow the answer path below instead
       of 14 cycles. For a rate above 128 the floor is half of the half line
       a cycle that a reading host is answered at. While QOS_RATE is 0 for
       600 cycles the host gets more grants than its rate allows. Each answer
       of a regulated host comes within ``2 x (n + 1) x (ceil(256 / QOS_RATE)
       + r + 2)`` cycles of its transfer plus the path (14 cycles, the memory
       latency and two cycles per tracker entry: 606 at full size, 222
       reduced). ``n`` is the requests of the host outstanding in the same
       pipeline at the transfer and ``r`` one round of every host, as in
       ``qos_min_random``. The factor of 2 lets the other pipeline take a
       token before each of the request's own, because the specification
       does not order grants between a host's pipelines. Without a minimum
       beside full pools, the bound is the 20,000-cycle watchdog horizon.
     - passes (longest answer at QOS_RATE 1 1,791 cycles against 2,846 at
       full size and 2,318 reduced, the single read beside a full pipeline
       answered 108 cycles after its transfer at QOS_RATE 16 and 348 at
       QOS_RATE 1)

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``regs_header``
     - Every address, field shift, field mask and code in
       ``include/slv_regs.h``, compiled into a C++ check
       (``dv/tb/slv_regs_header_check.cpp``)
     - Each value equals the one the Register reference gives
     - passes
   * - ``regs_readback``, ``_reduced``
     - Every register of the build, patterns on every read-write register,
       writes to read-only registers, PORT_RESET, RANGE_COMMIT, addresses
       that hold no register, unaligned addresses, PORT_ERR_COUNT clears
     - Reset values, implemented bits, read-only writes ignored without
       ``pslverr``, ``pslverr`` with zero data and nothing changed on a hole
       or unaligned address, a duplicate tag counted in its byte and cleared
       byte by byte
     - passes
   * - ``regs_cmd_queue``, ``_reduced``
     - Five ADDs written at once, a sixth to the full queue
     - CMD_COUNT and STATUS.DCM_BUSY, a QUEUE_FULL result at once for the
       sixth, five results in order, the refused block not added
     - passes
   * - ``regs_event_overflow``, ``_reduced``
     - 24 refused commands into the 16-entry event log
     - EVENT_COUNT, EVENT_OVERFLOW, IRQ_STATUS.EVENT, the oldest 16 events in
       order, the log takes events again
     - passes
   * - ``regs_irq``, ``_reduced``
     - CMD_DONE, EVENT, ERROR and RANGE_REFUSED, each with its enable and
       clear
     - IRQ_STATUS, EVENT set again while the log holds an entry, the ``irq``
       output against the enabled status bits
     - passes
   * - ``port_reset_register_traffic``, ``_reduced``
     - Four PORT_RESET writes for host 0 under traffic from every host, each
       with a read or write queued during the reset
     - PORT_RESET_ACTIVE, first credit within one cycle of the reset's end,
       REQ credits one a cycle, the first read in the cycle after the first
       credit with the data written before the reset, full credits afterwards
     - passes

RAS
~~~

Most RAS tests use a block shared by hosts 0 and 1 and interleaved over every
memory port, and compare every error record's fields with what the run
caused.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``ras_poison_read``, ``_s2``, ``_reduced``, ``_reduced_s2``
     - A line that fails in memory, read by both owners with RdNC, RdS and
       RdE, and in batches with a clean neighbour, with SLVERR and DECERR,
       under background traffic
     - Poisoned DRS for the failing line only, clean data for its
       neighbours, one POISON_READ record per poisoned DRS
     - passes
   * - ``ras_poison_write_read``, ``_reduced``
     - Writes poisoned on either or both beats, read by both owners, then a
       clean write
     - Every read is poisoned until the clean write and returns its data
       afterwards, the next line is unaffected
     - passes
   * - ``ras_poison_coherent``, ``_reduced``
     - RdS, RdE over a sharer, RdNC against an owner and RdS by the owner of
       a shared-coherent line that fails in memory, and of a clean line
     - Poisoned DRS every time for the failing line, a BIInv for the RdE and
       the RdNC
     - passes
   * - ``ras_scrub_find``, ``_reduced``
     - Patrol scrub from the last lines of a free block into the shared block,
       over a line that fails in memory and a poisoned write, two passes,
       and a host read of a failing line
     - Every scrub read at the line the walk expects, SCRUB_POSITION inside
       the range, one SCRUB record per failing scrub read
     - passes
   * - ``ras_scrub_blocks``, ``_reduced``
     - Scrub over the end of one block, a free block and the start of a block
       in another group with its own interleave
     - The free block skipped, each block mapped through its own group,
       failing lines found in three passes
     - passes
   * - ``ras_scrub_rate``, ``_reduced``
     - SCRUB_INTERVAL of 1, 150, 400 and 1,000 cycles over 6,000-cycle windows
     - At most one scrub read per interval on every port and in all (with
       16 cycles of slack), and not far below that rate
     - passes
   * - ``ras_scrub_disable_between``, ``_inside``, ``_reduced``
     - ENABLE cleared between scrub reads, or a few cycles into one and set
       again while it is still in flight
     - SCRUB_POSITION back at the first line at once, no read while stopped,
       the walk restarts at the first line
     - passes
   * - ``ras_sanitize_write_error``, ``_reduced``
     - Sanitize writes that fail on several ports during an ADD, a MOVE and a
       RELEASE
     - Each command ends with CMD_DONE, one WRITE record per failed write
       with its port and block, the gaining host reads zeros
     - passes
   * - ``ras_record_queue``, ``_reduced``
     - 20 failing reads, one at a time, into the 16-entry error record queue,
       with the ERROR interrupt enabled and disabled
     - ERROR_COUNT after each, ERROR_OVERFLOW, records popped in order with
       host and tag, ERROR_LO does not pop, IRQ_STATUS.ERROR sets again while
       records remain, the ``irq`` output
     - passes
   * - ``ras_inject_mem_errors``, ``_reduced``
     - Reads and writes (clean and poisoned) that fail in memory, answered
       with SLVERR and with DECERR
     - Poisoned DRS, ``STATUS_WRITE_ERR``, the neighbouring line intact,
       records
     - passes
   * - ``ras_inject_dup_tag``, ``_reduced``
     - A duplicate tag on REQ or RWD against an outstanding REQ or RWD
     - The duplicate is dropped, the original is answered once, its credit
       returns, IRQ_STATUS.EVENT and ERROR, DUP_TAG event and PROTOCOL record
       with host and tag, a full burst afterwards
     - passes
   * - ``ras_inject_overrun``, ``_reduced``
     - A REQ and then an RWD message sent without a credit by a throttled
       host
     - Both served, one CREDIT_OVERRUN event and PROTOCOL record each, full
       credits afterwards
     - passes
   * - ``ras_inject_bad_opcode``, ``_reduced``
     - Every unknown REQ and RWD opcode, inside and outside every range,
       clean and poisoned
     - ``STATUS_OPCODE_ERR``, no event or record, nothing written
     - passes
   * - ``ras_inject_bad_birsp``, ``_reduced``
     - BIRSP messages whose tags name no pending back-invalidate
     - One BAD_BIRSP event and PROTOCOL record each with host and tag, the
       BIRSP credit returned, reads answered afterwards
     - passes

Host port rates and error counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``port_rate_drs``, ``port_rate_rwd``, ``port_rate_ndr``, each with
       ``_reduced``
     - Host 0 alone on the device, memory without backpressure, streaming
       reads (DRS), writes (RWD), or writes and reads outside every range
       (NDR)
     - At least one beat or message a cycle over 4,000 cycles after 2,000
       cycles of warm-up
     - passes at full size, fails reduced (see Known issues)
   * - ``port_error_counts``, ``_reduced``
     - Duplicate tags, bad BIRSPs and REQ and RWD overruns on hosts 0 and 1,
       300 REQ duplicates on host 0, single counters cleared, a link port
       reset
     - PORT_ERR_COUNT0 and PORT_ERR_COUNT1 of every host, saturation at 255,
       a write of one clears only its byte, counters kept across a port reset
     - passes
   * - ``port_dup_same_cycle``, ``_reduced``
     - Hosts 0 and 1 each send a read on REQ and a WrNC on RWD with the same
       free tag in one cycle, eight times, the WrNC naming the read's line or
       a line of the other pipeline
     - Both transfer in one cycle, the read returns the line's earlier data,
       the WrNC is never answered and writes nothing, PORT_ERR_COUNT0 counts
       each as an RWD duplicate, one EVT_DUP_TAG event and one PROTOCOL record
       with the tag for each, every credit back
     - passes
   * - ``port_wrback_private``, ``_reduced``
     - WrBack to private blocks of hosts 0 and 1: single lines in both
       pipelines, WrBack over WrNC and WrNC over WrBack, a poisoned WrBack
       and a clean one over it, 16 back to back, and a block of two owners
       written by one and read by the other
     - Each WrBack is answered with ``STATUS_OK`` and read back with its data,
       or poisoned after a poisoned WrBack, and every memory write matches the
       reference model
     - passes

Coherent throughput
~~~~~~~~~~~~~~~~~~~

In these tests hosts loop RdS over their own shared lines, each held by that
host and one other and dropped silently before the read, so that every read
is a filter hit without a back-invalidate.

The hit rate tests count an RdS hit where its pipeline accepts it, at the
filter port (Design description, Snoop filter, Tracker interface). A monitor
bound into each ``slv_sf`` (``slv_tb_lookup_monitor``) counts the RdS lookups
that transfer inside the window, with ``trk_sf_lookup_valid`` and
``sf_trk_read_ready`` high, and whose outcome is ``SF_PROCEED``. It also
counts every lookup taken and every cycle in which ``sf_trk_read_ready`` was
high but no lookup transferred, and the test prints both. The tests used to
count a read when its host sent it. That count moves with the backlog of reads
queued ahead of the filter at the window's two edges, and with seed 1 it gives
4,996 in pipeline 0 while the filter takes 5,000 lookups. The host-side count
is still printed beside the filter's. The same monitor also counts every
``SF_EVICT`` outcome of a run, which ``edge_sf_overflow_reduced`` requires.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``coherent_hit_rate``, ``_reduced``
     - RdS hits from every host, half of the lines in each pipeline
     - Each pipeline's filter takes at least 5,000 RdS hits in a window of
       10,000 cycles (one every two cycles). Every RdS of the window gets
       ``SF_PROCEED``, no BIInv is sent and no line is found not held
     - passes at full size, fails reduced (see Known issues)
   * - ``coherent_private_mix``, ``_reduced``
     - Half of the hosts send private traffic below the memory ports' rate,
       first alone and then beside RdS hits of the other half
     - Private delivery beside the hits is at least 97% of that alone, each
       pipeline takes at least one coherent read every 16 cycles, no BIInv
     - fails at full size (see Known issues), passes reduced
   * - ``coherent_hit_rate_4way``, ``_reduced``
     - As ``coherent_hit_rate``, with the shared block interleaved over every
       memory port at a 256 B granule, so that no single memory port limits
       the rate
     - As ``coherent_hit_rate``, counted at the filter port in the same way
     - passes at full size, fails reduced (see Known issues)
   * - ``coherent_private_split``, ``_reduced``
     - Half of the hosts send private traffic to lines of pipeline 0 only, at
       an issue rate of 8%, first alone and then beside RdS hits of the other
       half on lines of pipeline 1 only. The shared block is interleaved over
       every memory port at a 256 B granule.
     - Private delivery beside the hits is at least 97% of that alone. Each
       is measured over 96,000 cycles at full size and 1,536,000 cycles
       reduced, in 12 equal slices, and the standard error of the ratio,
       taken from the slices, must stay below 1%. Pipeline 1 takes at least
       one coherent read every 16 cycles, with no BIInv and no line found
       not held. The 97% is this test's own figure, because no document
       states one for mixed traffic.
     - passes

Interface edges
~~~~~~~~~~~~~~~

These tests aim at the corners of the Interface specification: requests that
meet on one line, channels whose credits run out, every row of the error
table, port resets at each stage of a request, memory responses in every
order that AXI allows, and the first cycle in which a tag, a range or a credit
may be used. Every response is checked against the reference model, and the
error records by host and tag.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Checks
     - Status
   * - ``edge_same_line``, ``_reduced``
     - A WrNC of one line and a read of it from REQ, sent in one cycle or 1 to
       24 cycles apart in both orders, by the writer and by a second owner.
       Two WrNC of one host sent back to back, and WrNC of two hosts. Then
       both owners on four lines in both pipelines among the other hosts'
       traffic, at 24 and 80 cycles of memory latency.
     - Each racing read returns a value that some legal order allows, and a
       read sent after both answers returns the write. The later of two
       writes of one host, or of a write sent after the other's NDR, is the
       one read back.
     - passes
   * - ``edge_credit_return``, ``_reduced``
     - The link grants one NDR credit, one DRS credit, or one of each, with
       the device-to-host traffic of every host. Then two credits per channel
       with withheld grants, random ready and memory backpressure under random
       traffic with errors, duplicates and overruns. Memory refusing every
       address until REQ and RWD credits run out, and host 0's link
       withholding every credit for 3,000 cycles.
     - Every request answered in each setting, every REQ, RWD and BIRSP
       credit back with its host once it is idle, no message without a link
       credit, idle reads in both pipelines in load class 0 at thresholds 3,
       6 and 9
     - passes
   * - ``edge_credit_single``, ``_reduced``
     - Random traffic with errors, duplicates and overruns while each link
       holds one NDR, one DRS and one BISNP credit from the global reset on,
       with withheld grants and memory backpressure
     - Every request answered, every credit back with its host, idle reads in
       load class 0 at thresholds 3, 6 and 9
     - passes
   * - ``edge_credit_first_cycle``, ``_reduced``
     - Each link grants one NDR, one DRS and one BISNP credit, each in the
       cycle after the port's first REQ credit following the global reset,
       and then ``coherent_random`` (300 requests per host) runs on those
       single credits
     - The first grant of every channel falls in exactly that cycle, the
       checks of ``coherent_random``, and every credit back with its host. A
       credit that the port lost would leave its channel without a credit and
       stop the test.
     - passes
   * - ``edge_credit_coherent``, ``_reduced``
     - ``coherent_random`` while each link grants two NDR and DRS credits and
       one BISNP credit, with withheld grants
     - The checks of ``coherent_random``, and every credit back with its host
     - passes
   * - ``edge_error_rows``, ``_reduced``
     - The first and last line of a range and the lines on either side, a
       range at the top of the HPA space, WrNC and an illegal WrBack to a
       shared-coherent block. Every error row of REQ and RWD alone, every REQ
       row beside every RWD row in one cycle, and all rows back to back, with
       SLVERR and DECERR. Duplicate tags on REQ against REQ and RWD and on RWD
       against REQ, and bad BIRSPs, from every host at once. Overruns on REQ
       and RWD of two hosts at once.
     - The status of each row, duplicates never answered, one event and one
       PROTOCOL, POISON_READ or WRITE record per error with its host and tag,
       no record lost, every credit back
     - passes
   * - ``edge_port_reset_stages``, ``_reduced``
     - A port reset with host 0's requests waiting for a grant, in the
       tracker while memory refuses addresses, in memory, with DRS or NDR
       waiting for a link credit, and between the two beats of a DRS line,
       from the link and through PORT_RESET, then from both at once
     - Reset active the cycle after a link request and in PORT_RESET_ACTIVE,
       the port kept in reset by PORT_RESET after the link request falls, the
       other hosts answered during the reset, full credits and correct data
       afterwards, idle reads in load class 0 at thresholds 3, 6 and 9
     - passes
   * - ``edge_axi_order``, ``_reduced``
     - Memory in order at a latency of 2, in any order at 200 with long gaps,
       at 6 with AR and W ready at 20%, then at 40. In each, reads failing on
       beat 0, beat 1 or both and failing writes, with SLVERR and DECERR,
       beside clean neighbours, then random traffic
     - Poisoned DRS on both beats for each failing read, clean data for the
       neighbours, ``STATUS_WRITE_ERR``, one record per failure with host and
       tag
     - passes
   * - ``edge_axi_r_gap``, ``_reduced``
     - As ``edge_axi_order``, with an idle cycle between the two R beats of
       half of the bursts
     - As ``edge_axi_order``
     - passes
   * - ``edge_interleave_edges``, ``_reduced``
     - One group at 1 way, and at 2 and 4 ways with every granule, lines on
       both sides of the first and last three granule edges of each block
     - Every write reaches the channel line of the mapping, every line reads
       back its own data
     - passes
   * - ``edge_tag_reuse_errors``, ``_reduced``
     - A tag reused on REQ and on RWD right after a DRS, a poisoned DRS, an
       NDR with ``STATUS_OK``, ``STATUS_WRITE_ERR``, and each refusal
     - The reuse transfers in the cycle after the response and is answered
       correctly
     - passes
   * - ``edge_range_commit``, ``_reduced``
     - A range moved between two blocks, to another HPA block and off, with
       reads queued the cycle after the commit's APB transfer, under traffic
       from every host
     - Each read uses the new range: the data of the new block, or
       ``STATUS_DECODE_ERR`` for the old window and a disabled range
     - passes
   * - ``edge_rwd_beat1_header``, ``_reduced``
     - Random traffic with every error, in which the second RWD beat carries a
       different tag, opcode and address
     - Every response and memory access, as ``private_random``
     - passes
   * - ``edge_init_credits``, ``_reduced``
     - Power-on reset, and global resets under traffic and on an idle device,
       with a read queued before INIT_DONE
     - No REQ credit before STATUS shows INIT_DONE, which must be seen clear
       first, REQ credits one a cycle, exactly 8 REQ, 4 RWD and 4 BIRSP
       credits, the early read answered with ``STATUS_DECODE_ERR``
     - passes
   * - ``edge_event_log_full_reduced``
     - Twenty BIAcks with tags that name no back-invalidate, with the event
       log and the error record queue left undrained
     - EVENT_COUNT and ERROR_COUNT read 16, EVENT_OVERFLOW and
       ERROR_OVERFLOW read 4, PORT_ERR_COUNT1 counts 20 bad BIRSPs, and the
       log and the queue hold the first 16 in order (BAD_BIRSP events,
       PROTOCOL records with their tags)
     - passes
   * - ``edge_cmd_queue_refusals``, ``_reduced``
     - Five ADDs, the first sanitizing while four wait, then a write of
       SET_INTERLEAVE, RELEASE, MOVE, ADD and the unknown opcodes 4 and 7 to
       the full queue
     - CMD_COUNT reads 4 after each refused write, one QUEUE_FULL event with
       the block of each, the five ADDs end in order, the refused RELEASE,
       MOVE and ADD change no block, and the group takes a SET_INTERLEAVE
       afterwards
     - passes
   * - ``edge_port_reset_sources``, ``_reduced``
     - A link reset request before INIT_DONE, both sources rising in one
       cycle (the link 1 to 5 cycles into the PORT_RESET write), a second
       source joining a reset held by the first, and a link request in the
       cycle after the first beat of a WrNC, each with host 0's requests
       outstanding among the other hosts' traffic
     - Reset active the cycle after the request, the port kept in reset while
       either source is high, no REQ credit for the reset port at INIT_DONE
       while the others have 8, full credits and correct data afterwards, no
       entry or slot left behind
     - passes
   * - ``edge_reset_bisnp_waiting``, ``_reduced``
     - 24 RdEs of lines that host 0 owns while host 0 drains no BISNP and its
       link grants 16 BISNP credits, then a reset of host 0's port, then
       coherent traffic on the same lines
     - No RdE answered before the reset, every RdE answered with the owner's
       data while the port is in reset, full credits afterwards
     - passes
   * - ``edge_birsp_overrun``, ``_reduced``
     - Four BIAcks with tags that name no back-invalidate, queued while the
       port is in reset, so that the first is offered before the port's BIRSP
       credits come back, then eight more back to back with credits
     - Exactly one EVT_CREDIT_OVERRUN for the host, a BAD_BIRSP event for
       each BIAck, one PROTOCOL record for each and one for the overrun,
       PORT_ERR_COUNT1 counts 1 overrun and 12 bad BIRSPs, no overflow, every
       credit back
     - passes
   * - ``edge_sf_marked_way``, ``_reduced``
     - Host 0 owns eight lines of one filter set, and a ninth line's RdS by a
       third host starts an eviction whose BIInv host 0 leaves at its port.
       A second host then reads all eight lines with RdNC, RdS or RdE (one
       opcode a round)
     - No read answered while host 0 holds its BIInvs, every read returns
       host 0's data once it answers, the lines read back afterwards
     - passes
   * - ``edge_sf_victim_read_reduced``
     - Host 0 owns the eight lines of a filter set, filled in way order, and
       host 1 sends a ninth line's RdS and right behind it a read of the line
       that the victim pointer picks (RdNC, RdS or RdE, one a round), so that
       the read looks up while its way is marked. A first eviction in the
       same half gives the pointer.
     - The victim's read is not answered while host 0 holds the eviction's
       BIInv and then returns host 0's data. Host 0 gets BIInvs for the
       victim alone after an RdNC, and for the victim and the next way after
       an RdS or RdE, whose retried lookup misses in the full set. The lines
       read back afterwards.
     - passes
   * - ``edge_sf_overflow``, ``_reduced``, ``_reduced_s3``
     - Every host runs random coherent traffic (RdNC, RdS, RdE, stores, silent
       drops, WrBack, BIAck held until the WrBack's NDR) with random link and
       memory backpressure. In the reduced build both hosts cover three
       blocks of 1,024 lines, three times the filter, for 30,000 requests a
       host (about 330,000 cycles). With 64 KB blocks a full-size set sees
       one line of each block, so three blocks never fill its 8 ways. The
       full row therefore takes 24 blocks (``+blocks=24``), three lines for
       every way of the sets in use, and 10,000 requests a host (about
       330,000 cycles).
     - Every response and line against the reference model, and every bound
       checker, the tracker entry checker among them. The filter must evict
       at least once. Seed 1 gives 27,894 evictions in the reduced build and
       30,800 at full size (``make test``).
     - passes
   * - ``edge_slot_pool_full_reduced``
     - Host 0 sends 40 RdNC to lines of one pipeline and holds DRS ready
       low, so that reads back from memory keep their slots and fill the shared
       slot pool. Host 1 then sends 16 WrNC to lines of the same pipeline.
       Pipeline 0 first, then pipeline 1.
     - Every write is answered within 20,000 cycles through the RWD reserve
       while the reads wait for DRS ready, and every read is answered once
       DRS ready returns
     - passes
   * - ``edge_credit_reset_cycle``, ``_reduced``
     - Power-on reset, then four port resets of each host, idle or with 1 to
       12 reads held outstanding, from the link or through PORT_RESET with the
       request held 1 to 40 cycles, a second request as the first and last
       ports open, every port reset at once and again as they open, and three
       global resets
     - After each port reset the first REQ, RWD and BIRSP credits come in the
       cycle after the first cycle in which ``slv_lnk_port_reset_active`` is
       low, then one a cycle up to 8, 4 and 4, and every port answers a read
       afterwards. A port reset requested in the opening cycle, or 1 or 2
       cycles after it, from the link or by PORT_RESET, raises
       ``slv_lnk_port_reset_active`` in the next cycle and stops the credits
       from then until the port opens again. After power-on and three global
       resets every host's first credits fall in the same cycle, two cycles
       after INIT_DONE is first set, to within the three cycles that the
       STATUS reads around its rise leave open.
     - passes
   * - ``edge_beat_order``, ``_reduced``
     - Random private traffic, half reads, with DRS ready at 10% to 90% and
       NDR ready at 30% to 100% per host, and 1 to 6 idle cycles between the
       beats of half of the RWD lines
     - The two beats of every DRS line transfer one after the other with one
       tag, and the number of DRS lines equals the number of reads answered
       with DRS. Every RWD line
       with a gap is written with its data.
     - passes

These behaviours of the Interface specification still have no top-level test:
outputs held at their reset values while ``rst_n`` is low, ready held low
during initialisation, requests that reach the device while a range commit is
in progress, and a port reset during a RELEASE or MOVE of the host's block.

Tests outside CI
~~~~~~~~~~~~~~~~

The tests below are in ``dv/tests_long.list`` and run with ``make test-long``.
A random test finds bugs in proportion to its length, so the runs in CI keep
their full length and the further seeds of a test run outside CI instead. CI
keeps the first seed of each build and every seed that sets its own memory
latency or order. A test that measures a target runs for the length that the
target needs.

.. list-table::
   :header-rows: 1

   * - Tests
     - Why they run outside CI
     - What CI keeps
   * - ``private_random_s2``, ``_s4``, ``private_random_reduced_s2``
     - Further seeds
     - ``private_random_s1``, ``_s3`` (memory in order), ``_s21`` (latency
       4), ``private_random_reduced_s1``, ``_s22`` (latency 250)
   * - ``coherent_random_s2``, ``_s3``, ``coherent_random_reduced_s2``
     - Further seeds
     - ``coherent_random_s1``, ``coherent_random_reduced_s1``, ``_s23``
       (memory in order)
   * - ``capacity_random_s2``, ``_s3``, ``capacity_random_reduced_s2``
     - Further seeds. At full size each seed of the three capacity tests
       costs more than any directed test.
     - ``capacity_random_s1``, ``capacity_random_reduced_s1``, ``_s22``
       (latency 250)
   * - ``capacity_random_refusals_s2``, ``_s3``,
       ``capacity_random_refusals_reduced_s2``
     - Further seeds, as above
     - ``capacity_random_refusals_s1``, ``capacity_random_refusals_reduced_s1``
   * - ``capacity_random_coherent_s2``, ``_s3``,
       ``capacity_random_coherent_reduced_s2``
     - Further seeds, as above
     - ``capacity_random_coherent_s1``, ``capacity_random_coherent_reduced_s1``
   * - ``qos_weighted_share_s2`` to ``_s8``, ``qos_weighted_share_reduced_s2``
       to ``_s4``
     - Further seeds. Every run judges the share in every 8,192-cycle window
       of its 40,960 cycles, so one seed of each build checks the target at
       its full length.
     - ``qos_weighted_share``, ``qos_weighted_share_reduced``
   * - ``load_class_random_s2``, ``load_class_random_reduced_s2``, ``_s30``
     - Further seeds
     - ``load_class_random``, ``load_class_random_reduced``, ``_s22``
       (latency 250, see Known issues)
   * - ``ras_poison_read_s2``, ``ras_poison_read_reduced_s2``
     - Further seeds
     - ``ras_poison_read``, ``ras_poison_read_reduced``
   * - ``sanitize_full_block``
     - The ADD writes 4,194,304 lines at two lines a cycle, so the run lasts
       about 2,100,000 cycles of the full-size model with 256 MB blocks
       (``dv/tb/tb_full.f``), which no other test uses. The list caps the run
       at 2,200,000 cycles, about 5% above the 2,100,029 cycles of its last
       run.
     - ``ras_sanitize_full_block`` and ``ras_sanitize_full_block_1way``, which
       write every line of a 256 MB block at the RAS unit's ports, and the
       sanitize of every ADD at the top level, for example ``add_after_reset``
       and ``ras_sanitize_write_error``
   * - ``coherent_private_split_reduced``
     - Each of its two phases lasts 1,536,000 cycles, which its limit on the
       standard error of the ratio needs at the reduced build's rate.
     - ``coherent_private_split``, which measures the same figure at full
       size
   * - ``trk_full_random_seed2``, ``trk_full_coherent_seed4``, ``_seed6``
     - Further seeds
     - ``trk_full_random``, ``trk_full_coherent``, ``trk_proof_random``,
       ``_seed2``, ``trk_proof_coherent``
   * - ``qos_full_random_seed2``
     - Further seed
     - ``qos_full_random``, ``qos_proof_random``, ``_seed2``
   * - ``mport_full_random_seed2``
     - Further seed
     - ``mport_full_random``, ``mport_single_random``
   * - ``sf_pipe1_evict``, ``sf_pipe1_wrback``, ``sf_pipe1_random``,
       ``sf_full_block16_random``
     - Their two snoop filter models hold parameter sets that other builds
       already run (see the table under Coherent traffic), and each costs
       more to compile than its tests take to run.
     - The other filter unit builds, and every top-level test of the full
       build

The other unit testbenches are built once for each parameter set, and every
one of these stays in CI, because each parameter changes the RTL:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Parameter sets
     - Why each stays
   * - ``dv/unit/trk``, ``dv/unit/qos``
     - Full size, proof size
     - The proof size has 4 entries and 2 hosts, as in the tracker and
       grant-stage proofs, so that the sizes proved are also simulated.
   * - ``dv/unit/dbuf``, ``dv/unit/csr``
     - Full size, reduced size
     - The two shipped builds. The reduced data buffer has 2 banks, and the
       mutant row M105 names its test.
   * - ``dv/unit/mport``
     - Two pipelines, one pipeline
     - The one-pipeline build arbitrates between two request sources (one
       pipeline and RAS) instead of three.
   * - ``dv/unit/ras``
     - 64 KB blocks, 256 MB blocks
     - The 256 MB build walks a whole full-size block in each lane.
   * - Top level
     - ``tb_full_small.f``, ``tb_reduced_small.f``
     - The two shipped builds with 64 KB blocks. ``tb_full.f`` (256 MB
       blocks) is built only by ``make test-long``.

Specification items in CI
~~~~~~~~~~~~~~~~~~~~~~~~~

Each feature, target and directed case of the specification keeps at least
one test in ``dv/tests.list``. The proofs and models that the specification
asks for are listed in Formal proofs and in Coherence models.

.. list-table::
   :header-rows: 1

   * - Item of the specification
     - CI tests
   * - Eight hosts, fixed-seed 2:1 read and write mix at an 80-cycle memory
       latency with random backpressure, every response against the model
     - ``private_accept``, ``private_random_s1``
   * - Aggregate delivery of at least 1.8 lines a cycle
     - ``private_accept``
   * - Idle added latency of at most 14 cycles
     - ``private_accept``, and ``completion_storm`` after its storms
   * - MOVE under traffic: in-flight requests of the losing host complete or
       get an access error, its later requests are refused, the gaining host
       reads zeros
     - ``move_mid_traffic``, ``move_mid_traffic_reduced``
   * - ADD, RELEASE, MOVE and SET_INTERLEAVE under traffic, quiesce and
       sanitize before reassignment
     - ``capacity_random_s1``, ``capacity_random_refusals_s1``,
       ``capacity_random_coherent_s1``, ``release_add_private``,
       ``release_add_coherent``, ``cmd_quiesce``, ``cmd_queue_full``,
       ``add_after_reset``, ``interleave_sanitize``, ``ras_sanitize_full_block``
   * - Interleave of 1, 2 and 4 ways at every granule
     - ``interleave_traffic_1way``, ``_2way``, ``_4way``,
       ``edge_interleave_edges``
   * - Write-back crossing a back-invalidate, as a directed test
     - ``coherent_cross_wrback``
   * - Filter eviction during an ownership request, as a directed test
     - ``coherent_evict_rde``, ``coherent_evict_rde_reduced``
   * - Coherent sharing of a region, random
     - ``coherent_random_s1``, ``coherent_random_reduced_s1``
   * - Each host at least 90% of its weighted share in every 8,192-cycle
       window
     - ``qos_weighted_share``, ``qos_weighted_share_reduced``
   * - A regulated host never exceeds its rate by more than one burst
     - ``qos_rate_limit_reduced``, and ``qos_rate_limit`` (see Known issues)
   * - A regulated host with a QOS_BURST of 0 is served as with a burst of 1
     - ``qos_burst_zero``, ``qos_burst_zero_reduced``
   * - A line poisoned in memory reaches only its reader, marked poisoned,
       and is logged once
     - ``ras_poison_read``, ``ras_poison_coherent``,
       ``ras_inject_mem_errors``
   * - Patrol scrub reports a poisoned line
     - ``ras_scrub_find``
   * - Port reset with 64 tags outstanding drains them, with no leaked
       tracker entry, buffer slot or filter entry
     - ``port_reset_64``, ``coherent_port_reset_64``
   * - A port reset of any length, and one requested just after a read,
       leaves no filter entry of the host
     - ``coherent_port_reset_pulse``, ``coherent_port_reset_inflight``,
       ``coherent_port_reset_sweep``, ``coherent_port_reset_random``
   * - Back-invalidates pending to a host in reset complete
     - ``coherent_bi_port_reset``, ``edge_reset_bisnp_waiting``
   * - Directed: an interleave change is refused while its block is active
     - ``interleave_refused``
   * - Directed: a back-invalidate is sent to a host whose port is in reset
     - ``coherent_bi_port_reset``
   * - Directed: a tag is reused in the cycle after its response
     - ``tag_reuse``, ``edge_tag_reuse_errors``
   * - Global reset alone, in mid-traffic, and an access in the first cycle
       after it ends
     - ``edge_init_credits``, ``reset_mid_traffic``
   * - Port reset alone, in mid-traffic, and an access in the first cycle
       after it ends
     - ``port_reset_first_access``, ``port_reset_register_traffic``,
       ``edge_port_reset_stages``
   * - Credited channels, tag checks, error counters
     - ``edge_credit_return``, ``edge_credit_single``, ``ras_inject_dup_tag``,
       ``ras_inject_overrun``, ``port_error_counts``, ``port_dup_same_cycle``,
       ``edge_credit_reset_cycle``
   * - Minimum entries and slots per host, load class
     - ``qos_min_reserve``, ``qos_min_within_share``, ``qos_min_light_host``,
       ``qos_min_unused``, ``qos_min_random``, ``load_class_random``,
       ``load_class_held``, ``load_class_stalled``
   * - Error record queue, event log, interrupt, register map and C header
     - ``ras_record_queue``, ``regs_event_overflow``, ``regs_irq``,
       ``regs_readback``, ``regs_header``
   * - One transfer a cycle on DRS, RWD and NDR of a host port
     - ``port_rate_drs``, ``port_rate_rwd``, ``port_rate_ndr``,
       ``hport_rate_drs``, ``hport_rate_rwd``, ``hport_rate_ndr``
   * - One RdS hit accepted every two cycles in each pipeline
     - ``coherent_hit_rate_4way``
   * - AXI4 memory ports with responses in any order
     - ``edge_axi_order``, ``edge_axi_r_gap``, ``mport_full_random``

Measured figures
----------------

Each figure below is printed by the test named beside it every time the
make target beside it runs the test.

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
   * - DRS channel of one host port
     - one beat a cycle
     - 1.000 beats a cycle, reduced build 0.948 to 0.990 (see Known issues)
     - ``make test TESTS=port_rate_drs``, ``port_rate_drs_reduced``
   * - RWD channel of one host port
     - one beat a cycle
     - 1.000 beats a cycle, reduced build 0.960 to 0.983 (see Known issues)
     - ``make test TESTS=port_rate_rwd``, ``port_rate_rwd_reduced``
   * - NDR channel of one host port
     - one message a cycle
     - 1.000 messages a cycle, reduced build 0.597 to 0.666 (see Known
       issues)
     - ``make test TESTS=port_rate_ndr``, ``port_rate_ndr_reduced``
   * - Excess of a regulated host over its rate
     - at most its burst plus one token
     - at the memory ports 6.53 over the rate for a burst of 3 (see Known
       issues), reduced build 17.25 for a burst of 16 (20.50 allowed with the
       path delay)
     - ``make test TESTS=qos_rate_limit,qos_rate_limit_reduced``
   * - Coherent RdS hits accepted per pipeline
     - 0.5 lookups a cycle
     - 0.500 a cycle in each pipeline (5,000 in 10,000 cycles at the filter
       port), reduced build 0.241 (see Known issues)
     - ``make test TESTS=coherent_hit_rate,coherent_hit_rate_reduced``
   * - Private delivery of four hosts beside coherent RdS hits of the other
       four
     - none in the specification (the test requires 97% of the delivery
       alone)
     - 0.647 lines a cycle beside hits at 0.665 a cycle, 0.728 alone
       (see Known issues)
     - ``make test TESTS=coherent_private_mix``
   * - Coherent RdS hits accepted per pipeline, shared block on every memory
       port
     - 0.5 lookups a cycle
     - 0.500 a cycle in each pipeline (5,000 in 10,000 cycles at the filter
       port), reduced build 0.242 and 0.243 (see Known issues)
     - ``make test TESTS=coherent_hit_rate_4way,coherent_hit_rate_4way_reduced``
   * - Private delivery in pipeline 0 beside coherent RdS hits in pipeline 1
     - none in the specification (the test requires 97% of the delivery
       alone)
     - 100.27% (0.4783 lines a cycle beside hits at 0.500 a cycle, 0.4770
       alone, standard error 0.77%), reduced build 99.45% (standard error
       0.39%)
     - ``make test TESTS=coherent_private_split``, reduced build
       ``make test-long TESTS=coherent_private_split_reduced``

Coverage
--------

Coverage is measured in the same run that decides the tests' results. In
``make ci`` the tests are built and run once with Verilator's line, branch and
user coverage (``make coverage``, Build flow, Coverage), and the data of every
test of ``dv/tests.list`` is merged, whether the test passed or is a known
issue. The tests of ``make test-long`` are not part of it. Each unit must have
at least 90% of its lines and 90% of its branches covered, and every cover
point bin must be hit. A unit under either figure, a missed bin or a test that
left no data fails ``make ci``. A known issue that a bound assertion stops is
the exception, because Verilator aborts it before it writes its data, and the
report lists it as left out. Every exclusion is a line of
``dv/coverage_waivers.txt`` with its reason. Only code or a bin that the
design cannot reach is excluded, and lines that run but that Verilator does
not count, which the cover points show taken.

Cover points
~~~~~~~~~~~~

The cover points are covergroups with plain crosses in ``dv/cov/``, bound
into the units by ``dv/cov/slv_cov_binds.sv``. They watch unit ports only
(and, for the snoop filter, the ports of its decision stage), and they are
compiled into the top-level builds of ``make coverage`` only, so the bins are
hit by the top-level tests alone. Each bin's hit
count is read from the merged coverage data, because ``get_coverage()``
returns 0 in Verilator. Bins of a cross that the specification rules out are
listed in the waiver file with the rule and are left out of the count.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bound to
     - Bins
   * - ``cg_hport_read``, ``cg_hport_write``, ``cg_hport_unknown``
     - ``slv_hport``
     - Every REQ opcode against its answer (data, poisoned data,
       ``STATUS_DECODE_ERR``, ``STATUS_ACCESS_ERR``), every RWD opcode against
       its NDR status (``STATUS_OK``, ``STATUS_DECODE_ERR``,
       ``STATUS_ACCESS_ERR``, ``STATUS_WRITE_ERR``), and an unknown opcode on
       each channel against ``STATUS_OPCODE_ERR``. Requests and responses are
       paired by tag at the link.
   * - ``cg_hport_reset_start``
     - ``slv_hport``
     - The source of a port reset (link, register, both in one cycle) and
       the port's state as it arrives: idle, initialising, requests waiting
       for a grant, requests granted and unanswered, NDR, DRS or BISNP
       offered, a DRS or RWD line between its beats, a back-invalidate
       waiting for the port.
   * - ``cg_hport_reset_steps``
     - ``slv_hport``
     - What a reset went through before it ended: tracker, data buffer and
       filter drains, a back-invalidate answered on the host's behalf, the
       request held after the drain, and both sources at once.
   * - ``cg_hport_credits``
     - ``slv_hport``
     - Each of the six credit counters at zero and at its maximum, counted
       from the credit strobes and transfers at the link: REQ 8, RWD 4 and
       BIRSP 4 held by the host, NDR, DRS and BISNP 16 held by the device.
   * - ``cg_decode_access``
     - ``slv_decode``
     - Each reason for ``STATUS_ACCESS_ERR`` (block FREE, REVOKING,
       SANITIZING, host not an owner, WrNC to a shared-coherent block).
   * - ``cg_decode_interleave``
     - ``slv_decode``
     - Ways (1, 2, 4) against granule (256 B to 4 KB) of the block of every
       accepted request, and the block mode.
   * - ``cg_qos_pool``
     - ``slv_qos``
     - Each pipeline's entry and slot pools empty, reserve-only (only the RWD
       reserve, or for entries the RWD and eviction reserves, left) and full,
       counted from grants and the per-host free counts.
   * - ``cg_sf_result``
     - ``slv_sf``
     - Every lookup operation (RdNC, RdS, RdE, WrBack, eviction) against
       every outcome, and a lookup served after a retry.
   * - ``cg_sf_lookup``, ``cg_sf_walk``, ``cg_sf_flush``
     - ``slv_sf_lookup``, ``slv_sf``
     - What each read found in its set: a hit, a hit on a marked way (the
       lookup is abandoned and retried), a miss with a free way, a miss in a
       full set with and without a free eviction record. A port-reset walk,
       a flush walk and a finished flush.
   * - ``cg_error_case``
     - ``slv_top``
     - The rows of the error table in the Interface specification that show
       at the device's ports: decode and opcode errors, duplicate tags and
       overruns on each channel, a BIRSP with a bad tag, SLVERR and DECERR on
       either R beat, a poisoned write, SLVERR and DECERR on B, a scrub
       error, the error queue full and the event log full.
   * - ``cg_fm_command``
     - ``slv_top``
     - Every fabric manager command against every result. Results of
       commands the manager ran are paired with the commands in order, and
       a QUEUE_FULL refusal is paired with the refused APB write when
       software reads its event.

Coverage result
~~~~~~~~~~~~~~~

The figures below are from the ``make coverage`` lane of one ``.ci/run`` on
a clean checkout of this revision's RTL and testbench, over the 386 tests of
``dv/tests.list``. The 14 known issues failed as listed. Every test left its
data file, and the data of the known issues is included.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Excluded points
   * - hport
     - 100.0% (431)
     - 100.0% (156)
     - 7
   * - qos
     - 99.5% (196)
     - 97.6% (42)
     - 0
   * - decode
     - 100.0% (64)
     - 100.0% (10)
     - 0
   * - dcm
     - 99.2% (252)
     - 97.7% (88)
     - 0
   * - trk
     - 99.7% (659)
     - 100.0% (200)
     - 0
   * - sf
     - 99.6% (538)
     - 100.0% (140)
     - 1
   * - dbuf
     - 100.0% (301)
     - 92.3% (52)
     - 0
   * - mport
     - 100.0% (207)
     - 100.0% (62)
     - 0
   * - ras
     - 98.9% (185)
     - 98.3% (60)
     - 0
   * - csr
     - 100.0% (330)
     - 100.0% (94)
     - 0
   * - common
     - 99.2% (132)
     - 96.7% (60)
     - 70
   * - top
     - 100.0% (13)
     - no branch points
     - 0

Every unit meets the 90% target for lines and for branches. The data buffer's
branches are closest to the limit, at 48 of 52. The numbers in parentheses are
the points counted after the exclusions. The exclusions are the macro choice
functions of the RAM wrappers, which run only during elaboration, the case
arms of the host port's opcode functions, which Verilator does not count when
the function is called from a continuous assignment, and the header of a class
that is never constructed. The 20 points still unreached are listed in
``build/coverage/holes.txt``. Four of them are the data buffer's branches for
a build with one pipeline or one bank, and the others include default arms of
case statements in ``slv_dcm`` and the RAS walkers. None of them is excluded,
although some may be unreachable, because that has not been shown for each.

The cover points hit all 222 of their bins. 44 bins of crosses that the
specification rules out are left out, each with its rule in the waiver file.

Gate-level check
----------------

``make gate`` simulates the synthesized netlist of the reduced build in Icarus
Verilog. The netlist is the Yosys output of the OpenROAD flow
(``1_2_yosys.v``) and is named by ``GATE_NETLIST``, which defaults to the
netlist of the whole build that the synthesis step of ``make pnr`` writes.
The ASAP7 RVT cell models come from
``$FLOW_HOME/platforms/asap7/verilog/stdcell/``, and
``dv/gate/asap7_macro_models.v`` models the fakeram and fakeregfile macros.
The testbench is ``slv_gate_reset_tb`` in ``dv/gate/slv_gate_reset_tb.sv``.
Nothing in the netlist is initialised, so every flip-flop and every macro word
starts at X.

To synthesize the reduced build into a folder of your own and check it, run::

   TMPDIR=/tmp make -f $FLOW_HOME/Makefile NUM_CORES=2 \
     DESIGN_CONFIG=$PWD/syn/reduced/config.mk WORK_HOME=$PWD/build/gate/orfs synth
   make gate GATE_NETLIST=$PWD/build/gate/orfs/results/asap7/slv_reduced/base/1_2_yosys.v

The run prints its progress and ends with a line that starts with ``PASS`` or
``FAIL``. Its cycle watchdog fails it at 40,000 cycles. Without
``SLV_GATE_NETLIST`` defined, the testbench instantiates the RTL with the
reduced parameters instead, so the same test can be built with Verilator
(``-f rtl/slv.f``, with or without ``+define+SLV_ASAP7_MACROS`` and the macro
models).

Reset check
~~~~~~~~~~~

The testbench holds ``rst_n`` low for 16 cycles with the clock running and
every input idle, and then releases it. From the second reset cycle to the end
of the run it checks in every cycle that each control output below is 0 or 1,
and it prints the first bit that is X or Z by name.

.. list-table::
   :header-rows: 1

   * - Group
     - Outputs, every bit
   * - Host ports
     - ``slv_lnk_req_ready``, ``slv_lnk_rwd_ready``, ``slv_lnk_birsp_ready``,
       ``slv_lnk_req_credit``, ``slv_lnk_rwd_credit``,
       ``slv_lnk_birsp_credit``, ``slv_lnk_ndr_valid``, ``slv_lnk_drs_valid``,
       ``slv_lnk_bisnp_valid``, ``slv_lnk_port_reset_active``
   * - Memory ports
     - ``slv_mem_aw_valid``, ``slv_mem_w_valid``, ``slv_mem_ar_valid``,
       ``slv_mem_b_ready``, ``slv_mem_r_ready``
   * - APB and interrupt
     - ``slv_apb_pready``, ``slv_apb_pslverr``, ``slv_irq``

Port test
~~~~~~~~~

After reset the testbench acts as the link block of both hosts, as the AXI
memory of both memory ports and as the fabric manager on APB. It drives inputs
at the falling clock edge, and its expected values come from the Interface
specification and the Register reference for the reduced build. No block is
assigned, because every ADD after a global reset sanitizes a 256 MB block,
which takes about a million cycles and is far beyond what Icarus can simulate
on this netlist in a run. The test therefore checks the outcomes that need no
assigned block.

.. list-table::
   :header-rows: 1

   * - Step
     - What is checked
   * - Initialisation
     - STATUS is read until INIT_DONE is set. No host port raises ready or
       returns a credit before a STATUS read has shown INIT_DONE, and each
       host port then grants exactly 8 REQ, 4 RWD and 4 BIRSP credits. The
       link block of each host grants its first credit in the cycle after the
       port's first REQ credit (host 0 one NDR credit, host 1 one DRS and one
       BISNP credit), and never earlier.
   * - Reset values
     - Every register of the Register reference for both hosts, among them
       PARAM_PORTS 0x04020202, PARAM_POOLS 0x00400040, PARAM_BLOCKS
       0x001C0800, LOAD_THRESHOLD 8, 16 and 24, the QoS registers, the error
       counters and all eight decoder ranges.
   * - Refused transfers
     - ``pslverr`` and read data zero for an unmapped address, an unaligned
       address and registers of host 2. A write to ID changes nothing.
   * - Write and read-back
     - QoS weight, rate and burst of host 1, LOAD_THRESHOLD0 (9 bits), scrub
       start, end and interval, IRQ_ENABLE (5 bits).
   * - QoS minimums
     - A QOS_MIN setting at the limits of 25 entries and 27 slots is kept.
       Writes past either limit leave the register unchanged and log
       EVT_QOS_REFUSED with the pool bits and the value. IRQ_STATUS.QOS_REFUSED
       is set and ``slv_irq`` follows it.
   * - Decoder ranges
     - One commit accepted, refusals with results 1, 2, 4 and 5 (twice), each
       with EVT_RANGE_REFUSED naming the host, range and reason, a disabled
       overlapping range accepted, and the range registers read back.
   * - Commands
     - RELEASE and MOVE of a free block (NOT_ASSIGNED), ADD with no existing
       owner (NO_OWNER, twice), SET_INTERLEAVE with ways codes 2 and 3
       (BAD_WAYS) and granule 5 (BAD_GRANULE), opcode 7 (BAD_OPCODE) and a
       SET_INTERLEAVE of a free group (DONE). Each logs EVT_CMD_RESULT with its
       result and block and sets IRQ_STATUS.CMD_DONE.
   * - Refused traffic
     - Host 0 sends 19 REQ and 10 RWD messages (RdNC, RdS, RdE, WrNC, WrBack
       and unknown opcodes) to a range whose block is free and to addresses
       outside every range. Each tag gets exactly one NDR with its status
       (ACCESS_ERR, DECODE_ERR or OPCODE_ERR) and load class 0. While 3 NDR
       credits are granted, the first of them in the first cycle allowed,
       exactly 3 NDR arrive, and the rest follow once
       more credits are granted. The link block drops NDR ready one cycle in four, and a
       refused NDR must stay valid and unchanged.
   * - Protocol errors
     - Host 1, holding no NDR credit, sends a RdNC and then a REQ and an RWD
       with the same tag and a BIAck with a tag that names no back-invalidate.
       The three are dropped and give two EVT_DUP_TAG and one EVT_BAD_BIRSP
       events, three ERR_PROTOCOL records with host and tag, PORT_ERR_COUNT0
       0x0101 and PORT_ERR_COUNT1 0x0100, and IRQ_STATUS EVENT and ERROR. The
       RdNC gets exactly one NDR once a credit is granted, and its tag is then
       accepted again. Writing one clears a counter and IRQ_STATUS.
   * - End of the run
     - Every credit is back with the host. No NDR was sent without a credit,
       and no DRS, BISNP or AXI transfer took place on any port.

Read data, memory port traffic, sanitize, back-invalidates, port resets and
credit overruns are therefore not exercised on the netlist, and the AXI memory
model of the testbench only stands by.

The macro models follow how ``slv_ram_1p`` and ``slv_ram_1r1w`` drive the
macros. A fakeram writes when ``ce_in`` and ``we_in`` are set, reads when only
``ce_in`` is set, and otherwise holds its output. A fakeregfile writes the bits
of ``wmask_in`` and returns X for a read of the word written in the same cycle.
An X on an enable or an address makes the word, or the whole array if the
address is unknown, and the read output X.

Result
~~~~~~

The check was last run on the netlist of the synthesis step of ``make pnr``
for the current RTL, with the QoS minimums step at the limits of 25 entries
and 27 slots. The netlist has 177,538 standard cells and 24 macros (two
fakeram7_2048x39, two fakeram7_64x256 and twenty fakeregfile_64x64). It
passed. Every control output was 0 or 1 from the second reset cycle to the
end of the run, STATUS read INIT_DONE 2,055 cycles after reset, and all 5,541
checks of the run passed in 3,577 cycles. The synthesis took 6 minutes 44
seconds and ``make gate`` 6 minutes 22 seconds of wall-clock time, of which
the simulation took 364 s. The same testbench also passes on the RTL, built
with Verilator without ``SLV_ASAP7_MACROS``. An earlier netlist run, on an
older revision, also passed once with a variant of the macro models that
makes the read output X in every cycle without a read, so that result did
not rest on the macros holding their output. That variant was not run on
this netlist.

Known issues
------------

Every test marked ``xfail:`` in the test lists is listed with its reason and
its last figures in the Known issues document, under Failing tests.

The following are not covered by the top-level tests: decoder range writes
while requests are in flight (requests right after a commit are covered),
scrub reads and sanitize writes sharing a memory port,
ERROR_OVERFLOW and EVENT_OVERFLOW saturation, the order of
error records raised in the same cycle (they are matched by host and tag),
a port reset during a RELEASE or MOVE, a REQ and an RWD with the same new tag
in one cycle, and seeds other than 1 for most
directed tests.
