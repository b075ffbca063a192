# =============================================================================
# Makefile : Murphi protocol models, checked with rumur
# =============================================================================

BUILD  ?= ../build/model
MODELS := slot_lifecycle merge_pipeline
CFLAGS := -O2 -mcx16

.PHONY: all $(MODELS)

all: $(MODELS)

# Deadlock detection is off because a drained flow is a legal end state;
# progress is checked by the liveness property instead.
$(MODELS): %: %.m
	mkdir -p $(BUILD)
	rumur --deadlock-detection off --output $(BUILD)/$@.c $<
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	$(BUILD)/$@ | tee $(BUILD)/$@.log | tail -6
	grep -q "No error found" $(BUILD)/$@.log
