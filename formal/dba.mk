# Allocation engine proofs, included by the top-level Makefile.
# Each entry is a proof file and one of its tasks, and every proof has a cover
# task that runs with it.
FORMAL_DBA_OUT ?= $(or $(OUT),build)/formal
FORMAL_DBA_RUNS := \
	dba_layout.prove dba_layout.cover \
	dba_buffer.prove dba_buffer.cover \
	dba_report.prove dba_report.cover \
	dba_directed.prove dba_directed.cover

# abc hangs with a long temporary path, so the proofs use /tmp
FORMAL_DBA_SBY = cd formal && TMPDIR=/tmp sby -f

.PHONY: formal-dba $(addprefix formal-,$(FORMAL_DBA_RUNS))

formal-dba: $(addprefix formal-,$(FORMAL_DBA_RUNS))

# sby exits non-zero on a failed, undecided or timed-out proof, so make stops
$(addprefix formal-,$(FORMAL_DBA_RUNS)): formal-%:
	@mkdir -p $(FORMAL_DBA_OUT)
	$(FORMAL_DBA_SBY) -d $(abspath $(FORMAL_DBA_OUT))/$(subst .,_,$*) $(basename $*).sby \
	  $(patsubst .%,%,$(suffix $*))
