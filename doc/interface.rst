Interface specification
=======================

Silverton-PMC connects eight hosts, reached through the link block of a CXL
switch, to four AXI4 memory ports that face DDR5 subchannel controllers. The
fabric manager assigns capacity to hosts in blocks over APB. This document
specifies everything that can be seen at those ports and in the registers. A
testbench and a reference model can be written from it alone.

There is one clock (``clk``) and one active-low asynchronous reset
(``rst_n``). Every port samples on the rising edge of ``clk``.

Parameters
----------

The counts below are parameters of ``slv_top``. The shipped builds use the
values in the first two columns.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced build
     - Meaning
   * - ``NUM_HOSTS``
     - 8
     - 2
     - Host ports
   * - ``NUM_MPORTS``
     - 4
     - 2
     - Memory ports
   * - ``NUM_PIPES``
     - 2
     - 2
     - Request pipelines
   * - ``TRK_ENTRIES``
     - 256
     - 64
     - Tracker entries, split evenly over the pipelines
   * - ``DBUF_SLOTS``
     - 256
     - 64
     - 64-byte data buffer slots, split evenly over the pipelines
   * - ``DBUF_BANKS``
     - 8
     - 2
     - Data buffer banks
   * - ``SF_SETS``
     - 1024
     - 64
     - Snoop filter sets per pipeline (8 ways each)
   * - ``BT_BLOCKS``
     - 2048
     - 2048
     - Block table entries
   * - ``BIT_ENTRIES``
     - 32
     - 8
     - Back-invalidate table entries, split evenly over the pipelines
   * - ``RWD_RESERVE``
     - 8
     - 4
     - Entries and slots per pipeline held back for RWD messages
   * - ``EVICT_RESERVE``
     - 2
     - 2
     - Entries per pipeline held back for snoop filter evictions
   * - ``BLOCK_SHIFT``
     - 28
     - 28
     - A block is ``2**BLOCK_SHIFT`` bytes (256 MB). Tests may use values
       down to 16.

Addresses
---------

A host addresses memory with a 52-bit host physical address (HPA). Messages
carry the line address ``HPA[51:6]``. The device address (DPA) of a line is
``{block, offset}``, where ``block`` is an 11-bit block number and ``offset``
has ``BLOCK_SHIFT`` bits.

Each host has four decoder ranges. A range maps the host blocks
``hpa_base`` to ``hpa_limit`` (inclusive, in units of ``2**BLOCK_SHIFT``
bytes) onto the device blocks starting at ``dpa_base``. A host block ``b``
inside an enabled range becomes device block ``dpa_base + (b - hpa_base)``,
and the offset is kept. Two enabled ranges of one host never overlap in HPA or
in DPA, because the registers refuse such a write.

Host ports
----------

Channels
~~~~~~~~

Each host port has six channels. Every channel is a valid/ready handshake with
a message that is transferred in a cycle where valid and ready are both high.
The sender holds valid and the message stable until the transfer.

.. list-table::
   :header-rows: 1

   * - Channel
     - Direction
     - Top-level signals (``*`` is ``valid``, ``ready``, ``msg``, ``credit``)
     - Beats
   * - REQ
     - host to device
     - ``lnk_slv_req_*``, ``slv_lnk_req_ready``, ``slv_lnk_req_credit``
     - 1
   * - RWD
     - host to device
     - ``lnk_slv_rwd_*``, ``slv_lnk_rwd_ready``, ``slv_lnk_rwd_credit``
     - 2
   * - BIRSP
     - host to device
     - ``lnk_slv_birsp_*``, ``slv_lnk_birsp_ready``,
       ``slv_lnk_birsp_credit``
     - 1
   * - NDR
     - device to host
     - ``slv_lnk_ndr_*``, ``lnk_slv_ndr_ready``, ``lnk_slv_ndr_credit``
     - 1
   * - DRS
     - device to host
     - ``slv_lnk_drs_*``, ``lnk_slv_drs_ready``, ``lnk_slv_drs_credit``
     - 2
   * - BISNP
     - device to host
     - ``slv_lnk_bisnp_*``, ``lnk_slv_bisnp_ready``,
       ``lnk_slv_bisnp_credit``
     - 1

Message fields
~~~~~~~~~~~~~~

The message types are packed structs in ``slv_pkg``. Fields are listed from
the most significant end.

.. list-table::
   :header-rows: 1

   * - Message
     - Fields (bits)
   * - ``req_msg_t``
     - ``tag`` (7), ``opcode`` (3), ``addr`` (46, ``HPA[51:6]``)
   * - ``rwd_msg_t``
     - ``tag`` (7), ``opcode`` (3), ``addr`` (46), ``poison`` (1), ``last``
       (1), ``data`` (256)
   * - ``ndr_msg_t``
     - ``tag`` (7), ``status`` (3), ``load_class`` (2)
   * - ``drs_msg_t``
     - ``tag`` (7), ``poison`` (1), ``last`` (1), ``load_class`` (2),
       ``data`` (256)
   * - ``bisnp_msg_t``
     - ``tag`` (7), ``opcode`` (3), ``addr`` (46, ``HPA[51:6]``)
   * - ``birsp_msg_t``
     - ``tag`` (7), ``opcode`` (3)

The ``tag`` of a BISNP names a back-invalidate table entry. Bits 6:5 are zero,
bit 4 is the pipeline (0 when ``NUM_PIPES`` is 1) and bits 3:0 are the entry
within that pipeline's table. A BIRSP carries the tag of the BISNP that it
answers.

A line is 64 bytes. Beat 0 carries bytes 0 to 31 and beat 1 carries bytes 32
to 63, with byte 0 in ``data[7:0]``. The second beat of RWD and DRS has
``last`` set. The two beats of a line are transferred one after the other,
with no beat of another line between them. The RWD header fields (``tag``,
``opcode``, ``addr``) are taken from beat 0 and ignored on beat 1. An RWD line
is poisoned when either beat has ``poison`` set. A DRS line that is poisoned
has ``poison`` set on both beats.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Opcode
     - Value
     - Meaning
     - Answered by
   * - REQ
     - RdNC
     - 0
     - Read without keeping a copy
     - DRS, or NDR with an error status
   * - REQ
     - RdS
     - 1
     - Read for a shared copy
     - DRS, or NDR with an error status
   * - REQ
     - RdE
     - 2
     - Read for an owned copy
     - DRS, or NDR with an error status
   * - RWD
     - WrNC
     - 0
     - Write a line
     - NDR
   * - RWD
     - WrBack
     - 1
     - Write back an owned line
     - NDR
   * - BISNP
     - BIInv
     - 0
     - Invalidate the host's copy of the line
     - BIRSP
   * - BIRSP
     - BIAck
     - 0
     - The copy is invalid
     - nothing

Any other opcode on REQ or RWD is answered by NDR with
``STATUS_OPCODE_ERR``.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - ``status``
     - Value
     - Meaning
   * - ``STATUS_OK``
     - 0
     - The write completed
   * - ``STATUS_DECODE_ERR``
     - 1
     - The address is outside every enabled decoder range of the host
   * - ``STATUS_ACCESS_ERR``
     - 2
     - The block is not assigned to the host, or the access is not allowed in
       the block's mode
   * - ``STATUS_OPCODE_ERR``
     - 3
     - Unknown opcode
   * - ``STATUS_WRITE_ERR``
     - 4
     - The memory port returned an error response for the write

Credits
~~~~~~~

Every channel is bounded by credits. A credit stands for one message, so an
RWD or DRS credit covers both beats. The receiver of a channel returns one
credit per cycle on its credit strobe. A sender may start a message only
while it holds a credit, and it spends the credit on the message's first
transfer.

The device grants these counts to the host after a global reset and after
every port reset, one per cycle. The first REQ, RWD and BIRSP credits are
strobed one cycle after the first cycle in which ``slv_lnk_port_reset_active``
is low and two cycles after the first cycle in which ``INIT_DONE`` is set,
whichever comes later. No credit is strobed while
``slv_lnk_port_reset_active`` is high.

.. list-table::
   :header-rows: 1

   * - Channel
     - Credits granted by the device
   * - REQ
     - 8
   * - RWD
     - 4
   * - BIRSP
     - 4

The link block grants the device its NDR, DRS and BISNP credits the same way.
At most 16 credits of each of these channels may be granted and not yet
spent. After a global reset, and after every port reset, the device holds no
device-to-host credits until the link block grants them again. The link block
may grant the first of them in the cycle after the port's first REQ credit
strobe (``slv_lnk_req_credit``) that follows the reset, and in no earlier
cycle. The device may lose a credit that is granted earlier.

The device's ready on a host-to-device channel is low only while the port is
in reset or initialising, or while a message arrives that the host had no
credit for (an overrun). An overrun is logged once (``EVT_CREDIT_OVERRUN`` and
an ``ERR_PROTOCOL`` record) and the message waits, with ready low, until there
is room. When it transfers, it spends the credit that the device returns to
make that room, so the host must count that return as spent.

Device-to-host channels also have ready. The device holds valid and the
message until the link block accepts it.

Tags and responses
~~~~~~~~~~~~~~~~~~

REQ and RWD share one tag space of 128 tags per host. A tag is outstanding
from the transfer of the request (the first beat for RWD) until the transfer
of its response (the NDR, or the second DRS beat). Every accepted request
gets exactly one response.

* A read that passes its checks is answered by DRS. A read that fails a check
  is answered by NDR with the error status, never by DRS.
* A write is answered by NDR after the memory port's write response. Writes
  are non-posted.
* A request whose tag is already outstanding for the host is dropped without
  a response, ``EVT_DUP_TAG`` is logged, an ``ERR_PROTOCOL`` record is
  queued and the interrupt status is set. The credit of the dropped message
  is returned. When a REQ and the first beat of an RWD transfer in one
  cycle with the same free tag, the RWD is the duplicate.
* A tag may be reused in the cycle after its response's last transfer.

Every NDR, and each beat of a DRS, carries the two-bit load class of the
device when it is first offered, and keeps it while it is stalled. The two
beats of a DRS line can carry different classes. Class 0 is lightly loaded
and class 3 is overloaded. The class compares the number of tracker entries
in use plus memory requests queued with the three thresholds in the
``LOAD_THRESHOLD`` registers. It is computed through registers, so it lags
that number by up to four cycles.

Order
~~~~~

Order is defined per line, in device address.

* Requests to one line take effect in the order in which the device
  allocates them.
* Two requests of one host on one channel to one line are allocated in the
  order in which they arrived.
* Requests on different channels, or of different hosts, are unordered until
  the first one has been answered. A read that is allocated after a write to
  the same line returns the written data. A host that needs that order must
  wait for the write's NDR before it sends the read.
* Responses of one host may return in any order, across tags and across
  channels.
* The device never hands over a BISNP for a line before an earlier response
  to the same host for that line.

The link block delivers a host's messages in the order in which the port
hands them over.

Host rules
~~~~~~~~~~

A host connected to the device must obey these rules. The device does not
check them.

#. A host answers BIInv for a line only after every WrBack of that line that
   it issued has received its NDR.
#. A host sends no request for a line while its WrBack of that line awaits
   NDR.
#. A host sends WrBack only for lines that it owns. It may drop clean lines
   without telling the device.
#. A host writes a shared-coherent block only through RdE followed by WrBack.
   A WrNC to a shared-coherent block is refused with ``STATUS_ACCESS_ERR``.
#. A host always drains its device-to-host channels.

Shared-coherent blocks
----------------------

A shared-coherent block is tracked by the snoop filter, which records for
each line the hosts that may hold a copy and whether one of them owns it.
Before a request is served, every other holder that the request conflicts
with receives BIInv, and the request waits for every BIAck.

.. list-table::
   :header-rows: 1

   * - Request
     - Back-invalidated
     - Filter afterwards
   * - RdNC
     - the owner, if another host owns the line
     - unchanged
   * - RdS
     - the owner, if another host owns the line
     - the requester added as a sharer
   * - RdE
     - every other holder
     - the requester is the only owner
   * - WrBack
     - nobody
     - the sender removed, if the filter names it as owner

These rules decide the cases that the host can see.

#. A request never back-invalidates its own requester. A record that names
   the requester is a clean copy that the host dropped, and an RdS by the
   recorded owner clears the owned flag.
#. Because RdNC leaves the filter unchanged, the filter may name a host that
   has already been invalidated. That host can later receive BIInv for a line
   it does not hold, and it answers BIAck.
#. A WrBack is legal when the filter names the sender as owner, or when a
   back-invalidate still in progress for the line names the sender as the
   earlier owner (the write-back crossed the BIInv). In the second case the
   filter is left unchanged, because it already names the new owner. An
   illegal WrBack is refused with ``STATUS_ACCESS_ERR`` and writes nothing.
#. A request that needs the line of a filter eviction still in progress waits
   for the eviction, so it never reads memory before the evicted owner's
   WrBack.
#. The read that follows a back-invalidate of a modified owner returns the
   data of that owner's WrBack.

The rules were checked with the models described in Coherence models.

Block modes and access checks
-----------------------------

Each block has a state, a mode and an owner set.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - No host owns the block
   * - ASSIGNED
     - The owner set may read and write the block
   * - REVOKING
     - The block is being released or moved, and it refuses new requests
       other than WrBack from an owner
   * - SANITIZING
     - The block is being overwritten with zeros

A request is checked in this order, and the first failure decides its
status.

#. The opcode is unknown: ``STATUS_OPCODE_ERR``.
#. The address is outside every enabled decoder range of the host:
   ``STATUS_DECODE_ERR``.
#. The block is not ASSIGNED (a WrBack from an owner is still accepted while
   the block is REVOKING), the host is not in the owner set, or the request is
   a WrNC to a shared-coherent block: ``STATUS_ACCESS_ERR``.

A refused request writes nothing and reads nothing. A WrBack to a private
block that passes these checks is written as a WrNC is.

Memory image
~~~~~~~~~~~~

A read returns the last data written to the line by any request that was
allocated before it. A line that has never been written since the block was
last sanitized reads as zeros. A line written with poison reads back as
poisoned until it is written again without poison.

Memory ports
------------

Each memory port is an AXI4 master with 256-bit data, facing one DDR5
subchannel controller. The AXI types are ``axi_ax_t``, ``axi_w_t``,
``axi_b_t`` and ``axi_r_t`` in ``slv_pkg``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``id`` (17 bits)
     - ``{ras, entry, slot}``. ``ras`` is set on scrub reads and sanitize
       writes. Otherwise ``entry`` is the tracker entry and ``slot`` the data
       buffer slot.
   * - ``addr``
     - Channel address of the line, 64-byte aligned
   * - ``len``, ``size``, ``burst``
     - 1 (two beats), 5 (32 bytes), INCR. Every burst is one line.
   * - ``cache``, ``prot``, ``qos``, ``lock``
     - 4'b0011, 0, 0, 0
   * - ``aw.user[0]``
     - Set when the written line is poisoned
   * - ``w.strb``
     - All ones

The memory controller must return the two R beats of a burst one after the
other, with no beat of another burst between them. It may return bursts in
any order, and it may take any time. ``RRESP`` of SLVERR or DECERR on either
beat marks the line poisoned. ``BRESP`` other than OKAY turns the write's NDR
into ``STATUS_WRITE_ERR``. The memory controller stores poison from
``aw.user[0]`` with the line and answers later reads of it with SLVERR.

Channel interleave
~~~~~~~~~~~~~~~~~~

Blocks form interleave groups of ``NUM_MPORTS`` consecutive blocks (group
``g`` holds blocks ``g*NUM_MPORTS`` to ``g*NUM_MPORTS + NUM_MPORTS - 1``).
Every block of a group has the same interleave: 1, 2 or 4 ways, and a
granule of 256 B, 512 B, 1 KB, 2 KB or 4 KB. In a W-way group, the blocks are
taken in sets of W consecutive blocks, and each set is striped over W
consecutive channels at the granule. The mapping of a device line to a
channel and a channel address is:

.. code-block:: text

   k    = block mod NUM_MPORTS           (block within the group)
   L    = (k mod W) * 2**BLOCK_SHIFT + offset    (byte within the set)
   q    = L / granule                    (granule within the set)
   channel         = (k - k mod W) + (q mod W)
   channel address = g * 2**BLOCK_SHIFT + (q / W) * granule + L mod granule

Every channel holds exactly one block's worth of each group in every mode,
so the mapping is a bijection. The interleave after reset is 1 way at 256 B.

Fabric manager commands
-----------------------

The fabric manager writes commands into the command queue (see the
Register reference). The device executes one command at a time, in order, and
ends each with one ``EVT_CMD_RESULT`` event whose ``info`` field holds the
result code and the block.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
     - Refused with
   * - ADD
     - Assigns a FREE block to an owner set in a mode (private or
       shared-coherent). A block that is marked unsanitized is sanitized
       first. A global reset marks every block, a sanitize clears the mark
       of its block, and SET_INTERLEAVE marks every block of the group if
       one of them is marked.
     - ``CMD_ERR_NOT_FREE``, ``CMD_ERR_NO_OWNER``, ``CMD_ERR_BAD_BLOCK``
   * - RELEASE
     - Sets the block REVOKING, waits until every request of the block that
       was accepted before has completed, flushes it from the snoop filter if
       shared-coherent, sanitizes it (SANITIZING) and sets it FREE.
     - ``CMD_ERR_NOT_ASSIGNED``, ``CMD_ERR_BAD_BLOCK``
   * - MOVE
     - As RELEASE, then assigns the block to the new owner set and mode.
     - ``CMD_ERR_NOT_ASSIGNED``, ``CMD_ERR_NO_OWNER``,
       ``CMD_ERR_BAD_BLOCK``
   * - SET_INTERLEAVE
     - Sets ways and granule for the whole group of the block.
     - ``CMD_ERR_GROUP_BUSY`` (a block of the group is not FREE),
       ``CMD_ERR_BAD_WAYS`` (more ways than memory ports),
       ``CMD_ERR_BAD_GRANULE``, ``CMD_ERR_BAD_BLOCK``

An unknown command opcode is refused with ``CMD_ERR_BAD_OPCODE``. A command
that is refused changes nothing.

During RELEASE and MOVE, a request of the losing host that reaches the device
before the command's result event either completes normally or is answered
with ``STATUS_ACCESS_ERR``. Requests that reach the device after the result
event are checked against the new state. After a MOVE, the gaining host reads
zeros until it writes.

Quality of service
------------------

The hosts share two pipelines, each of which grants at most one request a
cycle, and each pipeline's pools of tracker entries and data buffer slots.
You set four values per host in the Register reference (Per-host QoS): a
weight, a token rate, a burst and a minimum of entries and slots.

Weighted share
~~~~~~~~~~~~~~

A host is saturating in a pipeline when it has a request for that pipeline
waiting at its port in every cycle of a window. A host's weighted share of a
pipeline's grants in a window is its weight divided by the sum of the weights
of the hosts saturating that pipeline, times the grants that the pipeline
makes to those hosts in the window (a weight of 0 counts as 1). In every
window of 8,192 cycles in which a set of unregulated hosts saturates a
pipeline, each of them is granted at least 90% of its weighted share of that
pipeline.

Regulated rate
~~~~~~~~~~~~~~

A host with a non-zero ``QOS_RATE`` is regulated. One token pays for one
grant in either pipeline, and the host's bucket holds at most ``burst`` tokens,
where ``burst`` is ``QOS_BURST`` and a ``QOS_BURST`` of 0 is taken as 1. Over
any interval of ``T`` cycles, the grants of a regulated host in both pipelines
together are at most ``rate x T + burst + 1``, where ``rate`` is in tokens per
cycle and the 1 allows for the rounding of one token. A regulated host that has
requests waiting and that nothing else holds back is granted at its rate, with
two exceptions. With a burst of 1 it is granted once every
``ceil(256 / QOS_RATE)`` cycles. With a burst of 2 and a ``QOS_RATE`` above
256 it is granted in every cycle and a second time once every
``ceil(256 / (QOS_RATE - 256))`` cycles.

Minimums
~~~~~~~~

A minimum is a floor of entries and slots that a host can always obtain in
each pipeline. A host that holds fewer entries (slots) of a pipeline than its
minimum is eligible in that pool whenever it has a request waiting, however
full the pool is. The register limits on the minimums keep their sum within
each pool less its reserves.

A host's weighted share of a pool is its weight divided by the sum of the
weights of the saturating hosts, times the pool less its RWD and eviction
reserves. When every host's minimum is at most its weighted share of each
pool, the weighted-share figure above holds with the minimums set. When a
host's minimum exceeds its weighted share of a pool, that host keeps its
minimum and may be granted more than its weighted share. Each of the other
hosts is then granted at least 90% of its weighted share of the grants made
to the hosts whose minimums are within their shares, counted among those
hosts' weights alone.

Resets
------

Global reset
~~~~~~~~~~~~

While ``rst_n`` is low, every output is held at its reset value and nothing is
accepted. After ``rst_n`` rises, the device clears the block table (every
block FREE and not yet sanitized) and the snoop filter. Until then every host
port keeps ready low and grants no credits. ``INIT_DONE`` in the status
register rises when this is done, and the ports then grant their credits.
Registers take their reset values. Memory contents are not changed by a
reset.

Host port reset
~~~~~~~~~~~~~~~

A host port is reset by its link block (``lnk_slv_port_reset_req``) or by
software (the port's bit in ``PORT_RESET``). A reset takes these steps.

#. ``slv_lnk_port_reset_active`` rises in the cycle after the request. From
   then on the port's ready is low on REQ, RWD and BIRSP, and valid is low on
   NDR, DRS and BISNP. A message that the port was offering, or a DRS line of
   which only beat 0 was transferred, is abandoned, and the link block
   discards it together with the rest of the port's state.
#. Requests of the port that were queued and not yet granted are dropped.
   Requests already granted run to completion, and their responses are
   discarded. Writes among them are written to memory.
#. Back-invalidates addressed to the port are answered on its behalf, and
   new ones are answered at once.
#. The snoop filter removes the host from every line.
#. ``slv_lnk_port_reset_active`` falls once all of this is done and both
   reset requests are low. The port then grants its credits again, and the
   link block grants its own again. Every tag of the host is free.

Data that the reset host held dirty is lost, and memory keeps its last
written value. Other hosts are not affected, apart from the bandwidth that
the drain takes.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two requests to one line, any hosts
     - They take effect in allocation order. Between channels or hosts that
       order is free.
   * - A read allocated after a write to the same line, before the write's
       NDR
     - The read returns the written data. It does not wait for the NDR.
   * - Requests of one host to different lines
     - Unordered, responses in any order.
   * - Two pipelines granting in one cycle with one token left in a host's
       bucket
     - Only one of them is granted.
   * - A request and a RELEASE or MOVE of its block
     - A request that reaches the device before the command's result event
       completes or is refused with ``STATUS_ACCESS_ERR``, and the order
       between the two is free. Later requests are refused.
   * - A decoder range write and traffic of the same host
     - Requests that reach the device before the range commit may use the
       old or the new range, and that order is free. Requests that reach it
       after the commit's APB transfer has completed use the new range.
   * - A decoder range write while the host owns a shared-coherent block
     - Refused and logged (``EVT_RANGE_REFUSED``).
   * - SET_INTERLEAVE while a block of its group is not FREE
     - Refused (``CMD_ERR_GROUP_BUSY``).
   * - A tag reused in the cycle after its response
     - Accepted as a new request.
   * - A port reset with requests outstanding
     - The requests complete inside the device and their responses are
       dropped. No entry, slot or filter entry is left behind.
   * - A back-invalidate for a host whose port is in reset
     - Answered on the host's behalf.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - HPA outside every enabled decoder range of the host
     - NDR ``STATUS_DECODE_ERR``
   * - Block FREE, REVOKING, SANITIZING, or not owned by the host
     - NDR ``STATUS_ACCESS_ERR``
   * - WrNC to a shared-coherent block
     - NDR ``STATUS_ACCESS_ERR``
   * - Unknown opcode on REQ or RWD
     - NDR ``STATUS_OPCODE_ERR``
   * - Tag already outstanding for the host
     - Message dropped, ``EVT_DUP_TAG`` logged, ``ERR_PROTOCOL`` record,
       interrupt
   * - Message without a credit (overrun)
     - Ready held low until there is room, ``EVT_CREDIT_OVERRUN`` logged
       once, ``ERR_PROTOCOL`` record
   * - BIRSP with a tag that names no waiting back-invalidate
     - Message dropped and its credit returned, ``EVT_BAD_BIRSP`` logged,
       ``ERR_PROTOCOL`` record
   * - SLVERR or DECERR on either R beat
     - DRS with poison on both beats, one ``ERR_POISON_READ`` record
   * - Poisoned RWD
     - Written with ``aw.user[0]`` set, NDR ``STATUS_OK``
   * - BRESP other than OKAY
     - NDR ``STATUS_WRITE_ERR``, one ``ERR_WRITE`` record
   * - Scrub read with an error response
     - One ``ERR_SCRUB`` record with the channel and channel address
   * - Error record queue full
     - The record is dropped and the overflow counter is incremented
   * - Event log full
     - The event is dropped and the event overflow counter is incremented

Every duplicate tag, overrun and BIRSP with a bad tag is also counted in the
port's protocol error counters (Register reference, Protocol error counters),
also when its event or record is lost.

Registers
---------

The register map, with offsets, fields, access types and reset values, is
given in the Register reference, and the C header ``include/slv_regs.h``
matches it.
