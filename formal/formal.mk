# Formal proofs, included by the top-level Makefile.
# Each entry is a proof file and one of its tasks. The cover tasks show that
# the states the proofs talk about are reachable, so they run with the proofs.
FORMAL_OUT ?= $(or $(OUT),build)/formal
FORMAL_RUNS := \
	tx_sync.prove tx_sync.cover \
	sleep.prove sleep.cover \
	pwr_bound.prove pwr_bound.cover \
	forced.prove forced.cover \
	progress.prove progress.cover \
	negotiation.prove negotiation.fair negotiation.cover \
	handover.prove handover.cover \
	arm_idle.prove arm_idle.cover \
	burst_hold.prove burst_hold.cover \
	arm_link.prove arm_link.cover

# abc hangs with a long temporary path, so the proofs use /tmp
FORMAL_SBY = cd formal && TMPDIR=/tmp sby -f

.PHONY: formal formal-mutants $(addprefix formal-,$(FORMAL_RUNS))

formal: $(addprefix formal-,$(FORMAL_RUNS))

# sby exits non-zero on a failed, undecided or timed-out proof, so make stops
$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@mkdir -p $(FORMAL_OUT)
	$(FORMAL_SBY) -d $(abspath $(FORMAL_OUT))/$(subst .,_,$*) $(basename $*).sby \
	  $(patsubst .%,%,$(suffix $*))

# Every proof must fail on a broken copy of its unit. The copies and their runs
# stay in the build folder.
formal-mutants:
	python3 formal/check_mutants.py --table formal/mutants.txt --out $(FORMAL_OUT)/mutants
