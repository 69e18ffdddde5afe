Design review
=============

The plan was reviewed before design work began, by reviewers who had no part
in it and had only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show with a failing case. A
second reading of the plan added the cases S1 to S6. The plan was fixed for
every case below, and each fix names the test or run that covers it. A test
marked "not yet written" is planned and not run. Its absence is listed in the
Known issues.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A write wakes its successors at its memory write response but keeps
       its entry until its NDR. A request allocated in between counts the
       write as a blocker and never hears a second wake, so it is never
       answered.
     - high
     - Every entry wakes its successors exactly once and sets a woken bit.
       The allocation compare ignores woken entries and includes the wakes of
       the same cycle.
     - Tracker unit tests ``trk_full_r1`` and ``trk_proof_r1``, the
       same-line order proof in Formal proofs, and top-level test
       ``read_after_write``
   * - R2
     - A full-set miss picks a victim whose hash equals the requester's. The
       eviction waits on the requester and the requester on the eviction.
     - high
     - An eviction waits only for older entries of the victim's hash that
       have passed the filter stage. A request that finds its line's way
       marked waits for the eviction and retries.
     - Pipeline model (``make model``). Top-level test
       ``coherent_evict_same_hash_reduced``, filter unit tests
       ``sf_full_evict_same_hash`` and ``sf_reduced_evict_same_hash``
   * - R3
     - The back-invalidate table fills with entries waiting on write-backs.
       A further coherent request waits inside the filter stage, and the
       write-backs queue behind it at the filter port.
     - high
     - A request enters the filter stage only with a table entry reserved,
       abandons a lookup that needs an unavailable eviction entry, and the
       stage never waits. WrBack has priority at the filter port.
     - Pipeline model (``make model``). Top-level tests
       ``coherent_table_full`` and ``coherent_table_full_reduced``, filter
       unit tests ``sf_full_table_full`` and ``sf_reduced_table_full``. The
       progress proof does not yet include the filter.
   * - R4
     - A host sends WrBack X and then RdE X on the other channel. The RdE is
       allocated first, so the write-back empties the filter while the host
       owns stale data.
     - high
     - Host rule: no request for a line while a WrBack of that line awaits
       NDR. The host model obeys it and the interface specification states
       it.
     - Protocol model (``make model``)
   * - R5
     - Both pipelines see one free slot or one token and both grant, so two
       lines are charged against one.
     - high
     - Slots are split into one pool per pipeline. A host eligible in both
       pipelines must hold two tokens for a grant in the second.
     - Top-level test ``one_token_two_pipes``, grant-stage unit tests
       ``qos_full_random`` and ``qos_full_pool``, data buffer slot proof
   * - R6
     - A owns X, B's RdE makes B owner, and A's crossing WrBack, legal
       through the back-invalidate table, removes B from the filter.
     - high
     - A WrBack that is legal only through the table leaves the filter
       unchanged.
     - Protocol model (``make model``). Top-level test
       ``coherent_cross_wrback``, filter unit tests ``sf_full_wrback`` and
       ``sf_reduced_wrback``
   * - R7
     - A's RdS waits in the tracker when A's port resets. The filter walker
       passes the line first, the RdS then adds A, and the port leaves reset
       with a stale filter entry.
     - high
     - The port-reset walker starts after the port's last tracker entry has
       retired.
     - Top-level tests ``coherent_port_reset_64`` and
       ``coherent_port_reset_64_reduced`` (coherent tags outstanding, then
       traffic that would meet a stale filter entry), ``port_reset_64`` for
       the private part, filter unit test ``sf_full_port_reset``
   * - R8
     - The fabric manager moves a decoder range of host A while A holds a
       dirty shared line. The back-invalidate is addressed through the new
       range and B reads stale data.
     - high
     - Range writes are refused and logged while the host owns a
       shared-coherent block, and ranges of one host may not overlap.
     - Register unit test ``csr_smoke`` (both refusals), top-level tests
       ``range_refused`` and ``range_coherent_refused`` (a commit for a host
       that owns a shared-coherent block, disabling included)
   * - R9
     - Allocation compares 128 hashes and builds a 128-input blocker count in
       one stage.
     - high
     - Allocation decides blocked as an OR of matches. Counts are built in
       the next stage.
     - ``make synth`` at full size, before placement: no tracker path has
       less than 207.2 ps of setup slack at 450 MHz
   * - R10
     - The reduced build is larger than a whole-block layout run can take.
     - medium
     - The bank count is a parameter (2 in the reduced build). The reduced
       build is mapped for area, the host ports' RWD beats sit in regfiles and
       the tracker orders same-line requests by successor pointers. Each unit
       is laid out on its own.
     - ``make pnr`` lays out each unit of the reduced build once, with the
       parameters of its first instance. The whole build's synthesis counts
       176,325 cells, nearly three times what one layout fits on the build machine
   * - R11
     - At proof size the fixed reserves fill a tracker half, so no read can
       allocate and the proofs say nothing.
     - medium
     - Reserves and the pipeline count are parameters. Proofs use one
       pipeline with one RWD and one eviction entry held back.
     - The proof configurations in Formal proofs (``make formal``)
   * - R12
     - A filter way needs 33 bits, not 32.
     - low
     - The pipeline hash includes one line bit outside the set index, and
       that bit is dropped from the tag. A way is valid when its sharer mask
       is non-zero.
     - Filter unit tests at full and reduced size (``sf_full_*`` and
       ``sf_reduced_*``), whose ways are 32 bits wide. Other geometries
       widen the way.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An older RdNC of V has not reached the filter when an eviction of V
       starts. The eviction moves the modified owner into the
       back-invalidate table and overwrites the way. The RdNC then misses,
       and it reads memory before the write-back arrives.
     - high
     - See the Coherence models page for the rule the models settled.
     - Pipeline model (``make model``). Top-level tests
       ``coherent_evict_older_read`` and
       ``coherent_evict_older_read_reduced``
   * - S2
     - A write-back empties a way that is marked for eviction. Another miss
       takes the way, and the pending eviction then overwrites that record.
     - high
     - See the Coherence models page for the rule the models settled.
     - Pipeline model (``make model``). Top-level test
       ``coherent_evict_emptied_way``, filter unit tests
       ``sf_full_marked_way`` and ``sf_reduced_marked_way``
   * - S3
     - After a global reset the block table is FREE while memory keeps an
       earlier owner's data. ADD hands the block to another host unsanitized.
     - high
     - Every table entry has an unsanitized bit, set by reset and cleared by
       sanitizing. ADD sanitizes such a block first. SET_INTERLEAVE sets the
       bit in every block of the group if one of them has it, because a new
       interleave moves each block onto lines the others held.
     - Top-level tests ``add_after_reset`` and ``interleave_sanitize``,
       capacity manager unit test ``dcm_smoke``
   * - S4
     - A regulated host streams reads in one pipeline and never holds two
       tokens, so its WrBack in the other pipeline is never granted and
       another host's request waits on it for as long as the stream lasts.
     - high
     - Each host keeps a preferred-pipeline bit. When both pipelines are
       eligible, the preferred one needs one token and the other two, and
       the bit flips after each grant to the preferred pipeline.
     - Grant-stage unit tests ``qos_full_random`` and ``qos_full_fairness``,
       top-level test ``one_token_two_pipes``
   * - S5
     - Data slots had no per-host minimum. A host that drains its DRS slowly
       holds every read slot of a pipeline and starves the other hosts.
     - high
     - The per-host minimum applies to each pipeline's slot pool as well,
       charged at grant and returned when the slot is freed.
     - Grant-stage unit tests ``qos_full_pool`` and ``qos_proof_pool``
       (per-host minimums of entries and slots), top-level test
       ``qos_min_reserve_reduced`` (one host stops taking responses while the
       others keep their minimums) and its full-size form
       ``qos_min_reserve``.
   * - S6
     - The link block could not see a port reset requested by software, so
       the port came back without device-to-host credits, and the link block
       could overrun the port with stale credits.
     - high
     - Each port has a reset-active output. While it is high both sides clear
       the port's tags and credits, and each receiver grants its full count
       only after it falls.
     - Top-level tests ``port_reset_64`` and ``port_reset_first_access``,
       host port unit test ``hport_smoke``

Review of the area revision
---------------------------

The Area rules and budgets were reviewed in the same way before the tracker
and data buffer were rewritten for area. The reviewer had the requirements and
the whole plan with its area section.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Three write responses reach one tracker half in one cycle and one of
       the wakes waits for a lane while its entry is already marked woken. A
       read of the same line allocated in that cycle counts only the later
       write as its blocker, and the late wake releases both, so the read can
       pass the earlier write. A queued wake that holds only an entry index
       also broadcasts the wrong line once the entry is reused.
     - high
     - An event changes an entry only in the cycle in which it wins its
       lane. Woken, the wake broadcast and a read's free happen in that cycle,
       a write is never freed before its wake, and a queued wake carries its
       class and line hash. Each tracker half has two wake lanes, each
       serving the entries of one index parity. A completion that waits for
       its lane stays in its entry, valid and not woken, so a request of the
       same line that allocates meanwhile counts it as a blocker, and the
       entry is not reused before its wake goes out.
     - Top-level tests ``completion_burst`` and ``completion_burst_reduced``
       (every memory port completes for one pipeline in the same cycle while
       a request to the line of one of those writes arrives) and
       ``completion_storm`` and ``completion_storm_reduced`` (more than two
       completions a cycle at one pipeline for hundreds of cycles, with
       same-line chains allocating during the bursts). The same-line order
       proof ``slv_trk_order`` runs on the two-lane design with three kinds
       of wake source (read completions, write completions and
       retirements), and its covers reach a completion waiting behind
       another on its lane and an allocation while an entry waits. The
       tracker bound checker asserts that a waiting entry stays valid and
       not woken until it wins.
   * - A2
     - With a slot's host moved out of flops, the DRS egress cannot see its
       host's ready slots until a RAM read after the last beat, which takes
       the idle latency from 13 cycles to 14 or 15 against a limit of 14.
     - high
     - A slot's host and ready state stay in flops, an event that finds a
       lane free takes it in the same cycle, and reads on the idle private
       read path add no stage.
     - ``private_accept`` idle added latency (13 cycles)
   * - A3
     - One shared read per tracker half for issue, response and free gives
       about 1.8 reads a cycle at the rate of use case 1, so the block would
       stop near one line a cycle. Generation kept only in RAM would make the
       revocation drain a search of the RAM.
     - high
     - Each kind of per-line event has its own read path in each half: the
       issue stage and the filter lookup read the payload RAM, and the
       response, error record and slot release read the field RAM. Host and
       generation stay in the entry flops.
     - ``private_accept`` at 1.8 lines a cycle, ``port_rate_ndr``, and the
       top-level tests ``move_drain_all`` and ``move_drain_all_reduced`` (a
       MOVE in mid-traffic with old-generation requests waiting in every
       place reachable from the ports, in both pipelines)
   * - A4
     - The cell budgets did not say whether a figure covered one instance or
       all of a unit's instances, left out four units, and set no limit per
       instance for a layout unit by unit.
     - low
     - Each figure is for all of a unit's instances together, the remaining
       units share 45,000 cells, and each instance of the reduced build is at
       most 60,000 cells.
     - ``make area`` unit table
   * - A5
     - Sizing all data staging to a handshake would cut a host port's RWD
       buffer to one or two lines, too few for a host whose grant waits on
       tokens or pool room.
     - low
     - The RWD line buffer is sized by the port's RWD credits.
     - ``port_rate_rwd`` at one transfer a cycle, and ``qos_rate_limit_reduced``
       (regulated hosts that read and write; its full-size form is a known
       issue)
