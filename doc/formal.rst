Formal proofs
=============

Six SymbiYosys jobs prove the ordering and ownership rules of the host port,
the grant stage, the tracker, the data buffer, the snoop filter and the block
owner sets at a small size. A seventh proves the round-robin bound that
``slv_rr_bound_chk`` checks in simulation, and an eighth proves that the
index-only find-first and round-robin picks equal their full forms. A ninth
proves that the snoop filter's flush walker never reports a flush done while a
set still waits for a revisit, and that its reset pass holds a host port in
reset until every set has been cleared of the host. A tenth proves the token
bucket of one host at full width: a regulated host holds a token within
ceil(256 / QOS_RATE) cycles of its last grant, its grants stay within the
rate bound, and a host without a rate keeps an empty bucket. Each unit is
proved alone inside a harness (``formal/slv_<unit>_formal.sv``) that drives
its inputs freely under the assumptions listed below, keeps shadow state
built from the unit's ports, and states each property as an immediate
assertion of one expression. Yosys reads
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

Each task runs as its own ``sby -f`` process from the repository root, in its
own folder ``build/formal/<job>_<task>/``, on one core. ``FORMAL_JOBS`` tasks
run at a time (default 1), the longest expected first. Two targets choose the
tasks.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Tasks
   * - ``make formal``
     - Every task of every job in ``formal/``
   * - ``make formal-ci``
     - Every task except the ``abc pdr`` runs of the grant-stage ``reserve``
       and ``progress`` tasks and of the walker's ``reset_sets8`` task, whose
       properties it proves by k-induction in ``reserve_induction``,
       ``progress_induction`` and ``reset_sets8_induction``

Every bounded proof runs at the same depth in both targets. The task table at
the top of ``scripts/run_formal.py`` gives each task its targets, its
wall-clock limit and its expected CPU time. A task passes only when sby exits
with status 0 and its status file reads PASS before the limit. A task that
reaches its limit, an undecided proof and a missing tool fail the target, and
so does a task that the table does not list or a table row with no task. The
script prints each task's result, wall-clock time and CPU time (user and
system, the solvers included) as the task ends, then a summary with the total.

To run one task by hand::

   sby -f -d build/formal/slv_trk_order_prove formal/slv_trk_order.sby prove

or through a target, with the same checks::

   make formal FORMAL_TASKS=slv_trk_order/prove

A failing task leaves its counterexample in
``build/formal/<job>_<task>/engine_0/trace.vcd``. Each task has its own
folder, and so its own status database, because two tasks of one job that
open a shared database at the same moment can stop sby with an SQLite I/O
error.

Results
-------

A bounded proof (BMC) shows that no trace of at most the stated number of
cycles after reset violates the property. An unbounded proof (``abc pdr``, or
k-induction with ``smtbmc``) holds for traces of every length. Run times are
the CPU time of the task and its solvers in the ``make formal-ci`` run given
below, except for the three ``abc pdr`` tasks that only ``make formal`` runs.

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
     - CPU time
   * - A response goes to the link only for an outstanding tag, at most one
       per request, and a tag is freed only by its response
     - ``slv_hport``
     - 1 pipeline, any one of the 128 tags
     - smtbmc bitwuzla
     - bounded
     - 16
     - PASS
     - 204 s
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
     - abc bmc3 after ``scorr`` and ``dc2``
     - bounded
     - 12
     - PASS
     - 1,120 s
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
       which is reported to the filter in the cycle after, in order. A read
       lookup transfers only for an entry that no live eviction holds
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
       once, every free is reported once to the owning host, and a host is
       busy exactly when it held a slot or a grant in the cycle before
     - ``slv_dbuf``
     - DBUF_SLOTS 4, DBUF_BANKS 1, NUM_PIPES 1, NUM_HOSTS 2, NUM_MPORTS 1
     - abc pdr
     - unbounded
     - none
     - PASS
     - 8 s
   * - ``sf_dcm_flush_done`` is never asserted while a set is pending, that
       is, reported by ``lookup_walk_more_valid_s3`` and not yet granted
       again to a flush operation (see `Assumptions and what is not
       covered`_)
     - ``slv_sf_walk``
     - SETS 4 and NUM_HOSTS 2 (``prove``), SETS 8 and NUM_HOSTS 8
       (``sets8`` and ``sets8_induction``), filter pipeline modelled in the
       harness
     - abc pdr, and smtbmc yices by k-induction
     - unbounded
     - none, and 36 for the induction
     - PASS
     - about 1 s for each ``abc pdr`` task, 2 s for ``sets8_induction``
   * - ``sf_hport_busy`` of a host is asserted in the first cycle of its
       ``hport_sf_reset_active`` and in every later cycle of the reset until
       the host's pass has ended. A reset operation carries only hosts whose
       reset is active and whose ``hport_sf_host_busy`` is low
     - ``slv_sf_walk``
     - SETS 4 and NUM_HOSTS 2 (``reset`` and ``reset_induction``), SETS 8
       and NUM_HOSTS 8 (``reset_sets8`` and ``reset_sets8_induction``),
       SETS 16 and NUM_HOSTS 8 (``reset_sets16_induction``), host ports as
       described under `Assumptions and what is not covered`_
     - abc pdr, and smtbmc yices by k-induction
     - unbounded
     - none, and 24, 36 and 60 for the induction at 4, 8 and 16 sets
     - PASS
     - 1 s for ``reset``, 125 s for ``reset_sets8``, and 2 s, 8 s and 25 s
       for the three induction tasks
   * - When ``sf_hport_busy`` of a host falls during its reset, a reset
       operation that carries the host has been granted on every set since
       the host's ``hport_sf_host_busy`` was last high, and
       ``lookup_reset_busy`` is low
     - ``slv_sf_walk``
     - as above
     - as above
     - unbounded
     - as above
     - PASS
     - same tasks
   * - A requester of ``slv_rr_arb``, whose pointer moves past every
       winner, is passed over at most N - 1 times before its own grant,
       counting the grants to others in cycles where it asks
     - ``slv_rr_arb``
     - N 2, 3, 4 and 12, requests free
     - abc pdr
     - unbounded
     - none
     - PASS
     - about 1 s for the four tasks
   * - ``slv_ffs_index`` and ``slv_rr_pick`` give the index and valid
       outputs of ``slv_ffs`` and ``slv_rr_arb`` from the same inputs, and
       the two round-robin pointers stay equal. The CPU time is from its own
       run of ``make formal FORMAL_TASKS=slv_pick_equiv``
     - ``slv_rr_pick``
     - N 4, 8, 16, 32, 64 and 128, requests, advance and reset free
     - smtbmc yices
     - unbounded (k-induction)
     - 4
     - PASS
     - about 5 s for the six tasks
   * - A REQ grant never takes an entry or slot of the RWD reserve, and an
       RWD grant never exceeds the pool. A grant beyond a host's minimum
       needs the charge sum of each pool below its limit, and the charges
       never exceed the pools
     - ``slv_qos``
     - NUM_HOSTS 2, NUM_PIPES 1, TRK_ENTRIES 4, DBUF_SLOTS 4, minimums
       within the QOS_MIN limits
     - abc pdr, and smtbmc yices by k-induction
     - unbounded
     - none, and 20 for the induction
     - PASS
     - run with the row below
   * - Each arbiter credit stays between one weight of debt and two weights
       of turns, proved in the ``reserve`` task
     - ``slv_qos``
     - as above, weights 0 to 3
     - as above
     - unbounded
     - as above
     - PASS
     - 30 s for the whole ``reserve`` task, 3 s for
       ``reserve_induction``
   * - An RWD head of an unregulated host is granted within 16 cycles while
       the pool has room for it, with the shared pool full of reads or not,
       and within 30 cycles when hosts have minimums. A REQ head is granted
       within 16 cycles while no host holds or is granted more than its
       minimums, which fails with minimums one entry or slot above the
       QOS_MIN limits
     - ``slv_qos``
     - as above, weights 0 or 1. The ``progress`` task sets every minimum
       to 0, and ``progress_induction`` leaves them free
     - as above
     - unbounded
     - none, and 22 for the induction
     - PASS
     - 219 s for ``progress``, 14 s for ``progress_induction``
   * - A regulated host holds a whole token (``bucket_has_one``) once the
       sum of QOS_RATE over the cycles since its last grant, or since reset,
       reaches one token, that is within ceil(256 / QOS_RATE) cycles
     - ``slv_qos_bucket``
     - RATE_W 16, BURST_W 16, FRACTION_W 8, QOS_RATE and QOS_BURST free
       and held, 0 included
     - abc pdr
     - unbounded
     - none
     - PASS
     - 35 s for the ``refill`` task
   * - With a QOS_RATE of 0 the bucket reads unregulated and holds no whole
       token
     - ``slv_qos_bucket``
     - as above
     - abc pdr
     - unbounded
     - none
     - PASS
     - same task
   * - Over every interval of T cycles, a regulated host spends at most
       QOS_RATE x T / 256 + burst + 1 tokens, with a QOS_BURST of 0 taken
       as 1
     - ``slv_qos_bucket``
     - as above
     - abc pdr
     - unbounded
     - none
     - PASS
     - 4 s for the ``bound`` task
   * - The allowance that the ``bound`` task keeps as a difference equals
       the plain allowance (see `Induction`_)
     - ``slv_qos_bucket``
     - as above
     - smtbmc yices
     - unbounded (k-induction)
     - 2
     - PASS
     - 29 s for the ``tracker`` task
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
     - 76 s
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
     - 1,062 s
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
   * - The four ``slv_sf`` properties above, in the ``narrow`` task
     - ``slv_sf``
     - as above, with eager hosts and tracker, RdS and RdE only, at most
       two live requests
     - abc bmc3
     - bounded
     - 24
     - PASS
     - 39 s
   * - The two owner-set properties above, in the ``move`` task
     - as above
     - as above, with one ADD and one MOVE and every input but host 1's
       read times fixed
     - abc bmc3
     - bounded
     - 60
     - PASS
     - 118 s

The times below are from one run of ``make formal-ci FORMAL_JOBS=2`` on the
8-core build machine while tests and a layout ran beside it, at a load average
of about 19. CPU time is the user and system time of the task's sby process
and every solver it waited for. Wall clock includes the set-up. The run used wider
limits. The limits shown are those of the task table in
``scripts/run_formal.py``, set after the run at about three times each task's
CPU time, rounded up to a whole minute, and at least 120 s. Every task of the
run ended within them.

.. list-table::
   :header-rows: 1

   * - Job
     - Task
     - Result
     - CPU time
     - Wall clock
     - Limit
   * - ``slv_hport_tags``
     - cover
     - PASS
     - 8 s
     - 11 s
     - 120 s
   * - ``slv_hport_tags``
     - prove
     - PASS
     - 204 s
     - 253 s
     - 660 s
   * - ``slv_trk_order``
     - cover
     - PASS
     - 14 s
     - 23 s
     - 120 s
   * - ``slv_trk_order``
     - prove
     - PASS
     - 1,120 s
     - 1,121 s
     - 3,360 s
   * - ``slv_dbuf_slots``
     - cover
     - PASS
     - 3 s
     - 5 s
     - 120 s
   * - ``slv_dbuf_slots``
     - prove
     - PASS
     - 8 s
     - 12 s
     - 120 s
   * - ``slv_rr_bound``
     - n12
     - PASS
     - 1 s
     - 3 s
     - 120 s
   * - ``slv_rr_bound``
     - n2
     - PASS
     - 0 s
     - 1 s
     - 120 s
   * - ``slv_rr_bound``
     - n3
     - PASS
     - 0 s
     - 2 s
     - 120 s
   * - ``slv_rr_bound``
     - n4
     - PASS
     - 0 s
     - 1 s
     - 120 s
   * - ``slv_qos_progress``
     - cover
     - PASS
     - 3 s
     - 3 s
     - 120 s
   * - ``slv_qos_progress``
     - progress_induction
     - PASS
     - 14 s
     - 14 s
     - 120 s
   * - ``slv_qos_progress``
     - reserve_induction
     - PASS
     - 3 s
     - 3 s
     - 120 s
   * - ``slv_qos_bucket``
     - bound
     - PASS
     - 4 s
     - 5 s
     - 600 s
   * - ``slv_qos_bucket``
     - cover
     - PASS
     - 1 s
     - 1 s
     - 120 s
   * - ``slv_qos_bucket``
     - refill
     - PASS
     - 35 s
     - 36 s
     - 600 s
   * - ``slv_qos_bucket``
     - tracker
     - PASS
     - 29 s
     - 29 s
     - 180 s
   * - ``slv_sf_inclusion``
     - cover
     - PASS
     - 60 s
     - 67 s
     - 180 s
   * - ``slv_sf_inclusion``
     - narrow
     - PASS
     - 39 s
     - 56 s
     - 120 s
   * - ``slv_sf_inclusion``
     - narrow_cover
     - PASS
     - 31 s
     - 41 s
     - 120 s
   * - ``slv_sf_inclusion``
     - prove
     - PASS
     - 76 s
     - 81 s
     - 240 s
   * - ``slv_owner``
     - cover
     - PASS
     - 265 s
     - 352 s
     - 840 s
   * - ``slv_owner``
     - move
     - PASS
     - 118 s
     - 159 s
     - 360 s
   * - ``slv_owner``
     - move_cover
     - PASS
     - 97 s
     - 135 s
     - 300 s
   * - ``slv_owner``
     - prove
     - PASS
     - 1,062 s
     - 1,743 s
     - 3,240 s
   * - ``slv_sf_walk``
     - cover
     - PASS
     - 2 s
     - 3 s
     - 120 s
   * - ``slv_sf_walk``
     - prove
     - PASS
     - 1 s
     - 1 s
     - 120 s
   * - ``slv_sf_walk``
     - reset
     - PASS
     - 1 s
     - 2 s
     - 120 s
   * - ``slv_sf_walk``
     - reset_cover
     - PASS
     - 3 s
     - 4 s
     - 120 s
   * - ``slv_sf_walk``
     - reset_induction
     - PASS
     - 2 s
     - 3 s
     - 120 s
   * - ``slv_sf_walk``
     - reset_sets16_induction
     - PASS
     - 25 s
     - 33 s
     - 120 s
   * - ``slv_sf_walk``
     - reset_sets8
     - PASS
     - 125 s
     - 130 s
     - 720 s
   * - ``slv_sf_walk``
     - reset_sets8_induction
     - PASS
     - 8 s
     - 13 s
     - 120 s
   * - ``slv_sf_walk``
     - sets8
     - PASS
     - 1 s
     - 2 s
     - 120 s
   * - ``slv_sf_walk``
     - sets8_induction
     - PASS
     - 2 s
     - 4 s
     - 120 s

The tracker ``prove`` task doubled its run time when the tracker half moved
its response offers into two-deep host queues and its picked fields into a
field RAM. ``make formal FORMAL_TASKS=slv_trk_order/prove`` then took 1,120 s
of CPU time and 1,121 s of wall clock at a load average of about 7, so its
row and its limit in ``scripts/run_formal.py`` give that run, with the limit
at three times its time as for the other tasks.

The ``slv_qos_progress`` rows are not from that run either. They come from
the run of its five tasks alone that is given at the end of this section,
after the harness took the host minimums.

The ``slv_qos_bucket`` rows are not from that run either. They come from
``make formal FORMAL_JOBS=2 FORMAL_TASKS=slv_qos_bucket``, which ran the four
tasks, two at a time, at a load average of 4 to 5. Together they took 69 s of
CPU time and 36 s of wall clock. The tasks run in the same form in both
targets. ``refill`` and ``bound`` use ``abc pdr``, so their times follow the
machine's load. In an earlier run, one task with the properties of both took
148 s of wall clock, because the schedule of PDR shares its time between the
properties, so they are proved in two tasks.

The ``slv_sf_inclusion`` and ``slv_sf_walk`` rows are not from that run
either. They come from a later run of their ten tasks alone, with
``scripts/run_formal.py --form ci --jobs 2 --only
slv_sf_walk,slv_sf_inclusion``, which is the command that ``make formal-ci
FORMAL_JOBS=2 FORMAL_TASKS=slv_sf_walk,slv_sf_inclusion`` runs, in its own
build folder, at a load average of 12 to 15. The ten tasks took 338 s of CPU
time and 194 s of wall clock together. The script rounds to whole seconds.
The limits of the ``slv_sf_inclusion`` tasks are unchanged, and the CPU time
of each was at most a third of its limit. ``reset_sets8`` is the only walker
task above the 120 s minimum. Like every ``abc pdr`` task its time follows the
machine's load. Two further runs of it alone with ``sby``, at a load average
of 11 to 17, took 211 s and 222 s of CPU time and 264 s and 233 s of wall
clock, so its limit of 720 s is about three times the slower run.

The four walker induction rows come from three runs of
``scripts/run_formal.py --form ci --jobs 2 --only`` with the four tasks
(``slv_sf_walk/sets8_induction`` and the three ``reset`` induction tasks),
which is the command of ``make formal-ci FORMAL_JOBS=2`` with the same
``FORMAL_TASKS``, each in its own build folder, at a load average of 13 to
14. Each row gives the run with the most CPU time. Over the three runs,
``reset_induction`` and ``sets8_induction`` took 1 s to 2 s of CPU time,
``reset_sets8_induction`` 7 s to 8 s and ``reset_sets16_induction`` 20 s to
25 s, and the four tasks took 31 s to 35 s together. Their limits are the
120 s minimum.

Every task passed. The run took 2,660 s of wall clock and 3,487 s of CPU time
in all, of which the tracker and owner-set ``prove`` tasks took 2,562 s. The
tracker ``prove`` task then had ``scorr`` and ``dc2`` applied before
``abc bmc3``. Its row gives a later run of that task with ``sby`` alone, beside
one other proof task at a load average of 12 to 14, which took 575 s of CPU
time in place of the 1,500 s and 2,323 s of wall clock of the run. A later
``make formal-ci FORMAL_TASKS=slv_trk_order/prove`` at a load average of about
6 took 487 s of CPU time and 492 s of wall clock. With the new settings, the
tasks of ``make formal-ci`` took about 2,560 s of CPU time, and the walker's
port-reset tasks added about 130 s since. The tracker and owner-set tasks'
last step costs the most, because the run time of ``abc bmc3`` grows two to
four times with every step near their depths. Of their wall-clock times in
the run, the tracker task had finished step 10 after 421 s of 2,323 s, and the
owner-set task step 29 after 1,009 s of 1,743 s. Every task of the run that
used more than 10 s of CPU time ended within 1.7 times that time of wall
clock.

``make formal`` runs the same tasks and the ``abc pdr`` tasks ``reserve`` and
``progress``. With the minimums in the harness, the five grant-stage tasks
were run alone with ``make formal FORMAL_JOBS=2 FORMAL_TASKS=slv_qos_progress``
at a load average of about 8. ``progress`` took 219 s of CPU time and 220 s
of wall clock, and ``reserve`` 30 s and 31 s. In earlier runs of
``.ci/run``, before the minimums, ``progress`` took 512 s to 3,515 s and
``reserve`` 44 s to 539 s of wall clock (see `Induction`_). The two induction
tasks that replace them in ``make formal-ci`` took 14 s and 3 s of CPU time.

The tracker and host port proofs are bounded. An ``abc pdr`` run of the
tracker proof, when its filter still answered every lookup with
``SF_PROCEED``, was stopped after about 8 minutes without a result. The host
port depth keeps its task well inside 10 minutes on a shared machine. Its AIG
under ``abc bmc3`` had used 118 s of CPU time and was still in step 14 (of
steps 0 to 15) when it was stopped, against 204 s for the whole task with
``smtbmc bitwuzla``, so the task keeps bitwuzla. The tracker proof with the filter stand-in uses ``abc bmc3``, whose run time grows
about threefold with every step (steps 9 to 11 ended after 61 s, 319 s and
1,461 s of an earlier run of ``make formal``), so 12 is the depth that ends in
about 25 minutes on the shared machine. With ``smtbmc yices`` step 8 alone took
10 minutes.

Other settings of ``abc bmc3`` were tried on the tracker task's AIG, each run
to frame 9 (``bmc3 -F 10``) on the same loaded machine and compared by CPU
time. The default solver took 79 s, Glucose (``-g``) 82 s, and ``scorr`` and
``dc2`` applied before ``bmc3`` 59 s. CaDiCaL (``-c``) was stopped after frame
7, which it reached after 41 s of wall clock against 23 s for the default
solver at the same load. To the task's full depth, ``scorr`` and ``dc2`` cut
the conflicts of the last step from 2,025,362 to 1,200,097 and the CPU time
from 1,500 s to 575 s, so the task uses them. ``scorr`` merges latches that
are equal in every reachable state, which keeps every property, and the
tracker fault of `Faults the proofs catch`_ still fails at step 3 with its
trace written.

The cover statements below show that the tracker and host port depths reach
a full tracker, an entry issued after an older entry of its line has woken, an
eviction's lookup, a read granted by ``sf_trk_bi_done``, a refused WrBack and
a tag answered and accepted again.

The snoop filter's ``prove`` task is bounded at 20 steps. The filter clears
its 4 sets in the first 5 of them, so the task covers the first 15 cycles in
which lookups can happen. That is enough for every cover point except a read
completed by ``sf_trk_bi_done``, which the cover task first reaches at step
23. It needs a first read of the line to be granted and to retire before the
second read can look up, and then the BIInv, its BIAck and the table's
report. The run time of ``abc bmc3`` grows two and a half to three times
with every step from step 16 on, so a depth of 24 is out of reach. An
``abc pdr`` run of the same properties had proved 10 of its 20 assertion
outputs when it was stopped after 22 minutes, and a second one with ``scorr``
and ``dc2`` applied first had proved 6 after 11 minutes. ``smtbmc yices`` in
BMC mode was no faster than ``abc bmc3``.

The ``narrow`` task brings that read inside its depth of 24, with the same 4
sets as the ``prove`` task. Its cover task (``narrow_cover``) reaches the read
completed by ``sf_trk_bi_done`` at step 23, the step at which the full cover
task reaches it. The hosts are limited to RdS and RdE and to two live
requests, which lowers the growth of ``abc bmc3`` to about one and a half to
two times per step (steps 20 to 23 ended after 9 s, 14 s, 25 s and 42 s).
Fewer sets alone are not enough. With ``SETS`` 1 and the full environment,
step 15 of ``abc bmc3`` ended after 99 s of an earlier run, and the growth per
step was the same as with 4 sets. The eager harness of the cover task with all
operations allowed reached step 14 after 36 s with the same growth, and
``smtbmc yices`` was slower.

The owner-set ``prove`` task is bounded at 31 steps. The block table is cleared
in the first 6 of them, and the first ADD completes at step 17 at the earliest,
so the task covers reads and writes in the first tenure of a block, refusals of
other hosts, and a MOVE that starts while the losing host's read line is still
being handed over. A read by the gaining host has to wait for the rest of that
MOVE (the revocation, the quiet cycles of the old generation, the sanitize and
the final table write), and the ``move_cover`` task reaches it at step 59. The
table has the 4 blocks that the property is stated for, and its clear after
reset takes 6 cycles. The run time of ``abc bmc3`` grows two to three times
with every step from step 28 on (steps 27 to 30 ended after 175 s, 283 s,
504 s and 1,009 s of the run above), and an ``abc pdr`` run of the same
assertions timed out on every output in each of its passes and had proved none
when it was stopped after 19 minutes. Earlier runs with ``smtbmc yices`` slowed
in the same way. A copy of the harness that answers memory in the cycle after
each request, lowest record first, and ends every sanitize and flush at once,
with the hosts and commands still free, was no faster. Run with ``sby`` to
depth 60, its steps 25 to 28 ended after 71 s, 130 s, 253 s and 556 s, and it
was stopped during step 29 after 14 minutes. That copy is not kept. With
``scorr`` and ``dc2`` applied before ``abc bmc3``, the task needed 794,675
conflicts to end step 28 against 567,432 without them, and was stopped.

The ``move`` task proves the same assertions to 60 steps, past the gaining
host's read, in a narrower environment. It scripts the ADD and the MOVE and
fixes every input except the cycles in which host 1 sends its reads, which it
may do at any time once the MOVE is taken. The task therefore proves the case
for every timing of the gaining host's reads, but for one timing of host 0,
memory and the commands. Wider environments were too slow. With only the
commands scripted, ``abc bmc3`` reached step 53 after 850 s and had not
finished step 54 four minutes later. With host 0's read times free as well,
it reached step 39 after 165 s and spent about 25 s more on each further step
in an earlier run at a load average of about 40, a rate that passes the task
limit of an hour before step 60. The block size
is not what makes the case long, because the harness already ends every
sanitize at once, and the harness's memory already answers in the cycle after
a request. In simulation, ``slv_owner_chk.sv`` follows such MOVEs at full size
(see `Assertions in simulation`_).

Induction
---------

The data buffer proof, the walker's ``abc pdr`` tasks and the grant-stage
``reserve`` and ``progress`` tasks are unbounded, without helper
invariants. The data buffer
task passed in the run above, and the two grant-stage tasks in the runs given
under Results.

The grant-stage properties are also proved by k-induction, in the
``reserve_induction`` and ``progress_induction`` tasks (``smtbmc yices``,
``mode prove``, depth 20 and 22), which ``make formal-ci`` runs in place of the two
``pdr`` tasks. sby runs ABC's PDR with its anytime schedule, which gives each
property a share of wall-clock time in every pass and starts it again when
the share runs out. The work done before a proof closes therefore shrinks on
a loaded machine, and ``progress`` took from 512 s to 3,515 s in four runs of
``.ci/run``. PDR with the schedule turned off (``abc pdr -l``) had reached
frame 16 of ``progress`` after 566 s at a load average of about 20, with the
reserve and credit properties taken as assumptions, and was stopped. Plain k-induction of ``progress`` at depth
24, with the reserve and credit properties assumed, failed from account states
that no trace reaches, in which a host's ``used_q`` in ``slv_qos_account``
differed from the entries the harness counts for it.

With ``SLV_FORMAL_INDUCTION`` the harness asserts these invariants beside the
task's own properties, so the induction proves them together:

* Each host's ``used_q`` in the entry and slot accounts equals the harness's
  count of what the host holds plus the frees the account has registered but
  not yet applied (``free_q``).
* Each host holds at most 3 entries and 4 slots, and all hosts together hold
  no more.
* From the first cycle after reset, ``min_q`` equals the minimums the
  harness drives. ``settle_q`` is high in the first cycle and, in the second,
  high exactly when a minimum is not 0.
* Whenever the accounts are not settling, ``charge_sum_q`` equals the sum
  over the hosts of the larger of ``used_q`` and the minimum, one cycle
  earlier, and ``grant_cost_q`` equals a grant beyond the host's minimum one
  cycle earlier.

The induction step, which smtbmc tries from the depth of 20 downwards, succeeded at
step 18 in ``reserve_induction`` and at step 1 in ``progress_induction``.
Neither task depends on the machine's load, because smtbmc and yices have no
time-based schedule. ``progress_induction`` keeps the weights of 0 and 1 of
the ``progress`` task.

The walker's properties are also proved by k-induction, in the
``sets8_induction``, ``reset_induction``, ``reset_sets8_induction`` and
``reset_sets16_induction`` tasks (``smtbmc yices``, ``mode prove``). PDR's
schedule shares its time between the 41 assertion outputs of ``reset_sets8``,
so that task took 119 s, 538 s and 192 s of CPU time in three runs of
``.ci/run`` and reached its limit of 720 s in a fourth. Plain k-induction
does not close the walker proof. At 8 sets and depth 36 without invariants,
the induction step fails on the flush assertion in ``sets8_induction`` and
on the hosts of a reset operation in ``reset_sets8_induction``, from walker
states that no trace reaches. With ``SLV_FORMAL_INDUCTION`` the harness
asserts invariants on the walker's registers beside the properties (see
`Assumptions and what is not covered`_). The induction step then succeeds
at the second step that smtbmc tries, one below the depth, in all four
tasks, so the run time is that of the base case, and the work done does not
follow the machine's load. ``make formal-ci`` therefore runs the four
induction tasks and leaves ``reset_sets8`` to ``make formal``. Three runs of
``reset_sets8`` alone with ``sby``, started together on the same AIG at a
load average of 4 to 5, logged different PDR passes within the first minute.
One passed in 102 s of wall clock and 101 s of CPU time, and the other two
were stopped without a result after about 700 s of wall clock and 548 s of
CPU time each.

The token bucket tasks use ``abc pdr`` with one invariant beside each
property, because PDR proves each assertion alone and does not find a bound
between two wide registers by itself. The ``refill`` task asserts that the
level is at least the refill added up since the last grant
(``refill_gained_q``). The ``bound`` task stores the allowance less the level,
one token and one refill (``excess_q``), adds them back each cycle, and asserts
that this difference lies between 0 and 2^24. Both invariants are proved
with the properties. Earlier forms of the harness were stopped without a
proof. A count of cycles multiplied by QOS_RATE, in place of the refill sum,
was stopped after 2 minutes with the invariant and after 10 minutes without
it. The allowance in a register of its own was stopped after 3 minutes with
the invariant stated between it and the level, and after 10 minutes at
BURST_W 8 without it. A difference updated through the full allowance
formula, not reduced as it is now, was stopped after 9 minutes.

The stored difference is the plain allowance rewritten, and its update holds
whatever the level does. The ``tracker`` task checks this. It keeps the
plain allowance as ``slv_qos_chk.sv`` does and proves by k-induction
(``smtbmc yices``, depth 2) that the two are equal, because PDR cannot prove
an equality between a register and a sum of registers. The induction step
succeeded at step 1.

The invariant of the ``bound`` task is stronger than the bound. The bound
leaves one token and one refill of slack, so a bucket capped one token above
its burst still meets the bound but fails the invariant.

Plain k-induction does not close the data buffer proof: with
``smtbmc yices`` in ``mode prove`` at depth 10, the base case passes and the
induction step fails on the free count reported to the grant stage. The slot
proof therefore stays on ``abc pdr``, which needs no helper invariant for it.

The host port proof stays bounded at 16 steps, because induction did not
close in the time tried. An ``abc pdr`` run of its assertions (``mode prove``)
proved 1 of its 11 assertion outputs in its first seconds and no other in
30 minutes, when it was stopped, with the other outputs timing out in each
pass at frames up to 36. With ``smtbmc yices`` at depth 8 the induction
step fails on the assertion that the port's tag flag equals the harness's
record, from a state in which the harness's count of RWD beats differs from
the port's own. With that equality and three more harness invariants added
(a tag is forwarded or its response started only while outstanding, and the
copies owed equal the lines that wait for the mover plus the line it moves),
the step fails next on the owed copies, from a state in which the mover copies
a line that still waits and a line that is not busy waits to be copied.
Induction would need a set of invariants that tie the harness's record of the
watched tag and the credit counts to the contents of the ingress queues, the
RWD line headers, the egress FIFOs and registers and the credit counters.
They were not written, and the harness is unchanged.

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
     - 8
   * - ``slv_hport_tags``
     - The last DRS beat for the watched tag goes to the link
     - 10
   * - ``slv_hport_tags``
     - The watched tag is accepted again in the cycle after its response
     - 9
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
   * - ``slv_trk_order``
     - A read held in the read lookup register transfers after its
       eviction's ``sf_trk_bi_done``
     - 9
   * - ``slv_trk_order``
     - A held read dropped from the read lookup register transfers after its
       eviction's ``sf_trk_bi_done``
     - 11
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
     - An RWD is granted at the debt floor of the arbiter
     - 6
   * - ``slv_qos_progress``
     - An RWD is granted in debt while the other host, refused, holds the
       round open with credit left
     - 4
   * - ``slv_qos_progress``
     - An RWD waits 15 cycles with room in the pool (weights up to 3)
     - 18
   * - ``slv_qos_progress``
     - A REQ waits while the other host is granted
     - 3
   * - ``slv_qos_progress``
     - A REQ is granted within its host's minimum while the entry charges
       fill the pool
     - 5
   * - ``slv_qos_progress``
     - A REQ of a host without a minimum is granted while the other host's
       minimums are at the QOS_MIN limits
     - 3
   * - ``slv_qos_bucket``
     - A regulated host spends two tokens in one cycle
     - 2
   * - ``slv_qos_bucket``
     - A host with a QOS_BURST of 0 is granted
     - 2
   * - ``slv_qos_bucket``
     - A host with a QOS_BURST of 0 is granted again after a grant
     - 3
   * - ``slv_qos_bucket``
     - After a grant, a token arrives in the cycle in which the refill sum
       reaches one token, and not a cycle earlier
     - 5
   * - ``slv_qos_bucket``
     - A grant leaves exactly one token and one refill of allowance, the
       least that the invariant allows
     - 2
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
   * - ``slv_sf_inclusion`` (``narrow_cover``)
     - The filter has cleared its sets
     - 5
   * - ``slv_sf_inclusion`` (``narrow_cover``)
     - A read gets ``SF_WAIT_BI``
     - 15
   * - ``slv_sf_inclusion`` (``narrow_cover``)
     - An RdS by the recorded owner proceeds
     - 16
   * - ``slv_sf_inclusion`` (``narrow_cover``)
     - A BIInv goes to a host that may hold the line
     - 18
   * - ``slv_sf_inclusion`` (``narrow_cover``)
     - An RdE is granted by ``sf_trk_bi_done``
     - 23
   * - ``slv_owner`` (``cover``)
     - An ADD completes and gives its block an owner
     - 17
   * - ``slv_owner`` (``cover``)
     - The losing host's read line is handed over while a MOVE of its block
       is running
     - 29
   * - ``slv_owner`` (``cover``)
     - A host write reaches memory
     - 37
   * - ``slv_owner`` (``cover``)
     - The gaining host reads data of the tenure that a MOVE gave it
     - 72
   * - ``slv_owner`` (``cover``)
     - The gaining host reads such data after a MOVE during which the losing
       host's read line was handed over
     - 72
   * - ``slv_owner`` (``move_cover``)
     - An ADD completes and gives its block an owner
     - 17
   * - ``slv_owner`` (``move_cover``)
     - The losing host's read line is handed over while a MOVE of its block
       is running
     - 31
   * - ``slv_owner`` (``move_cover``)
     - The gaining host reads data of the tenure that a MOVE gave it
     - 59
   * - ``slv_owner`` (``move_cover``)
     - The gaining host reads such data after a MOVE during which the losing
       host's read line was handed over
     - 59
   * - ``slv_sf_walk``
     - A report for set s + 1 arrives while set s is pending
     - 11
   * - ``slv_sf_walk``
     - Two sets are pending at once
     - 12
   * - ``slv_sf_walk``
     - A flush is done after one of its flush grants went to a pending set
     - 21
   * - ``slv_sf_walk``
     - As above, while a port reset keeps ``sf_hport_busy`` asserted
     - 21
   * - ``slv_sf_walk``
     - A flush is done after two neighbouring sets were pending at once
     - 23
   * - ``slv_sf_walk`` (``reset_cover``)
     - A host waits 3 or more cycles of its reset for its
       ``hport_sf_host_busy`` to fall, and its port is then released
     - 17
   * - ``slv_sf_walk`` (``reset_cover``)
     - Two hosts that share one pass see ``sf_hport_busy`` fall in the same
       cycle
     - 17
   * - ``slv_sf_walk`` (``reset_cover``)
     - A reset of an idle port, begun after the sets are cleared, that the
       port ends in the cycle after ``sf_hport_busy`` falls, as it does for a
       one-cycle reset request. Reset active is high for 14 cycles in the
       trace
     - 20

The ``reset_cover`` task also reaches the five flush cover points of the
walker's ``cover`` task, at the same steps. In the trace of the short reset,
the host joins a pass in the second cycle of reset active, the pass is
granted its 4 sets in every other cycle from the third, and ``sf_hport_busy``
falls 5 cycles after the last grant, once the last reset operation has left
s3. No lookup takes a slot from the pass. A cover run of a copy of the
harness (not kept) found no such reset of 13 cycles or fewer within 40 steps,
so 14 cycles is the shortest at 4 sets within that bound.

With a bucket that caps its level at QOS_BURST tokens, so at none for a
QOS_BURST of 0, the two cover points with a QOS_BURST of 0 are unreached and
the ``slv_qos_bucket`` cover task fails.

The ``slv_sf_inclusion`` cover task makes the hosts and the tracker eager:
host ports take each BIInv at once, hosts answer as soon as the host rules
allow, reads retire at once and the first allowed entry looks up. Those traces
are also allowed by the prove task, and the search is much shorter. Only the
last case (step 23) lies beyond the 20 steps of the ``prove`` task. The
``narrow_cover`` task uses the environment of the ``narrow`` task and reaches
that case at the same step, within the 24 steps of the ``narrow`` task.

The ``slv_owner`` cover task fixes every input to the one schedule described
under Assumptions, whose trace the ``prove`` and ``move`` tasks also allow, so
its steps are those of that trace rather than the earliest possible ones. The
task also checks the assertions along each trace it finds, and none failed.
The ADD and the losing host's read lie within the 31 steps of the ``prove``
task. The host write of this schedule (step 37) and the gaining host's reads
lie beyond them, and the reads lie in the ``move_cover`` schedule within the
60 steps of the ``move`` task. In the
``cover`` schedule the MOVE waits for a write that host 0 sent after the MOVE
was taken but before the revocation, so the gaining host's read comes later.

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
  is not proved. Of an eviction's hold, the proof covers only coherent reads
  and their lookups, so it does not show that a held entry never issues.
* One memory port is used. The depth is 12 cycles.

Data buffer (``formal/slv_dbuf_formal.sv``):

* The tracker allocates only the offered slot and releases a refused
  request's slot in the next cycle, as ``slv_trk`` does.
* Writers write each beat of a live, accepted slot once, and readers read
  only live, accepted slots. Write data is zero. DRS lines are taken only
  while offered.
* Poison and the error record path are not checked.

Grant stage (``formal/slv_qos_formal.sv``):

* Every host is unregulated (rate 0) and ``dcm_qos_hold`` is low, so token
  buckets are covered only by the bucket proof below. Minimums are free
  after reset and then held, with their sums within the QOS_MIN limits of
  the Register reference (1 entry and 2 slots at these sizes). The ``progress`` task sets them to 0,
  because PDR did not close its bounds with minimums in an hour.
* The 30-cycle write bound with minimums rests on the arbiter: a write goes
  in by the sixth cycle in which the pools accept it, and with minimums up
  to five cycles can pass between two such cycles, while frees reach the
  charge sum two cycles late. The REQ bound holds only while no host holds
  or is granted more than its minimums. Under traffic beyond the minimums,
  RWD grants with quick frees can keep the charge sum at the REQ limit, so
  reads are not bounded there.
* Queue heads stay valid until popped. Entries and slots are returned only
  if the host holds them, in any number and at any time.
* The reserve properties allow weights 0 to 3. The 16-cycle progress bound is
  proved only for weights 0 and 1. With weight 3, waits of 20 cycles are
  reachable within 25 cycles of reset, and the bound for weights above 1 is
  not proved.
* Weights do not change after reset, so the credit bounds are proved for
  fixed weights only. After a weight is written, a credit can lie outside the
  new bounds until it is spent or refilled.

Token bucket (``formal/slv_qos_bucket_formal.sv``):

* One bucket is proved at the widths that the grant stage gives it (RATE_W
  16, BURST_W 16, FRACTION_W 8). QOS_RATE and QOS_BURST take any value, 0
  included, and are held from the reset cycle on. A change of either
  setting is not covered.
* The spend stands in for the grant stage. It is at most 2, and for a
  regulated host a spend of 1 needs ``bucket_has_one`` and a spend of 2
  needs ``bucket_has_two``. An unregulated host spends at will. That the
  grant stage forms its spends this way was read from ``slv_qos.sv`` and is
  not proved.
* The refill and the bound are stated for a regulated host from the first
  cycle after reset, when the level is empty.

Snoop filter (``formal/slv_sf_formal.sv``):

The harness plays the tracker of one pipeline and three hosts. It keeps, for
each host and line, whether the host may hold the line and whether it owns
it. A host gets the line when its read is granted (a shared copy for RdS, an
owned one for RdE, none for RdNC) and loses it with its BIAck or an accepted
WrBack.

* ``NUM_PIPES`` is 1, so the pipeline bit of entries and tags is always zero.
  Port reset and block flush are never requested, so the walkers are not
  covered here. ``hport_sf_host_busy`` follows the harness's tracker entries
  alone, because the harness has no grant stage. The flush walker has its own
  proof, described below.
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

The ``narrow`` task runs the same assertions in a smaller environment, so
that it reaches a read completed by ``sf_trk_bi_done`` within its depth. The
filter keeps its 4 sets, and the harness is eager as in the cover task (host
ports take each BIInv at once, hosts answer as soon as the host rules allow,
reads retire at once and the lowest allowed entry looks up). Hosts send only
RdS and RdE, and a request is allocated only while fewer than two entries,
evictions included, are valid. WrBacks and RdNC therefore do not occur in that task, and its cover
task (``narrow_cover``) has only the five cover points that need no WrBack,
eviction or third request.

Snoop filter walkers (``formal/slv_sf_walk_formal.sv``):

The harness instantiates ``slv_sf_walk`` alone and plays the filter set
pipeline around it. The property is stated on the walker's ports, with one
pending bit per set:

* A set becomes pending in the cycle after ``lookup_walk_more_valid_s3`` is
  asserted with ``lookup_walk_more_set_s3`` equal to the set.
* It stops pending in the cycle after a flush grant on it, that is, a cycle in
  which ``lookup_walk_grant_s0`` and ``walk_flush_s0`` are asserted and
  ``walk_set_s0`` equals the set. Only a grant in a later cycle than the
  report counts, although the port rule never allows a grant in the cycle of
  a report.
* ``sf_dcm_flush_done`` must never be asserted while any set is pending.

The port rule that no walker grant comes in the cycle of a report is part of
the pipeline model here, so the proof takes it as given. In simulation
``walk_grant_not_at_report`` checks it against ``slv_sf_lookup``.

The environment is constrained as follows.

* The pipeline is modelled by a valid bit, the kind of operation (lookup,
  reset or flush) and the set in each of s1, s2 and s3. An operation starts
  at s0 only while no operation is in s1 or s3 and ``walk_init_active`` is
  low, as in ``slv_sf_lookup``.
* A lookup may take any such slot, and the walker is granted every such slot
  that no lookup takes while it offers (``walk_valid_s0``). The alternation of
  the real port (``walk_turn_q``) is not modelled, so lookups can pass the
  walker over without limit, which allows more schedules than the filter does.
* A flush operation may report further ways of its own set at s3, in any
  cycle the solver picks. Lookups and reset operations never report.
  ``lookup_flush_busy`` and ``lookup_reset_busy`` are asserted while an
  operation of their kind is in s1, s2 or s3.
* ``table_free_s0``, ``lookup_walk_block_busy``, ``table_walk_block_busy``,
  ``dcm_sf_flush_valid`` and ``dcm_sf_flush_block`` are free in every cycle.
  The flush request can therefore fall before the flush is done, which
  ``slv_dcm`` never does.
* Port resets are free as well. ``hport_sf_reset_active`` and
  ``hport_sf_host_busy`` of every host change in any cycle, so reset passes
  start, take slots ahead of the flush and end at any time. The reset tasks
  below hold them to the host port's rules.
* No fairness is assumed, and progress is not proved. A flush that never ends
  does not fail the proof. The flush proof also does not show that the first
  pass visits every set, that flush operations carry the right block, or that
  the clear after reset is correct.

The ``prove`` task uses 4 sets and 2 hosts, and the ``sets8`` task 8 sets and
8 hosts. The cover task uses the sizes of ``prove`` with ``smtbmc yices`` to
a depth of 24. A flush cannot start before the 4 sets are cleared, so the
first flush grant comes at step 6 at the earliest.

The ``reset``, ``reset_sets8`` and ``reset_cover`` tasks read the same harness
with ``SLV_SF_WALK_FORMAL_PORT`` defined, at the sizes of ``prove``, ``sets8``
and ``cover``. The define adds the port-reset properties and drives each
host's ``hport_sf_reset_active`` and ``hport_sf_host_busy`` as a host port
does. In the RTL, a port holds ``hport_sf_host_busy`` high while the host has
a request in the tracker and for GRANT_DRAIN_CYCLES (8) cycles after each REQ
or RWD grant, so a granted request counts before it reaches the tracker. The
harness does not model that. It assumes only the port's rules:

* Reset active is low in the reset cycle of the harness.
* A host's reset active falls only in a cycle after one in which
  ``sf_hport_busy`` of the host was low.
* While reset active stays high, ``hport_sf_host_busy`` never rises, because
  a port grants nothing in reset and its work in flight only drains. It may
  rise in the first cycle of reset active, for a request granted in the cycle
  of the reset request.
* Apart from these rules both signals are free, and the rest of the
  environment is that of the flush proof.

For each host the harness keeps one bit per set, built from the walker's
outputs and the harness's inputs only. A bit is set in the cycle after a
reset operation that carries the host is granted on its set (``walk_hosts_s0``
bit set, ``walk_flush_s0`` low, ``lookup_walk_grant_s0`` high). Every bit is
cleared in the cycle after one in which the host's reset active is low or its
``hport_sf_host_busy`` is high, and a grant in such a cycle does not count.
The host's pass has ended once every bit is set while ``lookup_reset_busy`` is
low, and counts as ended until reset active falls. The tasks assert that:

* ``sf_hport_busy`` is high in the first cycle of reset active, and in every
  cycle of reset active before the host's pass has ended.
* In a cycle where ``sf_hport_busy`` falls while reset active is high, every
  bit of the host is set and ``lookup_reset_busy`` is low.
* A granted reset operation carries only hosts whose reset active is high and
  whose ``hport_sf_host_busy`` is low.

The induction tasks read the harness with ``SLV_FORMAL_INDUCTION`` defined
as well and prove the same assertions by k-induction. ``sets8_induction``
has the size of ``sets8``, and ``reset_induction``, ``reset_sets8_induction``
and ``reset_sets16_induction`` have the sizes of ``reset`` and
``reset_sets8`` and 16 sets with 8 hosts. The define adds invariants that
read the walker's internal state, not only its ports, and asserts them with
the properties. Those on the flush walk read ``flush_state_q`` and
``flush_set_q``:

* While the walk runs (``FLUSH_WALK``), no pending set lies below
  ``flush_set_q``.
* In ``FLUSH_DRAIN`` and ``FLUSH_DONE`` no set is pending, and in
  ``FLUSH_DONE`` no flush operation is in s1, s2 or s3.

Those on the port resets read ``host_state_q``, ``pass_active_q``,
``pass_issued_q``, ``pass_set_q`` and ``pass_hosts_q``:

* While a pass is active, ``pass_hosts_q`` holds exactly the hosts in
  ``HOST_WALK``. Outside a pass no host is in ``HOST_WALK`` and
  ``lookup_reset_busy`` is low.
* A host outside ``HOST_IDLE`` had its reset active in the cycle before. A
  host in ``HOST_WAIT`` or ``HOST_WALK`` had ``sf_hport_busy`` high in the
  cycle before, and a host in ``HOST_WALK`` or ``HOST_CLEAN`` had
  ``hport_sf_host_busy`` low.
* A host in ``HOST_WALK`` has the bit of every set below ``pass_set_q`` set,
  and every bit once ``pass_issued_q`` is high.
* A host in ``HOST_CLEAN`` has every bit set and its pass counted as ended.
  If its ``sf_hport_busy`` was high in the cycle before, no pass is active.

Because they read the walker's registers, a change to the walker's state or
its encoding can fail these invariants while the properties still hold, and
the invariants must then follow the change. The ``abc pdr`` tasks do not
define ``SLV_FORMAL_INDUCTION`` and prove the properties alone. Six of the
invariants are each needed in ``reset_sets8_induction`` at its depth: those
on the pending sets during the walk and the drain, on ``pass_hosts_q``, on
the hosts in ``HOST_WALK`` outside a pass, and on the busy and the bits of a
host in ``HOST_WALK``. Each of the other nine can be left out alone, but not
all of them together.

Each induction task runs to a depth of 3 x SETS + 12 steps (24, 36 and 60,
and 36 for ``sets8_induction``). The clear after reset takes SETS cycles,
and the walker is granted at most every other cycle, so ``sf_hport_busy``
can first fall in a reset at step 3 x SETS + 5 (17, 29 and 53, the steps at
which ``smtbmc yices`` reached a cover point on that fall in a copy of the
harness). The base case therefore covers a whole first pass and 7 more
steps, and every walker fault under `Faults the proofs catch`_ fails in the
base case. With a smaller depth the induction would still close, but such a
fault could leave the task undecided.

The reset tasks do not show the following.

* That a port meets the rules above. In particular, that 8 cycles are enough
  for a granted request to reach the tracker's busy flag, and that the flag
  stays high until the request can no longer add the host to a line, are not
  proved here.
* That a reset operation removes the host from the lines of its set.
  ``lookup_reset_busy`` comes from the harness's pipeline model, and
  ``slv_sf_lookup`` and the table are not included.
* Progress. A pass that never ends keeps the port in reset without failing
  the proof.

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

The ``move``, ``move_cover`` and ``cover`` tasks narrow this environment to
one pair of commands. A private ADD of block 0 to host 0 is offered from
reset, a private MOVE of block 0 to host 1 is offered as soon as the ADD is
taken, and no command follows the MOVE. Sanitizes and flushes end at once.
Each host has one enabled range, which maps host blocks 0 to 3 to blocks 0 to
3, and uses one line, tag 0 for RdNC and tag 1 for WrNC. Host 1 sends nothing
until the MOVE is taken. Memory takes every AW, W and AR at once and answers
reads and writes at once with OKAY, lowest record first. Hosts take every NDR
and DRS line at once, read the lowest taken slot and write RWD data as soon
as it is moved. Host 0 sends its RdNC whenever its tag is free.

* In the ``move`` and ``move_cover`` tasks host 0 offers its WrNC only from
  the ADD's result until the MOVE is taken. A cover run of this schedule
  found no host write that reaches memory within 80 steps (the cause was not
  traced), so these tasks have no cover point for a host write.
* In the ``move`` task host 1 sends its RdNC at any time once the MOVE is
  taken. In both cover tasks it sends it whenever its tag is free once the
  MOVE has its result.
* In the ``cover`` task host 0 sends its WrNC whenever its tag is free. A
  WrNC sent after the MOVE is taken but before the revocation delays the
  MOVE until that write has completed, so the gaining host's read comes later
  than in ``move_cover``.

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
       ``rd_written``, ``offer_while_free``, ``free_reported``,
       ``busy_follows_slots``
   * - Reserve and progress
     - ``dv/chk/slv_qos_proof_chk.sv``
     - ``req_outside_reserve``, ``rwd_inside_pool``, ``rwd_progress``
   * - Arbiter credits
     - ``dv/chk/slv_qos_wrr_chk.sv``
     - ``credit_stays_bounded``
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
   * - Flush walker revisits
     - ``dv/chk/slv_sf_walk_chk.sv``
     - ``flush_done_after_revisits``, ``walk_grant_not_at_report``
   * - Token bucket rate bound
     - ``dv/chk/slv_qos_chk.sv``
     - ``regulated_rate_bound``, for each host of the grant stage

A few harness assertions have no concurrent counterpart yet. They were
found by reading each harness assertion against the checkers listed above,
``dv/chk/slv_dbuf_chk.sv``, ``dv/chk/slv_sf_chk.sv`` and
``dv/chk/slv_hport_chk.sv``. For the tracker and the grant stage the match
was made by the name, message and signals of each assertion.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Harness
     - Property without a concurrent assertion
     - Why
   * - ``slv_dbuf_formal.sv``
     - A slot is released at most once in a cycle (tracker and a reader
       together)
     - not written yet
   * - ``slv_dbuf_formal.sv``
     - The buffer's allocated flags equal the harness's own record of
       allocations and releases
     - the checkers read the buffer's flags and keep no record of their own
   * - ``slv_dbuf_formal.sv``
     - An offered slot lies in the offering pipeline's pool
     - only an allocated or released slot is checked for its pool
   * - ``slv_dbuf_formal.sv``
     - Each host's busy count equals its allocated slots plus its frees of
       the cycle before
     - the count is internal to the buffer, and ``busy_follows_slots``
       checks the busy flag that it drives
   * - ``slv_sf_formal.sv``
     - A WrBack that obeys the host rules is never refused
     - a testbench may send an illegal WrBack, so the checker allows
       ``SF_REFUSE``
   * - ``slv_sf_formal.sv``
     - ``SF_RETRY`` comes only while an eviction is live, and ``SF_EVICT``
       finds its victim in the set
     - not written yet
   * - ``slv_sf_formal.sv``
     - The walkers stay idle (``sf_hport_busy`` low)
     - holds only in the harness, which requests no port reset or flush
   * - ``slv_sf_walk_formal.sv``
     - The port-reset properties of the ``reset`` tasks: busy until the
       host's pass has ended, every set cleared and no reset operation in
       the pipeline when busy falls, and reset operations only for hosts in
       reset whose ``hport_sf_host_busy`` is low
     - not written yet
   * - ``slv_sf_inclusion_chk.sv``
     - ``owner_alone`` and the three grant checks
     - written as immediate assertions in the checker's clocked block, not
       as concurrent ones
   * - ``slv_qos_bucket_formal.sv``
     - A regulated host holds a token within ceil(256 / QOS_RATE) cycles of
       its last grant, and an unregulated bucket holds no token
     - not written yet. ``grant_within_bucket`` checks each grant against
       the checker's own bucket model, but not when the bucket reports a
       token
   * - ``slv_qos_bucket_formal.sv``
     - The two invariants of the ``refill`` and ``bound`` tasks
     - they relate the bucket's internal level to harness state
   * - ``slv_owner_formal.sv``
     - The memory port never has more than 4 reads or 4 writes outstanding
     - a limit of the harness's memory model, which has 4 records
   * - ``slv_owner_formal.sv``
     - The data of a DRS line is followed from memory through the slot
     - ``slv_owner_chk.sv`` trusts the slot named in the AXI id

``rwd_progress`` applies its 40-cycle bound only under the settings it was
written for (two hosts, one pipeline, unregulated hosts, weights up to 3, no
minimums, no hold), so it is silent at the shipped sizes.

Of the unit file lists in ``dv/unit/``, only the tracker's names a
``*_proof_chk.sv`` file (``slv_trk_proof_chk.sv``), so the other proof checkers
are included only in builds that read ``dv/chk/chk.f``. They have been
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
   * - ``slv_qos_progress`` reserve_induction
     - ``slv_qos_account``: REQ uses the RWD limit
     - FAIL at step 4 of the base case, a REQ is granted into the RWD reserve
   * - ``slv_qos_progress`` progress_induction
     - ``slv_qos``: a host's REQ head is always picked before its RWD head
     - FAIL at step 17 of the base case, an RWD head waits 16 cycles while
       the pool has room
   * - ``slv_qos_bucket`` refill
     - ``slv_qos_bucket``: the level is capped at QOS_BURST tokens, so a
       QOS_BURST of 0 is not taken as 1
     - FAIL at step 2, with QOS_BURST 0 and QOS_RATE 32768 the refill sum
       reaches one token and ``bucket_has_one`` stays low
   * - ``slv_qos_bucket`` cover
     - as above
     - FAIL, the two cover points with a QOS_BURST of 0 are unreached
   * - ``slv_qos_bucket`` refill
     - ``slv_qos_bucket``: the refill adds half of QOS_RATE
     - FAIL at step 2, at QOS_RATE 302 the refill sum reaches one token
       while the level holds 151/256 of one
   * - ``slv_qos_bucket`` refill
     - ``slv_qos_bucket``: the level resets to one token and is not emptied
       for an unregulated host
     - FAIL at step 1, an unregulated bucket holds a token
   * - ``slv_qos_bucket`` bound
     - ``slv_qos_bucket``: the level is capped two tokens above the burst
     - FAIL at step 2 on the invariant. A BMC run (``smtbmc yices``, depth
       24) of a copy of the harness without the invariant fails the bound at
       step 8, with three grants in the first seven cycles at QOS_BURST 1 and
       QOS_RATE 112
   * - ``slv_qos_bucket`` bound
     - ``slv_qos_bucket``: the level is capped one token above the burst
     - FAIL at step 2 on the invariant, although this bucket meets the
       bound (see `Induction`_). The BMC run without the invariant had not
       ended after 15 minutes
   * - ``slv_qos_bucket`` tracker
     - A copy of the harness whose stored difference resets one unit high
     - FAIL at step 1 of the base case, the rebuilt allowance differs from
       the plain one
   * - ``slv_sf_inclusion`` prove
     - ``slv_sf`` behind a wrapper (not kept) that reports a read's
       ``SF_WAIT_BI`` as ``SF_PROCEED`` and drops its ``sf_trk_bi_done``
     - FAIL at step 15, a read proceeds while another host holds its line
   * - ``slv_owner`` prove
     - ``slv_decode``: the owner mask is ignored
     - FAIL at step 29, host 0 receives a line of block 1 after an ADD gave
       the block to host 1 only
   * - ``slv_sf_walk`` prove
     - ``slv_sf_walk`` as it was before ``flush_revisit``: every report moves
       the walk position to the reported set
     - FAIL at step 36, a report for set 1 overwrites the step back to
       set 0, and the flush is done with set 0 pending
   * - ``slv_sf_walk`` sets8
     - as above
     - FAIL, the flush is done with a set pending (at step 110 in one run
       and step 77 in another, because the trace of ``abc pdr`` depends on
       its schedule)
   * - ``slv_sf_walk`` prove
     - ``slv_sf_walk``: ``flush_settled`` ignores ``lookup_flush_busy``
     - FAIL at step 31, the flush is done while a flush operation is still
       in the pipeline, and its report comes too late
   * - ``slv_sf_walk`` reset
     - ``slv_sf_walk`` as it was before busy followed reset active, with
       only its host busy input renamed: busy comes from the state alone
       (``HOST_WAIT`` or ``HOST_WALK``), and a reset that falls in
       ``HOST_WAIT`` returns to ``HOST_IDLE``
     - FAIL at step 1, ``sf_hport_busy`` is low in the first cycle of reset
       active
   * - ``slv_sf_walk`` reset_sets8
     - as above
     - FAIL at step 1, as above
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - as above
     - FAIL at step 1, as above
   * - ``slv_sf_walk`` reset
     - ``slv_sf_walk``: a host joins a pass while its ``hport_sf_host_busy``
       is high
     - FAIL at step 6, a reset operation carries a host whose busy is high
   * - ``slv_sf_walk`` reset_sets8
     - as above
     - FAIL at step 10, as above
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - as above
     - FAIL at step 6 on the hosts of a reset operation, and at steps 10
       and 18 on the invariant that a host in ``HOST_WALK`` had its busy
       low
   * - ``slv_sf_walk`` reset
     - ``slv_sf_walk``: the pass ends once its last set is offered, before
       that set is granted
     - FAIL at step 15, ``sf_hport_busy`` falls while set 3 has had no
       reset operation
   * - ``slv_sf_walk`` reset_sets8
     - as above
     - FAIL at step 30, as above with a set left out
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - as above
     - FAIL at steps 15, 27 and 51, as above
   * - ``slv_sf_walk`` reset
     - ``slv_sf_walk``: the pass ends without waiting for
       ``lookup_reset_busy``
     - FAIL at step 14, ``sf_hport_busy`` falls while a reset operation is
       still in the pipeline
   * - ``slv_sf_walk`` reset_sets8
     - as above
     - FAIL at step 27, as above
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - as above
     - FAIL at steps 14, 26 and 50, as above
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - ``slv_sf_walk``: the pass ends one set early, with
       ``pass_issued_q`` set when the last set but one is granted
     - FAIL at steps 11, 23 and 47 on the invariant that a host in
       ``HOST_WALK`` has the bits of the granted sets
   * - ``slv_sf_walk`` reset and reset_sets8
     - as above
     - FAIL at steps 16 and 28, ``sf_hport_busy`` falls while the last set
       has had no reset operation
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - ``slv_sf_walk``: the highest host is left out of ``pass_hosts_q``
     - FAIL at steps 6, 10 and 18 on the invariant on ``pass_hosts_q``
   * - ``slv_sf_walk`` reset and reset_sets8
     - as above
     - FAIL at steps 17 and 32, ``sf_hport_busy`` of that host falls
       before every set of the host is cleared
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - ``slv_sf_walk``: ``sf_hport_busy`` is low in ``HOST_WALK`` once
       ``pass_issued_q`` is high
     - FAIL at steps 13, 25 and 49, ``sf_hport_busy`` falls before the
       pass has ended, with a reset operation still in the pipeline
   * - ``slv_sf_walk`` reset and reset_sets8
     - as above
     - FAIL at steps 16 and 28, as above
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - ``slv_sf_walk``: a host in ``HOST_WAIT`` that did not join moves to
       ``HOST_CLEAN`` at the end of the pass
     - FAIL at steps 17, 29 and 53, ``sf_hport_busy`` of that host falls
       before every set of the host is cleared
   * - ``slv_sf_walk`` reset and reset_sets8
     - as above
     - FAIL at steps 17 and 29, as above
   * - ``slv_sf_walk`` reset_induction, reset_sets8_induction and
       reset_sets16_induction
     - ``slv_sf_walk``: a host in ``HOST_WAIT`` that did not join moves to
       ``HOST_WALK`` at the end of the pass
     - FAIL at steps 17, 29 and 53 on the invariant that no host is in
       ``HOST_WALK`` outside a pass
   * - ``slv_sf_walk`` reset
     - as above
     - FAIL at step 38, ``sf_hport_busy`` of that host falls before every
       set of the host is cleared
   * - ``slv_sf_walk`` reset_sets8
     - as above
     - No result, stopped at its limit of 720 s
   * - ``slv_sf_walk`` sets8_induction
     - ``slv_sf_walk`` as it was before ``flush_revisit``
     - FAIL at step 16 on the invariant that no pending set lies below
       ``flush_set_q``
   * - ``slv_sf_walk`` sets8_induction
     - ``slv_sf_walk``: ``flush_settled`` ignores ``lookup_flush_busy``
     - FAIL at step 26 on the invariant that no flush operation is in the
       pipeline in ``FLUSH_DONE``

The bucket faults are deliberate test bugs, made only in a copy of the tree
under the build folder, as is the harness fault of the ``tracker`` task.
Against the first of them the ``bound`` and ``tracker`` tasks pass, because a
host with a QOS_BURST of 0 is then never granted.

The snoop filter fault sits at the unit's ports rather than in a copy of the
RTL. The walker faults were run with ``sby`` directly on a copy of the tree
that held the faulty ``slv_sf_walk.sv``. ``abc pdr`` does not look for the
shortest trace. A BMC run (``smtbmc yices``) of the ``prove`` task against the
walker before ``flush_revisit`` fails at step 21. The filter's ``narrow`` task and the owner-set ``move`` task have not
been run against a fault.

The faults of the induction tasks were run in the same way, each task at
its own depth. Because the base case of ``smtbmc`` is a BMC run, its step is
the first at which any assertion fails, and where that is an invariant the
table names it. In a run of each such fault with ``smtbmc --keep-going`` at
8 sets, a property failed later within the depth of 36 steps: the flush
assertion at steps 33 and 28 for the two flush faults, the assertion on the
hosts of a reset operation at step 10 for the busy host that joins, and
``sf_hport_busy`` before the pass has ended at steps 27 and 29 for the pass
that ends one set early and the host left out. The host moved to
``HOST_WALK`` at the end of a pass failed only invariants within the 36
steps.

Every walker fault is a deliberate test bug, made only in such a copy. In the
``reset`` and ``reset_sets8`` runs, the faults that end a pass once its last
set is offered or without waiting for ``lookup_reset_busy`` also fail the
assertions at the fall of ``sf_hport_busy``, in the same step. The busy host
that joins and the walker before busy followed reset active were run again
against copies of the harness (not kept) with fewer assertions. With the
assertion on the hosts of a reset operation removed, the fault that joins a
busy host fails at step 18, when busy falls with no set cleared. With the two
busy assertions removed as well, the walker before busy followed reset active
fails at step 3. There a reset of one cycle is released at once, and a second
reset sees ``sf_hport_busy`` fall in its first cycle.
