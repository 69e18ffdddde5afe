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

============  ======  ==============================================================
Target        In CI   What it checks
============  ======  ==============================================================
``lint``      yes     Verilator ``-Wall --lint-only`` and slang ``-Werror`` on both builds with the bound checkers, with and without the macro path, ``JOBS`` checks at a time. Any warning fails, and so does a waiver without a reason.
``elab``      yes     Yosys (``read_slang``) elaborates both builds and fails on any latch, combinational loop, undriven net or multiply driven net.
``test``      yes     Builds and runs every test of ``dv/tests.list``.
``mutants``   yes     Runs each row of the mutant table against its test.
``coverage``  no      Line and branch coverage of ``rtl/`` over all tests, at least 90%.
``formal``    no      Every SymbiYosys job in ``formal/``.
``model``     no      Every Murphi model in ``model/`` with rumur.
``synth``     no      Full build on ASAP7: flip-flop count and worst setup paths.
``pnr``       no      Reduced build through layout, sign-off timing at both corners, and the gate-level check.
``gate``      no      The reduced netlist (``GATE_NETLIST``) in Icarus from unknown values: reset check and one port test.
============  ======  ==============================================================

``make ci`` runs lint, elab and test side by side, then mutants if all three passed. ``make clean`` removes ``build/``.

``.ci/run`` calls ``make ci`` on a clean checkout. It sets ``JOBS`` to the number of cores (``nproc``), or to one job for every 2 GB of available memory if that is fewer, and ``BUILD_JOBS`` to half of ``JOBS``. It prints the total time at the end.

Lint waivers
------------

A warning is waived in the source, next to the line it concerns, and the waiver carries its reason as a comment on the same line or on the line above::

   /* verilator lint_off UNUSEDSIGNAL */  // low address bits select the beat, not the line

slang warnings are waived with ``pragma diagnostic ignore`` in the same way. Lint fails on a waiver that has no reason.

Tests
-----

``dv/tests.list`` has one test a line: name, Verilator file list, top module and optional plusargs. A line ``include <path>`` pulls in a unit's own list. A name prefixed with ``xfail:`` marks a known issue. It still runs and its result is printed, but it does not fail the target, and the summary says when it has started to pass.

Each distinct file list and top is built once, and its tests select what they do with plusargs. Verilator generates the model with ``verilator --main --exe --timing --assert --x-assign unique --x-initial unique -Wno-fatal`` into ``build/test/<top>_<hash>``, and make compiles the C++ with the optimisation levels below. No compiler cache is used.

==============================  ===============================================  ===================================
Models                          Make flags                                       Reason
==============================  ===============================================  ===================================
``dv/tb/tb_full_small.f``       ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``     most top-level tests, minutes each
``dv/tb/tb_reduced_small.f``    ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1``     top-level tests, minutes each
All others                      ``OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0``     runs of seconds, or capped in cycles
==============================  ===============================================  ===================================

The Verilator run-time library (``verilated.cpp`` with its timing and thread support) is built from the Verilator installation alone. It is compiled once for each distinct compiler command and copied into every other model that would compile it with exactly that command.

Builds and runs share ``JOBS`` slots (default 2). Verilator runs first for every build, the largest sources first. A model is then compiled with one compiler process for every 4 MB of generated C++, up to ``BUILD_JOBS`` (default 2), and holds that many slots. The largest models are compiled first, and a test starts once its model is built and no compile waits for a slot. Every test runs with ``+verilator+rand+reset+2`` and a fixed seed (``SEED``, default 1), so the initial state is random but repeatable. A test passes only if it exits with status 0 and prints a line that starts with ``PASS``. A crash, a missing ``PASS`` line, a ``FAIL`` line or a run longer than ``TEST_TIMEOUT`` (1200 s) is a failure, and so is a build that fails or takes more than 1800 s. A time-out kills the whole process group.

At the end, ``make test`` prints the time of every build (Verilator and compiler apart, with the size of the generated C++) and of every test, and the total wall clock. Logs are in ``build/test/logs/`` and each build's ``build.log``. ``TEST_DIR`` moves the output elsewhere.

To run some tests only::

   make test TESTS=name1,name2

A top-level test that needs far more cycles than a CI run allows is listed with ``+max_cycles=N``. The plusarg caps the testbench's cycle limit, also where the test raises its own, so the cycle watchdog ends the run with a ``FAIL`` line at cycle N. Such a test stays in the list as a known issue.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate one-line faults with the test that must catch each. To add rows for a unit, run::

   python3 scripts/mutants.py draw <unit> <count>

The script shuffles the unit's code lines with ``shuf`` and the committed random source, so a draw is repeatable, applies the first fault operator that matches each line, and appends rows until half of the unit's rows are on control lines. Fill in the test column by hand.

``make mutants`` copies ``rtl/`` and ``dv/`` to ``build/mutants/<id>/`` for each row and applies the fault to the copy. Only the model that the row's test needs is built, in the copy's own folder, with the flags and optimisation of ``make test``. Nothing generated or compiled from the sources is shared between copies, and only the run-time library is reused as described under Tests. Each named test must also pass on the unchanged sources (``build/mutants/baseline``), which are built and run at the same time. Copies and baseline share ``JOBS`` slots as in ``make test``, and the target prints the build and run time of each.

============  =====================================================================
Result        Meaning
============  =====================================================================
killed        The test failed, including by its cycle watchdog.
survived      The test passed. This fails the target unless the row is waived.
timeout       The test hit the wall-clock limit, which is no kill.
no-build      The copy did not build, which is no kill. The row leaves the table.
line-gone     The old text is no longer on that line. The row leaves the table.
============  =====================================================================

``dv/mutants/waivers.tsv`` names waived rows, each with a reason, and holds at most two. With an empty table the target passes and says so.

Coverage
--------

``make coverage`` rebuilds the tests with ``--coverage-line --coverage-user`` into ``build/coverage``, merges the data with ``verilator_coverage`` and reports line and branch coverage of each file of ``rtl/``. Each line of ``dv/coverage_waivers.txt`` excludes a file's line or line range and gives the reason::

   rtl/csr/slv_csr.sv  210-214  default arm of a fully decoded case

Proofs and models
-----------------

``make formal`` runs ``sby -f`` on each ``formal/*.sby`` into ``build/formal``. Paths in a job's ``[files]`` section are relative to the repository root. A job passes only when every task reports PASS within ``FORMAL_TIMEOUT``. FAIL, ERROR, UNKNOWN or a time-out fails the target, and so does a folder with no jobs.

``make model`` translates each ``model/*.m`` with rumur (two threads), compiles it with ``gcc -O2 -mcx16`` and runs it for at most 300 s. A model passes only when the checker prints that no error was found.

Synthesis and layout
--------------------

Both builds use the OpenROAD flow scripts in ``$FLOW_HOME`` on the ASAP7 platform. ``syn/asap7.mk`` holds the settings that the two configurations share (slang front end, both corners, macros and their halo), and ``syn/constraint.sdc`` constrains both.

================================  ============================================
Constraint                        Value
================================  ============================================
Clock ``clk``                     2200 ps (450 MHz), 50 ps uncertainty
Input and output delay, maximum   440 ps
Input and output delay, minimum   50 ps
``rst_n``                         untimed in synthesis and the flow's repair steps, timed in the sign-off check
================================  ============================================

``make synth`` synthesizes the full build into ``build/synth``, reports the worst setup paths at the slow corner with OpenSTA (``build/synth/timing.txt``) and fails if the netlist holds more than 100,000 flip-flops.

``make pnr`` synthesizes the reduced build into ``build/pnr``. If it has at most 40,000 cells, the whole block goes to the end of the flow. Otherwise each module named in ``PNR_UNITS`` goes through layout on its own from the same configuration and constraints. Each routed block must have no router DRC violation, no unrouted net, and no negative setup or hold slack at the WC and BC corners with the routed parasitics. Before either, the synthesized netlist of the reduced build is also simulated in Icarus Verilog with the ASAP7 cell models from unknown initial values, and it must leave reset with every control output known. Run one layout at a time, because a layout takes most of the machine.
