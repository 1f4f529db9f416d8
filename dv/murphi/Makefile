# Coherence models

BUILD ?= ../../build/murphi
MODELS := rl_protocol rl_pipeline rl_pipeline_three rl_pipeline_filter rl_pipeline_filter_window \
          rl_pipeline_queue rl_pipeline_other
MUTANTS := rl_pipeline_queue_unbooked rl_pipeline_queue_no_margin rl_pipeline_unheld \
           rl_pipeline_other_uncarried
CFLAGS := -O2 -mcx16
THREADS ?= 2
RUMUR_FLAGS := --pack-state off --set-capacity 2000000000 --threads $(THREADS)
RUN_TIMEOUT ?= 300

.PHONY: all rumur $(MODELS) $(MUTANTS)
.SECONDARY:

all: $(MODELS) $(MUTANTS)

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

# The pipeline model again with three lines, a one-entry write queue and no migration
$(BUILD)/rl_pipeline_queue.m: rl_pipeline.m
	@mkdir -p $(BUILD)
	sed -e 's/^  LINE_COUNT : 2;/  LINE_COUNT : 3;/' \
	    -e 's/^  QUEUE_ENTRIES : 2;/  QUEUE_ENTRIES : 1;/' \
	    -e 's/^  MIGRATION_LIMIT : 1;/  MIGRATION_LIMIT : 0;/' $< > $@
	@grep -q '^  LINE_COUNT : 3;' $@ && grep -q '^  QUEUE_ENTRIES : 1;' $@ \
	  && grep -q '^  MIGRATION_LIMIT : 0;' $@

# The pipeline model again with another domain's passes and no migration
$(BUILD)/rl_pipeline_other.m: rl_pipeline.m
	@mkdir -p $(BUILD)
	sed -e 's/^  OTHER_DOMAIN : 0;/  OTHER_DOMAIN : 1;/' \
	    -e 's/^  MIGRATION_LIMIT : 1;/  MIGRATION_LIMIT : 0;/' $< > $@
	@grep -q '^  OTHER_DOMAIN : 1;' $@ && grep -q '^  MIGRATION_LIMIT : 0;' $@

# Mutant: fills and write-backs issue without booking a write-queue entry
$(BUILD)/rl_pipeline_queue_unbooked.m: $(BUILD)/rl_pipeline_queue.m
	sed -e 's/^  return p = POP_FILL | p = POP_WRITEBACK;/  return false;/' $< > $@
	@! cmp -s $< $@
EXPECT_rl_pipeline_queue_unbooked := write queue overflow

# Mutant: a corrected write-back may take the entry booked in the same cycle
$(BUILD)/rl_pipeline_queue_no_margin.m: $(BUILD)/rl_pipeline_queue.m
	sed -e 's/^  scrub_room := queue_owed() + 2 <= QUEUE_ENTRIES;/  scrub_room := queue_owed() + 1 <= QUEUE_ENTRIES;/' $< > $@
	@! cmp -s $< $@
EXPECT_rl_pipeline_queue_no_margin := write queue overflow

# Mutant: a home pass may issue in the cycle after a home pass
$(BUILD)/rl_pipeline_unheld.m: rl_pipeline.m
	@mkdir -p $(BUILD)
	sed -e 's/^  if home_pass_issued_last() then/  if false then/' $< > $@
	@! cmp -s $< $@
EXPECT_rl_pipeline_unheld := read hit returns a stale value

# Mutant: the row carried to P5 misses the write of the pass at P5
$(BUILD)/rl_pipeline_other_uncarried.m: $(BUILD)/rl_pipeline_other.m
	sed -e 's/^  if BYPASS_DEPTH >= 1 & stage\[5\].valid then/  if false then/' $< > $@
	@! cmp -s $< $@
EXPECT_rl_pipeline_other_uncarried := another domain's way keeps its last write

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

# Run a mutant and pass only if the verifier stops on the error that the mutant must cause
$(MUTANTS): %: $(BUILD)/%.bin
	@echo "Checking mutant $*"
	@start=$$(date +%s); \
	timeout $(RUN_TIMEOUT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(BUILD)/$*.log | tail -1 | sed -e 's/^[[:space:]]*//' -e 's/\.$$//'); \
	failure=$$(awk 'found && NF { print; exit } /error trace for the error/ { found = 1 }' $(BUILD)/$*.log | sed -e 's/^[[:space:]]*//'); \
	echo "$*: $${summary:-no state count}, $$((end - start)) s wall, $${failure:-no error} (exit $$status)"; \
	if [ $$status -ne 1 ] || ! grep -q '^[[:space:]]*1 error(s) found' $(BUILD)/$*.log \
	   || ! echo "$$failure" | grep -q -F "$(EXPECT_$*)"; then \
	  echo "$*: FAILED, the mutant was not caught by \"$(EXPECT_$*)\", log in $(BUILD)/$*.log"; exit 1; \
	fi; \
	echo "$*: caught as expected"
