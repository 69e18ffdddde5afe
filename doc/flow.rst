Build flow
==========

Every check of Silverton-PMC is a make target run from the repository root. Source lists live in ``rtl/``: ``rtl/slv.f`` holds the RTL in compile order, and each shipped build has its own list that adds the top-level parameters to it. All output goes to ``build/<target>/``, which git ignores.

Builds
------

=========  ==================  ==========================================================
Build      File list           Top-level parameters
=========  ==================  ==========================================================
full       ``rtl/full.f``      defaults of ``slv_top``
reduced    ``rtl/reduced.f``   NUM_HOSTS=2, NUM_MPORTS=2, TRK_ENTRIES=64, DBUF_SLOTS=64, DBUF_BANKS=2, SF_SETS=64, BIT_ENTRIES=8, RWD_RESERVE=4
=========  ==================  ==========================================================

The RAM wrappers contain behavioral arrays by default. With ``SLV_ASAP7_MACROS`` defined they instantiate the ASAP7 macros instead, which synthesis and layout always do. For lint of that path, ``dv/stubs/asap7_macro_stubs.sv`` supplies empty macro modules.

Targets
-------

============= ======  ==============================================================
Target        In CI   What it checks
============= ======  ==============================================================
``lint``      yes     Verilator ``-Wall --lint-only`` and slang ``-Werror`` on both builds with the bound checkers, with and without the macro path, ``JOBS`` checks at a time. Any warning fails, and so does a waiver without a reason.
``elab``      yes     Yosys (``read_slang``) elaborates both builds and fails on any latch, combinational loop, undriven net or multiply driven net.
``test``      no      Builds and runs every test of ``dv/tests.list``. CI runs the same tests under ``coverage``.
``test-long`` no      The tests of ``dv/tests_long.list``, which are too long for CI.
``coverage``  yes     Builds and runs every test of ``dv/tests.list`` with coverage, then checks each unit's line and branch coverage and the cover points.
``mutants``   yes     Runs each row of the mutant table against its test.
``formal``    no      Every task of every SymbiYosys job in ``formal/``, ``FORMAL_JOBS`` tasks at a time.
``formal-ci`` yes     The proof tasks of the CI form, each within its time limit.
``model``     yes     Every Murphi model in ``model/`` with rumur.
``synth``     no      Full build on ASAP7: flip-flop count and worst setup paths.
``pnr``       no      Synthesis of the whole reduced build and the gate-level check, then each unit through layout and sign-off at both corners.
``pnr-unit``  no      One unit of the reduced build (``UNIT=slv_trk``) through layout and sign-off.
``area``      no      Both builds through a light Yosys synthesis: unit table and the flip-flop limit of the full build.
``gate``      no      The reduced netlist (``GATE_NETLIST``) in Icarus from unknown values: reset check and one port test.
============= ======  ==============================================================

``make ci`` runs three lanes side by side, each with its own share of the cores:

======  ==============================================  ===============
Lane    Stages, in order                                Slots
======  ==============================================  ===============
Tests   ``coverage``                                    ``TEST_JOBS``
Proofs  ``formal-ci`` and ``lint``                      ``FORMAL_JOBS``
Checks  ``model``, ``elab`` and ``mutants``             ``CHECK_JOBS``
======  ==============================================  ===============

The tests run only once, instrumented, and that run decides both their results and the coverage report. The models open the checks lane, so that their five-minute limit is not shared with the mutants. A failing stage fails ``make ci``, but every lane and every stage of the checks lane still runs to its end, so that one run reports every failure. The proofs and checks lanes print the time of each of their stages. ``make clean`` removes ``build/``.

``.ci/run`` installs the Debian packages that CI needs and that are missing (rumur among them), fails if an EDA tool or solver that comes with the machine is not on the path (Verilator and ``verilator_coverage``, slang, Yosys, SymbiYosys, yosys-abc, Yices, Bitwuzla), and calls ``make ci`` on a clean checkout. It sets ``JOBS`` to the number of cores (``nproc``), or to one job for every 2 GB of available memory if that is fewer. Two slots go to the proofs (``FORMAL_JOBS=2``), the tests get the rest, and the checks lane gets half as many as the tests, with at least one slot each. On eight cores that is six slots for the tests and three for the checks. The lanes overlap on purpose, so that every core stays busy when the first lane ends. ``BUILD_JOBS`` is half of ``JOBS``, but no more than the slots of the tests lane or of the checks lane. The models use two threads of the checks lane (``MODEL_THREADS``), and the mutants' equivalence proofs, which come at the end of the run, use every slot (``PROOF_JOBS``). At its end the script prints the wall-clock time and the CPU time (user and system) of the whole run, every child process included.

Lint waivers
------------

A warning is waived in the source, next to the line it concerns, and the waiver carries its reason as a comment on the same line or on the line above::

   /* verilator lint_off UNUSEDSIGNAL */  // low address bits select the beat, not the line

slang warnings are waived with ``pragma diagnostic ignore`` in the same way. Lint fails on a waiver that has no reason.

Tests
-----

``dv/tests.list`` has one test a line: name, Verilator file list, top module and optional plusargs. A line ``include <path>`` pulls in a unit's own list. A name prefixed with ``xfail:`` marks a known issue. It still runs and its result is printed, but it does not fail the target, and the summary says when it has started to pass.

Each distinct file list and top is built once, and its tests select what they do with plusargs. Verilator generates the model with ``verilator --main --exe --timing --assert --x-assign unique --x-initial unique -Wno-fatal`` into ``build/test/<top>_<hash>``, and make compiles the C++ with the optimisation levels below. The tests use no compiler cache (the mutants do, as described below).

==============================  ===============================================  ===================================
Models                          Make flags                                       Reason
==============================  ===============================================  ===================================
``dv/tb/tb_full_small.f``       ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``     most top-level tests, minutes each
``dv/tb/tb_reduced_small.f``    ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``     top-level tests, minutes each
``dv/tb/tb_full.f``             ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``     the full-block sanitize of ``make test-long``
All others                      ``OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0``     runs of seconds, or capped in cycles
==============================  ===============================================  ===================================

The Verilator run-time library (``verilated.cpp`` with its timing and thread support) is built from the Verilator installation alone. It is compiled once for each distinct compiler command and copied into every other model that would compile it with exactly that command.

Builds and runs share ``TEST_JOBS`` slots (default ``JOBS``, which defaults to 2). Verilator runs first for every build, the largest sources first. A model is then compiled with one compiler process for every 4 MB of generated C++, up to ``BUILD_JOBS`` (default 2), and holds that many slots. The largest models are compiled first, and a test starts once its model is built and no compile waits for a slot. Every test runs with ``+verilator+rand+reset+2`` and a fixed seed (``SEED``, default 1), so the initial state is random but repeatable. A test passes only if it exits with status 0 and prints a line that starts with ``PASS``. A crash, a missing ``PASS`` line, a ``FAIL`` line or a run longer than ``TEST_TIMEOUT`` (1200 s) is a failure, and so is a build that fails or takes more than 1800 s. A time-out kills the whole process group.

At the end, ``make test`` prints the time of every build (Verilator and compiler apart, with the size of the generated C++) and of every test, each with its CPU time (user and system, compiler processes included), and the totals. Logs are in ``build/test/logs/`` and each build's ``build.log``. ``TEST_DIR`` moves the output elsewhere.

To run some tests only::

   make test TESTS=name1,name2

``make test-long`` runs the tests of ``dv/tests_long.list`` in the same way into ``build/test-long`` (``LONG_TEST_DIR``), each within ``LONG_TEST_TIMEOUT`` seconds (default 14,400). That list holds the extra seeds and the runs that are too long for CI, and every release runs it beside ``make test``. The test plan in the Verification document says why each test is there. The plusarg ``+max_cycles=N`` caps the testbench's cycle limit, also where the test raises its own, so the cycle watchdog ends the run with a ``FAIL`` line at cycle N. The full-block sanitize of the long list uses it to end a run that would hang.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate one-line faults with the test that must catch each. To add rows for a unit, run::

   python3 scripts/mutants.py draw <unit> <count>

The script shuffles the unit's code lines with ``shuf`` and the committed random source, so a draw is repeatable, applies the first fault operator that matches each line, and appends rows until half of the unit's rows are on control lines. Add ``--exclude`` with a comma-separated list of RTL files to leave files out of the draw, for example while they are being rewritten. Fill in the test column by hand or with the survey described below.

A row stays in the table while its logic is in the design. When the RTL around it changes so that its old text is no longer on its line (line-gone), ``make mutants`` fails. Move the row to the line that now does the same job and write the same change there, with the signal names that the RTL now uses. The id, operator and test stay as they are. Apart from that, only the test column is ever changed, to name a test that kills the row.

``make mutants`` applies each fault to a copy of ``rtl/`` and ``dv/`` under ``build/mutants/``, never to ``rtl/``. The rows whose tests use the same model share one copy, in which each fault is placed behind a run-time selection. The changed line holds both the original and the faulty code, and the plusarg ``+mutant=N`` selects the fault, where N is the number of the row's id (69 for M069). A package placed at the head of each changed file reads the plusarg once at time zero. The shared copy is built once. Its tests run once with no fault selected, which is the baseline of its rows, and then once for each row with that row's fault selected. A fault is placed behind a selection when its line has one of these forms:

* a continuous assignment on one line (``assign x = ...;``), which becomes a conditional expression of the faulty and the original right-hand side
* a procedural assignment on one line, also behind a case label or as a reset value inside ``always_ff``, which becomes an ``if`` and ``else`` of the faulty and the original statement inside ``begin`` and ``end``
* a condition that opens a block (``if (...) begin`` or ``end else if (...) begin``), which becomes a conditional expression of the two conditions

Every other row gets a copy of its own with the fault written in. That is the case for parameter values, port connections, a line that is part of a statement spread over several lines, a second row on a line that another row of the same copy already changes, a model with only one such row, and every row with an equivalence proof, because the proof reads the copy that the test ran on. The unchanged sources of their tests are built and run first (``build/mutants/baseline``) as their baseline.

Every C++ file is compiled through ccache (``OBJCACHE=ccache``, Debian package ``ccache``), with one cache for the whole run under ``build/mutants/ccache`` that is emptied when the run starts. ccache hashes the preprocessed source together with the compiler, its version and every flag, so a copy reuses an object only for a generated file whose preprocessed text matches one already compiled in the same run. A file that a fault changes is always compiled again. The precompiled header is cached in the same way, with ``CCACHE_SLOPPINESS=pch_defines,time_macros`` as Verilator's makefile sets it. Apart from ``OBJCACHE``, the Verilator and make flags are those of ``make test``, the same for a copy and its baseline. The target stops at once if ccache is not installed. So that the whole table fits the disk, each model folder keeps only its executable and ``build.log`` once it is linked, and loses the executable once its tests have run.

After the tests, the target prints the CPU time (user and system, compiler processes included) of each build and each run, their totals and the number of compiles found in the cache, and at the very end the CPU time of the whole target with its proofs.

A row that survives its test and has proof settings in ``formal/equiv/`` is then proved equivalent to the unchanged sources in the same run, as ``make equiv`` does but on the faulty copy that the test ran on, ``PROOF_JOBS`` proofs at a time (default 2, and ``JOBS`` in ``.ci/run``). The target ends with one result a row and the count of each result.

=====================================  ==============================================================
Result                                 Meaning
=====================================  ==============================================================
killed                                 The test failed, including by its cycle watchdog.
proved equivalent                      The test passed, and the row's equivalence proof passed in the same run.
survived                               The test passed and the row has no proof. This fails the target unless the row is waived or listed as a known survivor.
survived, not proved                   The test passed and the row's proof failed, was undecided or ran past ``--proof-timeout`` (1,800 s). This fails the target.
killed, against its equivalence proof  A test failed on a row that has a proof, so the test or the proof is wrong. This fails the target.
timeout                                The test hit the wall-clock limit, which is no kill. This fails the target unless the row is waived or listed as a known survivor.
no-build                               The copy did not build, which is no kill. This fails the target.
line-gone                              The old text is no longer on that line. This fails the target.
baseline-fail                          The test failed on the unchanged sources, or on its shared copy with no fault selected. This fails the target.
=====================================  ==============================================================

``dv/mutants/waivers.tsv`` names waived rows, each with a reason, and holds at most two. There is no waiver today, so the file does not exist. ``dv/mutants/known_survivors.tsv`` gives, for every row that survives its test, the reason and the proof that shows it. With an empty table the target passes and says so.

``make equiv`` runs ``scripts/mutants.py equiv`` for each ``formal/equiv/M*.tcl`` (one row each, or ``--ids`` to choose). It makes the row's faulty copy as ``make mutants`` does and runs ``formal/equiv/equiv.tcl`` in Yosys into ``build/equiv/<id>/``. Both units are elaborated and flattened the same way, every register is made an output, and ``miter -equiv`` joins them on shared inputs. Every output and register pair must be equal, except the registers named in the row's ``blacklist``. Pairs named in ``conditions`` are compared only while the named gold signal is set, and ``probes`` adds wires to compare where a register differs in encoding but not in effect. The comparisons become one AIG output, with every register starting at zero in both copies and ``rst_n`` free in every cycle, and ABC's ``dprove`` (register correspondence, then induction) must show that the output never rises. A row passes only when ABC reports the networks equivalent. A counterexample, an undecided run or a missing row fails it.

Inputs are free in every cycle unless the row sets ``monitors`` and ``legal`` together. ``monitors`` names SystemVerilog files under ``formal/equiv/``, normally a monitor and a bind file that places it in the unit, and they are read into both copies. ``legal`` names the monitor output that stays set while every input so far has followed a rule that the Interface description places on the unit's inputs, and the settings file says which rule. The flow adds the gold copy's ``legal`` as an assumption, and ``miter -assert`` turns it into a register that holds the AIG output low from the first cycle in which the rule is broken. A set-only register in a monitor needs an initial value of zero, because Yosys otherwise folds it to one before the flow sets the start values. M121 uses ``slv_equiv_mem_r_legal``, bound into ``slv_mport_read``. It accepts R beats only in the order first beat (``last`` clear), then second beat (``last`` set, same ``id``), as the Interface description (Memory port) asks. The order starts again at each reset, because ``rst_n`` is the one reset of every port, memory ports included.

Choosing the test of a row
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row names the cheapest test that kills it, where the cost of a test is the CPU time of its build and run. To find that test, run::

   python3 scripts/mutants.py survey --jobs 3 [--ids M007,M035] [--write]

The survey first builds and runs, on the unchanged sources, every test in the list of the row's unit and in the list of its named test's unit, and takes the CPU time of each test's build and run as its cost. The run-time library is compiled once beforehand, so that no cost includes it. Known issues (``xfail:``) are left out, and so is any test that fails on the unchanged sources. Then, on a copy of its own with the row's fault written in, each row runs the tests that cost at least one second less than its named test, cheapest first, followed by the named test, and stops at the first that fails. The one-second margin keeps a row on its test when another test differs from it by no more than the noise of the measurement. The survey prints that test for every row, and ``--write`` puts it in the test column. A build error or a time-out is no kill here either. Rows with an equivalence proof keep their test and are not surveyed. The survey works in ``build/survey`` (``--build-dir``), with a compiler cache of its own that is set up as for ``make mutants``.

History of the table
~~~~~~~~~~~~~~~~~~~~

Until the rule above, a line-gone row was removed and a new row drawn in its place. The first draws made M001 to M064, and 40 of them left the table in that way. Eight of those had survived their tests in the last run on record before they left (M021, M022, M023, M028, M045, M046, M062 and M063). M065 to M140 were drawn after them, and ten of these (M065, M066, M070, M071, M078 to M080, M112, M134 and M135) left again before the table was committed with them, so their faults are not on record. One of the ten, M071 on the host port egress, had survived its test, and it cannot be brought back (see the Known issues).

Every row that left and whose logic is still in the design is back in the table, under its own id, with its operator, its change and its test, on the line that now does the same job. M004 stays out, because the constant advance of the tracker's release arbiter that it changed is gone (that arbiter now advances on its RAM grant).

When the tracker and data buffer were rewritten for area, every row on their files moved to the line that now does its job, except M083. M083 changed the move request that a coherent WrBack raised at allocation, and the whole move path of the tracker is gone, because no host port took its moves, so the row left the table (it was killed by ``trk_proof_drs`` in its last run). M141 was drawn on the rewritten tracker in its place, so that the tracker keeps its 17 rows. In the first run of the table on the rewritten tracker, ``trk_proof_drs`` passed with the fault of M086, which now lets free entries into the single NDR pick of a half, and ``trk_proof_random`` kills it, so the row names that test. Why the shorter case no longer shows the fault has not been looked into.

In the second area revision of the tracker, M088 left the table. It changed the OR of the WrBack pick hold with the eviction raise vector, and that vector is gone, because the held set already keeps every entry it named out of the next cycle's pick. It was killed by ``trk_proof_random`` in its last run. M142 was drawn on the tracker in its place. It survives every tracker unit test and is proved equivalent at full size (see ``dv/mutants/known_survivors.tsv``).

.. list-table::
   :header-rows: 1

   * - Rows that came back
     - Result
   * - M021, M045, M062 and M063 (reset values of ``rwd_mid_q`` and ``rwd_mid_drop_q``)
     - Proved equivalent. M045 and M062 are one fault, and so are M021 and M063.
   * - M022 and M023 (reset values of ``drs_read_beat_q`` and ``reset_active_q``)
     - Killed by the new ``hport_reset``, which their rows now name
   * - M028 (memory port read arbiter advance)
     - Killed by ``mport_full_random`` through ``slv_rr_bound_chk``
   * - M046 (grant-stage ``has_credit``)
     - Killed by ``qos_full_fairness``, which the row then named (the survey below moved it to ``qos_proof_fairness``). The credit compare is now signed, so the original change of ``!=`` to ``==`` is written as the negation of the new compare.
   * - 39 rows killed when they left: M001 to M003, M005, M006, M008, M011, M013 to M020, M025 to M027, M029, M037 to M044, M047, M050 to M053 and M055 to M061
     - Killed by their own tests, in a run of these rows alone before they came back. Where signals were renamed (M001, M002, M003 and others), the row uses the new names.

Some rows make the same change on the same line as another row (M045 and M062, M021 and M063, M008 and M092, M025 and M136, M026 and M138, M027 and M119, and M039, M058 and M108). They are kept, each with its own test.

In bringing rows back, no fault was redrawn or rewritten except M046 as said above. The test column was changed for M088, M103 and M131 (earlier), and for M022, M023, M046 and M105, each to a test that kills the row.

The survivors of the earlier runs were handled as follows:

=====================================  ===================================================================
Rows                                   Outcome
=====================================  ===================================================================
M105                                   Killed by ``dbuf_reduced_random``, which the row then named (the survey below moved it to ``dbuf_reduced_reset``), through ``slv_rr_bound_chk``. The full-size data buffer tests pass with the fault, because none makes one requester lose its bank eleven times.
M115                                   Killed by ``hport_smoke``, which now sends a BIRSP that waits without a credit while the port opens
M121                                   Proved equivalent while the memory keeps the R beat order above
M048, M054, M067, M096, M116           Proved equivalent. The settings of M067 and M116 had lost the RAM wrapper when the host port's RWD beats moved into it, and read it again.
=====================================  ===================================================================

In the ``.ci/run`` of commit 6ba88fb on a clean checkout, ``make mutants`` ran all 129 rows on eight cores. 119 were killed and 10 proved equivalent, and no row is waived. The builds and tests took 1,246 s of wall clock, and the ten proofs then ran four at a time, each in 4 s to 144 s.

The survey of the 119 rows without a proof (``python3 scripts/mutants.py survey --jobs 3``) moved 74 rows to a cheaper test that kills them, as listed below with the cost of each test in that survey (CPU seconds of build and run on the unchanged sources). Most moves go from a full-size model with long random runs to a smaller model of the same unit. The other 45 rows kept their test. For 19 of them a cheaper test also killed the row but saved less than one second (``decode_refuse`` in place of ``decode_random``, and ``hport_reset`` in place of ``hport_smoke`` or ``hport_smoke_single_sync``).

.. list-table::
   :header-rows: 1

   * - Rows
     - From
     - To
   * - M015 to M017, M037 to M039, M056 to M058, M075 to M077, M100 to M102, M104 and M106 to M108
     - ``dbuf_full_random`` (76.7)
     - ``dbuf_reduced_reset`` (30.1)
   * - M103
     - ``dbuf_full_reset`` (66.7)
     - ``dbuf_reduced_reset`` (30.1)
   * - M105
     - ``dbuf_reduced_random`` (31.7)
     - ``dbuf_reduced_reset`` (30.1)
   * - M002, M003, M051, M052, M073, M083 and M086
     - ``trk_full_random`` (65.1)
     - ``trk_proof_drs`` (16.1)
   * - M001 and M089
     - ``trk_full_random`` (65.1)
     - ``trk_proof_evict`` (16.1)
   * - M084 and M085
     - ``trk_full_evict`` (50.2)
     - ``trk_proof_drs`` (16.1)
   * - M072
     - ``trk_full_evict`` (50.2)
     - ``trk_proof_evict`` (16.1)
   * - M053
     - ``trk_full_coherent`` (75.0)
     - ``trk_proof_evict`` (16.1)
   * - M074
     - ``trk_full_coherent`` (75.0)
     - ``trk_proof_refuse`` (16.1)
   * - M087
     - ``trk_full_coherent`` (75.0)
     - ``trk_proof_wrback`` (16.1)
   * - M088
     - ``trk_full_coherent`` (75.0)
     - ``trk_proof_random`` (16.7)
   * - M030 and M124
     - ``sf_full_wrback`` (80.5)
     - ``sf_reduced_table_full`` (65.3)
   * - M055
     - ``sf_full_wrback_illegal`` (80.0)
     - ``sf_reduced_table_full`` (65.3)
   * - M064
     - ``sf_full_flush`` (80.3)
     - ``sf_reduced_table_full`` (65.3)
   * - M123 and M125
     - ``sf_full_random_s1`` (84.5)
     - ``sf_reduced_table_full`` (65.3)
   * - M126
     - ``sf_full_evict`` (80.5)
     - ``sf_reduced_table_full`` (65.3)
   * - M029
     - ``sf_full_reinit`` (80.7)
     - ``sf_reduced_reinit`` (65.4)
   * - M024 to M026, M136 and M138
     - ``qos_full_random`` (35.5)
     - ``qos_proof_pool`` (13.7)
   * - M047
     - ``qos_full_random`` (35.5)
     - ``qos_proof_random`` (14.5)
   * - M046
     - ``qos_full_fairness`` (34.0)
     - ``qos_proof_fairness`` (14.7)
   * - M027, M118, M119 and M120
     - ``mport_full_random`` (21.0)
     - ``mport_single_late_data`` (3.6)
   * - M049
     - ``mport_full_random`` (21.0)
     - ``mport_single_stream`` (3.6)
   * - M028
     - ``mport_full_random`` (21.0)
     - ``mport_single_ras`` (6.1)
   * - M122
     - ``mport_full_ras`` (22.0)
     - ``mport_single_ras`` (6.1)
   * - M013, M014 and M130
     - ``csr_smoke`` (22.8)
     - ``csr_qos_min_reduced`` (15.6)
   * - M098
     - ``csr_smoke`` (22.8)
     - ``csr_port_errors_reduced`` (15.6)
   * - M007, M033 and M093
     - ``dcm_smoke`` (14.9)
     - ``dcm_queue`` (12.4)
   * - M094 and M097
     - ``ras_smoke`` (20.6)
     - ``ras_scrub_end_below_position`` (12.8)
   * - M095
     - ``ras_smoke`` (20.6)
     - ``ras_scrub_reenable_above`` (13.1)
   * - M129
     - ``ras_smoke`` (20.6)
     - ``ras_sanitize_granule4`` (18.3)
   * - M009
     - ``ras_sanitize_grant`` (13.8)
     - ``ras_sanitize_stream`` (12.7)
   * - M132 and M133
     - ``hport_order`` (28.7)
     - ``hport_reset`` (13.9)
   * - M068
     - ``hport_order`` (28.7)
     - ``hport_smoke`` (13.9)

After those moves, all 129 rows were run with ``python3 scripts/mutants.py run --jobs 3 --build-jobs 2 --proof-jobs 3``, the command of ``make mutants`` with ``JOBS=3``, ``BUILD_JOBS=2`` and ``PROOF_JOBS=3``, on the eight-core machine beside other jobs. 85 rows ran in 15 shared copies and 44 in copies of their own. 119 were killed and 10 proved equivalent. The builds and tests took 1,174 s of wall clock and 1,259 s of CPU (1,147 s of builds and 112 s of runs), and 369 of 995 compiles were found in the cache. With the proofs, which ran three at a time in 10 s to 481 s of wall clock each, the target took 2,007 s of wall clock and 1,920 s of CPU.

Coverage
--------

``make coverage`` builds and runs the tests of ``make test`` with Verilator's line, branch and user coverage (``--coverage-line --coverage-user``) and then makes the coverage report. It is the test stage of ``make ci``, and its run decides the tests' results as ``make test`` would. The models are built into ``build/coverage/<top>_<hash>`` (``COVERAGE_DIR`` moves them) with the same ``TEST_JOBS``, ``BUILD_JOBS`` and ``TEST_TIMEOUT`` as ``make test``, and each test writes ``build/coverage/data/<test>.dat`` as it exits. The top-level builds also compile the cover points of ``dv/cov/cov.f``, which are bound into the units the way the checkers of ``dv/chk`` are. Only ``rtl/`` is measured, so ``dv/coverage_off.vlt`` leaves the testbenches, checkers and reference model without line and branch counters. A test's data file is deleted before the run starts, so that a stale file never stands in for a test.

``scripts/coverage.py`` then merges the data of every test in ``build/coverage/results.json`` with ``verilator_coverage``. Passing tests and known issues count alike, because a known issue still takes the design through the paths it reaches. The script prints the line and branch coverage of each unit (each folder of ``rtl/``, with ``slv_top.sv`` and ``slv_pkg.sv`` counted as ``top``) and the hit count of every cover point bin, and lists the unreached lines and branches in ``build/coverage/holes.txt``. The figures are read from the data files, because ``get_coverage()`` returns 0 in Verilator.

The target fails in any of these cases:

* a test fails that is not a known issue
* a unit has less than 90% of its lines or less than 90% of its branches covered
* a cover point bin is missed that is not waived as unreachable
* a test of the run left no data file, which happens when it stops on ``$fatal``, crashes, times out or was never built (a known issue that a bound assertion stops is the exception, because Verilator aborts it before it writes its data, so it is listed and left out of the merge)
* the merge fails, a line of the merged data cannot be parsed, or a unit or the cover point data is missing from it
* a waiver matches no point, or a bin waived as unreachable is hit

Each line of ``dv/coverage_waivers.txt`` excludes a line or line range of a file, or a cover point bin that cannot occur, and gives the reason::

   rtl/sf/slv_sf_pkg.sv 73 header of a virtual class that is used only for its type and never constructed
   cover cg_sf_result.op_x_outcome.wrback_x_retry a WrBack is either legal or refused

An exclusion is for code or a bin that the design cannot reach, or for lines that run but that Verilator does not count (the opcode maps of ``slv_hport_ingress``, whose every arm the cover points show taken), and its reason says why. A path that can be reached but that no test reaches needs a test, not an exclusion.

The report also fails when a file of ``rtl/`` gives no line point, unless ``scripts/coverage.py`` lists it as a file with no point and says why (a package, and two units that hold only instances and continuous assignments), when a unit other than the top has no branch point, and when a file belongs to no unit of the report.

To measure some tests only, name them in ``TESTS``. The report then covers only what those tests reach, so it normally fails on the limits. The coverage builds of the top-level models are larger than those of ``make test``, so each build is allowed ``COVERAGE_BUILD_TIMEOUT`` seconds (default 5,400).

Cost of instrumentation
~~~~~~~~~~~~~~~~~~~~~~~

A plain run followed by a coverage run would cost the sum of the two columns below, while ``make ci`` pays only the right-hand one. The CPU times were measured with ``scripts/run_tests.py``, the runner of both targets, on a shared machine under heavy load. Under such load the CPU time of one build or run varies by 20% or more, which hides the cost of coverage in the unit build and in the run of ``sanitize_full_block``. The top-level builds cost clearly more with coverage. ``make test`` built one model at a time and ``make coverage`` used two compiler processes a build.

==============================================  ==========================  ==============================
Build or run                                    ``make test``, CPU s        ``make coverage``, CPU s
==============================================  ==========================  ==============================
Full-size top level, ``tb_full_small.f`` (-O1)  688 (106.0 MB of C++)       994 (141.5 MB of C++)
Full-size top level, ``tb_full.f`` (-O0)        370 (106.0 MB of C++)       643 (141.4 MB of C++)
Unit, ``slv_mport_tb_full``                     17.0 (1.0 MB of C++)        14.1 (1.2 MB of C++)
Run of ``private_accept``                       14.1                        21.2
Run of ``sanitize_full_block`` (``tb_full.f``)  111.5                       89.2
Run of ``mport_full_random``                    7.3                         8.9
All 341 tests, builds and runs                  5,675 (``JOBS=6``)          8,264 (``JOBS=3``)
==============================================  ==========================  ==============================

Over the 148 top-level tests and 71 unit tests whose runs were timed both ways, coverage raised the run time by 35% and 26%. The plain figure of the whole list is the CPU time of one ``make test`` and includes the runner, and the coverage figure is the sum of the runner's build and run times.

Without ``dv/coverage_off.vlt``, the coverage build of ``tb_full_small.f`` held 162.3 MB of C++.

Proofs and models
-----------------

``make formal`` runs every task of each ``formal/*.sby`` as its own ``sby`` process in a folder of its own under ``build/formal/``, ``FORMAL_JOBS`` tasks at a time (default 1) and the longest first. ``make formal-ci`` runs the CI form, which leaves out the two grant-stage tasks on ``abc pdr`` whose run time follows the machine's load, because their k-induction forms prove the same properties in seconds. The table at the head of ``scripts/run_formal.py`` gives each task its forms, its wall-clock limit and its expected CPU time, and the Formal proofs document lists them. Paths in a job's ``[files]`` section are relative to the repository root. A task passes only when sby exits with status 0 and its status file reads PASS within the task's limit. FAIL, ERROR, UNKNOWN, a time-out, a missing tool, a task missing from the table or a table row with no task fails the target. Each task prints its result, wall-clock time and CPU time. ``FORMAL_TASKS=slv_owner/move,slv_dbuf_slots`` runs only the named jobs or tasks.

``make model`` translates each ``model/*.m`` with rumur (``MODEL_THREADS`` threads, default 2), compiles it with ``gcc -O2 -mcx16`` and runs it for at most ``MODEL_TIMEOUT`` (300 s). A model passes only when the checker exits with status 0, prints that no error was found and reports a hit for every cover point. Each model is cut down to finish within that limit, and what it leaves out is listed in Coherence models, under What the models leave out.

Synthesis and layout
--------------------

Both builds use the OpenROAD flow scripts in ``$FLOW_HOME`` on the ASAP7 platform. ``syn/asap7.mk`` holds the settings that the two configurations share (slang front end, both corners, macros and their halo), and ``syn/constraint.sdc`` constrains both.

=============================  ====================================================================
Constraint                     Value
=============================  ====================================================================
Clock ``clk``                  2200 ps (450 MHz), 50 ps uncertainty
Input and output delay         440 ps maximum, 50 ps minimum, from the clock at ``u_reset_sync``
                               or at a unit's first flip-flop
Input drive                    ``BUFx2_ASAP7_75t_R``
Output load                    3.898 fF
``rst_n``                      false path into the reset synchronizer
=============================  ====================================================================

The registers at the far end of the ports sit on the chip's clock tree, which is balanced with the flops of this block. Every port delay is therefore taken from the clock pin of the first of the two reset synchronizer flops by name (``-reference_pin``), so the neighbours' clock latency follows the block's own tree at each corner, for the minimum and the maximum of every input and output alike. Before clock tree synthesis the clock is ideal and that latency is zero. The drive and load are those that the ASAP7 platform gives ABC for every port (``ABC_DRIVER_CELL`` and ``ABC_LOAD_IN_FF``).

``rst_n`` drives only the asynchronous clears of the two flops of the reset synchronizer (``u_reset_sync``). Because you can release it without regard to the clock, it is a false path into them in every timing run, from the synthesized netlist to sign-off. The synchronized reset ``core_rst_n`` is timed, and recovery and removal are checked at every other flop with an asynchronous reset. The one exception is the report of ``make synth``, which leaves out the paths from the synchronizer, because before placement ``core_rst_n`` is still one unbuffered net to every flop, which gives no useful delay. ``syn/constraint.sdc`` stops with an error if it does not find both synchronizer flops in ``slv_top``.

A unit laid out as the top has no reset synchronizer. Its port delays are taken from the clock pin of its first flip-flop by name, and its ``rst_n`` stands for ``core_rst_n`` and is timed as an ordinary input.

``make synth`` synthesizes the full build into ``build/synth``. Each module is mapped on its own (``SYNTH_HIERARCHICAL``), because ABC did not finish the flattened full design in an hour. OpenSTA then times the netlist at the slow corner with an ideal clock and no wires (``build/synth/timing.txt``). It reports the worst setup slack, the worst setup paths and the worst path into each unit, and the target prints the unit table described below. Hold is not timed there, because the flow inserts the hold buffers after clock tree synthesis, and sign-off times it at both corners. The target fails on negative setup slack, on a slack figure that is missing or cannot be read, on a cell that no library defines and on more than 100,000 flip-flops, and it still prints the unit table when one of these fails.

``make area`` gives the unit table of both builds (``AREA_BUILDS``) without the OpenROAD flow and without its memory. Yosys reads each build with the macro path and keeps every module, maps the flip-flops with ``dfflibmap`` and the logic with the ABC area script at the slow corner, and writes ``build/area/<build>_stat.txt``, which ``scripts/flops.sh`` reads. The full build fails above 100,000 flip-flops. Each run is capped at ``AREA_MEMORY_KB`` of virtual memory (8 GB by default) and takes one core. The flip-flops are mapped one to one, so their count is exact for this netlist. Because no logic is optimized across module boundaries, both counts run higher than those of a flattened synthesis (Design description, Flip-flops and area).

``make pnr`` takes the reduced build through two steps:

1. It synthesizes the whole reduced build into ``build/pnr``, flattened and mapped with the ABC area script, prints its flip-flop, cell and area figures, and runs ``make gate`` on that netlist, which must leave reset with every control output known.
2. It lays out each unit of ``slv_top`` once, as the top, from ``syn/reduced/config.mk`` and ``syn/constraint.sdc``, with the parameters that ``slv_top`` gives the unit's first instance in the reduced build. ``scripts/signoff.sh`` checks each layout when it finishes.

Every unit is laid out even when synthesis or another unit fails, so that one run reports every failure, and the target fails at the end if any step failed. When synthesis fails, the flip-flop count and ``make gate`` are skipped rather than run on an earlier netlist. Before the units, ``scripts/unit_params.py`` checks that every instance under ``slv_top`` other than the reset synchronizer belongs to a unit in the list, and it names each instance that is laid out only through another.

The reduced build is not laid out as one block, because it maps to nearly three times the roughly 60,000 cells that one layout fits in the build machine's memory, and the requirements let a block past 40,000 cells be laid out unit by unit. ``SLV_UNIT_INSTANCES`` in ``syn/reduced/config.mk`` names the instance that each unit is laid out from:

==============  ======================
Unit            Instance
==============  ======================
``slv_trk``     ``g_pipe[0].u_trk``
``slv_sf``      ``g_pipe[0].u_sf``
``slv_hport``   ``g_hport[0].u_hport``
``slv_mport``   ``g_mport[0].u_mport``
``slv_csr``     ``u_csr``
``slv_dbuf``    ``u_dbuf``
``slv_ras``     ``u_ras``
``slv_qos``     ``u_qos``
``slv_decode``  ``g_pipe[0].u_decode``
``slv_dcm``     ``u_dcm``
==============  ======================

``scripts/unit_params.py`` reads the instance's parameters from slang's elaboration of the reduced build, and the configuration passes them to the flow as ``VERILOG_TOP_PARAMS``. To lay out one unit, run ``make pnr-unit UNIT=slv_trk``. Its flow folders are named ``reduced_slv_trk``. ``make pnr`` lays out ``PNR_JOBS`` units at a time (2 by default) in the order of the table, each on its share of ``NUM_CORES``, which is every core of the machine by default, for ``make synth`` too. Each unit's output goes to ``build/pnr/units/<unit>.log``. When a unit ends, the target prints its sign-off lines, and for a unit that failed the last lines of its log. The coverage check fails when ``PNR_UNITS`` names only some of the units.

The flow reruns a stage only when a file that it reads is newer than its result, so it would not see a changed setting. The target therefore records, in ``build/pnr/settings/``, the value of every variable that ``syn/asap7.mk`` and ``syn/reduced/config.mk`` export, apart from ``NUM_CORES``, and clears a design's earlier results when one of them has changed. The flow itself redoes global routing when ``syn/repair.tcl`` is newer than its result, but not clock tree synthesis, so after you change that file, delete the units' folders under ``build/pnr`` yourself.

Some of the design is not laid out. The top's own cells, which are the two flops of the reset synchronizer and about 18 gates that join the units, have no layout of their own. The other instances of ``slv_hport``, ``slv_trk`` and ``slv_sf`` differ from the first only in ``HOST_ID`` or ``PIPE``, and those of ``slv_decode`` and ``slv_mport`` have the same logic as the first. None of them is laid out. A path from one unit into another is timed after layout only up to each unit's ports, against the port delays above. The full-size design is synthesized and timed by ``make synth`` but not laid out.

Each unit is placed at 40% core utilization and a placement density of 0.60. ``slv_dcm`` is placed at 20%, because its block table macros are 167 um tall, and ``slv_dbuf`` at 30% with a placement density of 0.50 and 6 um macro halos, because its crossbar did not route beside its macros at 40%, nor at 30% with the common density and halos. The flow repairs hold to 30 ps of slack (``HOLD_SLACK_MARGIN``), because it repairs on estimated wires while sign-off times the routed ones. Hold repair can add buffers for nearly half of a unit's instances, mostly on paths from its ports, whose 50 ps minimum input delay is no larger than the clock uncertainty. The resizer stops by default at 20% of the instances, so ``syn/repair.tcl``, which the flow sources before clock tree synthesis and global routing, raises that cap to 80% (``SLV_MAX_BUFFER_PERCENT``). ``scripts/signoff.sh`` reads these figures of each unit:

============================  ===========================================  ================================
Figure                        Read from                                    Must be
============================  ===========================================  ================================
Router DRC violations         ``logs/.../5_2_route.json``                  0
Nets without routing          ``results/.../6_final.odb``                  0
Setup and hold slack          OpenSTA on ``6_final.v`` with the routed     0 ps or more at WC and at BC
                              parasitics, recovery and removal included
Instances, area, utilization  ``logs/.../6_report.json``                   reported
Macros                        ``logs/.../6_report.json``                   reported
Flip-flops                    ``results/.../6_final.v``                    reported
============================  ===========================================  ================================

A figure that is missing or cannot be read fails the unit, like a violation does, and so do parasitics older than the final layout and a cell that no library defines. The timing reports of the two corners are in ``reports/asap7/reduced_<unit>/base/signoff_WC.txt`` and ``signoff_BC.txt``. In ``make pnr`` the layout of ``slv_trk`` peaked at 10.7 GB and that of every other unit at 7.7 GB or less.

Unit table
~~~~~~~~~~

``scripts/flops.sh`` reads the Yosys statistics and sums each unit's modules. A module is named by its instance path, and the first ``u_`` instance on that path names the unit (``g_pipe[0].u_trk.u_issue`` belongs to ``slv_trk``), as in the timing report. The table gives flip-flops, standard cells and their area, and macros and their area. The unit rows must add up to the whole design's figures, or the target fails.

``make synth`` maps each module on its own, so it always prints the split. ``make pnr`` flattens the reduced build before mapping, which leaves fewer cells, and its table has one row. To see the split of the reduced build, run the synthesis of ``make pnr`` with ``SYNTH_HIERARCHICAL=1``. The command below also sets ``ABC_AREA=0`` to map with the ABC speed script, as the table was measured::

   TMPDIR=/tmp make -f $FLOW_HOME/Makefile NUM_CORES=2 SYNTH_HIERARCHICAL=1 ABC_AREA=0 \
     DESIGN_CONFIG=$PWD/syn/reduced/config.mk WORK_HOME=$PWD/build/pnr_split synth
   bash scripts/flops.sh build/pnr_split/reports/asap7/slv_reduced/base/synth_stat.txt

The table below is the reduced build measured that way on an earlier revision of the RTL.

==============  ==========  ===========  ==========  ======  ==========
Unit            Flip-flops  Std cells    Area um2    Macros  Macro um2
==============  ==========  ===========  ==========  ======  ==========
``slv_trk``     9,518       107,964      12,956.2    0       0
``slv_hport``   11,050      62,394       8,621.8     0       0
``slv_mport``   5,544       33,656       4,512.9     0       0
``slv_sf``      3,638       28,898       3,873.0     2       3,040.0
``slv_dbuf``    1,269       22,389       2,422.3     8       1,834.6
``slv_csr``     1,938       16,213       2,076.8     0       0
``slv_ras``     1,040       9,648        1,344.6     0       0
``slv_decode``  310         5,750        683.5       0       0
``slv_qos``     383         5,387        678.2       0       0
``slv_dcm``     126         855          114.1       2       6,700.0
``slv_top``     176         884          132.3       0       0
Total           34,992      294,038      37,431.1    12      11,570.0
==============  ==========  ===========  ==========  ======  ==========

Flattened, the same RTL maps to 247,929 standard cells and 33,899 flip-flops with the ABC area script. Mapped module by module, the area script gave 321,066 cells against the speed script's 294,038. The full configuration maps with the speed script. The reduced configuration sets ``ABC_AREA`` to map with the area script, and the reduced build's figures of ``make pnr`` come from that mapping.
