# -----------------------------------------------------------------------------
# coverage.mk : line, branch and cover-point coverage of the top level
# -----------------------------------------------------------------------------

# Outside CI. The default build runs every top-level test with the cover
# points of dv/cov bound in. The reduced builds elaborate no line or branch
# point that the default build lacks, so their smoke runs would add nothing.
# Use make -j to run the tests in parallel.

PYTHON             ?= python3
VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR          := $(BUILD)/cov
COV_BUILD        := cmp1-es1
COV_BIND         := dv/cov/htd_cover.sv
COV_EXCLUSIONS   := dv/coverage_exclusions.txt
COV_PLAN         := doc/test_plan.rst
COV_REPORT       := dv/tools/coverage_report.py

# top_long is the only test that wraps the job tag
COV_TESTS := k40 siso b2b erasure awgn wrap crc nonperm framing regs abort reset perf random \
             stress long

# tb.mk and model.mk are read after this file, so their variables appear in
# recipes only, and the prerequisites are listed here.
COV_DEPS := $(wildcard rtl/*.sv rtl/*.f dv/tb/*.sv dv/tb/*.svh dv/model/*.cpp dv/model/*.h) \
            $(COV_BIND)

COV_BINARY := $(COV_DIR)/$(COV_BUILD)/htd_tb

# =============================================================================
# Coverage build
# =============================================================================

$(COV_BINARY): $(COV_DEPS)
	@mkdir -p $(COV_DIR)/$(COV_BUILD)
	@echo "[coverage] build $(COV_BUILD)"
	@$(VERILATOR) $(TB_VFLAGS) --coverage-line --coverage-user \
	  -GCOMPRESS_EN=$(call compress_en,$(COV_BUILD)) \
	  -GEARLY_STOP_EN=$(call early_stop_en,$(COV_BUILD)) -f $(FILELIST) $(TB_SOURCES) $(COV_BIND) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(addprefix $(CURDIR)/,$(MODEL_DPI_SOURCES)) -Mdir $(COV_DIR)/$(COV_BUILD)/obj -o htd_tb \
	  -j $(SIM_JOBS) > $(COV_DIR)/$(COV_BUILD)/build.log 2>&1 \
	  || { tail -30 $(COV_DIR)/$(COV_BUILD)/build.log; exit 1; }
	@cp $(COV_DIR)/$(COV_BUILD)/obj/htd_tb $@

# =============================================================================
# Test runs
# =============================================================================

# A run always completes as a make step and leaves its log, exit code and
# data; the report fails on a run that failed or left something out.
define cov_run_rule
$(COV_DIR)/runs/$(1).rc: $(COV_BINARY)
	@mkdir -p $(COV_DIR)/runs
	@rm -f $(COV_DIR)/runs/$(1).dat $(COV_DIR)/runs/$(1).log $$@
	@echo "[coverage] run top_$(1)"
	@$(COV_BINARY) +TEST=top_$(1) +verilator+rand+reset+2 +verilator+seed+$$(TB_INIT_SEED) \
	  +verilator+quiet +verilator+coverage+file+$(COV_DIR)/runs/$(1).dat \
	  > $(COV_DIR)/runs/$(1).log 2>&1; echo $$$$? > $$@
endef

$(foreach test,$(COV_TESTS),$(eval $(call cov_run_rule,$(test))))

# =============================================================================
# Merge and report
# =============================================================================

.PHONY: coverage

coverage: $(COV_TESTS:%=$(COV_DIR)/runs/%.rc)
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/report.txt
	@echo "[coverage] merge"
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat \
	  $(wildcard $(COV_TESTS:%=$(COV_DIR)/runs/%.dat))
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-min 1 \
	  $(COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) $(COV_REPORT) --merged $(COV_DIR)/merged.dat --runs-dir $(COV_DIR)/runs \
	  --runs "$(COV_TESTS)" --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) \
	  --bind $(COV_BIND) | tee $(COV_DIR)/report.txt
