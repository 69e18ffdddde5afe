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
     - one per pipeline
     - Snoop filter half, back-invalidate table, BISNP messages, port-reset
       and flush walkers

Clock and reset
---------------

The block has one clock, ``clk``, constrained to 2,200 ps (450 MHz) on ASAP7
as described in the Build flow. Every flop that holds control state is reset
by the active-low asynchronous reset ``rst_n``. Registers that only carry data
qualified by a reset valid bit (grant and decode payloads, tracker entry
fields, RWD line headers) have no reset, and RAM contents are never reset.

``rst_n`` reaches the flops through the reset synchronizer ``slv_reset_sync``.
The flops enter reset as soon as ``rst_n`` falls and leave it on the second
rising edge of ``clk`` after ``rst_n`` rises, so you can release ``rst_n``
without regard to the clock.

After ``rst_n`` rises, ``slv_dcm`` writes all 2,048 block table
rows with a FREE entry whose unsanitized bit is set, one row per cycle, while it
holds the grant stage. It then raises ``dcm_init_done``. In the same cycles
each snoop filter half clears its ``SF_SETS`` sets, one per cycle. The top
level ANDs ``dcm_init_done`` with the done of both filter halves into
``init_done``, which is ``STATUS.INIT_DONE``. The host ports open one cycle
after ``init_done`` rises and start to return their credits to the link block.
The filter needs fewer cycles, so the block table decides when.

Internal interfaces
-------------------

The units talk through valid signals and single-cycle strobes. Inside the
block, a request can be held back only at the grant stage, at the memory port
input queues, at the data buffer banks and while an NDR or a DRS line waits for
its host port. A shared-coherent request can also wait for the filter port and
for its back-invalidates.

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
   * - ``dbuf_qos_slot``
     - data buffer, grant, all host ports
     - Lowest free slot of each pool. A grant takes it, and it travels in the
       grant to the tracker
   * - ``qos_dbuf_alloc``
     - grant, data buffer
     - Allocation record of each registered grant (slot, host, tag, read)
   * - ``trk_dbuf_release_*``
     - tracker, data buffer
     - Release of a refused request's slot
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
     - One read line offered to the host from a register
   * - ``hport_trk_drs_take``, ``hport_trk_drs_slot``
     - host port, tracker of the slot's pipeline
     - A DRS line was taken, which retires a coherent read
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
   * - ``trk_sf_*``, ``sf_trk_*``
     - tracker, snoop filter of the same pipeline
     - Lookups, outcomes, eviction entries and back-invalidate completion (see
       `Tracker interface`_)
   * - ``sf_hport_*``, ``hport_sf_*``
     - snoop filter, host ports
     - One BISNP offer per pipeline and host, BIAck tags to both pipelines,
       port-reset walk
   * - ``dcm_sf_flush_*``
     - manager, snoop filter
     - Block flush. The top level ANDs the two halves' done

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
the link 8 cycles after the REQ transfer.

In the RTL, a signal that belongs to a stage ends in that stage's suffix:
``_d1`` and ``_d2`` in decode, ``_a`` in the allocate stage and ``_i`` in the
issue register. Registers that are not part of a pipeline, such as state,
pointers, counters and tables, end in ``_q``. The side pipelines of each unit
have their own suffixes, given in `Units`_.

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
     - RWD line data in an 8 x 256 regfile RAM. Tag vector, shared REQ header
       store, a header per RWD line, REQ and RWD index queues per pipeline,
       credit counters, NDR and BISNP hold registers per pipeline with output
       and skid registers, DRS line queue of 2, beat read register, 2 spare
       beats and output register, pending back-invalidate bits. Flops
     - 8 ports. Per port 128 tags, 8 REQ headers of 56 bits, 4 lines of 512
       bits (four 64 x 64 regfiles) with a 56-bit header, index queues of 8
       (REQ) and 4 (RWD)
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
     - Entry table (state, host, tag, generation, line key, successor
       pointer and links) and the eviction records' per-entry bits in flops,
       lines, slot, memory port, host and opcode of each entry in the payload
       RAM
     - 2 halves of 128 entries, payload 128 x 83 in two regfile macros
     - 2 halves of 32 entries, payload 32 x 83 in two 64 x 64 regfile macros
   * - ``slv_dbuf``
     - Line data in banks, slot state (11 bits per slot), a tag array (7 bits
       per slot) and DRS offer registers in flops
     - 256 slots, 8 banks of 64 x 256
     - 64 slots, 2 banks of 64 x 256
   * - ``slv_sf``
     - Set RAM of 8 ways of 32 bits per set, back-invalidate table and
       eviction records in flops
     - 2 halves of 1024 x 256 in RAM macros, 16 table entries each
     - 2 halves of 64 x 256 in RAM macros, 4 table entries each
   * - ``slv_mport``
     - Two input queues of 4, write pool of 3, commit queue of 2, order
       queue of 2, W buffer of 4 beats, R skid of 3 beats, AR and AW
       registers. Flops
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

Flip-flops and area
~~~~~~~~~~~~~~~~~~~

The full build must hold at most 100,000 flip-flops, and ``make area``
counts 71,088. The tables below give each unit's flip-flops, standard cells
and macros as measured by ``make area`` on this RTL. That target maps every
module on its own with the ABC area script, so no logic is optimized across
module boundaries, and its counts run higher than those of a flattened
synthesis. On the reduced build it counts 25,401 flip-flops and 221,069
cells, where the flattened synthesis of the whole build in ``make pnr``, with
``ABC_AREA=1``, counts 24,260 flip-flops and 176,325 cells.

The tracker and the data buffer were rewritten for area. The tables below
give their submodules at full size, both tracker halves together, from
``make area`` on the RTL before and after the rewrite. ``slv_trk_move``
is gone, because the host ports copy write data into their slots from the
grant and took none of its moves. ``slv_trk_retire`` is gone too. Its
retirement pick is now part of the wake lanes in ``u_event``, and ``u_take``
matches the DRS takes. In the reduced build the tracker went from 77,838
to 63,418 cells and the data buffer from 23,150 to 16,797.

.. list-table:: Tracker submodules at full size (``make area``)
   :header-rows: 1

   * - Submodule
     - Std cells before
     - Std cells after
   * - ``u_table`` (entries)
     - 117,186
     - 93,234
   * - ``u_take`` (DRS take match)
     - none
     - 31,586
   * - ``u_order`` (same-line order)
     - 69,241
     - 26,437
   * - ``u_evict`` (eviction entries)
     - 28,694
     - 21,146
   * - ``u_resp`` (NDR offers, error records, slot releases)
     - 72,616
     - 19,130
   * - ``u_event`` (completion decode and wake lanes)
     - 20,547
     - 14,744
   * - ``u_lookup``
     - 13,453
     - 8,514
   * - ``u_issue``
     - 14,211
     - 8,352
   * - ``u_account``
     - 5,169
     - 1,988
   * - ``u_alloc``
     - 1,800
     - 1,780
   * - ``u_payload``
     - 166
     - 160
   * - ``u_retire`` (coherent read retirement)
     - 41,650
     - removed
   * - ``u_move`` (data moves, slot releases)
     - 17,612
     - removed
   * - ``slv_trk`` itself
     - 770
     - 2
   * - Total
     - 403,115
     - 227,073

.. list-table:: Data buffer submodules at full size (``make area``)
   :header-rows: 1

   * - Submodule
     - Std cells before
     - Std cells after
   * - ``slv_dbuf`` itself (slot state, lanes, read return)
     - 182,964
     - 76,350
   * - ``g_bank`` (eight banks with their arbiters)
     - 52,928
     - 52,816
   * - ``g_drs`` (a DRS arbiter per host)
     - 27,899
     - removed
   * - ``g_drs_lane`` (two DRS pick lanes)
     - none
     - 6,406
   * - ``g_pool`` (free-slot picks)
     - 1,224
     - 1,204
   * - ``u_error_ffs``
     - 1,204
     - 1,201
   * - Total
     - 266,219
     - 137,977

.. list-table:: Full build (``make area AREA_BUILDS=full``)
   :header-rows: 1

   * - Unit
     - Flip-flops
     - Std cells
     - Std cell area (um²)
     - Macros
     - Macro area (um²)
   * - ``slv_csr``
     - 4,854
     - 45,890
     - 5,867.5
     - 0
     - 0
   * - ``slv_dbuf``
     - 5,184
     - 137,816
     - 14,496.5
     - 32
     - 7,338.4
   * - ``slv_dcm``
     - 203
     - 1,573
     - 209.1
     - 2
     - 6,700.0
   * - ``slv_decode``
     - 330
     - 15,852
     - 1,616.7
     - 0
     - 0
   * - ``slv_hport``
     - 18,352
     - 122,016
     - 16,725.6
     - 32
     - 7,338.4
   * - ``slv_mport``
     - 11,088
     - 64,016
     - 9,106.3
     - 0
     - 0
   * - ``slv_qos``
     - 1,226
     - 27,474
     - 3,099.0
     - 0
     - 0
   * - ``slv_ras``
     - 1,309
     - 21,068
     - 2,449.3
     - 0
     - 0
   * - ``slv_reset_sync``
     - 2
     - 4
     - 0.9
     - 0
     - 0
   * - ``slv_sf``
     - 9,704
     - 107,988
     - 12,836.7
     - 8
     - 22,000.0
   * - ``slv_top``
     - 0
     - 46
     - 4.7
     - 0
     - 0
   * - ``slv_trk``
     - 18,836
     - 229,321
     - 26,971.3
     - 6
     - 1,651.1
   * - Total
     - 71,088
     - 773,064
     - 93,369.8
     - 80
     - 45,060.0

.. list-table:: Reduced build (``make area AREA_BUILDS=reduced``)
   :header-rows: 1

   * - Unit
     - Flip-flops
     - Std cells
     - Std cell area (um²)
     - Macros
     - Macro area (um²)
   * - ``slv_csr``
     - 1,938
     - 16,634
     - 2,183.4
     - 0
     - 0
   * - ``slv_dbuf``
     - 1,284
     - 16,779
     - 1,981.5
     - 8
     - 1,834.6
   * - ``slv_dcm``
     - 124
     - 932
     - 120.5
     - 2
     - 6,700.0
   * - ``slv_decode``
     - 330
     - 7,347
     - 794.2
     - 0
     - 0
   * - ``slv_hport``
     - 4,588
     - 30,271
     - 4,180.2
     - 8
     - 1,834.6
   * - ``slv_mport``
     - 5,544
     - 32,024
     - 4,553.0
     - 0
     - 0
   * - ``slv_qos``
     - 431
     - 6,522
     - 784.2
     - 0
     - 0
   * - ``slv_ras``
     - 1,128
     - 13,203
     - 1,606.3
     - 0
     - 0
   * - ``slv_reset_sync``
     - 2
     - 4
     - 0.9
     - 0
     - 0
   * - ``slv_sf``
     - 3,724
     - 34,325
     - 4,251.7
     - 2
     - 3,040.0
   * - ``slv_top``
     - 0
     - 16
     - 1.6
     - 0
     - 0
   * - ``slv_trk``
     - 6,308
     - 63,012
     - 7,772.9
     - 4
     - 917.3
   * - Total
     - 25,401
     - 221,069
     - 28,229.8
     - 24
     - 14,326.5

Host port
~~~~~~~~~

The host port checks each REQ and RWD message against its 128-bit vector of
outstanding tags. A message whose tag is outstanding is dropped, its credit is
returned and a report is queued. A REQ is mapped to its operation and given
its pipeline. Its header is stored in the lowest free entry of a header store
that both pipelines share, and the entry's index is pushed into that
pipeline's REQ queue. The first beat of an RWD message claims the tag (a REQ
accepted in the same cycle claims a tag first), takes the lowest free line of
the RWD buffer, stores its header with the line and pushes the line's index
into the pipeline's RWD queue. The header is not offered to the grant stage
until the second beat is stored. A credited REQ always finds room, because the
header store and each REQ queue hold as many messages as the channel has
credits. An overrun message needs no extra entry, because it transfers only
against a credit that a popped entry returned.

The RWD buffer has four lines, one per RWD credit. A line is busy from its
first beat to the second cycle after its grant, five cycles when the grant
comes at once, and the credit loop adds two, so four lines keep one beat a
cycle flowing. The port keeps an account of spare lines (free and not promised
to the host) and owed credits, which also serves a buffer with more lines than
credits (``RWD_LINES``). In the cycle after an allocation, the port returns a
credit at once if a spare line exists, and otherwise owes one. A freed line
pays an owed credit, or else becomes spare. Every credit the host holds is
therefore backed by a free line, and each RWD queue holds four line indices. A
dropped duplicate returns its credit directly.

Ready is registered. It is predicted from the port's count of credits held by
the host and is low only while the port is closed (initialising or in
reset) or while the host holds no credit. A message offered against a low
ready is an overrun and is reported once per stalled message. The message
waits with ready low until the port returns a credit, and then transfers and
spends that credit, as any message spends a credit on its first transfer.

A grant takes the data buffer slot that its pipeline's pool offers in the same
cycle (``dbuf_qos_slot``), so the port knows a write's slot when its header is
popped. The pop notes the slot beside the line and marks the line for copy.
The mover takes a line marked in the same cycle at once, so it copies beat 0
into the slot in the cycle after the grant and beat 1 in the next, one beat
per cycle as its bank grants the write. It then frees the line, which pays an
owed RWD credit. Lines waiting for the mover are served lowest line first. The
tracker sends no move, and a write that decode or the filter refuses is still
copied, because the data buffer holds its slot's release until both beats are
in (see `Data buffer`_).

The beats of the RWD buffer are kept in an 8 x 256 ``slv_ram_1r1w`` (word
``{line, beat}``), and the headers and poison bits stay in flops. Each beat is
written as it arrives. The mover reads a beat in the cycle before it offers
it, beat 0 as it takes the line and beat 1 as beat 0 is written, and the RAM
output holds while the bank is not ready, so the copy keeps the timing above.
A granted line has both beats stored and is not allocated again before its
copy ends, so a read never meets a write of its own word.

Each pipeline's NDR offer is taken into its own hold register whenever that
register is empty or being emptied, and the tracker frees the entry at the
take. The older of the two held NDRs moves on first, so NDRs leave in the
order in which the port took them. When both pipelines' NDRs are taken in one
cycle, the pipeline that goes first alternates from one such cycle to the
next. A move spends an NDR credit and needs a free skid register.
The NDR enters the output register, or the skid register behind it while the
output register waits for the link's ready, so the link's ready never reaches
a take. The load class is stamped as the NDR enters the output register, and
the tag is cleared when the link takes it.

For DRS the port takes the host's offer whenever its line queue of two has
room, with or without a DRS credit. It reads the head line's beats in turn,
beat 0 and then beat 1 with release, and a line taken while the queue is empty
starts its read in the take cycle. Each beat read is registered before it
reaches the data buffer, and its data comes back in the cycle after its bank
grants it. The beat 0 read spends the line's DRS credit, so no beat waits for a
credit after its read. A read is issued only when its beat will find a place
on arrival, in the output register or in a queue of two spare beats. An
arriving beat enters the output register, or the spare queue while the output
register is occupied, and the load class is stamped as a beat enters the output
register. A port therefore sends a DRS beat every cycle while it holds DRS
credits and its reads are granted. Both beats carry the line's poison, and the
tag is cleared on the last beat.

Each pipeline's filter offers BISNPs to the port separately. The port takes
each offer into that pipeline's hold register and sets the pending bit of its
tag, one bit per back-invalidate tag (32). At the take the hold register
records how many NDRs and DRS lines the port has taken and not yet handed over,
and it counts them down as they leave (an NDR at its transfer, a DRS line at
the transfer of its last beat). Responses leave in the order in which they were
taken, so a BISNP is held until every NDR and DRS line that the port took
before it has been handed over. This gives the order that the Interface
specification requires between a response and a later BISNP for the same
line. Held BISNPs whose counts are zero are picked round-robin between the
pipelines and move, against a BISNP credit, through an output register with a
skid register as for NDR.

The NDR, DRS and BISNP credit strobes of the link block are registered in one
place in front of the NDR, DRS and BISNP counters, so a link credit counts in
the cycle after its strobe. These registers are reset like the other control
flops. A strobe that arrived while the reset synchronizer still held the port
in reset, or while a port reset cleared the counters, would be lost. The
Interface specification therefore lets the link block grant these credits
only from the cycle after the port's first REQ credit strobe that follows a
reset, and the port returns that strobe only once it is open.

A BIRSP must be a BIAck for a pending tag. It clears the pending bit and is
passed, registered, to the filters of both pipelines. Any other BIRSP is
reported as ``EVT_BAD_BIRSP``.

Protocol errors come from seven sources (duplicate tag on REQ or RWD, overrun on
each of the three inbound channels, bad BIRSP, port reset). Each source keeps
its newest report, and one report a cycle is sent round-robin as an event and,
except for the port reset, as an ``ERR_PROTOCOL`` record. Apart from this path,
``hport_csr_error_pulse`` carries a registered copy of the six detections
(``port_error_e``) to the per-port counters in ``slv_csr``, so events in
consecutive cycles give one pulse each and none is lost.

.. list-table:: Host port stage suffixes
   :header-rows: 1
   :widths: 18 10 72

   * - Stage
     - Suffix
     - Work
   * - Receive
     - ``_r``
     - Link transfer, tag check, opcode and pipeline of a message, queue push,
       RWD line allocation, BIRSP check, error detection
   * - Account
     - ``_c``
     - RWD line account and credit return for the previous cycle's allocation
   * - Move
     - ``_m``
     - Mover copies a granted line into its slot, one beat a cycle
   * - Hold
     - ``_h``
     - NDR and BISNP hold registers, one per pipeline
   * - Read
     - ``_i``
     - DRS beat read register toward the data buffer
   * - Return
     - ``_d``
     - DRS beat arriving from the data buffer
   * - Output
     - ``_o``
     - NDR, DRS and BISNP output and skid registers, and their link transfers
   * - BIRSP
     - ``_b``
     - BIRSP register toward the snoop filters
   * - Report
     - ``_e``
     - Event, error record and error pulse registers

Credit counters, the tag vector, queues, line state, pending bits and the
pending error reports are not part of a stage and end in ``_q``.

Inbound, the port needs nothing from the rest of the block to accept a credited
message, because its REQ queues are sized to its credits and every RWD credit
is backed by a free line. Outbound, it waits for
link credits and ready, which the host rules require the host to keep
supplying. An RWD line is freed by its
copy once its header is granted, and the RWD reserve keeps RWD headers
grantable when reads fill the pools. A copy then depends only on data buffer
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

Each pipeline has its own weighted round-robin with a signed credit per host.
A new round adds each host's weight to its credit (a weight of 0 counts as 1),
up to two weights, and a grant takes one away. Eligible hosts with credit are
served round-robin. When none has credit, every eligible host is served
round-robin on debt, down to one weight below zero, and a grant at that floor
is not charged.

A new round starts only when no waiting host has credit left. A host is
waiting in a pipeline when it has a queue head there, whether or not the pools
accept it, unless its token bucket is empty. A host whose heads the pools
refuse therefore holds the round open and keeps its turns, while the eligible
hosts run into debt and repay it in the next round. The credit compares are
made on the registered credits, and the charge after the arbiter selects
between the credit and the credit less one.

The earlier arbiter started a new round as soon as no eligible host had credit
and capped each refill at two weights. A host that was waiting but not
eligible therefore lost a weight of turns at each refill once its credit had
reached the cap. A trace of every grant and refill in the grant-stage unit
tests shows where the turns went, up to the point where each test stopped on
its errors. It was taken with ``make test TESTS=qos_full_supply_pool,``
``qos_full_supply_light_min,qos_full_supply_loop`` on a copy of the earlier
RTL that prints each grant and each refill that reaches the cap.

In ``qos_full_supply_pool`` host 3 (weight 4) got 89.7% of its weighted share
in its worst window. In that window it lost 926 turns at 353
refills, 463 of them while the full pools refused its head and 463 while its
queue was empty, and each pipeline refilled a round every 20 to 22 cycles
with 2.3 eligible hosts on average. In ``qos_full_supply_light_min`` the
pools refused most heads other than those of host 0, which holds less than
its minimum of 24. A round started every 6.7 cycles with 1.1 eligible hosts,
and host 7 (weight 4) lost 8,867 turns in its worst window, 6,124 of them with
a refused head, and got 43.4% of its share.

Holding the round open removes this loss for a saturating host. Such a host
has a head waiting in every cycle, so it has no credit left when a round
starts, its refill never reaches the cap, and it loses no turn. Over ``R``
rounds it is charged at least ``R - 2`` of its weights, and every other host
is charged at most ``R + 3`` of its own. What can still take a saturating
host below its weighted share is a stretch in which the pools refuse its heads
while other hosts are granted uncharged at the floor, and that depends on the
pools, not on the arbiter.

At the top level the change shows in the tests with full pools
(``make test`` with the tests named here, full build). ``qos_min_reserve``
gives its worst host 96.2% of the weighted share, against 72.3% with the
earlier arbiter, and ``qos_min_within_share`` 98.8%, against 87.1%. The light host of
``qos_min_light_host`` now reaches memory within 12 cycles of its transfer,
against 115 before. ``qos_weighted_share`` passed on seeds 1 to 8 with
either arbiter, with its worst host at 98.0% before and 99.3% after.

A host whose queue is empty does not hold a round open, and it keeps at most
two weights of credit over the rounds it misses. In ``qos_full_supply_loop``
the link credits of the hosts of weight 4 are in flight for long stretches.
Host 7 lost 1,213 turns in its worst window, all with an empty queue, and got
89.9% of its weighted share, with the earlier and the current arbiter alike.
Caps of three and four weights lowered that figure to 88.7% and 88.6%.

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

Signals of the grant cycle carry the suffix ``_g``, and the grant register,
which D1 reads, carries ``_d1``. The load class has its own pipeline.

.. list-table:: Load class stages
   :header-rows: 1
   :widths: 12 12 76

   * - Stage
     - Suffix
     - Work
   * - L0
     - ``_l0``
     - Add the occupancies and queue counts in a tree
   * - L1
     - ``_l1``
     - Hold the total and compare it with the thresholds
   * - L2
     - ``_l2``
     - Hold the class for the host ports

The accounting, token buckets and arbiter hold state across grants rather
than carrying a request, so their registers keep the suffix ``_q``.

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

Signals of D1 end in ``_d1`` and those of D2 in ``_d2``. The output register
holds the request during the tracker's allocate stage, so its signals end in
``_a``.

Tracker
~~~~~~~

Each pipeline has one tracker half. An entry of a private request is FREE,
WAIT (allocated, not yet issued), ISSUED (in memory) or NDR (waiting for its
NDR to be taken). Shared-coherent requests also pass the snoop filter, as
described in `Coherent requests in the tracker`_. The entry
fields that are compared or updated in parallel are flops. Fields that a
stage reads for one picked entry are kept in two RAMs written at allocation,
each with its own read port. The payload RAM keeps the channel and device
lines, the slot, memory port, host and opcode, and is read by the issue stage
and the filter lookup. The field RAM keeps the tag, host, memory port and slot,
and is read by the response stage, the write error record and the slot release.

In the allocate cycle the tracker takes the lowest free entry, keeps the slot
that the request took at grant and writes the payload. A refused request goes
straight to NDR with its error status and releases its slot in the next cycle.
The host port copies an RWD request's data into its slot from the grant on, so
the tracker sends no move for it. An accepted request
that is not blocked by an older request to its line (see `Same-line ordering`_)
loads the issue register at once, provided the register is free and no waiting
entry is ready for the same memory port.

Waiting entries that no longer wait for an older request are picked round-robin,
one per cycle, when their memory port can take a request. The pick reads the
payload RAM, and the entry loads the issue register in the next cycle. The
issue register drives one memory port at a time, and a pipeline does not load
a request for the port it is driving in that cycle. One pipeline sends a given
memory port at most one request every other cycle.

In each cycle the tracker takes the completions of all memory ports for its half.
A private read's completion frees the entry, because the data is in the slot. A write
completion moves the entry to NDR with ``STATUS_OK`` or ``STATUS_WRITE_ERR``.
A failed write first has its channel line read from the payload RAM for its
``ERR_WRITE`` record, and its NDR is offered after that. A refused request's NDR
waits for its slot release in the same way.

One round-robin pick per half chooses, in each cycle, an entry whose NDR is
ready and whose host has room in its queue. The pick reads the entry's tag from
the field RAM and its status from the entry, and the NDR is offered to the host
port in the next cycle. Each host has a queue of two NDRs, and the NDR being
read counts against that room, so the pick never waits for the take and a host
that takes an NDR in every cycle is offered one in every cycle. When the queue
is empty, the NDR just read is offered at once. An entry stays marked as
offered until the host port takes its NDR, so that no NDR is offered twice, and
the entry is freed at the take. The error record and the slot release read the
field RAM through the same port and come first, and the NDR pick waits in
their cycle. The pick's index and status are registered in every cycle in which
the pick finds an entry, whether or not it reads, because only the cycle after
a read uses them. This keeps the error record's payload grant and the release
off the status path.

The tracker waits for the memory port queue and for the host port to take
NDRs. It cannot deadlock, because allocation never waits, a private read entry
frees without host credit, and the oldest request of a line has no blocker.

.. list-table:: Tracker stage suffixes
   :header-rows: 1
   :widths: 18 10 72

   * - Stage
     - Suffix
     - Work
   * - Allocate
     - ``_a``
     - Request from decode, entry and slot taken, line compare, payload
       written, bypass to the issue or lookup register
   * - Link
     - ``_c``
     - Tail and open WrBacks of the previous allocation found and linked, a
       WrBack put in front of the oldest unissued entry
   * - Eviction allocate
     - ``_v``
     - Eviction entry taken in the cycle after an ``SF_EVICT`` outcome
   * - Pick
     - ``_p``
     - An arbiter picks an entry for a payload read, a lookup, an NDR offer,
       a wake lane, a release or an error record
   * - Read
     - ``_r``
     - Payload or field RAM data arrives and loads the issue or lookup
       register, or goes to an NDR offer queue
   * - Issue
     - ``_i``
     - Issue register drives one memory port
   * - Lookup
     - ``_l``
     - Lookup registers offered to the filter
   * - Offer
     - ``_o``
     - NDR offer queues, error record and release registers
   * - Event
     - ``_e``
     - Completions, outcomes, takes and lane wins update the entries
   * - Wake
     - ``_b``
     - Lane winners wake their successors

Data buffer
~~~~~~~~~~~

The data buffer holds 64-byte lines in ``DBUF_BANKS`` banks of 256-bit rows,
each a ``slv_ram_1r1w``. A beat of physical slot ``{pipeline, local index}`` is
stored in bank ``{slot[1:0], beat}`` and row ``slot[7:2]`` at full size. A
slot's two beats and neighbouring slots thus use different banks. In the reduced
build the bank is the beat and the row is the slot.

Per slot, flops hold the allocated, read, written (one bit per beat), poison,
taken, error-pending and release-wait bits with the host, because every slot
evaluates them in each cycle. The tag is written at allocation into an array of
its own, which is read only for a picked slot through the read path of a DRS
pick lane. Each
pipeline's pool offers its lowest free slot to the grant stage and to the host
ports, and a grant takes it. The grant is registered, and the allocation
record (host, tag, and read for every REQ) arrives with it in the next cycle,
so the pool leaves the slot being recorded out of that cycle's offer. A REQ
with an unknown opcode is recorded as a read too. It carries no data, so as a
write slot its release would wait for beats that never arrive.
Allocation records the host, tag and read bit and clears the rest, keeping a
beat written in the same cycle, because the host port copies a write line from
the cycle after its grant.

A tracker release of a write slot whose beats are not all written sets
release-wait instead of freeing the slot, and the beat that completes the line
frees it. This covers a write refused before the host port's copy has landed.
The free is counted for the grant stage in the cycle of that beat, through the
free lane of the bank that wrote it.

In each cycle a bank grants one write and one read, round-robin over the host
ports and memory ports. A read is eligible only when its beat has been written,
and its data comes back in the next cycle with the poison of its slot, which
the bank looks up by its granted row. A read with release frees the slot.

Slot state changes only through fixed lanes, never through a decode of each
requester's slot. The lanes are the banks' events, one allocation and one
tracker release for each pipeline, the DRS pick lanes and the poison record's
pick. Each bank
hands its granted write (row and poison) and its granted read (row and release)
to the slot state, and each row is decoded once to a one-hot over the bank's
rows, which the slots whose beats live in that bank share. A read's poison
rides on the write of its beat, so the slot is poisoned in the cycle in which
it completes.

When both beats of a read line are written, the slot becomes a candidate of its
host in the next cycle. There are two DRS pick lanes, one for the even hosts and
one for the odd hosts. Each lane picks round-robin over every slot among the
candidates of its hosts that have no offer, and registers the pick as that
host's offer. This marks the slot taken, so the pick reaches no host port logic
in its own cycle. The two lanes never pick for the same host, so every pick is
loaded. The offer stays until the host port takes it, and the next pick can be
registered in the cycle after the take. A host is therefore offered one new
line every two cycles while its lane has no other host to serve, which matches
the port's rate of one DRS beat a cycle. With two hosts, as in the reduced
build, each host has a lane of its own and is never held up by the other. With
eight hosts, a line waits while its lane serves one of the three other hosts of
the lane, and the hosts of one lane together get at most one new offer a cycle.
Together the lanes load up to two offers a cycle, more than the 1.2 read lines
a cycle that 1.8 lines a cycle at 2:1 read/write bring, but four busy hosts of
the same parity can ask for more than their lane's one line a cycle.

A host port is busy while its host holds a slot. Each host has a count of its
slots, which rises with each grant and falls by the frees counted for the grant
stage. Busy rises in the cycle after a grant and falls two cycles after the
last free.

A poisoned read line first sends one ``ERR_POISON_READ`` record, lowest slot
first, and becomes a candidate after that. The record borrows the read path of
the even hosts' lane for its host and tag, and that lane loads no offer in the
record's cycle.

A requester that loses its bank retries in the next cycle and is granted before
the bank has served each other requester once. Writers do not wait for readers,
so the buffer cannot deadlock.

Bank requests, grants, writes and event lanes end in ``_b0`` and returned
read data in ``_b1``. The DRS candidates and the lanes' picks end in ``_c``, and the host's
offer register and the poison record register in ``_o``. Slot frees pass
``_f0`` (released, or freed by the last beat of a held release, on one lane
for each pipeline's tracker releases and two for each bank), ``_f1``
(registered with the owner) and ``_f2`` (counted and registered for the grant
stage).

Memory port
~~~~~~~~~~~

Each memory port has an input queue of 4 per pipeline. A read arbiter and a
write arbiter, each round-robin over the queue heads and the RAS request, run
in each cycle. The read winner loads the AR register. The write winner enters
a write pool of 3 places, of which host writes may hold at most 2, so a
sanitize write always finds a place. Each place watches its slot in
``dbuf_mport_slot_ready``, and the oldest host write whose line is in its slot
is read first, so a write whose data is late does not hold up later ones. The
picked write is copied into a fetch register together with its line poison from
``dbuf_mport_slot_poison``, so the slot of its beat reads comes straight from a
flop. The poison cannot change after the pick, because the slot already holds
both beats. The two beats are read from the slot, with release on beat 1, and
only then is the line committed: AW is loaded and the line passes a commit
queue of 2 and an order queue of 2 into a W buffer of 4 beats, so W follows AW
order. Sanitize writes commit straight from the pool with zero beats and take
turns with host lines. A host write takes about 6 cycles from entering the port
to AW valid, and a read 2. The write timeline in Latency was worked out for
the earlier port, and AW and the first W beat now come about two cycles later
than it lists (counted from the RTL, not measured).

R beats enter an R skid of 3 and are written to their slot, beat 0 and then
beat 1, with poison when the response is SLVERR or DECERR. After the last beat
is written the port sends ``mport_trk_rd_done``. B is always accepted and
becomes ``mport_trk_wr_done``, with the error set for any response other than
OKAY. Scrub data is dropped, and a RAS read or write completes with
``mport_ras_done_valid``.

When the RAS request has waited 7 cycles, the pipelines' requests of the same
direction are masked. RAS then issues within 8 cycles once its channel can
take it. Once RAS has waited 7 cycles, host lines stop committing until it
has gone.

.. list-table:: Memory port stage suffixes
   :header-rows: 1
   :widths: 18 10 72

   * - Stage
     - Suffix
     - Work
   * - Select
     - ``_s``
     - Queue heads and the RAS request, read and write arbiters
   * - Pool
     - ``_p``
     - Write pool places, fetch and sanitize picks
   * - Fetch
     - ``_f``
     - Fetch register, beat reads from the slot of the fetched line
   * - Buffer
     - ``_b``
     - Beat in flight to the W buffer
   * - Commit
     - ``_c``
     - Commit queue head, commit choice, AW register load
   * - Address
     - ``_x``
     - AR and AW registers
   * - W beat
     - ``_w``
     - Order queue head and W buffer head on W
   * - R beat
     - ``_r``
     - R beat entering the skid
   * - Completion
     - ``_k``
     - R skid head written to its slot, B response
   * - Done
     - ``_d``
     - Completion registers to the trackers and to RAS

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

A table access passes four stages, and their signals end in ``_t0`` (grants
held), ``_t1`` (table read or write), ``_t2`` (read data) and ``_t3`` (lookup
result to RAS).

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
turn within 8 cycles. Its function is described in `RAS`_. The scrub walker
and the sanitize lanes are state machines and each request register holds one
request, so RAS has no pipeline stages and its registers keep the suffix
``_q``.

Register unit
~~~~~~~~~~~~~

``slv_csr`` holds the registers, the decoder ranges of all hosts and their
staging set, the command queue of 4, the event log of 16 and six protocol
error counters per host, all in flops. It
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
Frees come back as per-host counts: the tracker counts an entry at a private
read's completion, when a coherent read's DRS line is taken or when an NDR is
taken, and the data buffer counts a slot when it is released, or when the
last beat of a write slot whose release it held is written. Both counts are registered in their source and again in the grant
stage. The tracker also keeps, for each host, the number of its
entries from these frees and its allocations. That number gives the host's
busy flag, ``trk_hport_busy``, so no stage compares the host of every entry.

A host is charged the larger of its use and its minimum. The unused part of a
reservation thus stays out of the shared pool. With ``S`` the sum of the
charges of a pool of ``P``, ``E`` the eviction reserve (0 for slots) and ``R``
the RWD reserve:

* a REQ head is eligible when ``S < P - E - R``,
* an RWD head is eligible when ``S < P - E``,
* any head of a host below its minimum is eligible when ``S <= P - E``.

The register block keeps the sum of the minimums at most ``P - E - R - 1`` (see
`Registers`_). Once the use beyond the minimums has drained, ``S`` is therefore
below ``P - E - R``, and a REQ head of a host without a minimum, or of a host
that has reached its minimum, is eligible. If the minimums could fill
``P - E - R``, the charges of reservations that nobody uses would hold ``S`` at
that value and keep such a host from every grant. The margin is taken from the
minimums and not from the RWD or eviction reserve, because the reserves keep
write-backs and evictions moving and a minimum must stay available to its host.

``S`` is the registered sum plus one for a grant of the previous cycle that was
not covered by a minimum. Frees of the last cycles are left out, and the estimate
errs on the side of refusing. Because a host's use is at most its
charge, a granted request always finds a free entry and a free slot when it is
allocated. When any minimum changes, the pool grants nothing for one cycle, and
it grants nothing in the first cycle after reset.

The RWD reserve lets RWD messages through when reads have filled the shared
pool. It keeps write-backs moving while reads wait on back-invalidates that
wait for those write-backs. The eviction reserve is held back for the eviction
entries that the snoop filter asks for (see `Evictions`_), so the tracker can
always allocate one while the filter has an eviction record free.

Same-line ordering
------------------

Requests to one line are ordered inside their tracker half by a hashed compare.
The key of an entry is its class (shared-coherent or private) and a 12-bit line
hash, the XOR of the three 12-bit slices of the device line address. Two lines
with the same key are ordered as if they were one line, which costs only
latency.

The requests of a key form a chain. Each entry has a successor pointer, a link
bit that is set while its predecessor has not woken, and a count of the WrBacks
that hold it. An entry issues, or looks up at the filter, only when its link
bit and its count are clear and no eviction holds it.

In the allocate cycle the new request compares its key with each entry that is
valid, not woken and not waking in that cycle. An accepted request other than
a WrBack is blocked when any entry matches or a live eviction has its key, and
its link bit is set at once. In the next cycle the matches are narrowed to the
tail of the chain, the unwoken request of the key other than a WrBack that
has no successor, and the tail's pointer is set to the new entry. The link bit stays set only if a tail was
found. A refused request is not linked and is marked woken at once.

Wakes go out on two wake lanes a half. Lane 0 serves the even entries and
lane 1 the odd ones. A private read's data in its slot or a write's response
sets a waiting bit in its entry, and a coherent read or refused WrBack waits
in its retire state (see `Coherent requests in the tracker`_). An eviction
wakes and is freed at its back-invalidate completion, off the lanes.
Each cycle each lane picks one waiting entry of its half of the table by
round robin, counting the completions of that cycle, and registers the pick.
In the next cycle the picked entry wins its lane. Only then does it set its
woken bit, and a private read or coherent read is freed and its host's free
count raised. A write moves to its NDR, so it is never freed before its wake
has gone out. While an entry waits it stays valid and not woken, so a
same-line request allocated meanwhile still counts it and links behind it.
A lane serves each waiting entry within 64 cycles at full size. The two lanes
take two wakes a cycle, twice the pipeline's rate of about one line a cycle.

In the cycle after a win, the winner's pointer is read through its lane's
64-way select, and its successor's link bit is cleared, or its count is
lowered when the winner is a WrBack. Because woken entries are left out of
later compares, a write that has had its win but not yet its NDR is never a
tail, and no request waits for a second wake. The pointer is read a cycle
after the win, so a link written in the cycle after the allocate cycle still
receives it.

A WrBack waits for nothing and is never a tail. In the cycle after its
allocation it finds the oldest unissued entry of its key, raises that entry's
count and points at it. Later entries of the chain wait for that entry, so the
whole unissued part of the chain waits for the WrBack. When the key has no
unissued entry, the WrBack stays open, and the next request of the key raises
its own count once for each open WrBack, which then points at it. Entries that
have already issued are not held.

Evictions are not chained. Each eviction record keeps the victim's key, a set
of entries that the eviction waits for and a set that it holds (see `Coherent
requests in the tracker`_). A later request of the key is held by the record
from its allocation. The held entries are released when the eviction retires.

A waiting read of a line issues its AR 9 cycles after the last R beat of the
read before it, and 8 cycles after the write response of a write before it,
when the earlier request finds its wake lane free. These figures add the
lane's registered pick to the 8 and 7 cycles that were counted before the
wake lanes; they were not measured again at the top level. In the tracker
unit tests the shortest gap from a private read's completion to its
successor's issue grew from 4 cycles to 5.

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
     - Head seen, eligibility and arbitration, pop, slot taken, grant
       registered
   * - 2
     - decode
     - D1: range match, block table read, generation stamp
   * - 3
     - decode
     - D2: access checks, channel mapping, line hash, result registered
   * - 4
     - tracker
     - Entry allocated, compare, payload written, issue register loaded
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
     - data buffer, tracker
     - Slot is a DRS candidate, picked and registered as the host's offer.
       A private read's entry waits for its wake lane. When the lane is free
       it wins in the next cycle, and the entry is free and its successor
       woken a cycle after the win
   * - ``r + 3``
     - host port
     - Offer taken into the line queue, beat 0 read registered. A coherent
       read's entry is retired from this take
   * - ``r + 4``
     - host port, data buffer
     - Beat 0 read granted, beat 1 read registered with release
   * - ``r + 5``
     - host port, data buffer
     - Beat 0 enters the output register, beat 1 read granted
   * - ``r + 6``
     - host port
     - First DRS beat valid, beat 1 enters the output register as beat 0
       transfers
   * - ``r + 7``
     - host port
     - Second DRS beat valid, tag cleared on its transfer

Counted this way, the request reaches AR in 7 cycles and the data reaches the
host 6 cycles after the last R beat, 13 added cycles in all against the
specification's limit of 14. A shared-coherent read adds its filter lookup and
any back-invalidates.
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
     - Tag check, RWD line allocated, beat 0 and header stored, line index queued
   * - 1
     - host port
     - Beat 1 stored, line poison formed
   * - 2
     - grant, host port
     - Header offered and granted, slot taken. The mover takes the line and
       reads beat 0
   * - 3
     - decode, host port, data buffer
     - D1. Beat 0 copied into the slot and beat 1 read, allocation recorded in
       the data buffer
   * - 4
     - decode, host port
     - D2. Beat 1 copied, the RWD line is freed, which returns a credit if one
       is owed
   * - 5
     - tracker, data buffer
     - Entry allocated, issue register loaded. Slot ready
   * - 6
     - tracker
     - Request pushed into the memory port's input queue
   * - 7
     - memory port
     - Write arbiter moves the request to the write pool, whose slot is
       already ready. The port goes on as described in `Memory port`_
   * - ``b + 1``
     - tracker
     - Write completion, entry to NDR, successor woken in the next cycle
   * - ``b + 3``
     - tracker, host port
     - NDR offered and taken into the port's hold register, entry freed
   * - ``b + 4``
     - host port
     - NDR moved to the output register with the load class
   * - ``b + 5``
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
       written with the new ways and granule. Its unsanitized bit is set if
       the bit of any block of the group was set. Otherwise the command is
       refused.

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
an ADD cannot hand out another owner's data after a global reset. A new
interleave moves each block of the group onto channel lines that other blocks
of the group held before, so SET_INTERLEAVE spreads one set bit to the whole
group. An isolated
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
and lookups are spaced by the programmed interval in cycles. A clear of ENABLE
sets the position to the start at once and is remembered until the walker has
returned to its idle state, so a read or lookup in flight completes and the
walk then starts again at the first line even if ENABLE is already set again.
A read with an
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

Each transfer passes the stages below. A register takes the suffix of the
stage that reads it, and registers outside these stages (settings, queues,
counters, interrupt) keep ``_q``.

.. list-table:: Register block stages
   :header-rows: 1
   :widths: 12 12 76

   * - Stage
     - Suffix
     - Work
   * - Setup
     - none
     - Decode the address, read the register, sum the other hosts' minimums
   * - Access
     - ``_a``
     - Return the captured read data and error, pop a queue, write a register
       or check a write
   * - Log
     - ``_l``
     - Log a refused command, range commit or minimum in the event log

A ``QOS_MIN`` write is checked against the pool limits in two steps. The setup
phase sums the minimums of the other hosts into a register, and the access
phase adds the written value and compares the sum with the limit. The sums
cannot go stale in between, because only APB writes change the minimums. A
refused write changes no field and is logged as ``EVT_QOS_REFUSED``. The grant
stage can therefore rely on the minimums leaving at least one entry and one slot
of every shared pool unreserved.

Each host port sends one pulse per protocol error and kind on
``hport_csr_error_pulse``, apart from its event and error record path, and the
register block keeps one saturating 8-bit counter per host and kind. The
counters are reset only by ``rst_n``.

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

* ready is low on REQ, RWD and BIRSP, and the NDR and BISNP hold, skid and
  output registers and the DRS spare beats and output register are cleared,
* queued requests that have not been granted are dropped, and the RWD lines
  of dropped writes are freed,
* granted RWD requests still copy their data into their slots, and their
  writes reach memory,
* the port takes each NDR offered for it and drops it, which frees the
  entries,
* the port takes each DRS candidate of the host and reads both beats with
  release, dropping the data,
* BISNPs are taken, and each pending back-invalidate is answered on the host's
  behalf, one per cycle,
* the tag vector and all six credit counters are cleared.

The reset ends when both requests are low, no tracker entry or data buffer slot
of the host remains, no back-invalidate is pending or offered, both filter
halves have removed the host from every way (see `Walkers`_), the queues, RWD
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
   * - Snoop filter sets, one RAM per pipeline (4 macros at full size)
     - ``fakeram7_256x256`` (full), ``fakeram7_64x256`` (reduced)
     - 8
     - 2

Snoop filter
------------

The snoop filter is inclusive over shared-coherent blocks. Each pipeline has
its own half, ``slv_sf``, which sees only the lines of its pipeline, the
coherent lookups of its tracker half and the BIAcks whose tag names it. Its
rules are the ones that the models described in Coherence models rely on.

Organisation
~~~~~~~~~~~~

A half holds ``SF_SETS`` sets of 8 ways. The set index is the low bits of the
device line (10 bits at full size, 6 in the reduced build). A set is one
256-bit row of a ``slv_ram_1p``, with way ``w`` in bits ``32w + 31`` to
``32w``. At full size the 1,024 x 256 RAM of a half is four
``fakeram7_256x256``, and in the reduced build the 64 x 256 RAM is one
``fakeram7_64x256``.

.. list-table:: Way format, from the most significant end (``BLOCK_SHIFT`` 28)
   :header-rows: 1
   :widths: 16 14 14 56

   * - Field
     - Full size
     - Reduced build
     - Meaning
   * - unused
     - 0
     - 2
     - Zero
   * - ``mark``
     - 1
     - 1
     - The way is the victim of an eviction in progress
   * - ``owned``
     - 1
     - 1
     - The single holder owns the line
   * - ``sharers``
     - 8
     - 2
     - One bit per host that may hold a copy
   * - ``tag``
     - 22
     - 26
     - Device line bits above the set index, without the lowest of them

A way is occupied when its sharer mask is not zero or its mark is set. The
pipeline parity covers the line bits inside the block, so with two pipelines
the lowest bit above the set index follows from the pipeline and the other
line bits. It is left out of the tag and recomputed wherever the filter needs
a full line (the victim of an eviction and the line of a flushed way). With
``NUM_PIPES`` set to 1 the tag keeps that bit.

Set pipeline
~~~~~~~~~~~~

Lookups and walker operations share one pass through five stages.

.. list-table:: Set pipeline stages
   :header-rows: 1
   :widths: 10 10 80

   * - Stage
     - Suffix
     - Work
   * - S0
     - ``_s0``
     - Accept a lookup from the tracker or an operation from a walker. A read
       lookup reserves the lowest free back-invalidate table entry, and so
       does a flush operation
   * - S1
     - ``_s1``
     - Read the set from the RAM. Note whether the operation in S3 has the
       same set
   * - S2
     - ``_s2``
     - Take the row from the S4 write register instead of the RAM when the
       operation in S3 had the same set. Compare the tags, find the first
       free way, the victim and the first way of a flushed block, check a
       WrBack against the earlier owners in the table and find the eviction
       record of an eviction lookup
   * - S3
     - ``_s3``
     - Decide the outcome, the new set and the table and eviction record
       actions (``slv_sf_decide``)
   * - S4
     - ``_s4``
     - Write the set into the RAM and present the outcome to the tracker

A lookup's outcome is therefore valid 4 cycles after its transfer. The RAM has
one port, and an operation writes its set three cycles after it read it. A new
operation is accepted only when S1 and S3 are both empty, which has two
effects. Its read never falls in the cycle of an earlier operation's write,
and the only earlier operation that can change its set after its read is the
one in S3, whose new row is in the S4 write register when the new operation
compares. A half therefore starts at most one operation every two cycles.

Lookups go first, but when a walker waits and a lookup is accepted, the walker
gets the next free slot and both readies are low in it. Lookups are held for
the walker only while it can use the slot. A flush operation asks for the slot
only when a table entry is free, and holding lookups for it at other times
could stop the WrBack that a table entry waits for.

In the RTL, a register takes the suffix of the stage that reads it. The
walkers' offers and grants belong to S0, and each table and eviction record
signal takes the suffix of the stage that drives or reads it. The table
entries, eviction records, walker state and victim pointer are not part of a
stage and end in ``_q``.

Filter actions
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Request
     - Back-invalidates sent
     - Filter afterwards
   * - RdNC
     - To the owner, if another host owns the line
     - Unchanged. A miss takes no way
   * - RdS
     - To the owner, if another host owns the line
     - Requester added as a sharer, invalidated owner removed, line not
       owned. A miss fills a free way or starts an eviction
   * - RdE
     - To every other holder
     - Requester is the only holder and owns the line. A miss fills a free
       way or starts an eviction
   * - WrBack
     - None
     - Way emptied when it names the sender as owner. Unchanged when only the
       back-invalidate table names it
   * - Eviction
     - To every holder of the victim way
     - Victim way refilled with the requester
   * - Flush
     - To every holder of the flushed way
     - Way emptied

The filter is written in S3, before the back-invalidates finish, and the
table entry keeps the earlier owner of the line. A WrBack is accepted
(``SF_PROCEED``) when the way names the sender as owner, or when an active
table entry of the same line names the sender as its earlier owner. Any other
WrBack gets ``SF_REFUSE`` and writes nothing.

Rules
~~~~~

#. A read lookup transfers only with a table entry reserved, so S3 never
   waits. WrBack and eviction lookups need no entry.
#. A request never back-invalidates its requester. A record that names the
   requester is a clean copy dropped silently and counts as absent, and an
   RdS by the recorded owner clears the owned flag.
#. After an RdNC the filter may still name an owner that was invalidated. The
   next request sends that host a BIInv, which it answers from invalid.
#. A reserved table entry is released in S3 when nothing is to be
   invalidated, and otherwise by the last BIAck of its back-invalidates.
#. A read that hits a marked way, or that needs an eviction when no
   eviction record is free, gets ``SF_RETRY``. It changes nothing and
   releases its table reservation.
#. A marked way is occupied even when its sharer mask is zero, and only its
   own eviction refills it. A WrBack by its owner empties the sharer mask but
   keeps the tag and the mark.

Evictions
~~~~~~~~~

An RdS or RdE that misses in a full set takes the first unmarked way at or
after the half's victim pointer, marks it and gets ``SF_EVICT`` with the
victim's line. The pointer then moves past that way. A missing line has no
holders of its own, so the requester's reserved table entry is handed to the
eviction. A half has ``EVICT_RESERVE`` (2) eviction records, and ``SF_WAYS``
must exceed that number, so a set always has an unmarked way.

.. list-table:: Life of an eviction record
   :header-rows: 1
   :widths: 18 82

   * - State
     - Entered when
   * - PENDING
     - S3 gives ``SF_EVICT``. The record keeps the requester's tracker entry,
       host, opcode and line, the victim line and way, and the table entry
   * - ARMED
     - The tracker reports the eviction entry. Records are armed in the order
       in which they were opened
   * - EXECUTED
     - The eviction entry's own lookup finds the record. S3 writes the
       requester into the victim way (owner for RdE, sharer for RdS), starts
       back-invalidates to the holders that the way has at that time and
       wakes the requester on the outcome
   * - FREE
     - ``sf_trk_bi_done`` reports the eviction entry, which retires the
       eviction

A record stays taken until the eviction retires, because the tracker holds the
eviction entry until then and has only ``EVICT_RESERVE`` of them. An eviction
whose victim has no holders left sends no back-invalidate, and its table entry
reports without waiting for a BIAck.

Back-invalidate table
~~~~~~~~~~~~~~~~~~~~~

Each half has ``BIT_ENTRIES / NUM_PIPES`` table entries (16 at full size, 4 in
the reduced build), in flops. An entry is FREE, RESERVED, ACTIVE or DONE. It
holds the device line, the hosts still to send a BIInv, the hosts still to
answer, the earlier owner and the tracker entry that waits for it. The BI tag
of an entry is 7 bits wide. Bits 6:5 are zero, bit 4 is the pipeline (0 with
one pipeline) and bits 3:0 are the entry's index in its half.

An entry started with hosts to invalidate becomes ACTIVE. When its last host
has answered, an entry that a tracker entry waits for becomes DONE, and a
flush entry, which no tracker entry waits for, is freed. DONE entries are
picked round-robin, one a cycle, freed, and reported one cycle later on
``sf_trk_bi_done_valid`` with the waiting tracker entry. The pick ends in
``_r0`` and the report register in ``_r1``.

Each half drives one BISNP offer per host. For each host an entry with a BIInv
still to send is picked round-robin, and the BIInv is built in three stages.
The first subtracts each of the host's four ``dpa_base`` values from the
line's block and measures each range. The second takes the enabled range that
holds the block. The third adds that range's ``hpa_base`` to the block's
distance from ``dpa_base``, keeps the block offset and holds the message
(opcode BIInv, the entry's BI tag, the host's line address) until the host
port takes it. Every stage waits while the message is not taken. The pick and
the subtraction end in ``_b0``, the range choice in ``_b1``, the addition in
``_b2`` and the held message in ``_b3``. The ranges cannot change while the
host owns a shared-coherent block, because ``slv_csr`` refuses the commit.

The host ports send every BIAck tag to both halves. A half takes only the tags
whose upper bits name its pipeline and whose index is inside its table, and it
clears the answering host's bit of that entry.

Tracker interface
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 16 48

   * - Signal
     - Direction
     - Meaning
   * - ``trk_sf_lookup_valid``, ``trk_sf_lookup``
     - to filter
     - Lookup of a tracker entry. Global entry index, host, operation and
       device line
   * - ``sf_trk_read_ready``
     - from filter
     - An RdNC, RdS or RdE lookup may transfer. High when S0 can accept, the
       walkers do not have the turn and a table entry is free
   * - ``sf_trk_wrback_ready``
     - from filter
     - A WrBack or eviction lookup may transfer. High when S0 can accept and
       the walkers do not have the turn
   * - ``sf_trk_result_valid``, ``sf_trk_result``
     - from filter
     - One outcome per lookup, with the victim line and a wake
   * - ``trk_sf_evict_valid``, ``trk_sf_evict_entry``
     - to filter
     - The eviction entry allocated for an ``SF_EVICT`` outcome, one report
       per outcome in the same order
   * - ``sf_trk_bi_done_valid``, ``sf_trk_bi_done_entry``
     - from filter
     - The table entry that this tracker entry waits for has emptied. At most
       one a cycle

A lookup transfers in a cycle in which its valid and the ready for its
operation are high. The readies depend only on the filter's state, so the
tracker can choose what to present from them.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 16 18 66

   * - Outcome
     - Lookups
     - Meaning
   * - ``SF_PROCEED``
     - reads, WrBack
     - No back-invalidate is needed, or the WrBack is legal
   * - ``SF_WAIT_BI``
     - reads, evictions
     - Back-invalidates were started for this entry, which waits for its
       ``sf_trk_bi_done``. An eviction lookup always gets this outcome
   * - ``SF_EVICT``
     - RdS, RdE
     - Miss in a full set. The victim way is marked and ``victim_line`` gives
       its device line
   * - ``SF_RETRY``
     - reads
     - Nothing was changed. The entry looks up again after the next eviction
       of its half retires
   * - ``SF_REFUSE``
     - WrBack
     - The WrBack is illegal

In the cycle in which an eviction executes, its outcome also has
``wake_valid`` set with the requester's entry in ``wake_entry``.

Coherent requests in the tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only shared-coherent requests look up, and private requests never touch the
filter. A coherent read looks up when it reaches the head of its line, a
WrBack as soon as it is allocated, and an eviction entry when it reaches the
head of its victim's chain. The tracker presents a waiting WrBack ahead of any
read, because the back-invalidates that hold table entries wait for
write-backs.

Each half has one lookup register for WrBacks and one for reads. A register
is refilled in the cycle its lookup transfers, and a lookup's payload read is
served ahead of issue and error-record reads at the payload RAM, so a half can
present a lookup every other cycle, which is the filter's own rate.

A read with ``SF_PROCEED`` issues its memory read when it no longer waits for
an older request. With ``SF_WAIT_BI`` it also waits for its
``sf_trk_bi_done``, and a WrBack allocated meanwhile holds it as any unissued
entry. A legal WrBack issues its memory write at once. A refused WrBack is answered with
``STATUS_ACCESS_ERR`` and writes nothing.

For ``SF_EVICT`` the tracker allocates an entry from the eviction reserve with
operation ``OP_EVICT``, the coherent class and the hash of the victim line,
and reports it to the filter. The eviction waits only for older entries of
the victim's hash that have passed the filter, never for its requester. An
entry has passed the filter once it got ``SF_PROCEED`` or ``SF_WAIT_BI``, or
once an earlier eviction woke it, because that eviction already wrote its
record into the filter. The eviction also waits for the WrBacks of the
victim's hash allocated before its lookup. It holds every entry of the
victim's hash that has not passed the filter, except its requester and any
WrBack, and every later request of that hash other than a WrBack. The
eviction's record keeps both sets, and the held entries go on when the
eviction retires. A read that is already in the read lookup register when
its entry is held is not presented. In the cycle in which it would transfer,
the register empties as on a transfer and the entry returns to waiting, so it
is picked again, with a new payload read, once the eviction retires. The
eviction retires at its ``sf_trk_bi_done``. The requester waits
for its wake and then issues its memory read without a second lookup.

A coherent read wakes its successors and frees its entry when it wins its wake
lane after the host port takes its DRS line (``hport_trk_drs_take`` with the
line's slot), not when its data reaches the slot. No later back-invalidate of the line can then overtake
the data.

The take stage (``u_take``) finds a take's entry without a slot compare in
every entry. It keeps one row for each slot of the half, written at
allocation with the entry and a bit that marks a coherent read. A take of a
coherent read's slot sets that slot's bit in a queue of one bit per slot, and
the takes of other slots are dropped, because a private read frees its entry
before its data is taken. Two lanes, each serving every other slot, each pick
one queued slot a cycle round-robin, read its row and move the entry from DRS
to retirement. A take that finds its lane free is served in the cycle after
the take, and one that finds it busy waits for its turn. The queue cannot
overflow, because a slot is taken once per allocation. A take that is still
queued when its slot is allocated again wins its lane in that cycle, before
its row is rewritten. The rows are indexed by the slot without its pipeline
bit, one per entry, so a half's slot pool must be no larger than its entries,
as it is in both builds. The bound checker asserts this for every allocation
and take.

Walkers
~~~~~~~

After reset each half writes zeros to every set, one per cycle, and raises
``sf_init_done``. No lookup is accepted before then.

The port-reset walker removes hosts whose port is in reset. ``sf_hport_busy``
of a host is asserted from the first cycle of its port reset until its pass
has ended. It follows ``hport_sf_reset_active`` without a register, because
the walker's state moves a cycle later and a reset of one cycle would
otherwise end unseen. The host joins a pass once ``hport_sf_host_busy`` is
low. The port keeps it high while the host has a tracker entry and for 8
cycles after the port's last grant, so a request granted before the reset
has added its host to the filter before the pass starts. Hosts that are
ready together share one pass. A pass sends
one operation per set through the set pipeline. It clears the hosts from every
sharer mask, clears the owned flag of a way left without holders and empties
such a way unless it is marked. It sends no back-invalidate. ``sf_hport_busy``
falls when the pass's last operation has left the pipeline. A host that becomes
ready during a pass waits for the next one. A pass goes ahead of a flush.

The flush walker serves ``dcm_sf_flush_valid`` for one block. It visits every
set, and each operation reserves a table entry, empties the first way of the
block in the set and sends BIInv to all of its holders. A set that still holds
ways of the block is visited again. The decide stage reports such a set, and
the walker steps back to it only if it lies behind the walk position, because
every set at or after the position is still to come. The walk therefore always
goes on from the lowest set that waits for a visit. After the last set the walker waits until
no flush operation is in the pipeline, no eviction record has a victim in the
block and no table entry for a line of the block is active or waiting to
report. It then raises ``sf_dcm_flush_done`` and holds it while
``dcm_sf_flush_valid`` is high.
