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
   * - Snoop filter and back-invalidation (``slv_sf``)
     - Not written yet. Shared-coherent blocks are ordered like private ones
       and no BIInv is ever sent, so two hosts that cache one shared line can
       read stale data. Until it lands, only private blocks are safe. The
       rules the unit must follow are settled in Coherence models.
   * - Port-reset and block-flush walkers of the filter
     - Part of the snoop filter. A port reset and a RELEASE of a coherent
       block finish without them.
   * - Directed tests of findings R2, R3, R6, R7 and of cases S1, S2, S5
     - They need the snoop filter, except S5, which is planned as a top-level
       test. The models cover R2, R3, R4, R6, S1 and S2.
   * - Two of the thirty mutant rows
     - The rows of the snoop filter are drawn when its own tests first pass.
       28 rows are in the table now. Rows M003 and M004 have left it because
       a later edit moved their lines.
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
     - Not yet run to completion. At about 1,000 simulated cycles a second,
       sanitizing a 256 MB block takes about an hour, past the per-test
       time-out of ``make test``.
   * - ``mport_full_ras_busy``
     - A sanitize write can wait more than eight cycles while both places of
       the memory port's write queue hold host writes whose data has not yet
       reached the data buffer.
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
     - Not run. The full-size synthesis has 819,044 cells, so the reduced
       build is expected to exceed the 40,000 cells of a whole-block run. The gate-level reset check that it includes also needs a
       testbench in ``dv/gate/``, which is not written.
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
     - A host port returns at most one DRS line every three cycles.
   * - ``slv_hport``
     - The NDR and BISNP take signals depend combinationally on the link's
       ready.
   * - ``slv_dbuf``
     - A second write to a beat that is already written is not refused in the
       RTL. Only the bound checker catches it.
   * - ``slv_mport``
     - Writes issue in order and each waits for its slot data, so a write
       whose data is late holds up later writes and sanitize writes at that
       port.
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
