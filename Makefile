# Rubellite-PSM build and check targets
SHELL := /bin/bash
.DEFAULT_GOAL := all
BUILDS := min default max
OUT := build
JOBS ?= $(shell nproc)
include tools/tools.mk
include formal/formal.mk
include formal/dba.mk
include dv/mutants/mutants.mk

TB_C_SOURCES = $(wildcard dv/model/rbl_psm_*.c)
DBA_TB_C_SOURCES = dv/model/rbl_dba_model.c
LINT_WAIVERS = rtl/lint/waivers.vlt
DBA_LINT_WAIVERS = rtl/lint/waivers_dba.vlt

# Open simulator for coverage and as the second simulator. The testbench
# files count no coverage (dv/coverage/testbench.vlt), which also saves the
# counter updates of every testbench line on every cycle. Link-time
# optimization costs about a sixth more compile time and takes about a third
# off a long run.
VERILATOR_JOBS ?= 2
VERILATOR_OPT = -CFLAGS -O2 -CFLAGS -flto=$(VERILATOR_JOBS) -LDFLAGS -flto=$(VERILATOR_JOBS) -LDFLAGS -O2
VERILATOR_COMPILE = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ps/1fs dv/coverage/testbench.vlt -F rtl/rbl_psm.f -F dv/tb/{bench}.f \
	$(abspath $(TB_C_SOURCES)) --x-assign fast $(VERILATOR_OPT) --top-module {bench} {params} \
	-Mdir {work}/obj -o sim -j $(VERILATOR_JOBS) $(VERILATOR_EXTRA)
VERILATOR_RUN = {work}/obj/sim +TEST={test} +SEED={seed} +verilator+seed+{seed} \
	+verilator+rand+reset+2
VERILATOR_DBA_COMPILE = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ps/1fs -F rtl/rbl_dba.f -F dv/tb/{bench}.f $(abspath $(DBA_TB_C_SOURCES)) \
	--x-assign fast $(VERILATOR_OPT) --top-module {bench} {params} -Mdir {work}/obj -o sim \
	-j $(VERILATOR_JOBS) $(VERILATOR_EXTRA)

ifeq ($(SIM),verilator)
  SIM_COMPILE = $(VERILATOR_COMPILE)
  SIM_RUN = $(VERILATOR_RUN)
  DBA_SIM_COMPILE = $(VERILATOR_DBA_COMPILE)
  DBA_SIM_RUN = $(VERILATOR_RUN)
else
  SIM_COMPILE = $(TEAM_SIM_COMPILE)
  SIM_RUN = $(TEAM_SIM_RUN)
  DBA_SIM_COMPILE = $(TEAM_SIM_DBA_COMPILE)
  DBA_SIM_RUN = $(TEAM_SIM_DBA_RUN)
endif

.PHONY: all lint elab test coverage synth synth-dba

# make formal runs both blocks' proofs
formal: formal-dba

all: lint elab test

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint $$build"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -F rtl/rbl_psm_$$build.f --top-module rbl_psm; \
	  slang -q -Wextra -Werror -F rtl/rbl_psm_$$build.f --top rbl_psm; \
	done; \
	for build in $(BUILDS); do \
	  echo "lint dba $$build"; \
	  verilator --lint-only -Wall $(DBA_LINT_WAIVERS) -F rtl/rbl_dba_$$build.f --top-module rbl_dba; \
	  slang -q -Wextra -Werror -F rtl/rbl_dba_$$build.f --top rbl_dba; \
	done

elab:
	@set -e; $(foreach build,$(BUILDS),echo "elab $(build)"; $(call ELAB_BUILD,$(build));) \
	  $(foreach build,$(BUILDS),echo "elab dba $(build)"; $(call ELAB_DBA_BUILD,$(build));)

# Wall-clock limit of one run. Each test has its own cycle watchdog, so this
# only ends a run that has stopped advancing. The longest sleep run took over
# half an hour of wall time in the open simulator on a shared machine.
RUN_TIMEOUT ?= 7200

# The second list runs in the open simulator from random register values, on
# the seed of each line, whatever SIM selects. It uses the coverage builds, so
# that make coverage takes them over unchanged.
test:
	python3 dv/tests/check_regs_header.py --out $(OUT)/regs_header
	@status=0; \
	SIM_COMPILE='$(SIM_COMPILE)' SIM_RUN='$(SIM_RUN)' \
	  python3 dv/scripts/run_regress.py --list dv/tests/cases/regress.list \
	  --known dv/tests/cases/known_issues.list --simulator $(SIM) --out $(OUT)/test-$(SIM) --jobs $(JOBS) \
	  --times $(RUN_TIMES) --timeout $(RUN_TIMEOUT) --only '$(ONLY)' $(if $(ONLY),--allow-empty) || status=1; \
	echo "random initial state"; \
	mkdir -p $(COVERAGE_OUT)/random-init; \
	SIM_COMPILE='$(COVERAGE_COMPILE)' \
	SIM_RUN='$(VERILATOR_RUN) +verilator+coverage+file+$(COVERAGE_OUT)/random-init/{name}.dat' \
	  python3 dv/scripts/run_regress.py --list dv/tests/cases/random_init.list \
	  --known dv/tests/cases/known_issues.list --simulator verilator --out $(COVERAGE_OUT) --jobs $(JOBS) \
	  --only '$(ONLY)' --allow-empty --reuse || status=1; \
	echo "allocation engine"; \
	python3 dv/tests/check_dba_regs_header.py --out $(OUT)/dba_regs_header || status=1; \
	SIM_COMPILE='$(DBA_SIM_COMPILE)' SIM_RUN='$(DBA_SIM_RUN)' \
	  python3 dv/scripts/run_regress.py --block dba --list dv/tests/cases/dba_regress.list \
	  --known dv/tests/cases/dba_known_issues.list --simulator $(SIM) --out $(OUT)/test-dba-$(SIM) \
	  --jobs $(JOBS) \
	  --only '$(ONLY)' $(if $(ONLY),--allow-empty) || status=1; \
	$(if $(ONLY),,echo "allocation engine cover points"; \
	python3 dv/tests/check_dba_cover.py --plan doc/dba_test_plan.rst \
	  --list dv/tests/cases/dba_regress.list $(OUT)/test-dba-$(SIM) || status=1;) \
	echo "allocation engine, random initial state"; \
	SIM_COMPILE='$(VERILATOR_DBA_COMPILE)' SIM_RUN='$(VERILATOR_RUN)' \
	  python3 dv/scripts/run_regress.py --block dba --list dv/tests/cases/dba_random_init.list \
	  --known dv/tests/cases/dba_known_issues.list --simulator verilator --out $(OUT)/test-dba-verilator \
	  --jobs $(JOBS) --only '$(ONLY)' $(if $(ONLY),--allow-empty) --reuse || status=1; \
	exit $$status

# Line, branch and cover-point coverage of the RTL over the regression list and
# the random initial state share, all builds and the unit benches, in the open
# simulator. The share's runs that make test left on unchanged builds are
# taken over with their data.
COVERAGE_OUT = $(OUT)/coverage
RUN_TIMES = dv/coverage/run_times.txt
COVERAGE_COMPILE = $(VERILATOR_COMPILE) --coverage-line --coverage-user

coverage:
	rm -rf $(COVERAGE_OUT)/data
	mkdir -p $(COVERAGE_OUT)/data $(COVERAGE_OUT)/random-init
	@status=0; \
	SIM_COMPILE='$(COVERAGE_COMPILE)' \
	SIM_RUN='$(VERILATOR_RUN) +verilator+coverage+file+$(COVERAGE_OUT)/data/{name}.dat' \
	  python3 dv/scripts/run_regress.py --list dv/tests/cases/regress.list \
	  --known dv/tests/cases/known_issues.list --simulator verilator --skip dv/coverage/skip.list \
	  --times $(RUN_TIMES) --write-times $(COVERAGE_OUT)/run_times.txt --timeout $(RUN_TIMEOUT) \
	  --out $(COVERAGE_OUT) --jobs $(JOBS) --only '$(ONLY)' --reuse || status=1; \
	echo "random initial state"; \
	SIM_COMPILE='$(COVERAGE_COMPILE)' \
	SIM_RUN='$(VERILATOR_RUN) +verilator+coverage+file+$(COVERAGE_OUT)/random-init/{name}.dat' \
	  python3 dv/scripts/run_regress.py --list dv/tests/cases/random_init.list \
	  --known dv/tests/cases/known_issues.list --simulator verilator --out $(COVERAGE_OUT) --jobs $(JOBS) \
	  --only '$(ONLY)' --allow-empty --reuse --reuse-runs $(COVERAGE_OUT)/random-init || status=1; \
	verilator_coverage --write $(COVERAGE_OUT)/merged.dat $(COVERAGE_OUT)/data/*.dat \
	  $$(ls $(COVERAGE_OUT)/random-init/*.dat 2> /dev/null) || exit 1; \
	python3 dv/scripts/coverage_report.py $(COVERAGE_OUT)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --holes > $(COVERAGE_OUT)/holes.txt || status=1; \
	grep -v '^    ' $(COVERAGE_OUT)/holes.txt; \
	python3 dv/scripts/coverage_report.py --runs $(COVERAGE_OUT)/data > $(COVERAGE_OUT)/cover_runs.txt || status=1; \
	exit $$status

synth:
	mkdir -p $(OUT)/synth
	set -o pipefail; $(SYNTH_CMD) 2>&1 | tee $(OUT)/synth/synth.log

synth-dba:
	mkdir -p $(OUT)/synth-dba
	set -o pipefail; $(SYNTH_DBA_CMD) 2>&1 | tee $(OUT)/synth-dba/synth.log
