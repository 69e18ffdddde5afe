# Silverton-PMC build flow

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

PYTHON ?= python3
TESTS ?=
SEED ?= 1
JOBS ?= 2
BUILD_JOBS ?= 2
TEST_DIR ?= build/test
TEST_TIMEOUT ?= 1200
FORMAL_TIMEOUT ?= 1800
MODEL_TIMEOUT ?= 300
FLOP_LIMIT ?= 100000
PNR_CELL_LIMIT ?= 40000
PNR_UNITS ?= slv_hport slv_qos slv_decode slv_dcm slv_trk slv_sf slv_dbuf slv_mport slv_ras slv_csr
NUM_CORES ?= 2

ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(NUM_CORES)
SYNTH_HOME = $(CURDIR)/build/synth
PNR_HOME = $(CURDIR)/build/pnr
GATE_NETLIST ?= $(PNR_HOME)/results/asap7/slv_reduced/base/1_2_yosys.v
ASAP7 = $(FLOW_HOME)/platforms/asap7
WC_LIBS = $(wildcard $(ASAP7)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
          $(foreach macro,fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64,$(ASAP7)/lib/NLDM/$(macro).lib)
BC_LIBS = $(subst _SS_,_FF_,$(WC_LIBS))

.PHONY: ci lint elab test coverage formal model mutants synth pnr pnr-whole pnr-units gate clean

# Run the static checks beside the tests, which take longest
ci:
	$(MAKE) --no-print-directory --jobs=3 lint elab test
	$(MAKE) --no-print-directory mutants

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

coverage:
	@command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@rm -rf build/coverage/data
	status=0; \
	$(PYTHON) scripts/run_tests.py --coverage --build-dir build/coverage --tests "$(TESTS)" \
	  --seed $(SEED) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) || status=1; \
	verilator_coverage --write build/coverage/merged.dat build/coverage/data/*.dat && \
	verilator_coverage --write-info build/coverage/merged.info build/coverage/merged.dat && \
	$(PYTHON) scripts/coverage.py build/coverage/merged.info dv/coverage_waivers.txt || status=1; \
	exit $$status

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --build-jobs $(BUILD_JOBS) --timeout $(TEST_TIMEOUT)

# Proofs and models
formal:
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@jobs=$$(ls formal/*.sby 2>/dev/null); \
	[ -n "$$jobs" ] || { echo "formal: no formal/*.sby job found, so nothing was proved"; exit 1; }; \
	mkdir -p build/formal; failed=0; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); rm -rf build/formal/$$name build/formal/$${name}_*; \
	  echo "formal: $$name running"; \
	  timeout $(FORMAL_TIMEOUT) sby -f -j 1 --prefix build/formal/$$name $$job > build/formal/$$name.log 2>&1; \
	  code=$$?; statuses=$$(cat build/formal/$$name/status build/formal/$${name}_*/status 2>/dev/null); \
	  if [ $$code -eq 0 ] && [ -n "$$statuses" ] && ! grep -qv '^PASS' <<< "$$statuses"; then \
	    echo "formal: $$name PASS"; \
	  else \
	    [ $$code -eq 124 ] && echo "formal: $$name timed out after $(FORMAL_TIMEOUT) s"; \
	    grep -E "DONE|summary" build/formal/$$name.log | tail -n 8; \
	    echo "formal: $$name FAILED (exit $$code)"; failed=1; \
	  fi; \
	done; exit $$failed

model:
	@command -v rumur >/dev/null || { echo "model: rumur not found"; exit 1; }
	@models=$$(ls model/*.m 2>/dev/null); \
	[ -n "$$models" ] || { echo "model: no model/*.m found, so nothing was checked"; exit 1; }; \
	mkdir -p build/model; failed=0; \
	for source in $$models; do \
	  name=$$(basename $$source .m); echo "model: $$name running"; \
	  if rumur --threads 2 --output build/model/$$name.c $$source \
	     && gcc -O2 -mcx16 -o build/model/$$name build/model/$$name.c -lpthread \
	     && timeout $(MODEL_TIMEOUT) build/model/$$name > build/model/$$name.log 2>&1 \
	     && grep -q "No error found" build/model/$$name.log; then \
	    echo "model: $$name PASS, $$(grep -E '^\s+[0-9]+ states' build/model/$$name.log | tail -n 1 | xargs)"; \
	  else \
	    tail -n 12 build/model/$$name.log 2>/dev/null; echo "model: $$name FAILED"; failed=1; \
	  fi; \
	done; exit $$failed

# Synthesis and layout
synth:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/full/config.mk WORK_HOME=$(SYNTH_HOME) synth
	NETLIST=$(SYNTH_HOME)/results/asap7/slv_full/base/1_2_yosys.v TOP=slv_top \
	  LIBS="$(WC_LIBS)" SDC=syn/constraint.sdc \
	  sta -no_init -no_splash -exit syn/timing.tcl | tee $(SYNTH_HOME)/timing.txt
	bash scripts/flops.sh $(SYNTH_HOME)/reports/asap7/slv_full/base/synth_stat.txt $(FLOP_LIMIT)

pnr:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/reduced/config.mk WORK_HOME=$(PNR_HOME) synth
	@cells=$$(bash scripts/flops.sh --cells $(PNR_HOME)/reports/asap7/slv_reduced/base/synth_stat.txt) || exit 1; \
	echo "pnr: reduced build has $$cells cells, limit for a whole run $(PNR_CELL_LIMIT)"; \
	$(MAKE) --no-print-directory gate || exit 1; \
	if [ $$cells -le $(PNR_CELL_LIMIT) ]; then $(MAKE) --no-print-directory pnr-whole; \
	else $(MAKE) --no-print-directory pnr-units; fi

pnr-whole:
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/reduced/config.mk WORK_HOME=$(PNR_HOME) finish
	bash scripts/signoff.sh $(PNR_HOME) slv_reduced slv_top "$(WC_LIBS)" "$(BC_LIBS)"

pnr-units:
	for unit in $(PNR_UNITS); do \
	  $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/reduced/config.mk WORK_HOME=$(PNR_HOME) \
	    DESIGN_NAME=$$unit DESIGN_NICKNAME=slv_reduced_$$unit finish \
	  && bash scripts/signoff.sh $(PNR_HOME) slv_reduced_$$unit $$unit "$(WC_LIBS)" "$(BC_LIBS)" \
	  || exit 1; \
	done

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
