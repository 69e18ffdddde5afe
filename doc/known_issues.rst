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
   * - Mutants that no test can kill
     - These deliberate test bugs survive the tests named in their rows of
       the mutant table: M021, M045, M048, M054, M062, M063, M067, M096, M116,
       M121 and M142. Every run of ``make mutants`` proves each of them equivalent
       to the unchanged sources, as described in the Build flow under
       Mutants, so no test can kill them. M121 is proved only while the
       memory returns the two R beats of a burst one after the other, as the
       Interface description (Memory port) asks. M142 is proved at full
       size only. The reasons are in
       ``dv/mutants/known_survivors.tsv``.
   * - Mutant M071 cannot be brought back
     - M071, on the host port egress, survived its test in one run and then
       left the table when its line moved, before the table was committed
       with it. Its fault is not on record, so it could not be put back on
       the line that now does its job, and why it survived is not known.
   * - Limits of the mutant checks
     - ``slv_rr_bound_chk`` catches a data buffer bank arbiter without
       round-robin (M105) only at reduced size, because no full-size test
       makes one requester lose its bank eleven times. The memory port write
       arbiter carries the same check, but no mutant changes it.
       ``slv_qos_wrr_chk`` cannot see a grant stage that never refills its
       credits, so only the fairness tests catch M046. That M121's proof
       still catches a fault under its R beat order was shown once, with
       trial faults outside the table, and no run repeats it. ``hport_smoke``
       checks that a BIRSP overrun is logged once over two waiting cycles
       only, because the port returns its first credit one cycle after it
       opens. The equivalence proofs sample ``rst_n`` once a cycle. The rows
       of a shared faulty copy are judged against that copy with no fault
       selected, not against the unchanged sources, so a fault in the
       selection itself would show only as a baseline failure. The survey
       tries only the unit tests of a row's unit, so no row names a top-level
       test, and it ranks tests by one CPU measurement each on a loaded
       machine, so a row may name a test that is not the very cheapest. A
       shared copy that fails to build reports every one of its rows as
       no-build rather than retrying them one by one.
   * - Proof time-outs
     - ``scripts/run_formal.py`` ends a task at its limit by killing the
       process group of its sby process, but sby starts each solver in a
       process group of its own. The solver therefore runs on until it next
       writes to its closed pipe, and its CPU time is not counted. The task
       still fails. The walker's ``reset_sets8`` task, which only
       ``make formal`` runs, uses ``abc pdr`` with its anytime schedule, so
       its run time follows the machine's load. In six runs of it alone with
       ``sby``, two at a time at a load average of 7 to 16, it passed four
       times in 100 s to 281 s of CPU time, and twice it had no result when
       it was stopped after 900 s of wall clock, above its limit of 720 s.
   * - Gaining host's read in the owner-set proof
     - The owner-set proof (``formal/slv_owner.sby``) covers the gaining
       host's reads after a MOVE only in its ``move`` task, to depth 60, which
       fixes the timing of the losing host, memory and the commands to one
       schedule. With those inputs free, as in the ``prove`` task, the proof is
       bounded at depth 31, and the gaining host's read (step 59 of the
       ``move_cover`` trace) lies beyond it. That depth took 1,046 s in
       ``make formal``, the run time of ``abc bmc3`` grows two to three times
       with each step from step 28, and an ``abc pdr`` run proved none of the
       assertions in 19 minutes. Answering memory in the next cycle and ending
       every sanitize at once, with hosts and commands free, did not help:
       that variant reached step 28 after 556 s. The host ports, the snoop filter, the
       RAS unit and the registers are stand-ins in its harness. The same
       property runs at full size in every top-level test through
       ``dv/chk/slv_owner_chk.sv``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``port_rate_drs_reduced``, ``port_rate_rwd_reduced``,
       ``port_rate_ndr_reduced``
     - The reduced build's 64 tracker entries and 64 slots cannot cover the
       memory model's 80-cycle latency at one line every two cycles, so with
       64 KB blocks the port measures 0.948 to 0.990, 0.960 to 0.983 and 0.597
       to 0.666 a cycle, with the built model run at ``+seed=1`` to
       ``+seed=48``. With ``+latency=40`` DRS and RWD reach 1.000 at every one
       of these seeds, and NDR 0.999 to 1.000. The full build measures 1.000
       on each channel.
   * - ``qos_rate_limit``
     - At full size the bursts that hosts 3 and 5, which read and write, send
       to memory exceed their rate by 5.66 (rate 24/256, burst 2) and 6.53
       (rate 28/256, burst 3) in their worst intervals, against 4.31 and 5.53
       allowed (``make test TESTS=qos_rate_limit``). The credits they receive at the port exceed the rate by 2.00
       and 3.00, within that check's allowance, and the grant-stage checker's
       bound of ``rate x T + burst + 1`` grants did not fire, so the excess
       arises between grant and memory (see ``slv_mport`` under Weaknesses
       found by reading).
   * - ``drs_take_burst``, ``drs_take_burst_reduced``
     - The test asks that every host port accept a DRS line of the burst in
       one cycle. At full size at most 4 of the 8 ports do, and the ports
       alternate in two groups of 4 over the 8 cycles of the burst. In the
       reduced build the two ports alternate. Beat 0 of every slot lies in
       bank ``{slot[1:0], 0}`` at full size and in bank 0 in the reduced
       build, so at most 4 (reduced 1) first beats can be read in a cycle.
       The alternation suggests that the burst lines wait in the data
       buffer, not in the ports' DRS staging, until the link's credits arrive
       together. That was inferred from the ports and not read in the RTL.
       Every other check of the test passes: data, the order of the later
       requests and no BIInv ahead of a reader's data.
   * - ``qos_full_supply_loop``
     - Grant-stage unit test. Over a credit loop of 16 cycles for REQ and 28
       for RWD, host 7 (weight 4) gets 89.9% of its weighted share. Its queue
       is empty while its link credits are in flight, so it is not saturating
       and holds no round open, and it lost 1,213 turns at refills in its
       worst window. With the hosts of weight 4 served ahead of all others in
       a copy of the arbiter, host 2 (weight 3) is the worst at 90.8%, so the
       credit loop leaves little room for any order of service. The test
       stops after 20 errors, so the figure is the worst up to that point.
   * - ``trk_proof_wrback_pair``
     - Tracker unit test at proof size. Its first case needs two reads and
       two WrBacks of one line live together, and the proof-size tracker
       keeps one of its 4 entries for evictions, so the testbench never sends
       the second WrBack and reports that it waits behind older requests. The
       same test passes at full size (``trk_full_wrback_pair``).
   * - ``trk_proof_lane_burst``
     - Tracker unit test at proof size. The test holds memory completions
       and releases them together, and checks that some of them waited for
       their wake lane. The proof-size tracker holds only two requests of the
       burst, one on each of its two lanes, so none waits and the check
       fails. The same test passes at full size (``trk_full_lane_burst``),
       and the order proof's covers reach a completion that waits behind
       another on its lane.
   * - ``load_class_random_reduced_s22``
     - At a memory latency of 250 cycles the test's twelve rounds, which have
       a fixed length in cycles, carry 4,573 to 5,826 transactions, under the
       test's own floor of 8,000 (5,766 in the last run). Every load class check passes.
   * - ``coherent_hit_rate_4way_reduced``
     - With the shared block on both memory ports, RdS hits are accepted at
       0.242 and 0.243 a cycle against 0.5, for the entry-pool reason given
       for ``coherent_hit_rate_reduced``.
   * - ``coherent_private_mix``
     - Beside RdS hits at 0.666 a cycle, the private delivery of four hosts
       falls to 0.654 from 0.732 lines a cycle alone (89%, and the test asks
       for 97%, a figure of its own that no document states). The data buffer
       before its rewrite gave 0.656 from 0.729 in the same run. The hit reads
       fill the entry pools of both pipelines, so every REQ head of pipeline 0
       is refused in 43% of cycles, and they keep the data buses of memory
       ports 0 and 1 busy 97% of the time. The private hosts whose blocks lie
       on those two ports lose 16%, the others keep 97 to 98%.
   * - ``coherent_hit_rate_reduced``
     - RdS hits are accepted at 0.241 a cycle per pipeline against 0.5. The
       grant stage refuses every REQ head in 76% of cycles, because the 26
       entries left for REQ in each reduced pipeline (32 less the eviction
       and RWD reserves) are each held about 105 cycles, of which 90 are in
       the memory port and memory. That allows at most 26 / 105 = 0.25 a
       cycle. The seed also gives the shared block one interleave way, and
       one memory port's data bus carries 0.5 lines a cycle for both
       pipelines together.
   * - ``coherent_port_reset_random_s3``
     - A fault of the reference model, not of the device. Host 0 sends a
       WrBack, and a port reset drops it from the port's queue before its
       grant. After the reset the host sends a WrBack of the same line with
       the same data, which the device writes to memory and answers with NDR
       after the write response. The model keeps the dropped WrBack's record
       waiting for memory (``on_abandon`` marks it uncertain only), credits
       the one memory write to it, and then reports the later WrBack's NDR
       as ahead of its memory write. The reduced build fails the same way
       with seeds 11, 12, 13, 15 and 16 of the same test, which are not rows
       of the test list.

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
       and short runs compiled without optimisation. Missed after two
       attempts. The aim is now half an hour for the whole of ``make ci``,
       with coverage, proofs, models and mutants.
   * - Half an hour for ``make ci`` on a clean checkout on eight cores, and
       about 200 CPU-minutes (``.ci/run``)
     - Missed after two attempts. Best figure 1,188 s of wall clock. The
       last clean-checkout run took 2,712 s of wall clock and 12,984 s of
       CPU time beside other simulation, proof and layout jobs, past the
       half hour. The proofs took 2,503 s of it, 2,173 s of them in the
       tracker's order proof. Earlier runs took from 1,188 s to 2,166 s,
       and 2,690 s beside other jobs, because the proofs' time follows the
       machine's load.
   * - ``slv_trk`` at most 200,000 standard cells at full size, both halves
       (``make area``)
     - Missed after two attempts. Best figure 227,073 cells, from 403,115
       before the rewrite and 302,085 after the first attempt (63,418 in the
       reduced build, from 77,838). Each half now has two wake lanes, with
       completions waiting in their entries, a take stage with two lanes in
       place of a compare of every entry's slot with every host's take, and
       index-only picks. The largest parts left are the entries (``u_table``,
       93,234, about 364 cells an entry, of which the blocker count takes
       about 68 and the key, port, host and generation flops about 75), the
       take stage (``u_take``, 31,586, with its slot table of 1,024 flops a
       half and a decode of every host's take), the order stage
       (``u_order``, 26,437) and the eviction records (``u_evict``,
       21,146). These shares come from mappings of single submodules, not
       from ``make area``.
       On this RTL ``make area`` counts 229,321 cells (63,012 in the reduced
       build). The response stage's NDR pick registers its status through a
       select of its own, 1,860 cells for both halves, because through the
       field RAM's read address the status missed setup at 450 MHz.
   * - ``slv_dbuf`` at most 130,000 standard cells at full size
       (``make area``)
     - Missed after two attempts, with 137,977 cells in ``make area``
       after the second, from 266,219 before the rewrite, and 16,797 cells in the
       reduced build, from 23,150 (137,816 and 16,779 on this RTL). The eight
       banks take 52,816 of them, the
       two DRS pick lanes 6,406 and the data buffer's own logic 76,350. Of
       that, the
       first rewrite estimated about 15,000 for the read return, 6,000 for the
       written-bit lookups of the read requests and about 100 a slot for the
       slot state's next state and enables. These shares were not measured
       again. One DRS pick lane per pool over 128 slots each took 3,364 cells
       in a mapping of the data buffer alone.

       The first rewrite, with one DRS pick lane per pool, lowered the reduced
       build's private delivery beside coherent reads
       (``coherent_private_mix_reduced``) from 97.2% to 96.6% of its rate
       alone, under the test's floor of 97%. Counters in the data buffer
       checker (``+dbuf_stats``) and the test's log of the private host show
       that the private path was not slower. In the 12,000-cycle mixed window
       the private host's offers came 1.007 cycles after the line's last beat
       on average, against 1.000 before (10 of 1,369 lines waited one cycle
       more), its reads took 138.1 cycles against 138.6, and it had as many
       chances to issue (23,091 against 23,066). It drew more requests in
       that window than before (2,754 against 2,695) and still finished 6
       fewer reads in it (1,371 against 1,377). How often both lanes picked
       the coherent host in one cycle was not counted, but that host's offers
       came sooner than before (1.66 against 2.57 cycles after the last beat).
       Nothing measured in the private path explains the drop. The likely
       cause is the spread of the test's random traffic, whose draws fall on
       other cycles once any timing changes. Over seeds 2 to 10 the per-pool
       lanes passed the floor more often than the data buffer before them
       (see ``coherent_private_mix_reduced`` under Weaknesses found by
       reading). With one lane for the even
       hosts and one for the odd hosts, each host of the reduced build has a
       lane of its own, and the test's log matches the data buffer before the
       rewrite line for line, at 97.2%.

Weaknesses found by reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - ``slv_trk_proof_chk``
     - The tracker entry checker matches an NDR take only against writes and
       refused requests. ``trk_full_evict_tags`` fails with the earlier
       match for every start value tried (Verilator seeds 1 to 12 and zero),
       but ``edge_sf_overflow_reduced`` does so for seeds 1, 6 and 7 only of
       seeds 1 to 10 other than 3, because random traffic seldom gives an
       NDR the host and tag of a live eviction. The full-size row was not
       run with the earlier match. No directed test reuses a read's tag
       after its response and before its entry is freed.
   * - ``slv_hport``
     - Each error source keeps one pending event and record. A second
       duplicate tag or overrun from the same source before the first is
       sent replaces it. The protocol error counters count every one.
   * - ``slv_hport``
     - The RWD rate of one beat a cycle rests on the turnaround of the port's
       four-line buffer, one line per credit. A line is busy from its first
       beat to the end of its copy, five cycles when the grant comes in the
       cycle after the second beat, and the credit loop adds two, against
       eight cycles for four lines. A grant that waits more than about one
       cycle for the arbiter, or a copy beat that loses its bank, takes the
       port below one beat a cycle while it lasts.
   * - ``slv_hport``
     - The RWD beat copied into the data buffer now comes straight from a
       regfile output, 218 ps after the clock in its timing view, where
       it came from a flop through an 8-way select. The path from that output
       through the data buffer's write mux into its bank is timed only
       before placement and without wires (``make synth``).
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
       allows, but the proof checks an eviction's hold of the entries of its
       victim's hash only for the lookups of coherent reads, not for issue,
       and it proves no progress, so an entry left waiting after ``SF_RETRY``, or
       one whose predecessor's wake went to another entry, would not fail
       it. Only the testbench watchdogs catch a request that is never
       released. EVICT_RESERVE is 1 in the proof, so two live evictions are
       not explored there.
   * - ``slv_trk``
     - The filter's ready reaches the payload RAM's read arbiter and address
       through the lookup register's refill in the same cycle, and the read
       register's entry selects its hold bit out of 128 to gate
       ``trk_sf_lookup_valid``. At full size these paths are timed only
       before placement and without wires (``make synth``). In the reduced
       build they are timed after routing, in the layout of ``slv_trk``.
   * - ``slv_trk``
     - No unit test sends two reads and two WrBacks of one line at proof
       size, because ``trk_proof_wrback_pair`` cannot (see Failing tests).
   * - ``slv_trk``
     - In the link stage a WrBack selects the successor of the issued entry
       of its line through a 128-way select and decodes it into the count of
       the entry it holds. In the wake stage each of the two wake lanes reads
       its winner's successor pointer through a 64-way select and decodes
       it. At full size both paths are timed only before placement and
       without wires (``make synth``). In the reduced build they are timed
       after routing, in the layout of ``slv_trk``.
   * - ``slv_trk``
     - The pipeline model behind ``make model`` has one table entry and one
       eviction entry. A read that has not passed the filter therefore never
       holds a table entry while an eviction is live, so neither the
       eviction's hold of the entries of its victim's hash nor the marked-way
       rule is ever what keeps a read back, and the model finds no error with
       either rule removed (Coherence models, Counterexamples). Two live
       evictions, and a held entry whose lookup is already loaded, are not
       explored. The model also runs the tracker's link stage and the wake
       delay inside the allocating and completing clocks, which was argued
       from the RTL and is not checked.
   * - ``slv_qos``
     - With a QOS_BURST of 2 and a QOS_RATE above 256, a regulated host runs
       below its rate unless QOS_RATE - 256 divides 256 (Interface
       specification, Regulated rate). No test checks it.
   * - ``slv_sf``
     - Not timed yet. The decide stage (way select, decision and new set in
       one cycle) is the likely critical path.
   * - ``slv_sf``
     - The flush walker proof (``formal/slv_sf_walk.sby``) proves the walker
       against a model of the set pipeline in its harness. That the pipeline
       behaves as the model (reports three cycles after a grant, no grant in
       a report's cycle) is checked only in simulation, by the walker
       checker. The proof shows no progress, and it does not show that the
       first pass visits every set.
   * - ``slv_dbuf``
     - A second write to a beat that is already written is not refused in the
       RTL. Only the bound checker catches it.
   * - ``slv_dbuf``
     - The bound checker fails a write slot that is not completely written
       256 cycles after its allocation. The figure is the checker's own. It
       rests on the host port copying a granted line at once and holding at
       most four lines, and no document states it.
   * - ``slv_dbuf``
     - The even hosts share one DRS pick lane and the odd hosts the other, so
       the four hosts of one lane together get at most one new DRS offer a
       cycle. Four hosts of the same parity that all stream reads at their
       port's full rate ask for two lines a cycle and get one. No test runs
       that traffic. The per-pool lanes of the first rewrite had the same total
       of two offers a cycle but could give both to the hosts of one parity.
       In ``private_accept`` at full size a line's offer comes 1.65 cycles
       after its last beat on average, against 1.28 with the data buffer's
       former pick per host, and aggregate delivery is 1.864 lines a cycle
       against 1.868. The idle added latency stays at 13 cycles.
   * - ``slv_dbuf``
     - The poison record borrows the even hosts' DRS lane for one cycle, so
       a burst of poisoned read lines holds back the even hosts' offers for as
       many cycles as there are records.
   * - ``coherent_private_mix_reduced``
     - The test compares two windows of 12,000 cycles in which the private
       host draws its requests at random, about 2,050 lines each. A change in
       timing anywhere moves those draws. The per-pool DRS lanes of the first
       rewrite, which failed, and the data buffer before it, which passed,
       differed by 6 reads in the mixed window (1,371 against 1,377) and by
       0.6% of the rate in all, and the passing run clears the 97% floor by
       0.2%. Seeds 2 to 10 of the same test were run once on each. The data
       buffer before the rewrite, and the current one, which matches it in
       this build, pass seed 4 only, with mixed delivery down to 89.4% of
       alone (seed 6). The per-pool lanes pass eight of the nine and fail
       seed 5 only. A pass or a failure of seed 1 therefore says little about
       the private path.
   * - ``slv_sf_walk``
     - A fault that lets a host in reset join a pass already under way,
       without it being among the pass's hosts, is caught by the walker's
       ``reset`` proof but by no simulation row, because no test overlaps
       two hosts' resets that way.
   * - ``slv_hport``
     - A grant reaches the tracker's allocation 3 cycles later in every case,
       so a grant drain of 3 to 7 cycles behaves as the drain of 8 does and
       no test can tell them apart. ``slv_grant_trk_chk`` fails a grant that
       waits more than 8 cycles, which has never happened. The port checker's
       ``a_reset_end_drained`` and ``a_host_busy_after_grant`` restate the
       port's own expressions and fail only if those change.
   * - Top-level checks
     - ``coherent_port_reset_inflight`` catches a granted request that the
       filter's pass does not wait for at one offset of its sweep only, and
       ``coherent_port_reset_sweep`` catches it only on the lines of its
       second block. The other hosts are idle in the sweep, so the grant
       stage and the tracker are never contended at the reset.
       ``coherent_port_reset_random`` aims no reset at a lone read of an
       otherwise idle host. In the reduced build its final RdE audit skips
       lines that both hosts asked for before their last resets, which only
       its window audit covers.
   * - Top-level checks
     - A test that raises a one-cycle link reset request without setting
       the host model's ``reset_requested`` can get a false "RWD ready low
       while the host holds a credit" at the reset's first edge.
       ``coherent_port_reset_random`` sets it.
   * - Top-level checks
     - Run with Verilator's random initial values drawn from seed 6 or 9
       (``+verilator+seed``, which ``make test`` sets from ``SEED``),
       ``coherent_private_mix_reduced`` stops at time 5, before the test
       starts, in the tracker field RAM checker's same-address assertion
       (seed 6) or the host port checker's REQ credit range assertion
       (seed 9), with the data buffer before its rewrite as well as the
       current one. The cause was not looked into.
   * - ``slv_ras``
     - A sanitize write error record carries the first line of the block on
       that port, not the failing line, as the Register reference states.
   * - ``slv_ras``
     - A memory port runs either scrub or sanitize traffic at a time, so a
       short scrub interval slows a sanitize. In a random command test that
       is not in the test lists, a sanitize of a 1,024-line block under
       traffic in the reduced build took 38,890 cycles on average with a
       scrub every 16 cycles, against 3,513 cycles with one every 500. The
       specification gives no figure for the time of a sanitize.
   * - ``slv_trk``
     - Each tracker half has a field RAM (tag, host, memory port and slot)
       beside its payload RAM, so that the response stage has a read path of
       its own. At full size it maps to one ``fakeregfile_128x64`` a half, two
       more macros than the macro budget of the architecture lists for the
       tracker. In the reduced build it is 640 flip-flops a half.
   * - ``slv_trk``
     - Each half offers at most one new NDR a cycle over all hosts, into a
       queue of two offers per host. No checker asserts the queue's limit or
       that an entry is offered once; the unit testbench checks both through
       the tags. The slot release of refused requests picks the lowest entry
       first, so a steady stream of refusals on lower entries could hold
       back a higher entry's release and its NDR.
   * - ``slv_trk``
     - Each wake lane registers its pick, so a completion that finds its lane
       free still wins it one cycle later, where the architecture asks that it
       take the lane in its arrival cycle. Every private read's and write's
       wake, and a read's free, come one cycle later than before the lanes.
       The shortest gap from a private read's completion to its successor's
       issue grew from 4 cycles to 5 in the tracker unit tests, and the idle
       added latency of ``private_accept`` stays at 13 cycles. A version in
       which an arriving completion wins a free lane in its arrival cycle
       passed the tracker unit tests, the order proof and 15 top-level tests,
       but failed ``coherent_evict_rde_reduced`` in the full test list, where
       the filter inclusion checker saw a request proceed on a line that
       another host held. That version is not in the design, and the cause
       of its failure was not looked into.
   * - ``slv_trk``
     - The take stage keeps one row per slot of the half, so a half's slot
       pool may not be larger than its entries. That holds in both builds
       and the bound checker asserts it. A take that finds its lane busy
       waits, and one still waiting when its slot is allocated again is
       forced onto its lane in that cycle. The bound checker's limit of 256
       cycles for a take to reach its entry was chosen, not derived: forced
       serves do not move the round-robin pointer, and no proof shows that
       they cannot starve a waiting take. The order proof's harness lets a
       take name only the slot of a finished read, and not in the cycle that
       slot is allocated again, as the data buffer's slot rules imply.
   * - ``slv_trk``
     - Each host's busy flag comes from a count of its entries, raised at
       allocation and lowered by the per-host frees. It is right only while
       every entry that leaves is reported once, with its host, as a free.
       The accounting checker compares the flags with every entry's owner
       and host in every test, but a later free path that skips the counts
       would break them.
   * - Common modules
     - ``slv_rr_pick`` and ``slv_ffs_index`` repeat the pointer mask and the
       find-first tree of ``slv_rr_arb`` and ``slv_ffs`` without the one-hot
       grant, because ``make area`` maps every module on its own and so pays
       for an output that no reader uses. ``formal/slv_pick_equiv.sby``
       proves each pair equal for every width the design uses, but a change
       to one must be made to the other as well.
   * - ``slv_trk``
     - The issue stage now takes a released entry's memory port, slot and
       write flag from the payload RAM's read data, a regfile output about
       220 ps after the clock, where they came from flops. At full size that
       path is timed only before placement and without wires (``make synth``).
       In the reduced build it is timed after routing, in the layout of
       ``slv_trk``.
   * - ``slv_qos``
     - With the minimums at their limit, one entry and one slot of each
       pipeline's shared pool are left to requests beyond the minimums, and
       the hosts without a minimum take turns on them. In
       ``qos_min_random_s3`` (full build) such a host waited up to 8,139
       cycles for an answer, and in one setting a flooding host without a
       minimum got 43 answers in 6,000 cycles while a host with a minimum of
       50 entries got 2,246. The requirements give no figure for a host
       beside reservations that take nearly the whole pool, so the test holds
       those requests only to the 20,000-cycle watchdog horizon.
   * - Formal proofs
     - The tracker proof is bounded at depth 12, the host port proof at depth
       16, the filter inclusion proof at depth 20 and the owner-set proof at
       depth 31. Deeper cases are proved only in narrower tasks: a read
       completed by ``sf_trk_bi_done`` (step 23) in the filter's ``narrow``
       task at depth 24, with RdS and RdE only and two live requests,
       and the gaining host's read after a MOVE (step 59) in the owner-set
       ``move`` task at depth 60. An ``abc pdr`` run did not close the host
       port proof in 8 minutes. The write-back progress proof holds for arbiter
       weights 0 and 1 only, with every host unregulated. With minimums it
       is proved by k-induction only, at a bound of 30 cycles, because
       ``abc pdr`` did not close it in an hour, and its REQ bound holds only
       while no host holds more than its minimums. Some harness
       assertions have no concurrent counterpart in a checker (Formal proofs,
       Assertions in simulation).
   * - Proof run time
     - The ``slv_qos_progress`` ``progress`` and ``reserve`` tasks run ABC's
       PDR under sby's anytime schedule, which times out each property by the
       clock, so their run time follows the machine's load: ``progress`` took
       564 s, 3,515 s, 759 s and 512 s in four runs of ``.ci/run``, against the 3,600 s
       limit of ``make formal``, and ``reserve`` 539 s and 44 s. They run in
       ``make formal`` only. CI runs their k-induction forms
       (``progress_induction`` and ``reserve_induction``), which prove the same
       properties with proved account invariants in a few seconds. PDR with the anytime schedule
       turned off (``abc pdr -l``, which toggles sby's ``-l`` back off) had
       not finished ``progress`` after 8 minutes, with or without the reserve
       and credit properties taken as assumptions, and was stopped.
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
       ``coherent_hit_rate_4way`` interleaves the block over every memory
       port for that reason. The hit rate tests count an RdS as a hit when
       its lookup ends in ``SF_PROCEED``, which an RdS miss that fills a free
       way also gives, so that the line was held rests on the port checks (no
       BIInv, no line found not held) and the filter inclusion checker. A
       filter that takes a lookup every two cycles counts exactly 5,000 in
       the 10,000-cycle window, which is what the test needs, so a filter
       that drops one lookup in the window fails.
   * - Top-level checks
     - ``edge_sf_victim_read_reduced`` predicts the victim way from the
       first-free-way and victim-pointer rules of the Design description, so
       it fails if either rule changes. Only the coverage run shows that its
       read met the marked way, because the ports cannot show it.
       ``edge_slot_pool_full_reduced`` checks the RWD reserve through write
       progress and the reference model only, and does not check that REQ
       grants stop at the reserve, which is not visible at the ports.
       ``edge_sf_marked_way`` sends its reads after the eviction has started,
       so they wait behind the eviction in the tracker and never meet the
       marked way that its name refers to.
   * - Top-level checks
     - The QoS share checks count a host's requests per pipeline as they are
       transferred at its port, not as they are granted. In any window the two
       counts differ by the change in the host's queue for that pipeline, up
       to 12 requests, which is 3 to 6% of the weighted share of a host of
       weight 1 at full size. The share tests alternate each host's lines
       between the pipelines, but whether a saturating host's queue for one
       pipeline ever ran empty cannot be seen at the ports.
   * - Top-level checks
     - ``qos_rate_limit`` counts a regulated host's grants as its bursts at
       the memory ports and allows the tokens of 14 cycles for the path from
       grant to memory. An excess of grants smaller than that (3.5 grants at
       a rate of 64/256) would go unseen. Without the allowance,
       ``qos_rate_limit_reduced`` measured 17.5 bursts over the rate against
       17 (burst 16 plus one token) for a host that reads and writes, so
       requests reach memory after delays that differ by at least two cycles.
       The ports do not show whether some of that excess is in the grants.
   * - Top-level checks
     - ``qos_min_light_host`` bounds the delay from transfer to memory by one
       arbitration round of every host at one grant a cycle plus the 14-cycle
       idle added latency target, which the specification does not state as
       a latency. With the minimum set to 0 in a copy of the test, the
       reduced run had 39 of 146 requests later than the bound (worst 464
       cycles), so in this setting the check tells a minimum from none.
   * - ``slv_qos`` unit tests
     - The unit bench's watchdog and its minimum check apply to a regulated
       host only while the bench's bucket model holds two tokens, so they
       never apply to a host whose QOS_BURST is 0 or 1. The ``zero_burst``
       rows give a host with a QOS_BURST of 0 gap and wait checks of their
       own. Beside other traffic, every cycle in which another host has a
       head in the same pipeline excuses the gap check, so one grant every
       ceil(256 / QOS_RATE) cycles is checked only while the host runs
       alone. The wait allowed beside other hosts (twice the weight sum plus
       16 cycles) is the minimum check's figure, not the specification's. A
       regulated host with a QOS_BURST of 1 has no such check in the unit
       bench.
   * - ``slv_qos`` tests and proof
     - No test writes a QOS_BURST of 256 or more with a low byte of 0 on a
       regulated host, and no test or proof checks that a host with a large
       burst is granted up to its rate. A bucket that tested only the low
       byte of QOS_BURST for 0, a deliberate test bug in a copy of the tree,
       passed every row it was run against (the QoS unit rows and, full and
       reduced, ``qos_weighted_share``, ``qos_rate_limit``,
       ``qos_rate_interval``, ``qos_burst_zero`` and ``qos_bucket_edges``)
       and every task of the bucket proof, although at QOS_BURST 0x100 and QOS_RATE 100 it grants 8,533 times in
       25,600 cycles where the rate gives 10,000. A bucket that took every
       burst as ``burst | 1`` passed the 15 unit rows other than
       ``zero_burst``, whose random settings draw bursts of 2, 4 and 6. At the
       top level ``qos_rate_limit_reduced`` and ``qos_bucket_edges`` caught
       it. Against such faults nearly every kill came from the QoS checker's
       ``grant_within_bucket``, which models the bucket, before the tests'
       own rate checks ran.
   * - Top-level checks
     - ``qos_burst_zero`` counts grants as REQ credits at the port. At
       QOS_RATE 256 and 384 it checks only their count, to within 21 of
       8,192, so uneven intervals with the right total pass, and at 384
       ``check_rate`` cannot fail, because the port offers at most 1.5
       requests a cycle. Its bound on the first NDR rests on the 14-cycle
       idle added latency target, which the specification does not state as
       a latency.
   * - Top-level checks
     - In ``qos_bucket_edges`` no host can pass ``rate x T + burst + 1`` at
       QOS_RATE 0xFFFF or at QOS_BURST 0xFFFF, so those settings are held
       only to the answer bound and the floor. A bucket of 0xFFFF tokens at
       QOS_RATE 1 takes 16.7 million cycles to fill, and no test reaches that
       cap. The answer bound lets a host's other pipeline take one token
       before each of a request's own, which the specification does not
       state. The single reads sent beside a full pipeline were answered at
       the next token. Grants at a restored QOS_RATE are counted only once
       the reads granted before it have reached memory (up to 74 cycles
       later), so the first of them are held only by the QoS checker's
       ``regulated_rate_bound``. Beside saturating hosts the memory ports
       allow the answer path of 606 cycles (222 reduced), which at QOS_RATE
       8 is 19 tokens, so there only the count of credits is tight.
   * - Top-level checks
     - The reference model looks for copies of a released block that are
       left behind only when the command's result is read, so a host that
       drops a stale clean copy before then hides a missed BIInv. Only
       ``coherent_flush_revisit`` checks the copies at the first sanitize
       write. At full size with 64 KB blocks that test cannot place two
       lines of a block in one filter set, so only its reduced build reaches
       a set that needs a second visit.
   * - Top-level checks
     - The reference model takes the new interleave of a group, and the
       unsanitized mark that SET_INTERLEAVE spreads over it, when the
       command's result is read, so an ADD queued behind a SET_INTERLEAVE of
       its group would be checked against the old state. No test queues one.
       The model also accepts a sanitize on any ADD, so at the top level
       nothing shows a sanitize that was not needed. The unit test
       ``dcm_smoke`` checks that side.
   * - Top-level checks
     - The load class check allows the class of a message's first offer or of
       any of the 4 cycles before it (``+load_lag``), and its upper bound is
       loose, so it catches a class that is too high only on a nearly idle
       device. Most top-level tests run one seed.
   * - Top-level checks
     - After power-on and each global reset, ``edge_credit_reset_cycle``
       places the first credits only within the three cycles that its STATUS
       reads leave open, so its own check misses a first credit one cycle
       early or late there. The host port checker's ``a_first_credit`` and
       ``a_credit_while_open`` catch that shift.
   * - Top-level checks
     - ``port_wrback_private`` sends each WrBack to a line with no older
       request to it in flight, so a private WrBack that passed older
       requests to its line would pass it. The random traffic of
       ``edge_rwd_beat1_header`` catches that order fault.
   * - Top-level checks
     - The own checks of ``load_class_stalled`` miss a load class that is 16
       cycles old, because each held message is offered after the load has
       been steady for 32 cycles or more. The QoS checker's
       ``load_class_from_occupancy``, bound in every top-level run, catches
       it.
   * - Top-level and unit checks
     - The held-read rows (``coherent_evict_held_read``, ``_reduced``,
       ``trk_full_held_read`` and ``trk_proof_held_read``) raise an
       eviction's hold only while the filter's read ready is low, so their
       own checks miss a read register that sees the hold a cycle late and
       lets a read transfer in the cycle the hold and the ready rise
       together. The tracker checker's ``lookup_read_unheld`` and the
       tracker proof catch it. The top-level rows take only the first
       lookup of the held read after its eviction, so a second, stale lookup
       of it passes their checks, which the unit rows and
       ``lookup_drop_in_place`` catch. No top-level row drops a read while
       a WrBack waits in its register, which only the unit rows test.
   * - Coverage
     - ``make coverage`` merges the data of every test of the list, the
       known issues included. It matches cover point bins by name and sums
       them over every bound instance and both builds, and it does not read
       a bin's kind, which is safe only while ``dv/cov`` holds no
       ``illegal_bins`` or ``ignore_bins``. Verilator gives no point for cover
       properties, toggles or expressions, so the figures are of lines and
       branches only. A code waiver may cover any range of a file. The 20
       unreached points in ``build/coverage/holes.txt`` include the data
       buffer's branches for one pipeline or one bank (``slv_dbuf`` lines
       103, 110, 115 and 121), default arms in ``slv_dcm`` (lines 275 and
       492) and lines of the RAS walkers (``slv_ras_sanitize`` 61,
       ``slv_ras_scrub`` 141), which may be unreachable but are not excluded,
       because that has not been shown for each.
   * - Mutant table
     - The 130 rows hold 121 distinct faults, because M008 and M092, M022
       and M133, M025 and M136, M026 and M138, M027 and M119, M045 and M062,
       M021 and M063, and M039, M058 and M108 make the same change on the
       same line. Rows with an equivalence proof still run their test first,
       which cannot kill them (M054 on ``trk_full_random``, M048 on
       ``mport_full_random``, M121 on ``mport_full_ras``).
   * - ``make synth``
     - The full-size design is timed only before placement, with an ideal
       clock and no wires, and at the slow corner. Its worst setup slack
       there, 146.8 ps, is about a fifteenth of the period. How much of it
       wires and the clock tree take at full size is not known. Hold is not
       timed at full size at all, because the hold buffers come from layout
       and only units of the reduced build are laid out.
   * - ``make pnr``
     - Each unit of the reduced build is laid out once, as the top, with the
       parameters of its first instance. The other instances of
       ``slv_hport``, ``slv_decode``, ``slv_trk``, ``slv_sf`` and
       ``slv_mport``, the reset synchronizer and the gates that join the
       units are not laid out. A path from one unit into another is timed
       as a whole only before placement, at full size and for setup
       (``make synth``). After layout each unit times only its own part of
       it, against the port delays of the constraints.
   * - ``make pnr`` sign-off
     - Both corners are timed with the one set of parasitics that the
       flow extracts, because the ASAP7 platform has one set of extraction
       rules, and the macros have one library for both corners. Sign-off
       does not check that every net has parasitics or that every endpoint
       is constrained. Neither the settings record that clears stale
       results nor the flow redoes clock tree synthesis after an edit to
       ``syn/repair.tcl``. The unit list is read from the
       text of ``syn/reduced/config.mk``, so a comment there of the form
       ``slv_name=...`` would add a unit.
   * - Timing constraints
     - The minimum port delay of 50 ps is no larger than the clock
       uncertainty, so a port input that reaches a flop or macro with no
       logic between needs hold buffers, and a unit laid out as the top takes
       its port delays from its first flip-flop by name, which stands for the
       tree's latency only while the tree is balanced. Sign-off reads one
       parasitics file, ``6_final.spef``, for both corners.
