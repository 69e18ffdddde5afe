Coherence models
================

The back-invalidate protocol and the snoop filter pipeline of ``slv_sf`` are
model-checked with rumur before their RTL is written. Two Murphi models live in
``model/``:

* ``slv_bi_protocol.m`` checks the messages between three hosts and the
  device for two lines of shared-coherent memory.
* ``slv_sf_pipeline.m`` checks one request pipeline's coherence path cycle by
  cycle, with the tracker's successor pointers and eviction records, the filter
  read, decide and write stages, the back-invalidate table and the reserves.

``make model`` turns each model into C with rumur, compiles it with
``gcc -O2 -mcx16`` and runs it with a 300-second limit, one model after the
other with ``MODEL_THREADS`` threads (default 2). ``make ci`` runs it beside
the tests. A missing rumur, an error, a cover point that is never reached or a
time-out fails the target. Build output goes to ``build/model``.

Results
-------

Both models were run with two threads (rumur ``--threads 2``) by
``make model``. The run times include translation and compilation and are
from one run on the 8-core build machine while other builds ran beside it
(load average about 16). The 300-second limit applies to the checker alone,
which took 125 s and 156 s of these times.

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
     - 143 s
     - no error, every cover point reached
   * - ``slv_sf_pipeline``
     - 2 hosts, 2 lines, a filter of one way, 4 tracker entries, 1 table entry
     - 214,756
     - 192 s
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
  older read of its line is still allocated, and a read never issues while a
  WrBack of its key has not completed (pipeline model).
* Successor chain (pipeline model). An entry has at most one request
  pointing at it, and that request is older and of the same key. No live
  request of the key lies between a request and its successor. A request's
  link is set exactly while a request that has not woken points at it, and it
  is set whenever an older request of its key has not woken. An entry's WrBack
  count equals the number of unwoken WrBacks that point at it. An entry is
  held or watched only while an eviction is live. A wake that reaches a free
  entry, an entry with no link or a count of zero is an error, and so is a
  link stage that finds two tails, or a WrBack that would hold two entries.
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

Requests of one key are ordered as in the RTL (Design, Same-line ordering).
Each entry holds a link bit, a WrBack count, a successor pointer and a woken
bit, and the held and watched bits of the eviction record. When a request is
allocated it compares its key with every live entry that has not woken, after
the completions of the same clock. It sets its link bit when a request of the
key matches or an eviction of the key is live. In the link step the tail of the
key, the unwoken request with no successor, is pointed at the new request. The
link bit stays set only if a tail was found, and the count is set to the number
of open WrBacks of the key, which then point at the request as well. A WrBack
is never linked. It points at the successor of the issued request of its key,
or else at the unissued request whose link is clear, and raises that entry's
count. When it finds neither, it stays open. A completion wakes only its
successor: a read clears the successor's link and a WrBack lowers its count.

An eviction takes its requester's table entry. It watches the live entries of
the victim's key that have passed the filter and the WrBacks of the key, and it
holds every other entry of the key except its requester. A request of the key
allocated while the eviction is live is held, and a WrBack of the key allocated
before the eviction looks up is watched. The eviction looks up once no watched
entry is left, and its held entries go on when it retires. A held entry whose
lookup was already loaded still looks up, but it does not issue to memory
until the eviction retires. The requester counts as passed from the
eviction's filter decision.

A read issues in the clock in which its link, count and hold are clear, and it
takes the line's value at issue. The memory choice of a clock completes one
issued read or one WrBack that has passed the filter, so an access may stay in
memory for any number of clocks.

The RTL spends one cycle on the link stage and another before a wake reaches
its successor. The model runs the link step at the end of the allocating clock,
ahead of issue, and delivers each wake in the clock of its completion. Because
completions come before allocation in a clock, a request never links to an
entry that woke in its own clock, and an entry that wakes later finds its
pointer already set. These are the two outcomes that the RTL's extra cycles
give. This equivalence was argued from the RTL and is not checked by the
model.

A read reserves its table entry before it joins the filter queue. A WrBack or
an eviction wins the filter port. A set is read in one clock, decided in the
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
#. An eviction holds every entry of its victim's hash that has not passed the
   filter stage, except its requester and any WrBack, and every later request
   of that hash other than a WrBack. A held entry issues to memory only after
   the eviction has retired.
#. A marked way is occupied even when its sharer mask is zero. Only its own
   eviction refills it, and that eviction sends no back-invalidates when no
   holders remain.

The eighth rule settles the first case from the second review: an older RdNC of
the victim that has not reached the filter cannot read memory between the
eviction's overwrite of the way and the owner's WrBack. It was chosen over the
suggested lookup compare with the evictions in the table. With the earlier
blocker counts, the pipeline model also showed an eviction's broadcast lowering
the count of an older entry that had never counted the eviction, and the hold
closed that case as well. A wake now reaches only the entry that points at it,
so that fault cannot occur. In the protocol model the rule appears as a lookup
that waits while an eviction of its line is in the table (constant
``LOOKUP_MATCHES_EVICTION``). The pipeline model does not exercise the rule.
With its single table entry, a read that has not passed the filter cannot
reserve the table entry until the eviction has retired, so the hold never
decides when a read goes on, and the model finds no error with the rule
removed. A WrBack is excluded because the eviction may be waiting on it, and
holding it would leave both waiting.

The ninth rule settles the second case. It is needed in the protocol model. In
the pipeline model the single table entry keeps the older request away from
the emptied way, and the model passes with the ninth rule removed. The rule is
kept because it costs one gate and closes the case on its own.

Counterexamples
---------------

Every rule that a model depends on has a constant. Setting it false removes the
rule, and the model then behaves as listed. The shipped models set every
constant true. Each row has a directed top-level test, named in Design review.
The pipeline rows give the traces of the current model, and the directed tests
have not been compared with these traces.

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
     - Lines on two hashes. B holds L1 shared. A's RdS L0 misses and evicts
       L1 while B's RdE L1, granted in the clock of A's filter read, has not
       yet passed the filter.
     - Deadlock. The eviction waits for the RdE, which the eviction holds.
       Expected: the eviction holds the RdE without waiting for it, and all
       three complete.
   * - pipeline
     - ``TABLE_RESERVED_BEFORE_FILTER``
     - Lines on two hashes. B holds L1 shared. A's RdS L0 misses and evicts
       L1, and the eviction takes A's table entry. B's RdE L1 reaches the
       filter stage.
     - Deadlock. The RdE waits inside the filter stage for a table entry, and
       the eviction that holds the entry queues behind it at the filter port.
       Expected: the RdE waits in its tracker entry and the eviction passes.
   * - pipeline
     - ``EVICTION_HOLDS_OLDER_ENTRIES``
     - As for ``LOOKUP_MATCHES_EVICTION`` in the protocol model.
     - No failure, in 246,058 states against 214,756 with the rule. The older
       RdNC cannot reserve the single table entry before the eviction retires,
       so the hold never decides when it goes on, and the extra states differ
       from those of the checked model only in their held bits.
   * - pipeline
     - ``MARKED_WAY_OCCUPIED``
     - As for the protocol model.
     - No failure, with the same number of states as with the rule, because
       the older RdS cannot reserve the table entry while the eviction is
       live.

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
* a second table entry. A read that has not passed the filter therefore never
  holds a table entry while an eviction is live, so a held entry whose lookup
  is already loaded is never reached and the eighth rule is not exercised,
* a second eviction entry, so two live evictions are not explored,
* the link stage and the wake delay as cycles of their own (see Pipeline
  model), and the decode stages,
* the port-reset and block-flush walkers,
* the data buffer and host credits.

Neither model covers port reset, poison or the dynamic-capacity manager.
