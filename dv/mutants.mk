# -----------------------------------------------------------------------------
# mutants.mk : one-line RTL faults, each run against its test
# -----------------------------------------------------------------------------

# Every row of dv/mutants/mutants.tsv must be killed by a failed check. A
# survivor, a build error, a crash or a time-out fails the target. Each of
# the MUTANT_JOBS mutants at a time lints on one core and builds on
# MUTANT_BUILD_JOBS.
MUTANT_JOBS       ?= 4
MUTANT_BUILD_JOBS ?= 2

.PHONY: mutants

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_BUILD_JOBS=$(MUTANT_BUILD_JOBS) bash dv/mutants/run.sh
	@total=$$(wc -l < $(BUILD)/mutants/results.tsv); \
	killed=$$(grep -c $$'\tkilled$$' $(BUILD)/mutants/results.tsv || true); \
	[ "$$total" -eq "$$(tail -n +2 dv/mutants/mutants.tsv | wc -l)" ] \
	  || { echo "mutants: results do not cover the table"; exit 1; }; \
	echo "$$killed passed, $$((total - killed)) failed"; \
	[ "$$killed" -eq "$$total" ]
