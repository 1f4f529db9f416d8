# Team tool commands

# Simulator
SIM_CMD   ?= poppy sim
SIM_FLAGS ?= --check on

# Gate-level simulation (make netlist), untimed: the cell models' specify blocks are left out
NETLIST_SIM_FLAGS ?= $(SIM_FLAGS) -nospecify

# Elaboration check: latches, combinational loops, undriven and multiply driven nets
ELAB_CMD  ?= gatesyn lint --rules chip --no-latches

# Equivalence of a mutant with the original design (dv/mutants/run.py)
EQUIV_CMD  ?= tools/equiv_proof.sh
EQUIV_LIBS ?= $(SYNTH_CELL_LIBS)

# Version report
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# ---------------------------------------------------------------------------
# Synthesis (make synth): each build at the slow corner of the platform, with
# the RAM wrappers mapped onto the platform's macros

FLOW_HOME         ?= /opt/orfs/flow
SYNTH_PLATFORM    ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR     ?= $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_THREADS     ?= $(shell nproc)
SYNTH_SDC         ?= syn/rl_llc.sdc
SYNTH_DEFINES     ?= RL_MACROS
SYNTH_RESET       ?= rst_ni
SYNTH_EFFORT      ?= medium

# Slow-corner cells of one threshold, as the layout flow reads them
SYNTH_CELL_LIBS   ?= $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
                       AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                       OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                       SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Every macro kind that the RAM wrappers can pick; they come from one corner only
SYNTH_MACROS      ?= fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
                     fakeram7_128x64 fakeram7_256x32 fakeram7_64x256 \
                     fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_MACRO_LIBS  ?= $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)
SYNTH_LEFS        ?= $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                     $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                     $(SYNTH_MACROS:%=$(SYNTH_PLATFORM)/lef/%.lef)
SYNTH_RC          ?= $(SYNTH_PLATFORM)/setRC.tcl
SYNTH_DONT_USE    ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_CMD         ?= gatesyn tools/synth.tcl
SYNTH_ENV          = SYNTH_CELL_LIBS='$(strip $(SYNTH_CELL_LIBS))' \
                     SYNTH_MACRO_LIBS='$(strip $(SYNTH_MACRO_LIBS))' \
                     SYNTH_LEFS='$(strip $(SYNTH_LEFS))' SYNTH_RC='$(SYNTH_RC)' \
                     SYNTH_SDC='$(SYNTH_SDC)' SYNTH_DEFINES='$(SYNTH_DEFINES)' \
                     SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' \
                     SYNTH_RESET='$(SYNTH_RESET)' SYNTH_EFFORT='$(SYNTH_EFFORT)'
SYNTH_DIR         ?= $(or $(BUILD_DIR),build)/synth

# Keep the default goal of the including Makefile
synth_saved_goal := $(.DEFAULT_GOAL)

.PHONY: synth $(BUILDS:%=synth-%)

synth: $(BUILDS:%=synth-%)

# A failed constraint, a missing report, or negative setup slack in either the layout estimate
# (FLOW-040) or the static report fails the step; every report is still written
$(BUILDS:%=synth-%): synth-%:
	@echo "== synth $* (slow corner)"
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(SYNTH_DIR)/$*/*.rpt $(SYNTH_DIR)/$*/rl_llc_$*.v
	@echo "$(SYNTH_CMD) rl_llc_$* rtl/rl_$*.f $(SYNTH_DIR)/$*"
	@$(SYNTH_ENV) $(SYNTH_CMD) rl_llc_$* rtl/rl_$*.f $(SYNTH_DIR)/$* \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/$*/synth.log; exit 1; }
	@if grep -E 'SDC-002|ERROR' $(SYNTH_DIR)/$*/synth.log; then \
	  echo "synth $*: a constraint or step failed, see $(SYNTH_DIR)/$*/synth.log"; exit 1; fi
	@for report in results area cells slack paths timing reset failing groups_full estimate macros; do \
	  test -s $(SYNTH_DIR)/$*/$$report.rpt || { echo "synth $*: no $$report.rpt"; exit 1; }; done
	@grep -E '^synth:|FLOW-04[0-2]' $(SYNTH_DIR)/$*/synth.log
	@failed=0; \
	grep -q 'FLOW-040.* is met with' $(SYNTH_DIR)/$*/synth.log \
	  || { echo "synth $*: the layout estimate misses the clock"; failed=1; }; \
	awk '/^worst slack/ { found = 1; if ($$NF + 0 < 0) bad = 1 } \
	  END { if (!found) { print "synth: no worst slack in slack.rpt"; exit 1 } \
	        if (bad) { print "synth: negative setup slack in the static report"; exit 1 } }' \
	  $(SYNTH_DIR)/$*/slack.rpt || failed=1; \
	awk '/^Endpoint .*, slack / { found = 1; sub(/^.*, slack /, ""); if ($$1 + 0 < 0) bad = 1 } \
	  END { if (!found) { print "synth: no timed path from the reset in reset.rpt"; exit 1 } \
	        if (bad) { print "synth: negative recovery slack in reset.rpt"; exit 1 } }' \
	  $(SYNTH_DIR)/$*/reset.rpt || failed=1; \
	exit $$failed


# ---------------------------------------------------------------------------
# Layout of each unit (make pnr): synthesis, the stock flow under laypnr, and an
# equivalence proof of the routed netlist against the unit's RTL

PNR_UNITS     ?= syn/pnr_units.txt
PNR_DIR       ?= $(or $(BUILD_DIR),build)/pnr
PNR_CORES     ?= 3
PNR_ONLY      ?=
PNR_ROUTER    ?= /usr/local/bin/laypnr
PNR_FLOW_CMD  ?= make -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_ROUTER)
PNR_EQUIV_CMD ?= tools/equiv_netlist.sh
PNR_WALL      ?= 1800
PNR_ARGS      ?=

# Equivalence compares the macros at their pins, so their Liberty files go in too
PNR_ENV        = $(SYNTH_ENV) SYNTH_THREADS=$(PNR_CORES) \
                 EQUIV_LIBS='$(strip $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))' \
                 EQUIV_THREADS=$(PNR_CORES) PROOF_WALL=$(PNR_WALL)

.PHONY: pnr

pnr:
	@echo "== pnr $(PNR_UNITS) ($(PNR_CORES) cores)"
	@$(PNR_ENV) $(PYTHON) syn/pnr.py --units $(PNR_UNITS) --work $(PNR_DIR) --cores $(PNR_CORES) \
	  --synth-cmd "$(SYNTH_CMD)" --flow-cmd "$(PNR_FLOW_CMD)" --equiv-cmd "$(PNR_EQUIV_CMD)" \
	  $(if $(PNR_ONLY),--only '$(PNR_ONLY)') $(PNR_ARGS)

.DEFAULT_GOAL := $(synth_saved_goal)
