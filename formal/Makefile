# =============================================================================
# Makefile : formal proofs
# =============================================================================

SBY   ?= sby
BUILD ?= ../build/formal

# ABC can hang on a long temporary path when no terminal is set, as in CI
export TMPDIR := /tmp

# Every task of every .sby file, named file.task. Tasks whose names end in
# _deep repeat a bounded proof at a larger depth and run only with 'deep'.
PROOFS := $(foreach file,$(wildcard *.sby),\
            $(addprefix $(basename $(file)).,$(shell $(SBY) --dumptasks $(file))))
DEEP   := $(filter %_deep,$(PROOFS))
CHECKS := $(filter-out %_deep,$(PROOFS))

.PHONY: all deep list status $(PROOFS)

all: $(CHECKS)

deep: $(DEEP)

# Every task runs one engine. A task with two engines asks the job server for
# a second slot, and when every slot is held by such a task the run waits
# until the tasks time out.
#
# sby exits non-zero on a failed, undecided or timed-out task, so only a
# passed proof, bound or cover lets make go on. Each task gets a folder of
# its own, because tasks that share one also share a status database and
# disturb each other when they run in parallel.
$(PROOFS):
	$(SBY) -f -d $(BUILD)/$(subst .,_,$@) $(basename $@).sby $(patsubst .%,%,$(suffix $@))

list:
	@echo $(CHECKS)
	@echo $(DEEP)

status:
	@for proof in $(PROOFS); do \
	  dir=$(BUILD)/$$(echo $$proof | tr . _); \
	  printf '%-36s %s\n' $$proof "$$(cat $$dir/status 2>/dev/null || echo 'not run')"; \
	done
