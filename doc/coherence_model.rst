Coherence models
================

The back-invalidate protocol and the snoop filter pipeline of ``slv_sf`` are
model-checked with rumur before their RTL is written. Two Murphi models live in
``model/``:

* ``slv_bi_protocol.m`` checks the messages between three hosts and the
  device for two lines of shared-coherent memory.
* ``slv_sf_pipeline.m`` checks one request pipeline's coherence path cycle by
  cycle, with the tracker counts, the filter read, decide and write stages, the
  back-invalidate table and the reserves.

``make model`` turns each model into C with rumur, compiles it with
``gcc -O2 -mcx16`` and runs it with a 300-second limit. It runs outside CI. A
missing rumur, an error, a cover point that is never reached or a time-out fails
the target. Build output goes to ``build/model``.

Results
-------

Both models were run single-threaded (rumur ``--threads 1``) with the commands
of ``make model``.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Run time
     - Result
   * - ``slv_bi_protocol``
     - 3 hosts, 2 lines, a filter of one way
     - 945,480
     - 138 s
     - no error, every cover point reached
   * - ``slv_sf_pipeline``
     - 2 hosts, 2 lines, a filter of one way, 4 tracker entries, 1 table entry
     - 214,574
     - 90 s
     - no error, every cover point reached

Each model checks these properties:

* Ownership. A line has one owner (``EXCLUSIVE`` or ``MODIFIED``) and no other
  holder, or only sharers.
* Data. Data is tracked per copy as current (equal to the last written value)
  or stale. Every memory read must return the current value, every RdS and RdE
  response must be current when the host receives it, and every cached copy
  must be current.
* Filter inclusion. Every host that holds a line is named in the filter or is
  still to answer a back-invalidate for it in the table.
* Order. A host never receives a BIInv ahead of the response to a read that the
  filter already records (protocol model). A lookup never takes effect while an
  older read of its line is still allocated (pipeline model).
* Deadlock. rumur's deadlock check is on, and a liveness property requires that
  a state with no transaction outstanding stays reachable from every state.
* Unexpected messages. A DRS, NDR or BIAck that its receiver does not expect,
  a second BIInv for one line, and a refused WrBack from a host that obeys the
  host rules are errors.

Protocol model
--------------

The model contains the host rules of the interface, the host's cache states
(``INVALID``, ``SHARED``, ``EXCLUSIVE``, ``MODIFIED``) and the device's tracker,
filter, back-invalidate table and memory.

Hosts send RdNC from ``INVALID``, RdS from ``INVALID``, RdE from ``INVALID`` or
``SHARED``, WrBack from ``EXCLUSIVE`` or ``MODIFIED``, and WrNC, which the
decoder refuses with an access error. A host may drop an ``EXCLUSIVE`` line
silently and store to it, which makes it ``MODIFIED``. A host that receives
BIInv for a ``MODIFIED`` line sends its WrBack and answers only after the NDR.

The three device-to-host channels of a host and line are one queue, so a
message is received in the order in which the device handed it over. Each
queue holds at most a response and a BIInv. The tracker keeps a chain per line
in allocation order, and a read looks up the filter when nothing older is left
on its chain. A WrBack joins no chain and waits for nothing. A read issues its
memory read after its table entry has emptied and no WrBack of its line is
allocated.

The filter has one way for two lines, so every miss by RdS or RdE in a full
filter starts an eviction. The eviction waits only for the entries of its victim
that had passed the filter when it started.

Pipeline model
--------------

The model is driven by a clock rule. Each clock may grant one message from a
host port, complete one memory access and start one filter read, and the model
explores every such choice. Host actions fall between clocks. The filter has one
set of one way. The line hash is chosen at reset: both lines on one hash (a
collision between a requester and its victim) or on two.

.. list-table::
   :header-rows: 1

   * - Resource
     - Model size
   * - Tracker entries
     - 4 (2 shared, 1 RWD reserve, 1 eviction reserve)
   * - Back-invalidate table
     - 1 entry
   * - Filter
     - 1 set of 1 way
   * - Hosts and lines
     - 2 and 2

Each entry holds a count of older blockers and a woken bit. At allocation it
counts the active, unwoken entries of its hash, after the broadcasts of the same
clock. A WrBack counts nothing and raises the count of every entry of its hash
that has not issued to memory. Every broadcast of a hash lowers each non-zero
count of that hash. A read reserves its table entry before it joins the filter
queue. A WrBack wins the filter port. A set is read in one clock, decided in the
next and written in the clock after that. A read that meets a pending write
takes the pending set. Because a write and a read share the port, a new read
starts only in a clock without a write.

Rules you must implement
------------------------

The models rely on these rules. Each one is a rule of the specification.

#. A request never back-invalidates its own requester. A filter record that
   names the requester is a clean copy that the host dropped silently, and the
   request treats it as absent (an RdS by a recorded owner clears the owned
   flag).
#. RdNC leaves the filter unchanged, so after an RdNC the filter may still name
   an owner that has been invalidated. The next request sends that host a BIInv,
   which it answers from ``INVALID``.
#. A WrBack is checked against the filter first. If the filter names the sender
   as owner, the owner is removed. If only the table names it, the filter is
   left alone.
#. A table entry is released when its last BIAck arrives. Its earlier-owner
   field is not needed after that, because the earlier owner answers only after
   its WrBack has been checked.
#. A request that misses hands its reserved table entry to the eviction it
   starts, because a missing line has no holders of its own.
#. The eviction writes the requester's record (requester as owner for RdE, as a
   sharer for RdS) into the freed way, and the requester then goes straight to
   its memory read. The requester never retries its lookup.
#. A request that abandons its lookup (marked way, or no eviction entry)
   releases its table reservation and retries when the eviction has retired.
#. An eviction, like a WrBack, raises the count of every entry of its victim's
   hash that has not passed the filter stage, except its requester and any
   WrBack. Those entries retry after the eviction's broadcast.
#. A marked way is occupied even when its sharer mask is zero. Only its own
   eviction refills it, and that eviction sends no back-invalidates when no
   holders remain.

The eighth rule settles the first case from the second review: an older RdNC of
the victim that has not reached the filter cannot look the line up between the
eviction's overwrite of the way and the owner's WrBack. It was chosen over the
suggested lookup compare with the evictions in the table because the pipeline
model showed a second fault that the compare does not fix. An eviction's
broadcast lowers the count of an older entry of its hash that never counted the
eviction, so that entry runs ahead of its real blocker. Raising the older
entries' counts makes every broadcast match a count. In the protocol model,
which has no counts, the same rule appears as a lookup that waits while an
eviction of its line is in the table (constant ``LOOKUP_MATCHES_EVICTION``).
A WrBack is excluded because the eviction may be waiting on it, and the pipeline
model deadlocks when it is held.

The ninth rule settles the second case. It is needed in the protocol model. In
the pipeline model the eighth rule already keeps the older request away from
the emptied way, and the model passes with the ninth rule removed. The rule is
kept because it costs one gate and closes the case on its own.

Counterexamples
---------------

Every rule that a model depends on has a constant. Setting it false removes the
rule, and the model then fails as listed. The shipped models set every constant
true. Each row has a directed top-level test, named in Design review.

.. list-table::
   :header-rows: 1
   :widths: 14 18 38 30

   * - Model
     - Constant
     - Stimulus
     - Result without the rule, and expected outcome with it
   * - protocol
     - ``HOST_WAITS_FOR_WRBACK``
     - Host A takes line X with RdE and sends WrBack X, then sends RdS X before
       the NDR. The RdS looks up first.
     - The RdS clears the owned flag, so the WrBack is refused with an access
       error and the dirty data is lost. With the host rule, the host model
       never sends the RdS, and a test must show the port does not check it.
   * - protocol
     - ``TABLE_WRBACK_KEEPS_FILTER``
     - A owns X. B's RdE X makes B owner and sends BIInv to A. A's WrBack X
       crosses the BIInv.
     - The WrBack removes B from the filter while B holds X (filter inclusion
       fails). Expected: the WrBack completes with NDR, the filter still names B
       as owner, and A then answers BIAck.
   * - protocol
     - ``LOOKUP_MATCHES_EVICTION``
     - A holds V modified. B's RdNC V is allocated. C's RdS L misses and evicts
       V, moving A into the table and writing L into the way. B looks up V
       before A's WrBack arrives.
     - B's memory read returns stale data. Expected: B waits for the eviction
       to retire and returns A's written data.
   * - protocol
     - ``MARKED_WAY_OCCUPIED``
     - A owns V. C's RdS L misses and marks V for eviction. A's WrBack V
       empties the marked way, and D's RdS V, older than the eviction, takes
       the way.
     - The eviction invalidates D before D's response is handed over, so D
       ends with an untracked copy. Expected: D waits for the eviction and
       then misses.
   * - pipeline
     - ``EVICTION_WAITS_FOR_PASSED_ONLY``
     - A's RdS of one line misses and evicts the other line, while an older
       RdE of the victim has not reached the filter.
     - Deadlock. The eviction waits for the older RdE, and the RdE finds the
       victim marked and waits for the eviction. Expected: both complete.
   * - pipeline
     - ``TABLE_RESERVED_BEFORE_FILTER``
     - The table is full with a back-invalidate whose owner must write back,
       and a read reaches the filter stage.
     - Deadlock. The read waits inside the filter stage for a table entry, and
       the WrBack that the table entry waits on queues behind it at the filter
       port. Expected: the read waits in its tracker entry and the WrBack
       passes.
   * - pipeline
     - ``EVICTION_HOLDS_OLDER_ENTRIES``
     - Both lines on one hash. A's RdS L0 misses while B's RdNC L0, granted
       behind it, waits for A. The eviction retires while A's read is still
       in memory.
     - The eviction's broadcast lowers B's count, and B looks up L0 ahead of
       the older read (per-line order fails). Expected: B looks up only after
       A's read has completed.
   * - pipeline
     - ``MARKED_WAY_OCCUPIED``
     - As for the protocol model.
     - No failure, because the eighth rule already holds the older request.

What the models leave out
-------------------------

The protocol model was cut down to finish within the specification's five
minutes. It leaves out:

* silent drops of ``SHARED`` lines (a dropped ``EXCLUSIVE`` line still leaves a
  stale filter record),
* more than one transaction per host at a time, apart from the WrBack that a
  BIInv forces,
* the time a WrNC spends in flight, since it is refused at the decoder and
  touches no coherence state,
* the time a request or a WrBack spends in REQ or RWD before allocation. A
  message waiting there behaves as one waiting in its tracker entry, because
  the host rules keep a read from meeting a WrBack that is not yet allocated,
* the order between messages of different lines on one channel.

The pipeline model leaves out:

* a third line, so a lookup never finds the eviction reserve empty with the way
  unmarked, and the abandoned lookup for want of an eviction entry is never
  reached,
* private requests and the class split,
* host minimum reservations, the second pipeline and the pipeline hash,
* memory latency beyond one clock, and the decode stages,
* the port-reset and block-flush walkers,
* the data buffer and host credits.

Neither model covers port reset, poison or the dynamic-capacity manager.
