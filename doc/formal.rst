Formal proofs
=============

Six SymbiYosys jobs prove the ordering and ownership rules of the host port,
the grant stage, the tracker, the data buffer, the snoop filter and the block
owner sets at a small size. Each unit is proved alone inside a harness
(``formal/slv_<unit>_formal.sv``) that drives its inputs freely under the
assumptions listed below, keeps shadow state built from the unit's ports, and
states each property as an immediate assertion of one expression. Yosys reads
the sources with ``read_slang``, which accepts no implication or sequence
operator, so every property is also written as concurrent SVA in a bound
checker that Verilator runs in simulation. The owner-set proof is the
exception. Its harness joins the units of the data path, from the grant stage
to the memory port.

The proof size follows the architecture: one request pipeline, two host
ports, 4 tracker entries, 4 buffer slots in one bank, and a reserve of 1 entry
for RWD messages and 1 for evictions. The snoop filter proof uses three host
ports, so that a request can meet two other holders of its line.

Running the proofs
------------------

``make formal`` runs every job in ``formal/`` from the repository root into
``build/formal/<job>_<task>/``. A job passes only when every task reports
PASS. To run one task by hand::

   sby -f --prefix build/formal/slv_trk_order formal/slv_trk_order.sby prove

A failing task leaves its counterexample in
``build/formal/<job>_<task>/engine_0/trace.vcd``.

Results
-------

A bounded proof (BMC) shows that no trace of at most the stated number of
cycles after reset violates the property. An unbounded proof (``abc pdr``)
holds for traces of every length. Run times are wall-clock times on one core
of the build machine, as reported by ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 24 10 16 11 12 8 8 11

   * - Property
     - Unit
     - Sizes
     - Engine
     - Kind
     - Depth
     - Result
     - Run time
   * - A response goes to the link only for an outstanding tag, at most one
       per request, and a tag is freed only by its response
     - ``slv_hport``
     - 1 pipeline, any one of the 128 tags
     - smtbmc bitwuzla
     - bounded
     - 16
     - PASS
     - 136 s
   * - A request is forwarded to the grant stage at most once per accepted
       tag
     - ``slv_hport``
     - as above
     - smtbmc bitwuzla
     - bounded
     - 16
     - PASS
     - same task
   * - Of two valid entries with the same class and line hash, the younger
       is not issued to memory before the older has woken, unless it is a
       WrBack. An eviction entry counts as an entry of its victim's hash
     - ``slv_trk``
     - ENTRIES 4, NUM_HOSTS 2, NUM_MPORTS 1, EVICT_RESERVE 1, filter
       stand-in with every outcome the filter allows
     - abc bmc3
     - bounded
     - 12
     - PASS
     - 1,009 s on the shared machine
   * - A coherent read or WrBack is issued to memory only after the filter
       let it go (its ``SF_PROCEED``, its ``sf_trk_bi_done`` after
       ``SF_WAIT_BI`` or the wake of its eviction), a refused WrBack and an
       eviction entry are never issued, and a coherent read retires only
       after the DRS take of its line
     - ``slv_trk``
     - as above
     - abc bmc3
     - bounded
     - 12
     - PASS
     - same task
   * - A lookup is presented only for a live entry that waits for no
       outcome, ``sf_trk_bi_done`` or wake, with the entry's own operation
       and, for a request, its host. An eviction looks up only once reported,
       with its
       victim line. Each ``SF_EVICT`` takes a free entry in the next cycle,
       which is reported to the filter in the cycle after, in order
     - ``slv_trk``
     - as above
     - abc bmc3
     - bounded
     - 12
     - PASS
     - same task
   * - A valid entry is not allocated again, the valid entries are exactly
       the live requests and evictions, charged entries equal valid entries
       less evictions plus reported frees, and the occupancy count equals
       the valid entries
     - ``slv_trk``
     - as above
     - abc bmc3
     - bounded
     - 12
     - PASS
     - same task
   * - A slot is offered only while free and always while one is free, is
       allocated only while free, a release frees only an allocated slot
       once, and every free is reported once to the owning host
     - ``slv_dbuf``
     - DBUF_SLOTS 4, DBUF_BANKS 1, NUM_PIPES 1, NUM_HOSTS 2, NUM_MPORTS 1
     - abc pdr
     - unbounded
     - none
     - PASS
     - 5 s
   * - A REQ grant never takes an entry or slot of the RWD reserve, and an
       RWD grant never exceeds the pool
     - ``slv_qos``
     - NUM_HOSTS 2, NUM_PIPES 1, TRK_ENTRIES 4, DBUF_SLOTS 4
     - abc pdr
     - unbounded
     - none
     - PASS
     - 12 s
   * - An RWD head of an unregulated host is granted within 16 cycles while
       the pool has room for it, with the shared pool full of reads or not
     - ``slv_qos``
     - as above, weights 0 or 1
     - abc pdr
     - unbounded
     - none
     - PASS
     - 199 s
   * - A read is granted (its ``SF_PROCEED``, its ``sf_trk_bi_done`` or the
       wake of its eviction) only while no other host may hold its line in
       conflict with it: no owner for RdNC and RdS, no holder for RdE
     - ``slv_sf``
     - NUM_HOSTS 3, SETS 4, WAYS 2, BIT_ENTRIES 2, EVICT_RESERVE 1,
       TRK_ENTRIES 4, three lines of one set
     - abc bmc3
     - bounded
     - 20
     - PASS
     - 520 s on a loaded machine
   * - While no back-invalidate of a line is waiting, a host that owns the
       line is its only holder
     - ``slv_sf``
     - as above
     - abc bmc3
     - bounded
     - 20
     - PASS
     - same task
   * - A BIInv carries a tag of the table and the host's own address, is the
       only one pending for its host and line, and never goes to a host whose
       read of that line is between its lookup and its retirement
     - ``slv_sf``
     - as above
     - abc bmc3
     - bounded
     - 20
     - PASS
     - same task
   * - Outcomes, wakes and ``sf_trk_bi_done`` come only for entries that wait
       for them, with an outcome allowed for the operation. A WrBack that
       obeys the host rules is never refused, ``SF_RETRY`` comes only while an
       eviction is live, and ``SF_EVICT`` only while the eviction reserve has
       room
     - ``slv_sf``
     - as above
     - abc bmc3
     - bounded
     - 20
     - PASS
     - same task
   * - A read line reaches a host's port only if the host is in the owner
       set of the block and tenure that its memory data came from
     - ``slv_qos``, ``slv_decode``, ``slv_dcm``, ``slv_trk``, ``slv_dbuf``,
       ``slv_mport`` together
     - NUM_HOSTS 2, NUM_PIPES 1, NUM_MPORTS 1, BT_BLOCKS 4, BLOCK_SHIFT 16,
       TRK_ENTRIES 4, DBUF_SLOTS 4 in one bank
     - abc bmc3
     - bounded
     - 31
     - PASS
     - 480 s
   * - A host write reaches memory only from an owner of the block's current
       tenure, and no host write reaches a block between the start of its
       sanitize and its command result
     - as above
     - as above
     - abc bmc3
     - bounded
     - 31
     - PASS
     - same task

Run times per task from one run of ``make formal``, which took 11 minutes
26 seconds in all. The ``slv_sf_inclusion`` times are from a later run of
that job alone, with the command and time limit that ``make formal`` uses, on
a machine shared with other jobs and about three times slower than when idle:

.. list-table::
   :header-rows: 1

   * - Job
     - Tasks
     - Run time
   * - ``slv_hport_tags``
     - prove, cover
     - prove 388 s, cover 7 s
   * - ``slv_trk_order``
     - prove, cover
     - prove 1,009 s, cover 37 s, with the filter stand-in, from one run of
       this job alone (not through ``make formal``) on the shared machine
   * - ``slv_dbuf_slots``
     - prove, cover
     - prove 5 s, cover 3 s
   * - ``slv_qos_progress``
     - reserve, progress, cover
     - reserve 12 s, progress 199 s, cover 2 s; with the round-robin
       carry-over, progress 1,753 s on the shared machine
   * - ``slv_sf_inclusion``
     - prove, cover
     - prove 520 s, cover 726 s, run side by side in 728 s
   * - ``slv_owner``
     - prove, cover
     - prove 480 s, cover 483 s

The ``slv_owner`` times are from its two tasks run side by side, each with
the command that ``make formal`` uses followed by the task name, while the
machine was shared with other jobs (a load average of about 20 on 8 cores).
Their sum, 16 minutes, is inside the limit of 30 minutes that ``make formal``
gives a job, but the job has not yet been run through ``make formal``. An
earlier run of the ``prove`` task at depth 32 had not finished after 21
minutes and was stopped, so 31 is the depth that keeps the job inside that
limit.

The tracker and host port proofs are bounded. An ``abc pdr`` run of the
tracker proof, when its filter still answered every lookup with
``SF_PROCEED``, was stopped after about 8 minutes without a result, and the
host port proof has been run as BMC only. The host port depth keeps its job
well inside 10 minutes on a shared machine. The tracker proof with the
filter stand-in uses ``abc bmc3``, whose run time grows about threefold with
every step (steps 9 to 11 ended after 136 s, 379 s and 1,031 s of the run),
so 12 is the depth that ends in about 20 minutes on the shared machine.
With ``smtbmc yices`` step 8 alone took 10 minutes. The cover statements
below show that these depths reach a full tracker, an entry issued after an
older entry of its line has woken, an eviction's lookup, a read granted by
``sf_trk_bi_done``, a refused WrBack and a tag answered and accepted again.

The snoop filter proof is bounded too, at 20 steps. The filter clears its 4
sets in the first 5 of them, so the proof covers the first 15 cycles in which
lookups can happen. That is enough for every cover point (see Reachability)
except a read completed by ``sf_trk_bi_done``, which is first reached at step
23. It needs a first read of the line to be granted and to retire before the
second read can look up, and then the BIInv, its BIAck and the table's report.
The run time of ``abc bmc3`` grows two and a half to three times with every
step from step 16 on (steps 16 to 19 ended after 24 s, 71 s, 194 s and 470 s
of the run), so a depth of 24 is out of reach. An ``abc pdr`` run of the
same properties had proved 10 of its 20 assertion outputs when it was stopped
after 22 minutes, and a second one with ``scorr`` and ``dc2`` applied first
had proved 6 after 11 minutes. ``smtbmc yices`` in BMC mode was no faster than
``abc bmc3``.

The owner-set proof is bounded at 31 steps. The block table is
cleared in the first 6 of them, and the first ADD completes at step 17 at the
earliest, so the proof covers reads and writes in the first tenure of a block,
refusals of other hosts, and a MOVE that starts while the losing host's read
line is still being handed over. A read by the gaining host has to wait for
the rest of that MOVE (the revocation, the quiet cycles of the old generation,
the sanitize and the final table write), and in the cover trace it then took
13 cycles from the pop of its request to its first data beat. The cover task
reaches it at step 73, so the gaining host's reads after a MOVE are reachable
but not proved. The run time of ``abc bmc3`` grows about threefold with every
step from step 28 on (steps 27 to 30 ended after 27 s, 60 s, 154 s and 428 s
of a run to depth 60 on the shared machine), so a depth of 50 or more is out
of reach. An ``abc pdr`` run of the same assertions timed out on every output
in each of its passes and had proved none when it was stopped after 19
minutes. Earlier runs with ``smtbmc yices`` slowed in the same way. In
simulation, ``slv_owner_chk.sv`` follows such MOVEs (see `Assertions in
simulation`_).

Reachability
------------

Each job has a cover task that shows the cases the properties are about are
reachable under the assumptions. A cover task passes only when every cover
statement is reached.

.. list-table::
   :header-rows: 1

   * - Job
     - Cover statement
     - Reached at step
   * - ``slv_hport_tags``
     - An NDR for the watched tag goes to the link
     - 7
   * - ``slv_hport_tags``
     - The last DRS beat for the watched tag goes to the link
     - 9
   * - ``slv_hport_tags``
     - The watched tag is accepted again in the cycle after its response
     - 8
   * - ``slv_trk_order``
     - A request is allocated into the last entry outside the eviction
       reserve
     - 3
   * - ``slv_trk_order``
     - A non-WrBack entry issues while an older entry of its line is still
       valid
     - 4
   * - ``slv_trk_order``
     - A free is reported while two entries are valid
     - 4
   * - ``slv_trk_order``
     - A coherent read retires
     - 5
   * - ``slv_trk_order``
     - A coherent read issues
     - 6
   * - ``slv_trk_order``
     - A coherent read issues after its ``sf_trk_bi_done``
     - 6
   * - ``slv_trk_order``
     - A WrBack issues while an older entry of its line has not woken
     - 7
   * - ``slv_trk_order``
     - An eviction entry looks up
     - 7
   * - ``slv_trk_order``
     - The NDR of a refused WrBack is taken
     - 7
   * - ``slv_dbuf_slots``
     - All four slots allocated and one released
     - 5
   * - ``slv_dbuf_slots``
     - A slot is allocated while a free is reported
     - 4
   * - ``slv_dbuf_slots``
     - A refused request's slot is released and reported for host 1
     - 4
   * - ``slv_qos_progress``
     - An RWD of a host that holds nothing is granted while reads fill the
       shared pool
     - 4
   * - ``slv_qos_progress``
     - An RWD waits 15 cycles with room in the pool (weights up to 3)
     - 18
   * - ``slv_sf_inclusion``
     - The filter has cleared its sets (``sf_init_done`` rises)
     - 5
   * - ``slv_sf_inclusion``
     - A read misses in a full set and gets ``SF_EVICT``
     - 13
   * - ``slv_sf_inclusion``
     - A read gets ``SF_WAIT_BI``
     - 15
   * - ``slv_sf_inclusion``
     - An RdS by the recorded owner proceeds
     - 16
   * - ``slv_sf_inclusion``
     - A WrBack is accepted
     - 16
   * - ``slv_sf_inclusion``
     - A read gets ``SF_RETRY``
     - 17
   * - ``slv_sf_inclusion``
     - A BIInv goes to a host that may hold the line
     - 18
   * - ``slv_sf_inclusion``
     - An eviction that must invalidate a holder executes and wakes its
       requester
     - 19
   * - ``slv_sf_inclusion``
     - A WrBack that crossed a BIInv for its line is accepted
     - 19
   * - ``slv_sf_inclusion``
     - An RdE is granted by ``sf_trk_bi_done``
     - 23
   * - ``slv_owner``
     - An ADD completes and gives its block an owner
     - 17
   * - ``slv_owner``
     - The losing host's read line is handed over while a MOVE of its block
       is running
     - 30
   * - ``slv_owner``
     - A host write reaches memory
     - 38
   * - ``slv_owner``
     - The gaining host reads data of the tenure that a MOVE gave it
     - 73
   * - ``slv_owner``
     - The gaining host reads such data after a MOVE during which the losing
       host's read line was handed over
     - 73

The ``slv_sf_inclusion`` cover task makes the hosts and the tracker eager:
host ports take each BIInv at once, hosts answer as soon as the host rules
allow, reads retire at once and the first allowed entry looks up. Those traces
are also allowed by the prove task, and the search is much shorter. Only the
last case lies beyond the 20 steps of the proof.

The ``slv_owner`` cover task fixes every input to the one schedule described
under Assumptions, whose trace the prove task also allows, so its steps are
those of that trace rather than the earliest possible ones. The task also
checks the assertions along each trace it finds, and none failed. The ADD, the
losing host's read and the host write lie within the 31 steps of the proof,
and the gaining host's read lies beyond them. In this trace the MOVE waits
until step 48 for a write that host 0 sent after the MOVE was taken but
before the revocation, so the gaining host's read comes later than it could.

Assumptions and what is not covered
-----------------------------------

Every harness holds reset for the first cycle only. The environment of each
unit is constrained as follows, and nothing outside these bounds is proved.

Host port (``formal/slv_hport_formal.sv``):

* One tag, chosen freely and held for the whole trace, is tracked. The
  property therefore holds for every tag, but interactions between tags are
  only seen through that one.
* The tracker and data buffer offer a response only for a request of the tag
  that the port has forwarded and not yet handed over, from one source at a
  time, and report the port busy while such a response is pending.
* The data buffer returns read data the cycle after it grants the read. Link
  credits never exceed the port's count. RWD and DRS data are zero.
* There are no back-invalidates (``sf_hport_bisnp_valid`` low), the CSR port
  reset is low and ``init_done`` is high. Link port resets are free.
* The depth is 16 cycles.

Tracker (``formal/slv_trk_formal.sv``):

* A request is allocated only while the entries charged by the grant stage
  (allocations minus reported frees) are fewer than ENTRIES less
  EVICT_RESERVE, with a slot offered, and with a host and tag pair that no
  live request holds.
* Line hashes take two values and tags four per host. DPA lines take two
  values, independent of the hash. Other payload fields (memory line, block,
  slot) are zero. The compare logic is the same for every value, and two
  hash values give both matching and non-matching lines.
* Memory completions come only for issued entries, once each, and NDRs are
  taken only while offered.
* A stand-in plays the filter. It answers lookups in order, at least one
  cycle after their transfer, with at most two in flight. The readies are
  free, so a lookup may transfer in any cycle. The real filter answers
  after four cycles and takes a lookup at most every other cycle, which is
  one of the schedules explored.
* The stand-in gives each operation only the outcomes that the filter
  allows it. A WrBack gets ``SF_PROCEED`` or ``SF_REFUSE``. An RdNC gets
  ``SF_PROCEED`` or ``SF_WAIT_BI``, or ``SF_RETRY`` while an eviction record
  is pending or armed. An RdS or RdE may also get ``SF_RETRY`` while any
  record is taken, and ``SF_EVICT`` while a record is free. A read of a line
  whose eviction is pending or armed gets ``SF_RETRY``. An eviction's lookup
  gets ``SF_WAIT_BI`` with a wake of its requester.
* The stand-in keeps EVICT_RESERVE eviction records, armed by the
  tracker's reports in the order they were opened and freed by the
  eviction's ``sf_trk_bi_done``, as the filter's are. Records seen taken in
  the previous cycle still count as taken, because the filter decides an
  outcome one cycle before it presents it. A victim line differs from its
  requester's line and from every live victim.
* ``sf_trk_bi_done`` comes at most once a cycle, at any time from the
  ``SF_WAIT_BI`` outcome of its entry on, in the same cycle included. The
  filter reports it a cycle later at the earliest, so the same-cycle case is
  explored beyond what the filter does.
* The rule that a WrBack makes the unissued entries of its line wait for it
  is not proved, nor that an eviction holds the older entries of its victim
  that had not passed the filter.
* One memory port is used. The depth is 12 cycles.

Data buffer (``formal/slv_dbuf_formal.sv``):

* The tracker allocates only the offered slot and releases a refused
  request's slot in the next cycle, as ``slv_trk`` does.
* Writers write each beat of a live, accepted slot once, and readers read
  only live, accepted slots. Write data is zero. DRS lines are taken only
  while offered.
* Poison and the error record path are not checked.

Grant stage (``formal/slv_qos_formal.sv``):

* Every host is unregulated (rate 0), has no minimum reservation, and
  ``dcm_qos_hold`` is low. Token buckets and minimums are therefore not
  covered.
* Queue heads stay valid until popped. Entries and slots are returned only
  if the host holds them, in any number and at any time.
* The reserve properties allow weights 0 to 3. The 16-cycle progress bound is
  proved only for weights 0 and 1. With weight 3, waits of 20 cycles are
  reachable within 25 cycles of reset, and the bound for weights above 1 is
  not proved.

Snoop filter (``formal/slv_sf_formal.sv``):

The harness plays the tracker of one pipeline and three hosts. It keeps, for
each host and line, whether the host may hold the line and whether it owns
it. A host gets the line when its read is granted (a shared copy for RdS, an
owned one for RdE, none for RdNC) and loses it with its BIAck or an accepted
WrBack.

* ``NUM_PIPES`` is 1, so the pipeline bit of entries and tags is always zero.
  Port reset and block flush are never requested, so the walkers are not
  covered.
* Three lines of set 0 are used, two in one DPA block and one in the next,
  with fixed tags. Each host maps both blocks through its own range at a
  host-specific HPA, and also has an enabled range to another DPA block and
  two disabled ranges. The ranges never change.
* Requests may be allocated while the filter clears its sets, and look up
  only once ``sf_init_done`` is high. At most TRK_ENTRIES - EVICT_RESERVE
  requests are live, each in the lowest free entry.
* At most one lookup is presented per cycle, only for an entry that may look
  up, and a waiting WrBack goes ahead of every read. A read may look up when
  no older read of its line and no WrBack of its line is live and no live
  eviction of its line holds it. A WrBack may look up at any time.
* After ``SF_EVICT`` the eviction entry is allocated and reported in the next
  cycle or the one after, and its lookup carries the requester's host. It
  looks up once the entries of the victim line that had passed the filter
  have retired and no WrBack of the victim is live. Reads of the victim that
  had not passed, and later ones, wait for the eviction to retire. A read
  with ``SF_RETRY`` looks up again after the next eviction retires.
* A requester woken by its eviction counts as having passed the filter. If it
  did not, a second eviction of the requester's line could invalidate the
  requester before its data is handed over.
* A read retires at any time after it is granted, once no WrBack of its line
  is live. A WrBack retires at any time after its outcome.
* Hosts obey the host rules. A host has one request per line at a time, sends
  no read of a line while its WrBack or a BIInv of that line is open, and
  sends WrBack only for a line it owns. A host that reads a line it holds is
  taken to have dropped it silently first. A BIInv is answered two or more
  cycles after the host port takes it, and not while the host's WrBack of the
  line is open. Host ports take BIInvs at any time.
* Progress is not proved. A lookup that never gets its outcome, or a
  back-invalidate that never completes, does not fail the proof.

Owner sets (``formal/slv_owner_formal.sv``):

The harness instantiates ``slv_qos``, ``slv_decode``, ``slv_dcm``, ``slv_trk``,
``slv_dbuf`` and ``slv_mport`` and connects them as ``slv_top`` does for one
pipeline and one memory port. ``slv_top`` itself is not used. At the smallest
block (``BLOCK_SHIFT`` 16) every sanitize is 1,024 zero writes, and the filter
clears its sets before any port opens, so no command would complete within a
depth that the engines reach. The harness plays the parts that are left out.

* Host ports (``slv_hport``) are not included. Each host offers one REQ and
  one RWD queue head, held until popped. It uses four tags, each from its pop
  until its NDR or DRS line is taken, and addresses two lines in each of 8
  host blocks. Hosts take NDRs and DRS lines at any time and read the beats of
  a taken line in order, releasing the slot with beat 1. A copy move has its
  two beats written at any later time, with data that names the writer.
* The snoop filter (``slv_sf``) is replaced by a stub that answers every
  lookup with ``SF_PROCEED`` one cycle after it transfers, so coherent blocks
  pass the tracker as if no other host held their lines. The flush of a
  coherent block ends at any time.
* RAS (``slv_ras``) is not included. A sanitize is accepted and ends at any
  time, and no scrub runs. The harness takes the block's memory as zeroed when
  its sanitize ends.
* Registers (``slv_csr``) are not included. A command can be offered in any
  cycle with any opcode and owner mask, for blocks 0 to 7, of which 4 to 7 lie
  outside the table. Each host has four decoder ranges, fixed for the whole
  trace, that are either disabled or map host blocks 0 to 7 into the table.
* The memory side is a free AXI slave. It takes AW, W and AR at any time, W
  only after its AW, answers reads in any order with the two beats of a burst
  together, answers writes in any order once their data is in, and may
  return SLVERR or DECERR. Every R beat carries the block of its address, its
  tenure and a flag that marks memory data. A host's RWD data carries the
  writer's host number instead.
* A tenure of a block starts at reset and whenever a sanitize of the block
  ends, so the data of one tenure cannot be read in another. The owner set of
  a tenure is every owner mask that a completed ADD or MOVE gave the block
  during it, taken at the command's result event. A MOVE, and an ADD of a
  block not sanitized since reset, give their mask only to a tenure that began
  during the command, so the tenure after reset never has an owner.
* Each block is sanitized at most three times, which the depth never reaches.
* Port resets, back-invalidates, patrol scrub, interleave over several
  memory ports, a second pipeline and regulated hosts are not covered.

The cover task fixes every input to one schedule. A private ADD of block 0
to host 0 is offered from reset, a private MOVE of block 0 to host 1 is
offered as soon as the ADD is taken, and no command follows the MOVE. Host 0
sends an RdNC and a WrNC of one line, each whenever its tag is free, and host
1 sends the same RdNC whenever its tag is free once the MOVE is taken. Each
host has one enabled range, which maps host blocks 0 to 3 to blocks 0 to 3.
Memory takes every AW, W and AR at once and answers reads and writes at once
with OKAY, lowest record first. Hosts take every NDR and DRS line at once,
read the lowest taken slot and write RWD data as soon as it is moved.
Sanitizes and flushes end at once.

Assertions in simulation
------------------------

The same properties are written as concurrent SVA in bound checkers. The
files listed are in ``dv/chk/chk.f``.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker file
     - Assertions
   * - Host port tags
     - ``dv/chk/slv_hport_proof_chk.sv``
     - ``response_outstanding``, ``data_outstanding``,
       ``one_response_per_cycle``, ``forward_once``,
       ``tag_free_with_response``
   * - Same-line order
     - ``dv/chk/slv_trk_chk.sv``
     - ``issue_after_wake``
   * - Tracker entries
     - ``dv/chk/slv_trk_chk.sv``, ``dv/chk/slv_trk_proof_chk.sv``
     - ``alloc_entry_free``, ``alloc_of_free_entry``,
       ``entries_match_model``, ``charge_conserved``, ``occupancy_matches``
   * - Buffer slots
     - ``dv/chk/slv_dbuf_chk.sv``, ``dv/chk/slv_dbuf_proof_chk.sv``
     - ``offer_free``, ``alloc_once``, ``release_allocated``,
       ``rd_written``, ``offer_while_free``, ``free_reported``
   * - Reserve and progress
     - ``dv/chk/slv_qos_proof_chk.sv``
     - ``req_outside_reserve``, ``rwd_inside_pool``, ``rwd_progress``
   * - Snoop filter inclusion
     - ``dv/chk/slv_sf_inclusion_chk.sv``
     - ``result_for_lookup``, ``wake_for_requester``, ``bi_done_for_waiter``,
       ``proceed_without_holder``, ``bi_done_without_holder``,
       ``wake_without_holder``, ``owner_alone``, ``biinv_decodes``,
       ``biinv_once``, ``biinv_not_requester``
   * - Owner sets
     - ``dv/chk/slv_owner_chk.sv``
     - ``drs_to_owner``, ``write_by_owner``, ``write_outside_sanitize``,
       ``read_outside_sanitize``

``rwd_progress`` applies its 40-cycle bound only under the settings it was
written for (two hosts, one pipeline, unregulated hosts, weights up to 3, no
minimums, no hold), so it is silent at the shipped sizes.

The unit file lists in ``dv/unit/`` do not yet name the ``*_proof_chk.sv``
files, so only builds that read ``dv/chk/chk.f`` include them. They have been
run with the tracker testbench at proof size (random, r1, wrback and refused
cases), the reduced data buffer testbench and the host port smoke test, and
no assertion fired. ``slv_qos_proof_chk.sv`` has passed lint only, because the
grant stage has no testbench yet.

``dv/chk/slv_sf_inclusion_binds.sv`` binds ``slv_sf_inclusion_chk.sv`` to
every ``slv_sf``. Both files are in ``dv/chk/chk.f`` and in
``dv/unit/sf/sf_tb.f``, so the checker runs in the top-level testbench and in
the filter's unit testbench. It sees only the filter's ports and keeps the
holders and owners of each line in associative arrays, so the number of lines
held is not limited. The grant checks and ``owner_alone`` are immediate
assertions in its clocked block, and a line's owner is checked in the cycle
after the line changed.

The checker cannot see a silent drop or a read's retirement. A host keeps a
line until its BIAck or an accepted WrBack, which is what the filter must
assume too, and ``biinv_not_requester`` covers a read only from its lookup to
its grant. A port reset removes every line of the host when
``hport_sf_reset_active`` rises, and a read granted while the port is in reset
gives the host no copy, because the port drops its data. Only the BIAck tags
of the checker's own pipeline are taken, as in the filter. A WrBack refused by
the filter is not an error here, because a testbench may send an illegal one.

No assertion of the checker fired in the tests of ``dv/unit/sf/tests.list``
or in these top-level tests: ``coherent_random_s1`` and ``_s2``,
``coherent_random_reduced_s1`` and ``_s2``, ``coherent_owner_sharers``,
``coherent_cross_wrback``, ``coherent_illegal_wrback``, ``coherent_evict_rde``
and ``_reduced``, ``coherent_table_full``,
``coherent_evict_same_hash_reduced``, ``coherent_bi_port_reset``,
``coherent_port_reset_64`` and ``_reduced``, ``coherent_release`` and
``_reduced``, ``coherent_private_mix`` and ``coherent_hit_rate`` in both
builds. If reads granted while a port is in reset are counted as copies, the
checker fires in ``coherent_port_reset_64`` and in the port-reset tests of the
unit testbench, which shows that it is bound there and sees the grants.

``slv_owner_chk.sv`` is bound to ``slv_top`` at the end of its own file. It
keeps the owner sets and tenures of the proof, built from the commands that
``slv_dcm`` takes, their result events and the end of each sanitize. It finds
the block of each memory read from its AR address, inverting the interleave
that completed SET_INTERLEAVE commands have set, follows the line through the
slot named in the AXI id to the DRS take, and checks every DRS beat on the
link. A write is checked at its AW, with the writer taken from the slot's
allocation when the tracker hands the write to its memory port, because the
slot is released before AW. Unlike the proof, the checker trusts the slot in
the AXI id and does not follow the data itself. It has been run in the
top-level tests ``private_accept``, ``move_mid_traffic``, ``add_after_reset``
and ``coherent_release`` (``dv/tb/tb_full_small.f``, seed 1), which delivered
more than 30,000 DRS lines, and no assertion fired. In ``move_mid_traffic``, 22
requests of the losing host were in flight at the MOVE.

Faults the proofs catch
-----------------------

Each proof was run once against a copy of the RTL with one fault, to show it
can fail. The RTL in ``rtl/`` was not changed.

.. list-table::
   :header-rows: 1

   * - Job and task
     - Fault in the copy
     - Result
   * - ``slv_hport_tags`` prove
     - ``slv_hport_egress``: the tag is cleared on every DRS beat, not only
       the last
     - FAIL at step 10, the port frees the tag before its last beat
   * - ``slv_trk_order`` prove
     - ``slv_trk``: the allocation ignores a match on entry 0
     - FAIL at step 3, a younger read issues before entry 0 wakes
   * - ``slv_trk_order`` prove
     - ``slv_trk_entry``: an entry with ``SF_WAIT_BI`` goes back to waiting
       as if it had got ``SF_PROCEED``
     - FAIL at step 6, a coherent read issues before its ``sf_trk_bi_done``
   * - ``slv_dbuf_slots`` prove
     - ``slv_dbuf``: every host or memory port read counts as a free
     - FAIL at step 4, a free is reported for a read that releases nothing
   * - ``slv_qos_progress`` reserve
     - ``slv_qos_account``: REQ uses the RWD limit
     - FAIL at step 4, a REQ is granted into the RWD reserve
   * - ``slv_sf_inclusion`` prove
     - ``slv_sf`` behind a wrapper (not kept) that reports a read's
       ``SF_WAIT_BI`` as ``SF_PROCEED`` and drops its ``sf_trk_bi_done``
     - FAIL at step 15, a read proceeds while another host holds its line
   * - ``slv_owner`` prove
     - ``slv_decode``: the owner mask is ignored
     - FAIL at step 29, host 0 receives a line of block 1 after an ADD gave
       the block to host 1 only

The snoop filter fault sits at the unit's ports rather than in a copy of the
RTL.
