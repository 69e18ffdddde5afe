Register reference
==================

The fabric manager programs Silverton-PMC through an APB completer with 16-bit byte
addresses and 32-bit data. Every register is one aligned 32-bit word. Transfers complete
with zero wait states, so ``pready`` is always high. A transfer to an address that holds no
register, or to an address that is not word aligned, completes with ``pslverr`` set. Such
a write changes nothing and such a read returns zero. Writes to read-only registers are
ignored without an error, and bits not named in a table read as zero. Per-host registers
exist only for the hosts of the build (PARAM_PORTS [7:0]), so a transfer to a register of
any other host completes with ``pslverr`` set. The C header ``include/slv_regs.h`` gives
the same offsets and fields.

In the access column, RO is read-only, RW is read-write, WO is write-only (reads return
zero), W1C is write-one-to-clear and RP is read-to-pop.

Identification and status
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x534C5601
     - Device identifier
   * - 0x004
     - PARAM_PORTS
     - RO
     - build
     - [7:0] host ports, [15:8] memory ports, [23:16] request pipelines, [31:24] decoder ranges
       per host
   * - 0x008
     - PARAM_POOLS
     - RO
     - build
     - [15:0] tracker entries, [31:16] data buffer slots
   * - 0x00C
     - PARAM_BLOCKS
     - RO
     - build
     - [15:0] block table entries, [23:16] block shift (28 means 256 MB blocks)
   * - 0x010
     - STATUS
     - RO
     - 0x0
     - [0] INIT_DONE, the block table and the snoop filter are cleared and the ports accept
       traffic. [1] DCM_BUSY, the capacity manager is clearing the table or running a command

The full-size build reads 0x04020408 from PARAM_PORTS, 0x01000100 from PARAM_POOLS and
0x001C0800 from PARAM_BLOCKS.

Interrupt
---------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0x0
     - [0] EVENT, the event log is not empty. [1] ERROR, the error record queue is not empty.
       [2] CMD_DONE, the capacity manager finished a command. [3] RANGE_REFUSED, a range
       commit was refused. [4] QOS_REFUSED, a QOS_MIN write was refused
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0x0
     - [4:0] one enable per IRQ_STATUS bit

A status bit is set in every cycle in which its condition holds, so EVENT and ERROR set
again at once while their queue still holds an entry. Writing one clears a bit unless it
is set again in the same cycle. The ``irq`` output is the OR of the enabled status bits,
taken from a flop, so it follows IRQ_STATUS and IRQ_ENABLE one cycle later.

Commands, events and error records
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040
     - CMD
     - WO
     - n/a
     - A write pushes one command, see below
   * - 0x044
     - CMD_COUNT
     - RO
     - 0x0
     - [2:0] commands queued and not yet taken by the manager
   * - 0x048
     - EVENT
     - RP
     - 0x0
     - [31] VALID, [30:27] code, [26:24] host, [23:0] info. A read that returns VALID pops
       the event. The word reads as zero when the log is empty
   * - 0x04C
     - EVENT_COUNT
     - RO
     - 0x0
     - [4:0] events in the log
   * - 0x050
     - EVENT_OVERFLOW
     - RO
     - 0x0
     - [15:0] events lost because the log was full, saturating
   * - 0x054
     - ERROR_LO
     - RO
     - 0x0
     - [31:0] memory line [31:0] of the oldest error record. Reading it does not pop
   * - 0x058
     - ERROR_HI
     - RP
     - 0x0
     - [31] VALID, [30:28] code, [26:24] host, [22:16] tag, [13:12] memory port, [1:0]
       memory line [33:32]. A read that returns VALID pops the record
   * - 0x05C
     - ERROR_COUNT
     - RO
     - 0x0
     - [4:0] records in the error queue
   * - 0x060
     - ERROR_OVERFLOW
     - RO
     - 0x0
     - [15:0] records lost because the queue was full, saturating

Commands
~~~~~~~~

A write to CMD pushes one command into a queue of 4. The capacity manager runs one command
at a time and logs exactly one EVT_CMD_RESULT event when it ends. When the queue is full,
the write is refused and an EVT_CMD_RESULT event with result 15 is logged in its place.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - [10:0]
     - Block number
   * - [14:12]
     - Opcode: 0 ADD, 1 RELEASE, 2 MOVE, 3 SET_INTERLEAVE
   * - [15]
     - Shared-coherent (ADD and MOVE)
   * - [23:16]
     - Owner mask, one bit per host (ADD and MOVE). Bits of hosts that the build does not have
       are ignored
   * - [25:24]
     - Ways (SET_INTERLEAVE): 0 one way, 1 two ways, 2 four ways
   * - [30:28]
     - Granule (SET_INTERLEAVE): 256 B shifted left by the code, 0 to 4

ADD assigns a free block to the owner mask. If the block is marked unsanitized (Interface
specification, Fabric manager commands), its lines are written with zeros first. The block takes the interleave of its group.
RELEASE revokes an assigned block, waits until no request that saw the old ownership
remains in the pipelines, flushes the block from the snoop filter if it is shared-coherent,
writes every line with zeros and frees it. MOVE does the same as RELEASE and then assigns
the block to the new owner mask and mode. SET_INTERLEAVE sets the ways and granule of the
interleave group that contains the block, which is the aligned set of blocks whose count
equals the number of memory ports. It is refused unless every block of the group is free.

The result is in bits [14:11] of the event info and the block number in bits [10:0].

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Result
     - Name
     - Meaning
   * - 0
     - DONE
     - The command completed
   * - 1
     - NOT_FREE
     - ADD to a block that is not free
   * - 2
     - NOT_ASSIGNED
     - RELEASE or MOVE of a block that is not assigned
   * - 3
     - GROUP_BUSY
     - SET_INTERLEAVE while a block of the group is not free
   * - 4
     - BAD_WAYS
     - Ways code 3, or more ways than memory ports
   * - 5
     - BAD_GRANULE
     - Granule code above 4
   * - 6
     - NO_OWNER
     - ADD or MOVE with no existing host in the owner mask
   * - 7
     - BAD_OPCODE
     - Opcode above 3
   * - 8
     - BAD_BLOCK
     - Block number beyond the block table
   * - 15
     - QUEUE_FULL
     - The command queue was full, the command was not queued

The checks are made in the order of the table below, and the first failing check gives the
result.

#. Opcode (BAD_OPCODE), then block number (BAD_BLOCK).
#. Owner mask of ADD and MOVE (NO_OWNER).
#. Ways, then granule of SET_INTERLEAVE (BAD_WAYS, BAD_GRANULE).
#. Block state (NOT_FREE, NOT_ASSIGNED) or group state (GROUP_BUSY).

Events
~~~~~~

The event log holds 16 events. Several sources can log in one cycle. Events of one cycle
enter the log in the order capacity manager, host ports 0 upward, then the register block
itself, and those that find the log full are counted in EVENT_OVERFLOW.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Info
   * - 0
     - CMD_RESULT
     - [14:11] result, [10:0] block
   * - 1
     - DUP_TAG
     - Set by the host port
   * - 2
     - CREDIT_OVERRUN
     - Set by the host port
   * - 3
     - RANGE_REFUSED
     - [9:8] range, [3:0] reason (see decoder ranges). The host field names the host
   * - 4
     - PORT_RESET
     - Set by the host port
   * - 5
     - BAD_BIRSP
     - Set by the host port
   * - 6
     - QOS_REFUSED
     - [17] slot pool exceeded, [16] entry pool exceeded, [15:0] the refused QOS_MIN value.
       The host field names the host

Error records
~~~~~~~~~~~~~

The error record queue holds 16 records and is filled by the RAS unit. Each detection
event pushes one record. Records of one cycle enter in the order host ports, tracker
pipelines, data buffer, patrol scrub, sanitize writes by memory port, and those that find
the queue full are counted in ERROR_OVERFLOW.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Fields set
   * - 0
     - POISON_READ
     - host, tag
   * - 1
     - SCRUB
     - memory port and memory line of the failing scrub read
   * - 2
     - WRITE
     - host and tag for a host write. For a failed sanitize write, the memory port and the
       first line of the sanitized block on that port
   * - 3
     - PROTOCOL
     - host, tag

A field that the table does not list for a code has no meaning.

Read ERROR_LO first and then ERROR_HI, because the read of ERROR_HI pops the record.

Port resets
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080
     - PORT_RESET
     - RW
     - 0x0
     - One reset request bit per host port. The port stays in reset while its bit is set
   * - 0x084
     - PORT_RESET_ACTIVE
     - RO
     - 0x0
     - One bit per host port, set while the port is in reset

Patrol scrub
------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0A0
     - SCRUB_CTRL
     - RW
     - 0x0
     - [0] ENABLE
   * - 0x0A4
     - SCRUB_INTERVAL
     - RW
     - 0x0
     - [15:0] cycles between scrub steps, 0 stops the scrub
   * - 0x0A8
     - SCRUB_START_LO
     - RW
     - 0x0
     - [31:0] first device line [31:0]
   * - 0x0AC
     - SCRUB_START_HI
     - RW
     - 0x0
     - [0] first device line [32]
   * - 0x0B0
     - SCRUB_END_LO
     - RW
     - 0x0
     - [31:0] last device line [31:0]
   * - 0x0B4
     - SCRUB_END_HI
     - RW
     - 0x0
     - [0] last device line [32]
   * - 0x0B8
     - SCRUB_POSITION_LO
     - RO
     - 0x0
     - [31:0] device line the scrub is at [31:0]
   * - 0x0BC
     - SCRUB_POSITION_HI
     - RO
     - 0x0
     - [0] device line the scrub is at [32]

A device line is the device physical address divided by 64. While ENABLE is set and the
interval is not zero, the scrub walks from the first line to the last line inclusive and
then starts again at the first. It takes one step per interval. A step is either a read of
one line or a block table lookup for the next block. Blocks that are not assigned are
skipped after their lookup. A read is sent to the memory port and line given by the block's
interleave, and one read is outstanding at a time, so a step takes at least one memory
round trip. A read that completes with an error logs one SCRUB record. Clearing ENABLE
returns the position to the first line. A read or lookup that is in flight at that moment
still completes, and the next step is taken at the first line even when ENABLE is set
again before it completes. Change the start and end with ENABLE clear, because the two
words of a line are written separately. A last line below the first line stops the walk.

Load class
----------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0C0
     - LOAD_THRESHOLD0
     - RW
     - 32
     - [8:0] occupancy at which the load class becomes 1
   * - 0x0C4
     - LOAD_THRESHOLD1
     - RW
     - 64
     - [8:0] occupancy at which the load class becomes 2
   * - 0x0C8
     - LOAD_THRESHOLD2
     - RW
     - 96
     - [8:0] occupancy at which the load class becomes 3

The reset values are a quarter, a half and three quarters of one pipeline's tracker half,
shown here for the full-size build of 128 entries per pipeline. Program the thresholds so
that none is below the one before it, or the load class is not specified.

Per-host QoS
------------

Each host h has four registers at 0x200 + 0x10 x h.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x0
     - QOS_WEIGHT
     - RW
     - 1
     - [7:0] grants per arbitration round, 0 is treated as 1
   * - +0x4
     - QOS_RATE
     - RW
     - 0
     - [15:0] tokens per cycle in 8.8 fixed point, 0 means unregulated
   * - +0x8
     - QOS_BURST
     - RW
     - 16
     - [15:0] token bucket cap in whole tokens, 0 is treated as 1
   * - +0xC
     - QOS_MIN
     - RW
     - 0
     - [7:0] minimum tracker entries, [15:8] minimum data buffer slots, per pipeline

The minimums of all hosts must leave at least one entry and one slot of a pipeline's pools
unreserved after the reserves. The sum of the minimum entries may be at most
``TRK_ENTRIES / NUM_PIPES - EVICT_RESERVE - RWD_RESERVE - 1``, and the sum of the minimum
slots at most ``DBUF_SLOTS / NUM_PIPES - RWD_RESERVE - 1`` (117 entries and 119 slots at full
size, 25 and 27 in the reduced build). Part of each shared pool is then always left to
requests beyond the minimums, so reservations that are not in use cannot hold back a host that
has no minimum or has reached it. A QOS_MIN write that would take either sum past its limit is
refused. It completes without an error but leaves both fields of the register unchanged, logs
an EVT_QOS_REFUSED event and sets IRQ_STATUS.QOS_REFUSED. To move minimums between hosts,
lower one host's minimums before you raise another's.

Protocol error counters
-----------------------

Each host port counts its protocol errors by kind. Each host h has two registers at
0x300 + 0x8 x h.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x0
     - PORT_ERR_COUNT0
     - W1C
     - 0x0
     - [7:0] REQ duplicate tags, [15:8] RWD duplicate tags, [23:16] REQ credit overruns,
       [31:24] RWD credit overruns
   * - +0x4
     - PORT_ERR_COUNT1
     - W1C
     - 0x0
     - [7:0] BIRSP credit overruns, [15:8] BIRSP with an unknown or idle tag

Every counter is 8 bits wide, counts each error of its kind once and stops at 255. The
counters also count an error whose event was not logged. Writing a non-zero value to a
counter's byte clears that counter, and the other bytes of the write may be zero to leave
their counters as they are. An error in the cycle of the clear is counted after it, so the
counter then reads 1. A port reset does not clear the counters.

Decoder ranges
--------------

Each host has 4 decoder ranges. The registers of range r of host h are at
0x400 + 0x80 x h + 0x20 x r and are read-only. Base and limit are HPA block numbers (the
host address shifted right by the block shift) and are inclusive. The DPA base is a block
table index.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - HPA_BASE_LO
     - RO
     - 0x0
     - [31:0] first HPA block [31:0]
   * - +0x04
     - HPA_BASE_HI
     - RO
     - 0x0
     - [3:0] first HPA block [35:32]
   * - +0x08
     - HPA_LIMIT_LO
     - RO
     - 0x0
     - [31:0] last HPA block [31:0]
   * - +0x0C
     - HPA_LIMIT_HI
     - RO
     - 0x0
     - [3:0] last HPA block [35:32]
   * - +0x10
     - DPA_BASE
     - RO
     - 0x0
     - [10:0] block table index of the first block
   * - +0x14
     - ENABLE
     - RO
     - 0x0
     - [0] range enabled

You change a range by writing the staging registers and then the commit register, so that
the checks see the whole new range at once.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - RANGE_HPA_BASE_LO
     - RW
     - 0x0
     - [31:0] staged first HPA block [31:0]
   * - 0x104
     - RANGE_HPA_BASE_HI
     - RW
     - 0x0
     - [3:0] staged first HPA block [35:32]
   * - 0x108
     - RANGE_HPA_LIMIT_LO
     - RW
     - 0x0
     - [31:0] staged last HPA block [31:0]
   * - 0x10C
     - RANGE_HPA_LIMIT_HI
     - RW
     - 0x0
     - [3:0] staged last HPA block [35:32]
   * - 0x110
     - RANGE_DPA_BASE
     - RW
     - 0x0
     - [10:0] staged DPA base
   * - 0x114
     - RANGE_ENABLE
     - RW
     - 0x0
     - [0] staged enable
   * - 0x118
     - RANGE_SELECT
     - RW
     - 0x0
     - [1:0] range, [10:8] host
   * - 0x11C
     - RANGE_COMMIT
     - RW
     - 0x0
     - Write [0] = 1 to commit the staged range to the selected host and range. Reads return
       the result of the last commit in [3:0]

A commit either copies every staged field into the selected range or leaves the range
unchanged. The result of the last commit can be read back from RANGE_COMMIT before the
next transfer, and a refused commit also logs an EVT_RANGE_REFUSED event and sets
IRQ_STATUS.RANGE_REFUSED. The checks are made in the order of the table, and the first
failing check gives the result.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Result
     - Name
     - Refused when
   * - 0
     - ACCEPTED
     - The range was written
   * - 4
     - BAD_HOST
     - The selected host does not exist in this build
   * - 3
     - HOST_COHERENT
     - The host owns at least one shared-coherent block. Any commit for that host is refused,
       disabling included, because back-invalidates to the host are addressed through its
       ranges
   * - 5
     - BAD_BOUNDS
     - The staged range is enabled and its HPA limit is below its HPA base, or its last DPA
       block (DPA base + limit - base) is beyond the block table
   * - 1
     - HPA_OVERLAP
     - The staged range is enabled and its HPA blocks overlap another enabled range of the
       same host
   * - 2
     - DPA_OVERLAP
     - The staged range is enabled and its DPA blocks overlap another enabled range of the
       same host

