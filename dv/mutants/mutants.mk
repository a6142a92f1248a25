# Mutation testing, included by the Makefile

# Units whose rows run, every row of the table by default. A list of units runs
# only their rows, and none (or an empty list) leaves that block out. A test
# that passed in make test on the same sources is not run again on a clean copy.
MUTANT_UNITS ?= all
DBA_MUTANT_UNITS ?= all

mutant_units = $(if $(filter-out all,$(1)),--units '$(1)')

.PHONY: mutants

# Each proof runs on one job and takes one of the JOBS slots, so the proofs and
# the simulations together keep to about JOBS processes

mutants:
	@status=0; \
	$(if $(filter-out none,$(MUTANT_UNITS)),SIM_COMPILE='$(SIM_COMPILE)' SIM_RUN='$(SIM_RUN)' \
	  python3 dv/mutants/run_mutants.py $(call mutant_units,$(MUTANT_UNITS)) --jobs $(JOBS) \
	  --out $(OUT)/mutants --clean-logs $(OUT)/test-$(SIM) $(MUTANT_ARGS) || status=1;) \
	$(if $(filter-out none,$(DBA_MUTANT_UNITS)),echo "allocation engine"; \
	SIM_COMPILE='$(DBA_SIM_COMPILE)' SIM_RUN='$(DBA_SIM_RUN)' \
	  python3 dv/mutants/run_mutants.py --block dba --table dv/mutants/dba_mutants.tsv \
	  $(call mutant_units,$(DBA_MUTANT_UNITS)) --jobs $(JOBS) --out $(OUT)/mutants/dba \
	  --clean-logs $(OUT)/test-dba-$(SIM) $(DBA_MUTANT_ARGS) || status=1;) \
	exit $$status
