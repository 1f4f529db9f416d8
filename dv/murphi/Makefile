# Coherence models

BUILD ?= ../../build/murphi
MODELS := rl_protocol rl_pipeline rl_pipeline_three rl_pipeline_filter rl_pipeline_filter_window
CFLAGS := -O2 -mcx16
THREADS ?= 2
RUMUR_FLAGS := --pack-state off --set-capacity 2000000000 --threads $(THREADS)
RUN_TIMEOUT ?= 300

.PHONY: all rumur $(MODELS)
.SECONDARY:

all: $(MODELS)

rumur:
	@command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }
	@command -v rumur >/dev/null || { echo "rumur is not installed"; exit 1; }

# The pipeline model again with three lines of the set and no migration
$(BUILD)/rl_pipeline_three.m: rl_pipeline.m
	@mkdir -p $(BUILD)
	sed -e 's/^  LINE_COUNT : 2;/  LINE_COUNT : 3;/' \
	    -e 's/^  MIGRATION_LIMIT : 1;/  MIGRATION_LIMIT : 0;/' $< > $@
	@grep -q '^  LINE_COUNT : 3;' $@ && grep -q '^  MIGRATION_LIMIT : 0;' $@

# The pipeline model again with the filter and no migration
$(BUILD)/rl_pipeline_filter.m: rl_pipeline.m
	@mkdir -p $(BUILD)
	sed -e 's/^  FILTER_MODEL : 0;/  FILTER_MODEL : 1;/' \
	    -e 's/^  MIGRATION_LIMIT : 1;/  MIGRATION_LIMIT : 0;/' $< > $@
	@grep -q '^  FILTER_MODEL : 1;' $@ && grep -q '^  MIGRATION_LIMIT : 0;' $@

# The pipeline model again with the filter and a migration, and no write-backs
$(BUILD)/rl_pipeline_filter_window.m: rl_pipeline.m
	@mkdir -p $(BUILD)
	sed -e 's/^  FILTER_MODEL : 0;/  FILTER_MODEL : 1;/' \
	    -e 's/^  WRITEBACKS : 1;/  WRITEBACKS : 0;/' $< > $@
	@grep -q '^  FILTER_MODEL : 1;' $@ && grep -q '^  WRITEBACKS : 0;' $@

$(BUILD)/%.c: %.m | rumur
	@mkdir -p $(BUILD)
	@echo "Generating the $* verifier"
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m | rumur
	@echo "Generating the $* verifier"
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	@echo "Compiling the $* verifier"
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Run a verifier and pass only on its own closing verdict
$(MODELS): %: $(BUILD)/%.bin
	@echo "Checking $*"
	@start=$$(date +%s); \
	timeout $(RUN_TIMEOUT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(BUILD)/$*.log | tail -1 | sed -e 's/^[[:space:]]*//' -e 's/\.$$//'); \
	verdict=$$(grep -E 'No error found|error\(s\) found' $(BUILD)/$*.log | tail -1 | sed -e 's/^[[:space:]]*//' -e 's/\.$$//'); \
	echo "$*: $${summary:-no state count}, $$((end - start)) s wall, $${verdict:-no verdict} (exit $$status)"; \
	if [ $$status -ne 0 ] || [ "$$verdict" != "No error found" ]; then \
	  sed -n '/error trace for/,/End of the error trace/p' $(BUILD)/$*.log | head -40; \
	  echo "$*: FAILED, log in $(BUILD)/$*.log"; exit 1; \
	fi
