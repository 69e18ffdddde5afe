Known issues
============

This list holds every feature that is not built yet, every test that fails
and every target that is missed, one line and a reason each. A test listed
here stays in the test lists with the ``xfail:`` prefix, so it runs and its
result is printed, but it does not fail ``make test``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Tests that kill some mutants
     - These deliberate test bugs survive the unit tests named in their rows
       of the mutant table: M048, M054, M062 and M063. They are listed with
       their reasons in ``dv/mutants/known_survivors.tsv``, and
       ``make mutants`` reports them without failing. M062 changes a reset
       value that is overwritten before any reader can see it (as M045 did
       before its line moved), M063 changes a reset value that is loaded
       again before it is read, M048 changes a payload only while its valid
       is low, and M054 sizes an arbiter for a fourth requester that never
       requests.
   * - Gaining host's read in the owner-set proof
     - The owner-set proof (``formal/slv_owner.sby``) is bounded at depth 31.
       Its cover task reaches a read by the gaining host after a MOVE at
       step 73 of a scripted trace, so such reads are reachable, but they lie
       beyond the proof's depth and are not proved. A deeper run is out of
       reach, because the run time of ``abc bmc3`` triples with each step from
       step 28, and an ``abc pdr`` run proved none of the assertions in 19
       minutes. The host ports, the snoop filter, the RAS unit and the
       registers are stand-ins in its harness. The same property runs at full
       size in every top-level test through ``dv/chk/slv_owner_chk.sv``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``sanitize_full_block``
     - Not run to completion at the top level. A 256 MB block needs at least
       2,097,152 cycles of sanitize writes, and the full-size top-level model
       simulates 28 to 160 cycles a second, so the test list caps the run at
       30,000 cycles (``+max_cycles``). The unit tests
       ``ras_sanitize_full_block`` and ``ras_sanitize_full_block_1way``
       sanitize a whole 256 MB block and check every line from the memory
       port side.
   * - ``port_rate_drs_reduced``, ``port_rate_rwd_reduced``,
       ``port_rate_ndr_reduced``
     - The reduced build's 64 tracker entries and 64 slots cannot cover the
       memory model's 80-cycle latency at one line every two cycles, so the
       port measures 0.971, 0.960 and 0.582 a cycle. With ``+latency=40`` all
       three reach 1.000. The full build measures 1.000 on each channel.
   * - ``qos_min_reserve``
     - With host 0 stopped, the pools full at a memory latency of 500 cycles
       and per-host minimums set, host 6 (weight 4) gets 69.9% of its
       weighted share against 90%. A minimum reserves pool room, not grant
       bandwidth, so a host below its minimum is granted while heavier hosts
       wait. The specification does not say whether minimums may shift
       shares.
   * - ``qos_full_supply_pool``, ``qos_full_supply_loop``
     - Grant-stage unit tests. With the pools full, or with a credit loop of
       16 cycles for REQ and 28 for RWD, a host of weight 4 falls to 88.2% and
       87.0% of its weighted share. A new round carries at most one round of
       unused grants over, and a cap of four rounds reached about 90% in a
       model of the arbiter. The top-level test ``qos_weighted_share`` passes
       (worst host 92.3%).
   * - ``qos_weighted_share_s4``
     - With seed 4, host 7 (weight 4) gets 89.4% of its weighted share in its
       worst 8,192-cycle window, against 90%, and 397 of 32,769 windows fall
       short. Seeds 1 to 3 pass (worst hosts 92.3%, 91.1% and 92.9%). The
       shortfall is taken to be the grant stage's, as in
       ``qos_full_supply_loop``, which has not been shown.
   * - ``load_class_random_reduced_s22``
     - At a memory latency of 250 cycles the test's twelve rounds, which have
       a fixed length in cycles, carry 4,573 to 5,826 transactions, under the
       test's own floor of 8,000. Every load class check passes.
   * - ``coherent_hit_rate_4way_reduced``
     - With the shared block on both memory ports, RdS hits are accepted at
       0.241 a cycle per pipeline against 0.5, for the entry-pool reason given
       for ``coherent_hit_rate_reduced``.
   * - ``coherent_private_mix``
     - Beside RdS hits at 0.668 a cycle, the private delivery of four hosts
       falls to 0.655 from 0.719 lines a cycle alone (91%, and the test asks
       for 97%, a figure of its own that no document states). The hit reads
       fill the entry pools of both pipelines, so every REQ head of pipeline 0
       is refused in 43% of cycles, and they keep the data buses of memory
       ports 0 and 1 busy 97% of the time. The private hosts whose blocks lie
       on those two ports lose 16%, the others keep 97 to 98%.
   * - ``coherent_hit_rate_reduced``
     - RdS hits are accepted at 0.239 a cycle per pipeline against 0.5. The
       grant stage refuses every REQ head in 76% of cycles, because the 26
       entries left for REQ in each reduced pipeline (32 less the eviction
       and RWD reserves) are each held about 105 cycles, of which 90 are in
       the memory port and memory. That allows at most 26 / 105 = 0.25 a
       cycle. The seed also gives the shared block one interleave way, and
       one memory port's data bus carries 0.5 lines a cycle for both
       pipelines together.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - Ten minutes for lint, elaboration and tests on a clean checkout
       (``.ci/run``)
     - Best figure 876 seconds, after the builds were shared between tests
       and short runs compiled without optimisation. The top-level testbench
       takes 5 to 12 minutes to compile with Verilator, and the suite has
       grown since. Missed after two attempts.

Not run
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - ``make pnr``
     - Not finished. The reduced build synthesizes to 258,719 cells, above
       the 40,000 of a whole-block run, so ``make pnr`` takes it unit by unit.
       The latest run of ``slv_hport``, on a revision before this list's
       host port changes, placed it, built the clock tree, repaired hold with
       996 buffers and routed it globally with no setup or hold violation at
       the slow corner (clock slack 432.8 ps). It was stopped in the first
       pass of detailed routing, with 2,819 violations at 70% of that pass. No unit has reached a
       routed, DRC-clean result, so the layout target is missed after two
       attempts. The gate-level check (``make gate``) passed on the
       synthesized netlist of a revision before this list's host port
       changes, as described in Verification, Gate-level check.
   * - ``make synth``
     - Not run on the landed RTL, so neither the flip-flop limit nor the
       450 MHz clock is shown for it. The last run was on the revision with
       this list's data buffer and memory port changes, before the host
       ports' shared header stores and link credit registers. It counted
       101,580 flip-flops, over the limit of 100,000, met setup at 450 MHz
       before placement with 23.9 ps to spare (worst path into a host port's
       RWD credit account through the data buffer's write arbiters), and had
       a worst hold slack of -1.6 ps at a register-file write port with an
       ideal clock. The header stores take a synthesis of ``slv_hport`` alone
       from 6,247 to 5,522 flip-flops per port, which would put the design
       near 95,800. Earlier runs measured -535.6 ps, +59.2 ps (before the
       six-line RWD buffer) and -79.9 ps (with it, before the data buffer
       change).
   * - ``make coverage``
     - Not run, and it does not yet read the test plan's cover points.
   * - ``make formal`` and ``make model`` in CI
     - Both pass when run by hand (Formal proofs, Coherence models) but are
       not part of ``make ci``. ``make model`` needs rumur, which ``.ci/run``
       does not install.

Weaknesses found by reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - ``slv_hport``
     - Each error source keeps one pending event and record. A second
       duplicate tag or overrun from the same source before the first is
       sent replaces it. The protocol error counters count every one.
   * - ``slv_hport``
     - The RWD rate of one beat a cycle rests on a 12-cycle turnaround of the
       port's six-line buffer. One more cycle between grant and move would
       take it below one beat a cycle.
   * - ``slv_sf``
     - At the test block size of 64 KB and 1,024 sets the set index covers
       the whole block offset, so half of each pipeline's sets are never
       used. The shipped block size of 256 MB is not affected.
   * - ``slv_sf``
     - If no decoder range of a host holds a block, a BIInv for a line of the
       block goes out with a wrong address. The registers keep the ranges of
       a host that owns a shared-coherent block from changing.
   * - ``slv_mport``
     - A host write that finds no free place in the write pool blocks the
       reads behind it in that pipeline's input queue, which can stall the
       tracker's issue register (50 to 85 cycles per port in 12,000 in
       ``private_accept``).
   * - ``slv_trk``
     - The order proof's filter stand-in gives every outcome the filter
       allows, but the proof does not check that an eviction holds the older
       entries of its victim's hash that had not passed the filter, and it
       proves no progress, so an entry left waiting after ``SF_RETRY`` would
       not fail it. EVICT_RESERVE is 1 in the proof, so two live evictions
       are not explored there.
   * - ``slv_trk``
     - The filter's ready reaches the payload RAM's read arbiter and address
       through the lookup register's refill in the same cycle. This path has
       not been timed.
   * - ``slv_sf``
     - Not timed yet. The decide stage (way select, decision and new set in
       one cycle) is the likely critical path.
   * - ``slv_dbuf``
     - A second write to a beat that is already written is not refused in the
       RTL. Only the bound checker catches it.
   * - ``slv_ras``
     - A sanitize write error record carries the first line of the block on
       that port, not the failing line, as the Register reference states.
   * - Formal proofs
     - The tracker proof is bounded at depth 12, the host port proof at depth
       16, the filter inclusion proof at depth 20 and the owner-set proof at
       depth 31. The filter proof reaches nine of its ten covers within its
       depth, and a read completed by ``sf_trk_bi_done`` first occurs at step
       23. The write-back progress proof holds for arbiter weights 0 and 1
       only, with every host unregulated.
   * - Top-level checks
     - The capacity random tests exempt writes that may belong to a block's
       new tenure (including those of a host in both the old and new owner
       sets) from the check that a host write lands after its line's sanitize,
       and reads by such hosts accept data of either tenure. The coherent
       variant stops new coherent requests during each ADD and MOVE, so only
       requests already in flight meet those commands.
   * - Top-level checks
     - ``coherent_hit_rate`` reaches 0.500 a cycle per pipeline because its
       seed gives the shared block two interleave ways. With one way it
       measures 0.25, the limit of one memory port's data bus, so the test
       measures the filter only when the memory side is wide enough.
   * - Top-level checks
     - The load class check allows the class of any cycle in the last four
       before a response (``+load_lag``), and its upper bound is loose, so it
       catches a class that is too high only on a nearly idle device. Most
       top-level tests run one seed.
