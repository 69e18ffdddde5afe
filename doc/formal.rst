Formal proofs
=============

Four SymbiYosys jobs prove the ordering and ownership rules of the host port,
the grant stage, the tracker and the data buffer at a small size. Each unit is
proved alone inside a harness (``formal/slv_<unit>_formal.sv``) that drives
its inputs freely under the assumptions listed below, keeps shadow state built
from the unit's ports, and states each property as an immediate assertion of
one expression. Yosys reads the sources with ``read_slang``, which accepts no
implication or sequence operator, so every property is also written as
concurrent SVA in a bound checker that Verilator runs in simulation.

The proof size follows the architecture: one request pipeline, two host
ports, 4 tracker entries, 4 buffer slots in one bank, and a reserve of 1 entry
for RWD messages and 1 for evictions.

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
       WrBack
     - ``slv_trk``
     - ENTRIES 4, NUM_HOSTS 2, NUM_MPORTS 1, every filter lookup answered
       with ``SF_PROCEED``
     - smtbmc yices
     - bounded
     - 10
     - PASS
     - 838 s on a loaded machine
   * - A valid entry is not allocated again, the valid entries are exactly
       the live requests, charged entries equal valid entries plus reported
       frees, and the occupancy count equals the valid entries
     - ``slv_trk``
     - as above
     - smtbmc yices
     - bounded
     - 10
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

Run times per task from one run of ``make formal``, which took 11 minutes
26 seconds in all:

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
     - prove 91 s, cover 2 s
   * - ``slv_dbuf_slots``
     - prove, cover
     - prove 5 s, cover 3 s
   * - ``slv_qos_progress``
     - reserve, progress, cover
     - reserve 12 s, progress 199 s, cover 2 s

The tracker and host port proofs are bounded. An ``abc pdr`` run of the
tracker proof was stopped after about 8 minutes without a result, and the host port proof has
been run as BMC only. Each depth keeps its job well inside 10 minutes on a
shared machine. The cover statements below show that these depths reach a
full tracker, an entry issued after an older entry of its line has woken, and
a tag answered and accepted again.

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
     - A non-WrBack entry issues while an older entry of its line is still
       valid
     - 4
   * - ``slv_trk_order``
     - A WrBack issues while an older entry of its line has not woken
     - 4
   * - ``slv_trk_order``
     - A request is allocated into the last free entry
     - 4
   * - ``slv_trk_order``
     - A free is reported while three entries are valid
     - 5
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
  (allocations minus reported frees) are fewer than ENTRIES, with a slot
  offered, and with a host and tag pair that no live entry holds.
* Line hashes take two values and tags four per host. Payload fields
  (memory line, DPA line, block, slot) are zero. The compare logic is the same
  for every value, and two hash values give both matching and non-matching
  lines.
* Memory completions come only for issued entries, once each, and NDRs are
  taken only while offered.
* The rule that a WrBack makes the unissued entries of its line wait for it
  is not proved, and coherent requests are treated as the tracker treats them
  today, without the snoop filter.
* One memory port is used. The depth is 10 cycles.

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

``rwd_progress`` applies its 40-cycle bound only under the settings it was
written for (two hosts, one pipeline, unregulated hosts, weights up to 3, no
minimums, no hold), so it is silent at the shipped sizes.

The unit file lists in ``dv/unit/`` do not yet name the ``*_proof_chk.sv``
files, so only builds that read ``dv/chk/chk.f`` include them. They have been
run with the tracker testbench at proof size (random, r1, wrback and refused
cases), the reduced data buffer testbench and the host port smoke test, and
no assertion fired. ``slv_qos_proof_chk.sv`` has passed lint only, because the
grant stage has no testbench yet.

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
     - FAIL at step 4, a younger read issues before entry 0 wakes
   * - ``slv_dbuf_slots`` prove
     - ``slv_dbuf``: every host or memory port read counts as a free
     - FAIL at step 4, a free is reported for a read that releases nothing
   * - ``slv_qos_progress`` reserve
     - ``slv_qos_account``: REQ uses the RWD limit
     - FAIL at step 4, a REQ is granted into the RWD reserve
