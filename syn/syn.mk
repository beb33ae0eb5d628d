# -----------------------------------------------------------------------------
# syn.mk : synthesis and static timing (outside CI)
# -----------------------------------------------------------------------------

SRAM_LIB   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
STD_LIB    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
SYN_OUT    ?= build/syn
SYN_BUILD  ?= -GCOMPRESS_EN=1 -GEARLY_STOP_EN=1

SYN_MACROS := RM_IHPSG13_1P_256x48_c2_bm_bist RM_IHPSG13_2P_256x8_c2_bm_bist

SRAM_LEF   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef
STD_LEF    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef

syn_lefs    = $(STD_LEF)/sg13g2_tech.lef $(STD_LEF)/sg13g2_stdcell.lef \
              $(foreach m,$(SYN_MACROS),$(SRAM_LEF)/$(m).lef)
slow_libs   = $(foreach m,$(SYN_MACROS),$(SRAM_LIB)/$(m)_slow_1p08V_125C.lib)
fast_libs   = $(foreach m,$(SYN_MACROS),$(SRAM_LIB)/$(m)_fast_1p32V_m55C.lib)

.PHONY: synth

synth:
	@test -n "$(PDK_ROOT)" || { echo "synth: PDK_ROOT is not set"; exit 1; }
	mkdir -p $(SYN_OUT)
	SYN_OUT=$(SYN_OUT) SYN_FILE_LIST=rtl/htd_top.f SYN_BUILD_ARGS="$(SYN_BUILD)" \
	  SYN_STD_LIB=$(STD_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib \
	  SYN_MACRO_LIBS="$(slow_libs)" TMPDIR=/tmp \
	  yosys -c syn/synth.tcl > $(SYN_OUT)/yosys.log 2>&1 || { tail -20 $(SYN_OUT)/yosys.log; exit 1; }
	SYN_OUT=$(SYN_OUT) SYN_CORNER=slow \
	  SYN_STD_LIB=$(STD_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib SYN_MACRO_LIBS="$(slow_libs)" \
	  SYN_LEFS="$(syn_lefs)" openroad -no_init -exit syn/sta.tcl > $(SYN_OUT)/sta_slow.log 2>&1
	SYN_OUT=$(SYN_OUT) SYN_CORNER=fast \
	  SYN_STD_LIB=$(STD_LIB)/sg13g2_stdcell_fast_1p32V_m40C.lib SYN_MACRO_LIBS="$(fast_libs)" \
	  SYN_LEFS="$(syn_lefs)" openroad -no_init -exit syn/sta.tcl > $(SYN_OUT)/sta_fast.log 2>&1
	python3 syn/summary.py $(SYN_OUT)
