# =============================================================================
# Makefile : formal proofs
# =============================================================================

SBY   ?= sby
BUILD ?= ../build/formal

# Every task of every .sby file, named file.task
PROOFS := $(foreach file,$(wildcard *.sby),\
            $(addprefix $(basename $(file)).,$(shell $(SBY) --dumptasks $(file))))

.PHONY: all list status $(PROOFS)

all: $(PROOFS)

# sby exits non-zero on a failed, undecided or timed-out task, so only a
# passed proof, bound or cover lets make go on. Each task gets a folder of
# its own, because tasks that share one also share a status database and
# disturb each other when they run in parallel.
$(PROOFS):
	$(SBY) -f -d $(BUILD)/$(subst .,_,$@) $(basename $@).sby $(patsubst .%,%,$(suffix $@))

list:
	@echo $(PROOFS)

status:
	@for proof in $(PROOFS); do \
	  dir=$(BUILD)/$$(echo $$proof | tr . _); \
	  printf '%-36s %s\n' $$proof "$$(cat $$dir/status 2>/dev/null || echo 'not run')"; \
	done
