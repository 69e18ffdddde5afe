Design description
==================

Silverton-PMC connects eight host ports to four AXI4 memory ports through two
request pipelines. A request arrives at its host port, waits in a small queue of
the pipeline that owns its line, and is granted into that pipeline. There it is
translated to a device address, checked against the block table, given a
tracker entry and a data buffer slot, and issued to the memory port of its
channel. Read data waits in its slot until the host port has a credit to
return it. Write data is copied from the host port into its slot before the
memory port writes it. The fabric manager programs the block over APB and
moves capacity between hosts in blocks of ``2**BLOCK_SHIFT`` bytes.

What you can see at the ports is specified in the Interface specification,
and the registers are described in the Register reference. This document
explains how the RTL in ``rtl/`` produces that behaviour.

.. list-table:: Units
   :header-rows: 1
   :widths: 16 18 66

   * - Unit
     - Instances
     - Job
   * - ``slv_hport``
     - one per host port
     - Credits, tag check, per-pipeline queues, RWD line buffer, response
       return, back-invalidate messages, port reset
   * - ``slv_qos``
     - one
     - One grant per pipeline per cycle, entry and slot accounting, token
       buckets, load class
   * - ``slv_decode``
     - one per pipeline
     - Decoder ranges, block table check, channel mapping, line hash
   * - ``slv_trk``
     - one per pipeline
     - Tracker half, same-line order, memory issue, NDR completions
   * - ``slv_dbuf``
     - one
     - Slot pools, banked line storage, DRS candidates
   * - ``slv_mport``
     - one per memory port
     - AXI4 issue, R beats into slots, W beats from slots, completions
   * - ``slv_dcm``
     - one
     - Block table, fabric manager commands, generation quiesce
   * - ``slv_ras``
     - one
     - Patrol scrub, sanitize writes, error record queue
   * - ``slv_csr``
     - one
     - APB registers, command queue, event log, interrupt
   * - ``slv_sf``
     - none
     - See `Snoop filter (not yet implemented)`_

Clock and reset
---------------

The block has one clock, ``clk``, constrained to 2,200 ps (450 MHz) on ASAP7
as described in the Build flow. Every flop that holds control state is reset
by the active-low asynchronous reset ``rst_n``. Registers that only carry data
qualified by a reset valid bit (grant and decode payloads, tracker entry
fields, RWD line data) have no reset, and RAM contents are never reset.

``rst_n`` reaches the flops directly. The reset synchronizer wrapper
``slv_reset_sync`` is in the file list but is not instantiated. You must
therefore release ``rst_n`` synchronously to ``clk``.

After ``rst_n`` rises, ``slv_dcm`` writes all 2,048 block table
rows with a FREE entry whose unsanitized bit is set, one row per cycle, while it
holds the grant stage. It then raises ``dcm_init_done``, which is
``STATUS.INIT_DONE``. Each host port opens one cycle later and starts to return
its credits to the link block.

Internal interfaces
-------------------

The units talk through valid signals and single-cycle strobes. Inside the
block, a request can be held back only at the grant stage, at the memory port
input queues, at the data buffer banks and while an NDR or a DRS line waits for
its host port.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Signals
     - From, to
     - Meaning
   * - ``hport_qos_req_*``, ``hport_qos_rwd_*``, ``qos_hport_*_pop``
     - host port, grant
     - One queue head per host, pipeline and channel. The pop is the grant
   * - ``qos_dec_valid``, ``qos_dec_req``
     - grant, decode
     - One registered grant per pipeline
   * - ``dcm_qos_hold``
     - manager, grant
     - No grant in this cycle, so that the manager can use the block table in
       the next
   * - ``dec_dcm_bt_*``, ``dcm_dec_bt_entry``, ``dcm_dec_generation``
     - decode, manager
     - Block table read, entry in the next cycle, current generation
   * - ``dec_trk_valid``, ``dec_trk_req``
     - decode, tracker
     - Checked request with status, channel, channel line and line hash
   * - ``dbuf_trk_slot``, ``trk_dbuf_alloc``, ``trk_dbuf_release_*``
     - tracker, data buffer
     - Lowest free slot of the pool, allocation record, release of a refused
       request's slot
   * - ``trk_hport_move``
     - tracker, all host ports
     - Copy an RWD line into its slot, or discard it
   * - ``trk_mport_valid``, ``trk_mport_req``, ``mport_trk_ready``
     - tracker, memory port
     - One memory request per pipeline per cycle, ready when the port's input
       queue has room
   * - ``mport_trk_rd_done``, ``mport_trk_wr_done``
     - memory port, both trackers
     - Read line written to its slot, write response received. The top bit of
       the entry index selects the tracker
   * - ``trk_hport_ndr_*``, ``hport_trk_ndr_take``
     - tracker, host port
     - One pending NDR per host and pipeline
   * - ``*_dbuf_wr``, ``*_dbuf_rd``, ``dbuf_*_rdata``
     - host and memory ports, data buffer
     - Beat writes and reads, granted per bank, read data in the next cycle
   * - ``dbuf_hport_drs``, ``hport_dbuf_drs_take``
     - data buffer, host port
     - One read line ready for the host
   * - ``dbuf_mport_slot_ready``, ``dbuf_mport_slot_poison``
     - data buffer, memory ports
     - Per slot, both beats written and line poison
   * - ``trk_qos_entry_free_count``, ``dbuf_qos_slot_free_count``
     - tracker and data buffer, grant
     - Entries and slots freed per host, registered
   * - ``trk_qos_occupancy``, ``mport_qos_queue_count``,
       ``qos_hport_load_class``
     - tracker and memory ports, grant, host ports
     - Load class inputs and result
   * - ``dec_dcm_gen_busy``, ``trk_dcm_gen_busy``
     - decode and tracker, manager
     - Requests of each generation still in flight
   * - ``ras_mport_*``, ``mport_ras_done_*``
     - RAS, memory ports
     - Scrub reads and sanitize writes
   * - ``dcm_ras_sanitize_*``, ``ras_dcm_lookup_*``
     - manager, RAS
     - Sanitize a block, block table lookup for scrub
   * - ``*_ras_error``, ``*_csr_event``
     - host ports, trackers, data buffer, manager
     - Error records and events, single-cycle pulses without back-pressure
   * - ``sf_hport_*``, ``hport_sf_*``, ``dcm_sf_flush_*``
     - snoop filter, host ports, manager
     - Back-invalidates and block flush, tied off at the top level

Request pipelines
-----------------

A line belongs to the pipeline given by the parity of its line address bits
inside a block (HPA bits 27:6 at 256 MB blocks). Decoder ranges are block
aligned, so a host address and its device address pick the same pipeline, and
the host port sorts each request at ingress. Each pipeline has its own decode
stages, tracker half, slot pool and block table copy. The pipelines share the
host ports, the grant stage, the data buffer banks and the memory ports. With
``NUM_PIPES`` set to 1 the parity is unused.

The stages below accept a new request every cycle. Latencies are counted from
the RTL for an idle device without back-pressure.

.. list-table:: Stages of a request
   :header-rows: 1
   :widths: 18 14 10 58

   * - Stage
     - Unit
     - Cycles
     - Can wait for
   * - Ingress queue
     - ``slv_hport``
     - 1
     - An RWD header also waits for its second beat
   * - Grant
     - ``slv_qos``
     - 1
     - Entry, slot and token eligibility, the arbiter, ``dcm_qos_hold``
   * - Decode D1
     - ``slv_decode``
     - 1
     - Nothing
   * - Decode D2
     - ``slv_decode``
     - 1
     - Nothing
   * - Allocate
     - ``slv_trk``
     - 1
     - Nothing
   * - Issue register
     - ``slv_trk``
     - 1, or 2 after waiting
     - Older requests to the line, the memory port input queue
   * - Memory port queue and arbiter
     - ``slv_mport``
     - 2 to AR or AW valid
     - The AXI channel, and for a write the slot's data

A request that fails a check is answered from the tracker. Its NDR is valid at
the link 7 cycles after the REQ transfer.

Units
-----

.. list-table:: Storage per unit
   :header-rows: 1
   :widths: 16 34 25 25

   * - Unit
     - State
     - Full size
     - Reduced build
   * - ``slv_hport``
     - Tag vector, two REQ queues, two RWD header queues, RWD line buffer,
       credit counters, NDR register, DRS two-beat buffer, BISNP register,
       pending back-invalidate bits. Flops
     - 8 ports. Per port 128 tags, queues of 8 and 4, 4 lines of 512 bits
     - 2 ports, same per port
   * - ``slv_qos``
     - Charged entries and slots per host and pipeline, token buckets,
       arbiter state, grant registers, load class. Flops
     - 8 hosts, 2 pipelines
     - 2 hosts, 2 pipelines
   * - ``slv_decode``
     - D2 and output registers. Flops
     - 2 instances
     - 2 instances
   * - ``slv_trk``
     - Entry table (about 51 bits per entry) in flops, channel line of each
       entry in the payload RAM
     - 2 halves of 128 entries, payload 128 x 64 in a regfile macro
     - 2 halves of 32 entries, payload 32 x 64 in flops
   * - ``slv_dbuf``
     - Line data in banks, slot state (17 bits per slot) in flops
     - 256 slots, 8 banks of 64 x 256
     - 64 slots, 2 banks of 64 x 256
   * - ``slv_mport``
     - Two input queues of 4, write queue of 2, W line queue of 2, W buffer
       of 3 beats, R skid of 2 beats, AR and AW registers. Flops
     - 4 ports
     - 2 ports
   * - ``slv_dcm``
     - Two copies of the block table (17 of 39 bits used per entry), command
       state, generation, coherent-block count per host
     - 2 x 2048 x 39 in RAM macros
     - Same
   * - ``slv_ras``
     - Scrub walker, sanitize lanes, per-port request register, error record
       queue of 16. Flops
     - 4 memory ports
     - 2 memory ports
   * - ``slv_csr``
     - Registers, decoder ranges, command queue of 4, event log of 16. Flops
     - 8 hosts
     - 2 hosts

Host port
~~~~~~~~~

The host port checks each REQ and RWD message against its 128-bit vector of
outstanding tags. A message whose tag is outstanding is dropped, its credit is
returned and a report is queued. A REQ is mapped to its operation, given its
pipeline and pushed into that pipeline's REQ queue. The first beat of an RWD
message claims the tag (a REQ accepted in the same cycle claims a tag first),
takes the lowest free line of the RWD buffer and pushes its header into the
pipeline's RWD queue. The header is not offered to the grant stage until the
second beat is stored. A credited message always finds room, because each
queue holds as many messages as the channel has credits.

Ready is registered. It is predicted from the port's count of credits held by
the host and is low only while the port is closed (initialising or in
reset) or while the host holds no credit. A message offered against a low
ready is an overrun and is reported once per stalled message.

The tracker sends all host ports a move for each RWD request, one cycle after
allocation. A discard frees the line at once. Otherwise the line's mover copies
beat 0 and then beat 1 into the slot, one beat per cycle as its bank grants
the write, and then frees the line, which returns the RWD credit. Pending moves
are served lowest line first.

For NDR the port alternates between the two pipelines' offers. It registers
the message with the current load class when it holds an NDR credit and its
output register is free, and clears the tag when the link takes it. For DRS the
port takes a ready line when it holds a DRS credit and its two-beat buffer has
room, reads beat 0 in the take cycle and beat 1 with release in the next, and
sends both beats with the line's poison. It takes the next line only after
beat 1 has come back from the buffer. A port therefore returns at most one line
in three cycles. The tag is cleared on the last beat.

BISNP messages from the filter pass through an output register against BISNP
credits, and the port keeps one pending bit per back-invalidate tag (32). A
BIRSP must be a BIAck for a pending tag. Any other BIRSP is reported as
``EVT_BAD_BIRSP``.

Protocol errors come from seven sources (duplicate tag on REQ or RWD, overrun on
each of the three inbound channels, bad BIRSP, port reset). Each source keeps
its newest report, and one report a cycle is sent round-robin as an event and,
except for the port reset, as an ``ERR_PROTOCOL`` record.

Inbound, the port needs nothing from the rest of the block to accept a credited
message, because its queues are sized to its credits. Outbound, it waits for
link credits and ready, which the host rules require the host to keep
supplying. An RWD line is freed by its
move once its header is granted, and the RWD reserve keeps RWD headers
grantable when reads fill the pools. A move then depends only on data buffer
write grants, which are round-robin.

Grant stage
~~~~~~~~~~~

Each cycle the grant stage picks at most one queue head per pipeline. A host is
a candidate in a pipeline when its queue head is valid and both the entry and
the slot account of that pipeline allow the kind of message (see `Pools and
accounting`_). It must also pass its token bucket. A weighted round-robin then
picks a host, and within the host the stage alternates REQ and RWD when both
are candidates. The grant pops the head, charges one entry and one slot of the
pipeline to the host, spends the tokens and is registered into decode. No grant
is made in a cycle in which ``dcm_qos_hold`` is high.

The weighted round-robin gives each host ``weight`` grants per round (a weight
of 0 counts as 1). Hosts with grants left in the round are served round-robin,
and a new round starts when no requesting host has any left.

Each host has one token bucket for both pipelines. The level is a fixed-point
number with 8 fraction bits. It rises by ``rate`` each cycle up to ``burst``
whole tokens, and a grant spends one token. A rate of 0 means unregulated, and
the bucket then stays empty, so that regulation starts from zero when a rate is
written. To keep two grants in one cycle paid for, a host that is a candidate
in both pipelines needs one token in its preferred pipeline and two in the
other. The preferred pipeline flips after each grant in it. A regulated host that
streams in one pipeline therefore still gets its other pipeline served.

The load class is the sum of the two trackers' occupancies and the requests
waiting in the memory port queues, registered, compared with the three
``LOAD_THRESHOLD`` values and registered again. The host ports attach it to
each response as it is registered for the link.

The grant stage waits only for eligibility. Nothing after it stalls for an
entry or a slot, because both were charged at the grant.

Decode
~~~~~~

Decode has two stages and never stalls. D1 compares the host block against the
four ranges of the requesting host in parallel, computes the device block of
each hit, takes the lowest hit, drives the block table read and stamps the
request with the current generation. D2 receives the block entry and decides
the status in the order of the Interface specification. A WrBack from an owner
is still accepted while the block is REVOKING. D2 also maps the device line to
its memory port and channel line with the block's interleave, computes the line
hash, and registers the result for the tracker. Decode reports which
generations are present in D1, D2 and its output register.

Tracker
~~~~~~~

Each pipeline has one tracker half. An entry is FREE, WAIT (allocated, not yet
issued), ISSUED (in memory) or NDR (waiting for its NDR to be taken). The entry
fields that are compared or updated in parallel are flops. Only the channel
line, which is needed at issue and for a write error record, is kept in the
payload RAM.

In the allocate cycle the tracker takes the lowest free entry and the slot that
the data buffer offers, sends the allocation record to the data buffer and
writes the payload. A refused request goes straight to NDR with its error
status, releases its slot in the next cycle and, if it came on RWD, sends a
discard move. An accepted RWD request sends a copy move. An accepted request
that is not blocked by an older request to its line (see `Same-line ordering`_)
loads the issue register at once, provided the register is free and no waiting
entry is ready for the same memory port.

Waiting entries whose blocker count has reached zero are picked round-robin,
one per cycle, when their memory port can take a request. The pick reads the
payload RAM, and the entry loads the issue register in the next cycle. The
issue register drives one memory port at a time, and a pipeline does not load
a request for the port it is driving in that cycle. One pipeline sends a given
memory port at most one request every other cycle.

In each cycle the tracker takes the completions of all memory ports for its half.
A read completion frees the entry, because the data is in the slot. A write
completion moves the entry to NDR with ``STATUS_OK`` or ``STATUS_WRITE_ERR``.
A failed write first has its channel line read from the payload RAM for its
``ERR_WRITE`` record, and its NDR is offered after that. For each host, one
pending NDR is held in an offer register, and the entry is freed when the host
port takes it.

The tracker waits for the memory port queue and for the host port to take
NDRs. It cannot deadlock, because allocation never waits, a read entry frees
without host credit, and the oldest request of a line has no blocker.

Data buffer
~~~~~~~~~~~

The data buffer holds 64-byte lines in ``DBUF_BANKS`` banks of 256-bit rows,
each a ``slv_ram_1r1w``. A beat of physical slot ``{pipeline, local index}`` is
stored in bank ``{slot[1:0], beat}`` and row ``slot[7:2]`` at full size. A
slot's two beats and neighbouring slots thus use different banks. In the reduced
build the bank is the beat and the row is the slot.

Per slot, flops hold the allocated, read, written (one bit per beat), poison,
taken and error-pending bits with the host and tag. Each pipeline's pool offers
its lowest free slot to its tracker. Allocation records the host, tag and read
bit and clears the rest.

In each cycle a bank grants one write and one read, round-robin over the host
ports and memory ports. A read is eligible only when its beat has been written,
and its data comes back in the next cycle. A read with release frees the slot.
When both beats of a read line are written, the slot becomes a candidate of its
host in the next cycle, and each host port sees one candidate chosen
round-robin. A poisoned read line first sends one ``ERR_POISON_READ`` record,
lowest slot first, and becomes a candidate after that.

A requester that loses its bank retries in the next cycle and is granted before
the bank has served each other requester once. Writers do not wait for readers,
so the buffer cannot deadlock.

Memory port
~~~~~~~~~~~

Each memory port has an input queue of 4 per pipeline. A read arbiter and a
write arbiter, each round-robin over the queue heads and the RAS request, run
in each cycle. The read winner loads the AR register. The write winner enters
a write queue of 2, and the head launches (loads the AW register and queues its
line for W) once ``dbuf_mport_slot_ready`` shows both beats in its slot. W beats
are read from the slot one per cycle into a W buffer of 3, with release on beat
1. Sanitize writes send zero beats without reading the buffer.

R beats enter an R skid of 2 and are written to their slot, beat 0 and then
beat 1, with poison when the response is SLVERR or DECERR. After the last beat
is written the port sends ``mport_trk_rd_done``. B is always accepted and
becomes ``mport_trk_wr_done``, with the error set for any response other than
OKAY. Scrub data is dropped, and a RAS read or write completes with
``mport_ras_done_valid``.

When the RAS request has waited 7 cycles, the pipelines' requests of the same
direction are masked. RAS then issues within 8 cycles once its channel can
take it. A write whose data is still being copied holds the write queue, which
delays later writes of the port but never reads. The wait is bounded because the
data is already scheduled by its move.

Dynamic-capacity manager
~~~~~~~~~~~~~~~~~~~~~~~~

The manager keeps one copy of the block table per pipeline, each a
``slv_ram_1p`` of 2048 x 39 bits. An entry holds the state, the shared-coherent
bit, the owner mask, the interleave ways and granule, and the unsanitized bit.
The manager writes both copies together and reads pipeline 0's copy. It uses
the tables only in a cycle after it has held the grant stage, when D1 is empty.
Between command accesses it serves block lookups for patrol scrub the same way.
Commands are described in `Dynamic capacity`_.

The manager waits for drains, for the sanitize and for the filter flush. A
drain ends because old-generation requests only complete and new ones carry the
new generation. It can be held up only by a host that stops draining its NDRs,
which the host rules forbid and a port reset ends.

RAS unit
~~~~~~~~

``slv_ras`` holds the scrub walker (position, interval timer and the last block
entry it looked up), one sanitize lane per memory port (base line and count),
one request register per memory port and the error record queue of 16 records,
all in flops. Each cycle a port's request register may take a scrub read or a
sanitize write, and the record queue may take several records and give one to
``slv_csr``. RAS waits only for its memory ports and for block table lookups.
Nothing in the request pipelines waits for RAS, and the manager waits for it
only during a sanitize, which ends because each memory port gives RAS a
turn within 8 cycles. Its function is described in `RAS`_.

Register unit
~~~~~~~~~~~~~

``slv_csr`` holds the registers, the decoder ranges of all hosts and their
staging set, the command queue of 4 and the event log of 16, all in flops. It
completes APB transfers without wait states and does not stall. A command
written to a full queue is refused and logged instead of waiting. See
`Registers`_.

Pools and accounting
--------------------

Tracker entries and data buffer slots form one pool per pipeline, and all
hosts share them.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Pool, per pipeline
     - Full size
     - Reduced build
     - Applies to
   * - Tracker entries
     - 128
     - 32
     -
   * - Data buffer slots
     - 128
     - 32
     -
   * - RWD reserve (``RWD_RESERVE``)
     - 8
     - 4
     - entries and slots
   * - Eviction reserve (``EVICT_RESERVE``)
     - 2
     - 2
     - entries
   * - Host minimum
     - ``min_entries``, ``min_slots`` per host
     - same
     - entries, slots

The grant stage keeps, for each pipeline, host and pool, the number charged
and not yet returned. A grant charges one entry and one slot to its host.
Frees come back as per-host counts: the tracker counts an entry at a read
completion or when an NDR is taken, and the data buffer counts a slot when it
is released. Both counts are registered in their source and again in the grant
stage.

A host is charged the larger of its use and its minimum. The unused part of a
reservation thus stays out of the shared pool. With ``S`` the sum of the
charges of a pool of ``P``, ``E`` the eviction reserve (0 for slots) and ``R``
the RWD reserve:

* a REQ head is eligible when ``S < P - E - R``,
* an RWD head is eligible when ``S < P - E``,
* any head of a host below its minimum is eligible when ``S <= P - E``.

``S`` is the registered sum plus one for a grant of the previous cycle that was
not covered by a minimum. Frees of the last cycles are left out, and the estimate
errs on the side of refusing. Because a host's use is at most its
charge, a granted request always finds a free entry and a free slot when it is
allocated. When any minimum changes, the pool grants nothing for one cycle, and
it grants nothing in the first cycle after reset.

The RWD reserve lets RWD messages through when reads have filled the shared
pool. In the coherent design it keeps write-backs moving while reads wait on
back-invalidates that wait for those write-backs. The eviction reserve is held
back for filter evictions. It has no user yet, and 2 entries of each half stay
idle.

Same-line ordering
------------------

Requests to one line are ordered inside their tracker half by a hashed compare.
The key of an entry is its class (shared-coherent or private) and a 12-bit line
hash, the XOR of the three 12-bit slices of the device line address. Two lines
with the same key are ordered as if they were one line, which costs only
latency.

In the allocate cycle the new request compares its key with each entry that is
valid, not woken and not completing in that cycle. An accepted request other
than a WrBack is blocked when any entry matches, and its blocker count is set
to 1. In the next cycle the count is replaced by the number of matches. The
128-input count is built there because it does not fit the allocate cycle. A
refused request is not blocked and is marked woken at once.

Each entry sets its woken bit at its memory completion (read data in its slot,
or write response) and broadcasts its key once, in the next cycle. Each
waiting entry lowers its count by the number of broadcasts of its key in that
cycle, up to one per completion lane (two per memory port). Because woken
entries are left out of later compares, a write that has had its write response
but not yet its NDR no longer blocks a new request, and no request waits for a
second broadcast. Entries completing in the allocate cycle are left out
of the compare for the same reason, and their broadcast arrives only after the
new count is written.

A WrBack waits for nothing. In the cycle after its allocation, each waiting
entry of its key that has not issued (other than another WrBack) has its count
raised by one and also waits for the WrBack's broadcast. Entries that have
already issued are not held.

A waiting read of a line issues its AR 8 cycles after the last R beat of the
read before it, and 7 cycles after the write response of a write before it.

Data paths
----------

Read
~~~~

Cycle 0 is the REQ transfer at the host port and cycle ``r`` the transfer of
the last R beat.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Cycle
     - Unit
     - Work
   * - 0
     - host port
     - Tag check, pipeline parity, push into the pipeline's REQ queue
   * - 1
     - grant
     - Head seen, eligibility and arbitration, pop, grant registered
   * - 2
     - decode
     - D1: range match, block table read, generation stamp
   * - 3
     - decode
     - D2: access checks, channel mapping, line hash, result registered
   * - 4
     - tracker
     - Entry and slot allocated, compare, payload written, issue register
       loaded
   * - 5
     - tracker
     - Request pushed into the memory port's input queue
   * - 6
     - memory port
     - Read arbiter, AR register loaded
   * - 7
     - memory port
     - AR valid
   * - ``r - 1``, ``r``
     - memory port
     - R beats enter the R skid. Beat 0 is written to its slot in cycle ``r``
   * - ``r + 1``
     - data buffer
     - Beat 1 written, the line is complete
   * - ``r + 2``
     - data buffer, host port
     - Slot is a DRS candidate, the port takes it and reads beat 0. The
       tracker frees the entry and broadcasts in the next cycle
   * - ``r + 3``
     - host port
     - Beat 0 enters the output buffer, beat 1 is read with release
   * - ``r + 4``
     - host port
     - First DRS beat valid
   * - ``r + 5``
     - host port
     - Second DRS beat valid, tag cleared on its transfer

Counted this way, the request reaches AR in 7 cycles and the data reaches the
host 4 cycles after the last R beat, 11 added cycles in all against the
specification's limit of 14.
Under load, bank conflicts, a full memory port queue, a missing DRS credit and a
poisoned line (one cycle for its record) add cycles.

Write
~~~~~

Cycle 0 is the transfer of the first RWD beat, with the second beat in cycle 1,
and cycle ``b`` is the B transfer.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Cycle
     - Unit
     - Work
   * - 0
     - host port
     - Tag check, RWD line allocated, beat 0 stored, header queued
   * - 1
     - host port
     - Beat 1 stored, line poison formed
   * - 2
     - grant
     - Header offered and granted
   * - 3, 4
     - decode
     - D1 and D2
   * - 5
     - tracker
     - Entry and slot allocated, issue register loaded
   * - 6
     - tracker, memory port
     - Copy move sent to the host port, request pushed into the input queue
   * - 7
     - host port, memory port
     - Mover picks the line. Write arbiter moves the request to the write
       queue
   * - 8, 9
     - host port, data buffer
     - Beats 0 and 1 copied into the slot. The RWD line is freed and its credit
       returned
   * - 10
     - memory port
     - Slot ready, AW register loaded, line queued for W
   * - 11
     - memory port
     - AW valid, beat 0 read from the slot
   * - 12
     - memory port
     - Beat 0 enters the W buffer, beat 1 read with release
   * - 13, 14
     - memory port
     - W beats 0 and 1 valid
   * - ``b + 1``
     - tracker
     - Write completion, entry to NDR, broadcast in the next cycle
   * - ``b + 3``
     - tracker, host port
     - NDR offered and registered, entry freed
   * - ``b + 4``
     - host port
     - NDR valid, tag cleared on its transfer

Poison on either RWD beat makes the line poisoned in the RWD buffer and in the
slot, and the memory port sets ``aw.user[0]``.

Dynamic capacity
----------------

The manager takes commands from the command queue in ``slv_csr`` one at a time
and ends each with one ``EVT_CMD_RESULT`` event. It first checks the fields
(opcode, block, owner mask, ways and granule) and then reads the block entry.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Command
     - Steps in the RTL
   * - ADD
     - The block must be FREE. If its unsanitized bit is set, the block is
       sanitized while it stays FREE. The entry is then written ASSIGNED with
       the owner mask and mode, and its unsanitized bit cleared.
   * - RELEASE
     - The block must be ASSIGNED. It is written REVOKING and the generation
       flips. After the drain it is flushed from the filter if shared-coherent,
       written SANITIZING with a second flip and drain, sanitized, and written
       FREE with no owners.
   * - MOVE
     - As RELEASE, except that the final write makes the block ASSIGNED to the
       new owner mask and mode.
   * - SET_INTERLEAVE
     - Reads the ``NUM_MPORTS`` entries of the group. If all are FREE, each is
       written with the new ways and granule, keeping its unsanitized bit.
       Otherwise the command is refused.

The generation is one bit. Decode stamps each request in D1, and the tracker
keeps the stamp in the entry. Because the manager writes the table only in a
cycle when D1 is empty, every request that read the old entry carries the old
generation. A drain waits until neither decode nor either tracker reports a
request of the old generation for two consecutive cycles, which covers the
hand-off from decode to the tracker's registered busy flag. The drain waits for
all old requests, not only those of the revoked block. One bit is enough because
commands run one at a time. The first drain ends the requests that were
accepted before REVOKING. The second ends the WrBacks that REVOKING still
accepted, and no host write reaches memory after sanitizing has started.

Sanitizing is done by ``slv_ras``. Each memory port that holds part of the
block gets a lane that walks its contiguous run of channel lines
(``2**(BLOCK_SHIFT - 6) / ways`` lines) with zero writes. A port keeps at most
32 sanitize writes outstanding, and the sanitize ends when all lanes have
finished and all their writes have completed. Write errors during a sanitize are
recorded (see `RAS`_) but do not stop the command.

The unsanitized bit is set in all entries by the initialisation after reset,
and only the final write of a command that sanitized the block clears it, so
an ADD cannot hand out another owner's data after a global reset. An isolated
table access stops grants for two cycles, the hold cycle and the access cycle
itself. The initialisation holds the grant stage for 2,048 cycles before any
port opens.

The manager also counts, per host, the shared-coherent blocks the host owns.
``slv_csr`` refuses decoder range commits for a host whose count is not zero.

RAS
---

Poison travels with the data. A SLVERR or DECERR on an R beat marks the slot
poisoned, the data buffer sends one ``ERR_POISON_READ`` record with host and
tag when the line is complete, and the host port sets poison on both DRS beats.
A poisoned RWD line is written with ``aw.user[0]`` set. A write response other
than OKAY gives ``STATUS_WRITE_ERR`` and one ``ERR_WRITE`` record with host,
tag, memory port and channel line.

Patrol scrub runs while ``SCRUB_CTRL`` is enabled and the interval is not zero.
It walks device lines from the start to the end of the programmed range and
wraps. For each new block it looks up the block table and skips blocks that
are not ASSIGNED. It maps each line through the block's interleave and sends
one read at a time to the line's memory port, and the data is dropped. Reads
and lookups are spaced by the programmed interval in cycles. A read with an
error response gives one ``ERR_SCRUB`` record with the memory port and channel
line. A memory port runs either scrub or sanitize traffic at a time, because
its RAS completion does not say which it was. A failed sanitize write gives an
``ERR_WRITE`` record with the memory port and the first line of the block on
that port.

The error record queue holds 16 records in flops. Several sources can push in
one cycle, in the order host ports, trackers, data buffer, scrub, then sanitize
by memory port. Records that find the queue full are counted in a saturating
16-bit counter.

Registers
---------

``slv_csr`` is an APB completer without wait states. It captures read data in
the setup phase, and a read of ``EVENT`` or ``ERROR_HI`` pops only what that
read returned. Decoder ranges are written through a staging register set and a
commit, which checks the range against the host's other enabled ranges, the
block table size and the host's shared-coherent blocks before it takes effect.
A refused commit is logged as ``EVT_RANGE_REFUSED``. The command queue holds 4
commands, and the event log holds 16 events from the manager, the host ports
and the register block. The interrupt is the registered OR of the enabled
status bits. Offsets, fields and reset values are given in the Register
reference.

Resets
------

Global reset
~~~~~~~~~~~~

While ``rst_n`` is low, each flop of control state takes its reset value. After
it rises the block table is initialised as described in `Clock and reset`_, and
the host ports keep ready low and return no credits until then. Memory is not
touched.

Port reset
~~~~~~~~~~

A port reset starts when ``lnk_slv_port_reset_req`` or the port's
``PORT_RESET`` bit is high. ``slv_lnk_port_reset_active`` rises in the next
cycle and an ``EVT_PORT_RESET`` event records the cause. While it is high:

* ready is low on REQ, RWD and BIRSP, and the NDR, DRS and BISNP output
  registers are cleared,
* queued requests that have not been granted are dropped, and the RWD lines
  of dropped writes are freed,
* moves of granted RWD requests still copy their data, and their writes reach
  memory,
* the port takes each NDR offered for it and drops it, which frees the
  entries,
* the port takes each DRS candidate of the host and reads both beats with
  release, dropping the data,
* BISNPs are taken, and each pending back-invalidate is answered on the host's
  behalf, one per cycle,
* the tag vector and all six credit counters are cleared.

The reset ends when both requests are low, no tracker entry or data buffer slot
of the host remains, no back-invalidate is pending or offered, the queues, RWD
buffer and DRS path of the port are empty, and 8 cycles have passed since the
port's last grant, which covers the cycles before a granted request shows in
the tracker's busy flag. The port then returns its 8 REQ, 4 RWD and 4 BIRSP
credits, one a cycle, and counts NDR, DRS and BISNP credits from zero.

ASAP7 macros
------------

The RAM wrappers choose the macros as described in Common modules. Arrays of
4,096 bits or less are flops.

.. list-table::
   :header-rows: 1
   :widths: 34 30 18 18

   * - Array
     - Macro
     - Full size
     - Reduced build
   * - Block table, one copy per pipeline
     - ``fakeram7_2048x39``
     - 2
     - 2
   * - Data buffer banks, 4 macros per bank
     - ``fakeregfile_64x64``
     - 32
     - 8
   * - Tracker payload, one per pipeline
     - ``fakeregfile_128x64``
     - 2
     - none (flops)
   * - Snoop filter, see `Snoop filter (not yet implemented)`_
     - ``fakeram7_256x256`` (full), ``fakeram7_64x256`` (reduced)
     - none
     - none

Snoop filter (not yet implemented)
----------------------------------

The snoop filter ``slv_sf`` is not built, and ``rtl/sf`` is empty. The top
level ties its outputs: no BISNP is ever offered to a host port, no host is
reported busy in the filter, and a block flush completes in the cycle it is
requested. Shared-coherent requests therefore take the private path, although
their class bit still keeps their same-line chains apart from private ones. A
shared-coherent read frees its entry when its data is in the slot.
``SF_SETS``, ``SF_WAYS`` and ``BIT_ENTRIES`` have no effect yet, and the
entries of ``EVICT_RESERVE`` are held back without a user. The host port side
of back-invalidation (BISNP credits, pending tags, BIRSP checking and answers
during a port reset) is built.

The rest of this section specifies the unit to come. Its rules are the ones
that the models described in Coherence models rely on, and each counterexample
listed there is a directed test to be written with the unit.

Organisation
~~~~~~~~~~~~

The filter is inclusive over shared-coherent blocks and has one half per
pipeline. A half holds ``SF_SETS`` sets of 8 ways, one 256-bit set per row of
a one-port RAM (1,024 sets and four ``fakeram7_256x256`` per half at full
size, 64 sets and one ``fakeram7_64x256`` in the reduced build). A way holds a
tag, an owned flag, an 8-bit sharer mask and a victim mark, and it is valid
when its sharer mask is not zero. The pipeline parity covers line bits outside
the set index, so one of them can be recomputed from the others. It is left out
of the tag, and a way fits in 32 bits.

A coherent request at the head of its line reads its set, decides in the next
cycle and writes the set in the cycle after that. A read that meets a pending
write of its set takes the pending data. The port does one access a cycle, so
a new lookup starts only in a cycle without a write, and coherent requests run
at up to one per two cycles per pipeline.

The back-invalidate table has ``BIT_ENTRIES`` entries (32 at full size, 8 in
the reduced build), and an entry's index is its BI tag. An entry holds the
device line, the hosts still to answer, the earlier owner and the waiting
tracker entry. A BIInv carries the host's own address, so the device line is
translated back through that host's decoder ranges, which cannot change while
the host owns a shared-coherent block.

Filter actions
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - Request
     - Back-invalidates sent
     - Filter afterwards
   * - RdNC
     - To the owner, if there is one
     - Unchanged
   * - RdS
     - To the owner, if there is one
     - Requester added as a sharer
   * - RdE
     - To every other holder
     - Requester is the only holder and owns the line
   * - WrBack
     - None
     - Sender removed when the filter names it as owner. Unchanged when only
       the back-invalidate table names it

The filter is updated when the request reads it, before its back-invalidates
finish, so the table keeps each line's earlier holders. A WrBack is accepted
when the filter or the table names the sender as owner, and is otherwise
refused with ``STATUS_ACCESS_ERR`` and writes nothing.

Rules
~~~~~

#. A coherent request enters the filter stage only with a table entry
   reserved. The stage never waits, and a WrBack wins the filter port, because
   the back-invalidates that hold table entries wait for write-backs.
#. A request never back-invalidates its requester. A record that names the
   requester is a clean copy dropped silently and counts as absent, and an RdS
   by a recorded owner clears the owned flag.
#. After an RdNC the filter may still name an owner that was invalidated. The
   next request sends that host a BIInv, which it answers from invalid.
#. A table entry is released by its last BIAck.
#. A read issues its memory read after its table entry has emptied and after
   any WrBack of its line has retired. A coherent read frees its tracker entry
   only after its DRS has been handed to the host port, so no later
   back-invalidate of the line can overtake the data.
#. A miss in a full set takes a way that is not marked, marks it and starts an
   eviction from the eviction reserve. A missing line has no holders of its
   own, so the request hands its reserved table entry to the eviction.
#. The eviction waits only for older entries of the victim's hash that have
   passed the filter stage, never for its requester. It raises the count of
   every entry of the victim's hash that has not passed the filter stage,
   except its requester and any WrBack, so those entries wait for its
   broadcast.
#. When the eviction reaches the head of the victim's chain, it moves the
   victim's holders into the table, writes the requester's record into the
   freed way (owner for RdE, sharer for RdS), wakes the requester and retires
   when its back-invalidates finish. The requester goes on to its memory read
   without a second lookup.
#. A request that finds its line's way marked, or that needs an eviction
   entry when none is free, abandons the lookup without writing the set,
   releases its table reservation and retries after the eviction retires.
#. A marked way is occupied even when its sharer mask is zero. Only its own
   eviction refills it, and sends no back-invalidate when no holders remain.
#. The port-reset walker removes one host from every way and starts only after
   the host's last tracker entry has retired. The block-flush walker evicts
   every way of one block for the manager. Both halves are cleared after reset
   before any host port opens.
