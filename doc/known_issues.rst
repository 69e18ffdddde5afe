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
   * - Directed top-level test of case S5
     - Planned. The grant-stage unit tests cover the per-host slot minimum.
   * - Replacement mutant rows
     - The table holds rows M001 to M030. Rows whose line has moved or gone
       (``make mutants`` prints them as ``line-gone``) leave the run, and
       replacement rows for their units have not been drawn yet, so fewer
       than thirty mutants run.
   * - Snoop filter inclusion proof at small size
     - The harness ``formal/slv_sf_inclusion.sby`` is in the tree, but no run
       of it has reached a result that counts. An earlier form of it reached
       none of its cover points within its depth, because the clear after
       reset outlasted the depth, so its pass was vacuous. The committed form
       (bounded at depth 79) has not been run to its end. It is not in
       ``make ci``.
   * - Tests that kill mutants M021, M022, M023 and M028
     - These deliberate test bugs survive the unit tests of the host port and
       the memory port. They are listed with their reasons in
       ``dv/mutants/known_survivors.tsv``, and ``make mutants`` reports them
       without failing. M021 and M022 change reset values that appear to be
       overwritten before use, which has not been proved with eqy. M023
       starts a host port in its port-reset state after a global reset, and
       M028 takes the pointer movement out of the memory port's read
       arbiter.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``private_random_s1`` to ``_s3``, ``private_random_reduced_s1`` and
       ``_s2``
     - After a deliberate credit overrun the port returns a credit, and the
       next REQ that the host sends with it finds ready low. With overrun
       injection switched off (``+overruns=0``) every seed passes.
   * - ``move_mid_traffic``
     - The test expects data for requests of the losing host that were sent
       before the MOVE's command write. The Interface specification lets the
       device refuse such a request with an access error, so the test must be
       brought in line with it.
   * - ``sanitize_full_block``
     - Not run to completion. A 256 MB block needs at least 2,097,152 cycles
       of sanitize writes, and the test list caps the run at 30,000 cycles
       (``+max_cycles``), where the testbench's cycle limit ends it.
   * - ``hport_rate_rwd``
     - The RWD channel of one port moves 0.667 beats a cycle in steady state
       against one a cycle. See ``slv_hport`` under Weaknesses.
   * - ``ras_scrub_reenable_inside``
     - Clearing ENABLE while a scrub read is in flight does not return the
       position to the first line, because the scrub looks at ENABLE only
       between reads.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 450 MHz clock (``make synth``, slow corner, before placement)
     - Worst setup slack of data paths -535.6 ps, total -795 ns. The worst
       path runs from the data buffer's DRS candidate pick through the host
       port's take into the bank read arbitration, which the RTL does in one
       cycle. It must be cut with a register in the RTL.

Not run
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - ``make pnr``
     - Not finished. The reduced build synthesizes to 162,119 cells, above
       the 40,000 of a whole-block run, so ``make pnr`` takes it unit by unit.
       A first run stopped at clock tree synthesis of ``slv_hport``, because
       repairing hold at every input pin hit the resizer's buffer limit. The
       minimum input delay now counts the sender's clock insertion delay. A
       second run of ``slv_hport`` (as it stood before the filter landed)
       placed, built the clock tree and globally routed it with no setup or
       hold violation at the slow corner (worst setup slack 448 ps, 24,087
       cells), and was stopped during detailed routing. No unit has reached
       a routed, DRC-clean result. The gate-level reset check also needs a
       testbench in ``dv/gate/``, which is not written.
   * - ``make synth``
     - Not run since the snoop filter landed, so the flip-flop count and the
       timing figure in Missed targets are of the design before it.
   * - ``make coverage``
     - Not run, and it does not yet read the test plan's cover points.
   * - ``make formal`` in CI
     - Passes when run by hand (Formal proofs) but is not part of ``make
       ci`` yet.

Weaknesses found by reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - ``slv_hport``
     - Each of its error sources keeps one pending report. A second duplicate
       tag or overrun from the same source before the first is sent replaces
       it, and the loss is not counted.
   * - ``slv_hport``
     - The RWD channel of one port moves 0.667 beats a cycle in steady state
       (``hport_rate_rwd``), below one a cycle. Four RWD credits cover a
       12-cycle turnaround of the port's line buffer. Six lines would reach
       one beat a cycle.
   * - ``slv_sf``
     - At the test block size of 64 KB and 1,024 sets the set index covers
       the whole block offset, so half of each pipeline's sets are never
       used. The shipped block size of 256 MB is not affected.
   * - ``slv_sf``
     - Not synthesized or timed yet. The decide stage (way select, decision
       and new set in one cycle) is the likely critical path.
   * - ``slv_sf``
     - If no decoder range of a host holds a block, a BIInv for a line of the
       block goes out with a wrong address. The registers keep the ranges of
       a host that owns a shared-coherent block from changing.
   * - ``slv_sf``
     - The condition of flush completion that no flush operation is still in
       the set pipeline has no test that fails without it.
   * - ``slv_mport``
     - A host write that finds no free place in the write pool blocks the
       reads behind it in that pipeline's input queue, which can stall the
       tracker's issue register (50 to 85 cycles per port in 12,000 in
       ``private_accept``). The unit has about 645 lines of logic and should
       be split.
   * - ``slv_trk``
     - The order proof ties every filter lookup to ``SF_PROCEED``, so the
       eviction path is covered by the unit and top-level tests only.
   * - ``slv_dbuf``
     - A second write to a beat that is already written is not refused in the
       RTL. Only the bound checker catches it.
   * - ``slv_qos``
     - If the per-host minimums add up to more than a pool minus its
       reserves, that pipeline stops granting. The registers do not refuse
       such a setting.
   * - ``slv_ras``
     - A sanitize write error record carries the first line of the block on
       that port, not the failing line.
   * - Formal proofs
     - The tracker proof is bounded at depth 10 and the host port proof at
       depth 16. The write-back progress proof holds for arbiter weights 0
       and 1 only, with every host unregulated.
