# Rurutu-LLC build and check targets

BUILDS    ?= large small
BUILD_DIR ?= build
PYTHON    ?= python3
JOBS      ?= $(shell nproc)

include tools/tools.mk

VERILATOR_LINT = verilator --lint-only -Wall --top-module
SLANG_LINT     = slang -q --top

.PHONY: pnr-report lint-regs all lint test test-macros coverage elab model formal mutants clean help $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

help:
	@echo "make lint     Verilator -Wall and slang on every build"
	@echo "make test     unit and top-level tests in the simulator and Verilator"
	@echo "make test-macros  top-level tests in the simulator on the RAM macro models (outside CI)"
	@echo "make coverage every test in Verilator with line and branch coverage (outside CI)"
	@echo "make elab     synthesis elaboration check on every build"
	@echo "make mutants  mutants of the units listed in dv/mutants/ci.txt"
	@echo "make model    protocol model checks (outside CI)"
	@echo "make formal   proofs at the proof size (outside CI)"
	@echo "make synth    synthesis of every build at the slow corner (outside CI)"
	@echo "make pnr      layout and equivalence of each unit in syn/pnr_units.txt (outside CI)"
	@echo "make pnr-report  judge the layout reports that make pnr left, without running it"

lint: $(BUILDS:%=lint-%) lint-regs

# Check that the testbench's register mirror matches the C header
lint-regs:
	$(PYTHON) dv/tb/gen_regs_map.py --check

$(BUILDS:%=lint-%): lint-%:
	@echo "== lint $* (Verilator)"
	$(VERILATOR_LINT) rl_llc_$* -f rtl/rl_$*.f
	@echo "== lint $* (slang)"
	$(SLANG_LINT) rl_llc_$* -f rtl/rl_$*.f

test:
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(SIM_FLAGS)" \
	  --build-dir $(BUILD_DIR)/test --builds $(subst $(space),$(comma),$(BUILDS)) \
	  --simulators sim,verilator --top-simulators verilator --jobs $(JOBS) $(TEST_ARGS)

# Every test in Verilator with coverage, then the RTL's line and branch figures
coverage:
	@status=0; \
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(SIM_FLAGS)" \
	  --build-dir $(BUILD_DIR)/coverage --builds $(subst $(space),$(comma),$(BUILDS)) \
	  --simulators verilator --top-simulators verilator --jobs $(JOBS) \
	  --coverage $(BUILD_DIR)/coverage/data $(TEST_ARGS) || status=1; \
	$(PYTHON) dv/coverage.py --data $(BUILD_DIR)/coverage/data \
	  --out $(BUILD_DIR)/coverage/report || status=1; \
	exit $$status

# Top-level tests with the RAM wrappers tiled from the macro models, as synthesis maps them
test-macros:
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(SIM_FLAGS)" \
	  --build-dir $(BUILD_DIR)/test --builds $(subst $(space),$(comma),$(BUILDS)) \
	  --simulators none --top-simulators sim --ram-models macros --jobs $(JOBS) $(TEST_ARGS)

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	@echo "== elab $*"
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CMD) --top rl_llc_$* -f rtl/rl_$*.f > $(BUILD_DIR)/elab/$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 5 $(BUILD_DIR)/elab/$*.log

model:
	$(MAKE) -C dv/murphi BUILD=$(abspath $(BUILD_DIR))/murphi

clean:
	rm -rf $(BUILD_DIR)

comma := ,
empty :=
space := $(empty) $(empty)

# Proofs at the proof size, one folder each, and any result but a pass fails
FORMAL_SBY = $(sort $(wildcard dv/formal/*.sby))

formal:
	@mkdir -p $(BUILD_DIR)/formal
	@failed=""; for sby in $(FORMAL_SBY); do \
	  name=$$(basename $$sby .sby); echo "== formal $$name"; \
	  TMPDIR=/tmp sby -f -d $(BUILD_DIR)/formal/$$name $$sby > $(BUILD_DIR)/formal/$$name.log 2>&1; \
	  grep -E "summary: (Elapsed clock|engine_)|DONE" $(BUILD_DIR)/formal/$$name.log; \
	  grep -q "DONE (PASS, rc=0)" $(BUILD_DIR)/formal/$$name.log || failed="$$failed $$name"; \
	done; \
	if [ -n "$$failed" ]; then echo "formal failed:$$failed"; exit 1; fi

mutants:
	$(PYTHON) dv/mutants/run.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(SIM_FLAGS)" \
	  --work $(BUILD_DIR)/mut --jobs $(JOBS)

# Judge the layout reports of earlier make pnr runs: a missing report, an unparsed line or any
# violation fails
pnr-report:
	$(PYTHON) syn/pnr.py --units $(PNR_UNITS) --work $(PNR_DIR) --report-only \
	  $(if $(PNR_ONLY),--only '$(PNR_ONLY)')
