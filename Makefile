# Rurutu-LLC build and check targets

BUILDS    ?= large small
BUILD_DIR ?= build
PYTHON    ?= python3
JOBS      ?= $(shell nproc)

include tools/tools.mk

VERILATOR_LINT = verilator --lint-only -Wall --top-module
SLANG_LINT     = slang -q --top

.PHONY: formal-issue formal-equiv pnr-report lint-regs all lint test test-macros netlist coverage elab model formal mutants clean help $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

help:
	@echo "make lint     Verilator -Wall and slang on every build"
	@echo "make test     unit and top-level tests in the simulator and Verilator, with coverage data"
	@echo "make test-macros  top-level tests in the simulator on the RAM macro models (outside CI)"
	@echo "make coverage line, branch and cover-point report of the last make test's data"
	@echo "              (runs make test first if there is none; exclusions in dv/coverage_exclusions.txt)"
	@echo "make elab     synthesis elaboration check on every build"
	@echo "make mutants  mutants of the units listed in dv/mutants/ci.txt"
	@echo "make model    protocol model checks (outside CI)"
	@echo "make formal   proofs at the proof size, FORMAL_JOBS in parallel"
	@echo "make formal-issue  the issue arbiter's bound proofs (outside CI)"
	@echo "make formal-equiv  the issue arbiter against its form before the restructure (outside CI)"
	@echo "make synth    synthesis of every build at the slow corner (outside CI)"
	@echo "make netlist  each build's synthesized netlist in the simulator (outside CI)"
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

COVERAGE_DATA = $(BUILD_DIR)/coverage/data

test:
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(SIM_FLAGS)" \
	  --build-dir $(BUILD_DIR)/test --builds $(subst $(space),$(comma),$(BUILDS)) \
	  --simulators sim,verilator --top-simulators verilator --jobs $(JOBS) \
	  --coverage $(COVERAGE_DATA) $(TEST_ARGS)

# Report the coverage data of the last make test, and run it first only when there is no data
coverage:
	@status=0; \
	if [ ! -e $(COVERAGE_DATA)/runs.txt ] && ! ls $(COVERAGE_DATA)/*.dat > /dev/null 2>&1; then \
	  echo "coverage: no data in $(COVERAGE_DATA), running make test first"; \
	  $(MAKE) --no-print-directory test || status=1; \
	fi; \
	$(PYTHON) dv/coverage.py --data $(COVERAGE_DATA) --out $(BUILD_DIR)/coverage/report \
	  --exclusions dv/coverage_exclusions.txt || status=1; \
	exit $$status

# Top-level tests with the RAM wrappers tiled from the macro models, as synthesis maps them
test-macros:
	$(PYTHON) dv/run_tests.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(SIM_FLAGS)" \
	  --build-dir $(BUILD_DIR)/test --builds $(subst $(space),$(comma),$(BUILDS)) \
	  --simulators none --top-simulators sim --ram-models macros --jobs $(JOBS) $(TEST_ARGS)

# Each build's netlist from make synth, from unknown values out of reset and through smoke_mix
NETLIST_BUILDS ?= $(filter small,$(BUILDS)) $(filter-out small,$(BUILDS))
NETLIST_JOBS   ?= 1
NETLIST_CELLS  ?= $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/*_RVT_*.v))

netlist:
	$(PYTHON) dv/run_netlist.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(NETLIST_SIM_FLAGS)" \
	  --netlist-dir $(SYNTH_DIR) --cells "$(strip $(NETLIST_CELLS))" --work $(BUILD_DIR)/netlist \
	  --builds $(subst $(space),$(comma),$(strip $(NETLIST_BUILDS))) --jobs $(NETLIST_JOBS)

# The testbench too, with the elaborator that the mutant runner uses to judge whether a mutant builds
TB_ELAB_CMD ?= slang -q

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	@echo "== elab $*"
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CMD) --top rl_llc_$* -f rtl/rl_$*.f > $(BUILD_DIR)/elab/$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 5 $(BUILD_DIR)/elab/$*.log
	@echo "== elab $* testbench"
	$(TB_ELAB_CMD) --top tb_top $(if $(filter small,$*),-D RL_SMALL) -f rtl/rl_$*.f -f dv/tb/files.f \
	  > $(BUILD_DIR)/elab/tb_$*.log 2>&1 || { cat $(BUILD_DIR)/elab/tb_$*.log; exit 1; }

model:
	$(MAKE) -C dv/murphi BUILD=$(abspath $(BUILD_DIR))/murphi

clean:
	rm -rf $(BUILD_DIR)

comma := ,
empty :=
space := $(empty) $(empty)

# Proofs at the proof size, FORMAL_JOBS at a time, each with a wall-clock limit in seconds.
# Any result but a pass fails, a limit reached included.
FORMAL_SBY   = $(sort $(filter-out $(FORMAL_ISSUE_SBY) $(FORMAL_EQUIV_SBY),$(wildcard dv/formal/*.sby)))
FORMAL_ISSUE_SBY = dv/formal/issue_slots_t4.sby
FORMAL_JOBS  ?= 3
FORMAL_LIMIT ?= 600

formal:
	$(PYTHON) dv/formal/run_formal.py --build-dir $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS) \
	  --limit $(FORMAL_LIMIT) $(FORMAL_SBY)

# The issue arbiter's slot bound proofs, outside CI because they have not finished within its time
formal-issue:
	$(PYTHON) dv/formal/run_formal.py --build-dir $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS) \
	  --limit $(FORMAL_ISSUE_LIMIT) $(FORMAL_ISSUE_SBY)

FORMAL_ISSUE_LIMIT ?= 3600

# The issue arbiter against the one of FORMAL_EQUIV_COMMIT, which is read from the history at run
# time, outside CI because a shallow clone may not hold that commit. The changes of each file in
# FORMAL_EQUIV_RULE are applied to the earlier arbiter, so that a rule changed since that commit
# is the same on both sides.
FORMAL_EQUIV_SBY    = $(sort $(wildcard dv/formal/issue_equiv_*.sby))
FORMAL_EQUIV_COMMIT ?= 091cc33
FORMAL_EQUIV_RULE   ?= dv/formal/prev_issue_reads_first.txt dv/formal/prev_issue_held_room.txt
FORMAL_EQUIV_LIMIT  ?= 1800
FORMAL_EQUIV_DIR     = $(abspath $(BUILD_DIR))/formal/equiv

formal-equiv:
	$(PYTHON) dv/formal/prev_issue.py --commit $(FORMAL_EQUIV_COMMIT) \
	  --out $(FORMAL_EQUIV_DIR)/rl_home_issue_prev.sv $(FORMAL_EQUIV_RULE:%=--rule %)
	RL_FV_PREV_ISSUE=$(FORMAL_EQUIV_DIR)/rl_home_issue_prev.sv \
	  $(PYTHON) dv/formal/run_formal.py --build-dir $(FORMAL_EQUIV_DIR) --jobs $(FORMAL_JOBS) \
	  --limit $(FORMAL_EQUIV_LIMIT) $(FORMAL_EQUIV_SBY)

mutants:
	$(PYTHON) dv/mutants/run.py --sim-cmd "$(SIM_CMD)" --sim-flags "$(SIM_FLAGS)" \
	  --work $(BUILD_DIR)/mut --jobs $(JOBS)

# Judge the layout reports of earlier make pnr runs: a missing report, an unparsed line or any
# violation fails
pnr-report:
	$(PYTHON) syn/pnr.py --units $(PNR_UNITS) --work $(PNR_DIR) --report-only \
	  $(if $(PNR_ONLY),--only '$(PNR_ONLY)')
