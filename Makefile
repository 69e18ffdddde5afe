# Silverton-PMC build flow

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

PYTHON ?= python3
TESTS ?=
SEED ?= 1
JOBS ?= 2
BUILD_JOBS ?= 2
TEST_DIR ?= build/test
COVERAGE_DIR ?= build/coverage
TEST_TIMEOUT ?= 1200
LONG_TEST_DIR ?= build/test-long
LONG_TEST_TIMEOUT ?= 14400
COVERAGE_BUILD_TIMEOUT ?= 5400
MODEL_TIMEOUT ?= 300
TEST_JOBS ?= $(JOBS)
CHECK_JOBS ?= $(JOBS)
FORMAL_JOBS ?= 1
FORMAL_TASKS ?=
MODEL_THREADS ?= 2
PROOF_JOBS ?= 2
FLOP_LIMIT ?= 100000
NUM_CORES ?= $(shell nproc)

ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(NUM_CORES)
SYNTH_HOME = $(CURDIR)/build/synth
PNR_HOME = $(CURDIR)/build/pnr
GATE_NETLIST ?= $(PNR_HOME)/results/asap7/slv_reduced/base/1_2_yosys.v
ASAP7 = $(FLOW_HOME)/platforms/asap7
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
WC_LIBS = $(wildcard $(ASAP7)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
          $(foreach macro,$(MACROS),$(ASAP7)/lib/NLDM/$(macro).lib)
BC_LIBS = $(subst _SS_,_FF_,$(WC_LIBS))

.PHONY: ci ci-proofs ci-checks lint elab test test-long coverage formal formal-ci model mutants equiv synth pnr pnr-unit area gate clean

# Run three lanes side by side: tests with coverage, proofs then lint, and the remaining stages in turn
# A failing lane fails the run, but the others still finish, so that one run reports every failure.
ci:
	$(MAKE) --no-print-directory --keep-going --jobs=3 coverage ci-proofs ci-checks

# Run the stages of one lane in turn with its share of the jobs, timing each, and fail at the end
define lane_stages
status=0; \
for stage in $(1); do \
  start=$$SECONDS; \
  $(MAKE) --no-print-directory $$stage JOBS=$(2) || status=1; \
  echo "ci: $$stage took $$(( SECONDS - start )) s"; \
done; \
exit $$status
endef

ci-proofs:
	@$(call lane_stages,formal-ci lint,$(FORMAL_JOBS))

# Run the models first, before the mutants fill the lane's share of the cores
ci-checks:
	@$(call lane_stages,model elab mutants,$(CHECK_JOBS))

# Static checks
lint:
	LINT_JOBS=$(JOBS) bash scripts/lint.sh

elab:
	@command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }
	@mkdir -p build/elab
	@yosys -q -l build/elab/elab.log -c scripts/elab.tcl 2>&1 | tee build/elab/elab.out | grep -E "^elab:|rror"

# Simulation
test:
	$(PYTHON) scripts/run_tests.py --tests "$(TESTS)" --seed $(SEED) --jobs $(JOBS) \
	  --build-jobs $(BUILD_JOBS) --timeout $(TEST_TIMEOUT) --build-dir $(TEST_DIR) \
	  --results $(TEST_DIR)/results.json

# Tests too long for CI, which a release runs beside make test
test-long:
	$(PYTHON) scripts/run_tests.py --list dv/tests_long.list --tests "$(TESTS)" --seed $(SEED) \
	  --jobs $(JOBS) --build-jobs $(BUILD_JOBS) --timeout $(LONG_TEST_TIMEOUT) \
	  --build-dir $(LONG_TEST_DIR) --results $(LONG_TEST_DIR)/results.json

# Tests with coverage, then the coverage report, which runs whatever the tests gave
coverage:
	@command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/results.json $(COVERAGE_DIR)/merged.*
	status=0; \
	$(PYTHON) scripts/run_tests.py --coverage --build-dir $(COVERAGE_DIR) --tests "$(TESTS)" \
	  --seed $(SEED) --jobs $(TEST_JOBS) --build-jobs $(BUILD_JOBS) --timeout $(TEST_TIMEOUT) \
	  --build-timeout $(COVERAGE_BUILD_TIMEOUT) --results $(COVERAGE_DIR)/results.json || status=1; \
	$(PYTHON) scripts/coverage.py --data $(COVERAGE_DIR)/data --results $(COVERAGE_DIR)/results.json \
	  --output $(COVERAGE_DIR) --waivers dv/coverage_waivers.txt || status=1; \
	exit $$status

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --build-jobs $(BUILD_JOBS) --timeout $(TEST_TIMEOUT) \
	  --proof-jobs $(PROOF_JOBS)

equiv:
	$(PYTHON) scripts/mutants.py equiv

# Proofs and models, each task or model on its own core
formal:
	$(PYTHON) scripts/run_formal.py --form full --jobs $(FORMAL_JOBS) --build-dir build/formal \
	  --only "$(FORMAL_TASKS)"

# Proofs in the form that CI runs, each task within its limit
formal-ci:
	$(PYTHON) scripts/run_formal.py --form ci --jobs $(FORMAL_JOBS) --build-dir build/formal \
	  --only "$(FORMAL_TASKS)"

model:
	$(PYTHON) scripts/run_models.py --threads $(MODEL_THREADS) --timeout $(MODEL_TIMEOUT) \
	  --build-dir build/model

# Synthesis and layout
synth:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/full/config.mk WORK_HOME=$(SYNTH_HOME) synth
	@status=0; \
	NETLIST=$(SYNTH_HOME)/results/asap7/slv_full/base/1_2_yosys.v TOP=slv_top \
	  LIBS="$(WC_LIBS)" SDC=syn/constraint.sdc CHECK_SLACK=1 \
	  sta -no_init -no_splash -exit syn/timing.tcl > $(SYNTH_HOME)/timing.txt 2>&1 || status=1; \
	cat $(SYNTH_HOME)/timing.txt; \
	grep -qE '^timing: worst setup slack -?[0-9]+\.[0-9] ps' $(SYNTH_HOME)/timing.txt || \
	  { echo "synth: FAILED, no setup slack in $(SYNTH_HOME)/timing.txt"; status=1; }; \
	bash scripts/flops.sh $(SYNTH_HOME)/reports/asap7/slv_full/base/synth_stat.txt $(FLOP_LIMIT) || status=1; \
	exit $$status

# Synthesize the reduced build whole for its flip-flop count and make gate, then lay out each unit
# once, as the top, with the parameters of its first instance. Every unit runs, so that one run
# reports every failure.
PNR_INSTANCES = $(shell grep -o 'slv_[a-z0-9_]*=[^ ]*' syn/reduced/config.mk)
PNR_UNITS ?= $(foreach pair,$(PNR_INSTANCES),$(firstword $(subst =, ,$(pair))))

# Lay out two units at a time, each on its share of the cores, since a unit's layout takes up
# to about 11 GB
PNR_JOBS ?= 2
PNR_UNIT_CORES = $(shell echo $$(( $(NUM_CORES) / $(PNR_JOBS) > 0 ? $(NUM_CORES) / $(PNR_JOBS) : 1 )))

# The reset synchronizer and the joining gates of the top are in no unit's layout
PNR_TOP_CELLS = slv_reset_sync

# Clear a design's earlier results when one of its settings has changed
# The flow reruns a stage only when a file it reads is newer, so a new parameter, file list or
# floorplan setting would otherwise be signed off on the layout made before the change.
PNR_SETTINGS = $(filter-out NUM_CORES,$(sort $(shell sed -n 's/^ *export \([A-Z0-9_]*\).*/\1/p' syn/asap7.mk syn/reduced/config.mk)))
define pnr_fresh
( settings=$$($(ORFS) $(1) $(addprefix print-,$(PNR_SETTINGS))) || exit 1; \
  record=$(PNR_HOME)/settings/$(2).txt; \
  if [ "$$settings" != "$$(cat $$record 2>/dev/null)" ]; then \
    echo "pnr: $(2) has no results with its present settings, so earlier ones are cleared"; \
    rm -rf $(foreach folder,logs objects reports results,$(PNR_HOME)/$(folder)/asap7/$(2)); \
    mkdir -p $(PNR_HOME)/settings && printf '%s\n' "$$settings" > $$record; \
  fi )
endef

pnr:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(PNR_UNITS)" ] || { echo "pnr: no units found in syn/reduced/config.mk"; exit 1; }
	@status=0; \
	if $(call pnr_fresh,DESIGN_CONFIG=$(CURDIR)/syn/reduced/config.mk WORK_HOME=$(PNR_HOME),slv_reduced) && \
	  $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/reduced/config.mk WORK_HOME=$(PNR_HOME) synth; then \
	  bash scripts/flops.sh $(PNR_HOME)/reports/asap7/slv_reduced/base/synth_stat.txt || status=1; \
	  $(MAKE) --no-print-directory gate || status=1; \
	else \
	  echo "pnr: synthesis FAILED, so the flip-flop count and make gate were not run on an earlier netlist"; \
	  status=1; \
	fi; \
	$(PYTHON) scripts/unit_params.py reduced --top-cells "$(PNR_TOP_CELLS)" \
	  --units "$(filter $(addsuffix =%,$(PNR_UNITS)),$(PNR_INSTANCES))" || status=1; \
	mkdir -p $(PNR_HOME)/units; rm -f $(PNR_HOME)/units/*.status; \
	printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I {} bash -c ' \
	  echo "pnr: laying out {}, log in $(PNR_HOME)/units/{}.log"; \
	  $(MAKE) --no-print-directory pnr-unit UNIT={} NUM_CORES=$(PNR_UNIT_CORES) \
	    > $(PNR_HOME)/units/{}.log 2>&1; \
	  result=$$?; echo $$result > $(PNR_HOME)/units/{}.status; \
	  grep "^signoff" $(PNR_HOME)/units/{}.log; \
	  [ $$result -eq 0 ] || { echo "pnr: {} FAILED, its log ends:"; tail -n 5 $(PNR_HOME)/units/{}.log; }'; \
	failed=; \
	for unit in $(PNR_UNITS); do \
	  [ "$$(cat $(PNR_HOME)/units/$$unit.status 2>/dev/null)" = 0 ] || failed="$$failed $$unit"; \
	done; \
	[ -z "$$failed" ] || { echo "pnr: layout FAILED for$$failed"; status=1; }; \
	[ $$status -eq 0 ] && echo "pnr: passed, $(words $(PNR_UNITS)) units laid out" || echo "pnr: FAILED"; \
	exit $$status

# Layout and sign-off of one unit of the reduced build (UNIT=slv_trk)
pnr-unit:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(UNIT)" ] || { echo "pnr-unit: UNIT is not set, so no unit was laid out"; exit 1; }
	@$(call pnr_fresh,DESIGN_CONFIG=$(CURDIR)/syn/reduced/config.mk SLV_UNIT=$(UNIT) WORK_HOME=$(PNR_HOME),reduced_$(UNIT))
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/reduced/config.mk SLV_UNIT=$(UNIT) WORK_HOME=$(PNR_HOME) finish
	bash scripts/signoff.sh $(PNR_HOME) reduced_$(UNIT) $(UNIT) "$(WC_LIBS)" "$(BC_LIBS)"

# Light synthesis of each build for its flip-flops and unit table, without the layout flow
# Modules keep their own hierarchy and are mapped one at a time with the ABC area script,
# and the memory cap stops a run before it crowds out a layout on the same machine.
AREA_BUILDS ?= full reduced
AREA_MEMORY_KB ?= 8000000
AREA_DIR = build/area
AREA_STD_LIBS = $(foreach lib,SEQ_RVT_SS_nldm_220123 AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
                  OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120,$(AREA_DIR)/lib/asap7sc7p5t_$(lib).lib)
AREA_MACRO_LIBS = $(foreach macro,$(MACROS),$(ASAP7)/lib/NLDM/$(macro).lib)
AREA_DONT_USE = -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
AREA_SCRIPT = read_slang -D SYNTHESIS -D SLV_ASAP7_MACROS --keep-hierarchy --compat=vcs \
  --ignore-assertions --unroll-limit=100000 $(foreach macro,$(MACROS),--blackboxed-module $(macro)) \
  --top slv_top -f rtl/$$build.f dv/stubs/asap7_macro_stubs.sv; \
  hierarchy -check -top slv_top; \
  synth -top slv_top -noabc; \
  chformal -remove; delete t:\$$print; opt -purge; \
  dfflibmap -liberty $(word 1,$(AREA_STD_LIBS)) $(AREA_DONT_USE); opt; setundef -zero; \
  abc -script $(FLOW_HOME)/scripts/abc_area.script $(addprefix -liberty ,$(AREA_STD_LIBS)) \
    $(AREA_DONT_USE) -constr $(AREA_DIR)/abc.constr -D 2200; \
  opt_clean -purge; \
  tee -q -o $(AREA_DIR)/$${build}_stat.txt stat $(addprefix -liberty ,$(AREA_STD_LIBS) $(AREA_MACRO_LIBS))

area:
	@[ -n "$(FLOW_HOME)" ] && [ -d "$(ASAP7)/lib/NLDM" ] || { echo "area: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(AREA_DIR)/lib
	@for lib in $(AREA_STD_LIBS); do \
	  source=$(ASAP7)/lib/NLDM/$$(basename $$lib); \
	  [ -f $$source ] || source=$$source.gz; \
	  zcat -f $$source > $$lib || exit 1; \
	done
	@printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > $(AREA_DIR)/abc.constr
	@status=0; \
	for build in $(AREA_BUILDS); do \
	  echo "area: synthesizing the $$build build"; \
	  rm -f $(AREA_DIR)/$${build}_stat.txt; \
	  ( ulimit -v $(AREA_MEMORY_KB); /usr/bin/time -f "area: $$build took %e s, peak %M KB" \
	    yosys -q -l $(AREA_DIR)/$$build.log -p "$(AREA_SCRIPT)" ) || { echo "area: $$build synthesis FAILED"; status=1; continue; }; \
	  limit=; [ $$build = full ] && limit=$(FLOP_LIMIT); \
	  bash scripts/flops.sh $(AREA_DIR)/$${build}_stat.txt $$limit || status=1; \
	done; \
	exit $$status

# Gate-level reset check of the reduced netlist
gate:
	@command -v iverilog >/dev/null || { echo "gate: iverilog not found"; exit 1; }
	@[ -n "$(FLOW_HOME)" ] && [ -d "$(ASAP7)/verilog/stdcell" ] || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@for file in dv/gate/slv_gate_reset_tb.sv dv/gate/asap7_macro_models.v $(GATE_NETLIST); do \
	  [ -f $$file ] || { echo "gate: $$file not found, so the netlist was not checked"; exit 1; }; \
	done
	@mkdir -p build/gate
	iverilog -g2012 -o build/gate/reset_check -s slv_gate_reset_tb \
	  -DSLV_GATE_NETLIST rtl/slv_pkg.sv dv/gate/slv_gate_reset_tb.sv dv/gate/asap7_macro_models.v \
	  $(GATE_NETLIST) \
	  $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v) $(ASAP7)/verilog/stdcell/empty.v
	@start=$$(date +%s); \
	vvp -n build/gate/reset_check | tee build/gate/reset_check.log; \
	echo "gate: simulation took $$(( $$(date +%s) - start )) s" | tee -a build/gate/reset_check.log
	@grep -q "^PASS" build/gate/reset_check.log

clean:
	rm -rf build
