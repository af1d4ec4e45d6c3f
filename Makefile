# Ukiah-UFD build and test entry points
SHELL       := /bin/bash
BUILD       ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)
RTL_F       := rtl/ufd.f
SVA_F       := rtl/ufd_sva.f
RDO_RTL_F   := rtl/ufd_rdo.f
RDO_SVA_F   := rtl/ufd_rdo_sva.f
CC          ?= gcc
CFLAGS_C    := -O2 -std=c11 -Wall -Wextra -Werror -Idv/model
MODEL_C     := $(wildcard dv/model/*.c)
MODEL_LIB   := $(BUILD)/model/libufdmodel.a
VFLAGS      := --binary --timing --assert -j $(JOBS) -Wall -Wno-fatal --x-assign unique --x-initial unique \
               -CFLAGS -Og -CFLAGS -I$(CURDIR)/dv/model

.PHONY: lint test elab synth latency accuracy mutants format clean readout_rate

# Lint waivers, each with its reason:
#   unused-but-set-variable: unused_* sinks mark inputs that a unit deliberately ignores (the Verilator idiom)
#   empty-output-connection: the growth issue FIFOs leave their full flags open because credits bound them
#   unused-package-subroutine, unused-package-parameter: edge_class and FIND_READ_LIMIT serve the
#     checkers and testbenches, so a design-only build leaves them unused
SLANG_WAIVERS := -Wno-unused-but-set-variable -Wno-empty-output-connection -Wno-unused-package-subroutine -Wno-unused-package-parameter

lint:
	$(VERILATOR) --lint-only -Wall --top-module ufd_top -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall --top-module ufd_top -f $(RTL_F) -f $(SVA_F)
	$(SLANG) --top ufd_top -f $(RTL_F) -Weverything -Werror $(SLANG_WAIVERS)
	$(SLANG) --top ufd_top -f $(RTL_F) -f $(SVA_F) -Weverything -Werror $(SLANG_WAIVERS)
	$(VERILATOR) --lint-only -Wall --top-module ufd_rdo_top rtl/ufd_rdo.vlt -f $(RDO_RTL_F)
	$(VERILATOR) --lint-only -Wall --top-module ufd_rdo_top rtl/ufd_rdo.vlt -f $(RDO_RTL_F) -f $(RDO_SVA_F)
	$(SLANG) --top ufd_rdo_top -f $(RDO_RTL_F) -Weverything -Werror $(SLANG_WAIVERS)
	$(SLANG) --top ufd_rdo_top -f $(RDO_RTL_F) -f $(RDO_SVA_F) -Weverything -Werror $(SLANG_WAIVERS)

elab:
	mkdir -p $(BUILD)/elab
	PDK_ROOT=$(PDK_ROOT) ELAB_LIST=$(RTL_F) ELAB_TOP=ufd_top \
	  $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	PDK_ROOT=$(PDK_ROOT) ELAB_LIST=$(RDO_RTL_F) ELAB_TOP=ufd_rdo_top \
	  $(YOSYS) -q -l $(BUILD)/elab/yosys_rdo.log -c syn/elab.tcl

test:
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS)

# The C reference model, compiled as C and linked into every testbench
$(MODEL_LIB): $(MODEL_C) $(wildcard dv/model/*.h)
	mkdir -p $(BUILD)/model
	rm -f $@
	for source in $(MODEL_C); do \
	  $(CC) $(CFLAGS_C) -c $$source -o $(BUILD)/model/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $@ $(patsubst dv/model/%.c,$(BUILD)/model/%.o,$(MODEL_C))

# One testbench folder under dv/, built as its own Verilator binary with top module tb
$(BUILD)/%/Vtb: $(MODEL_LIB) FORCE
	mkdir -p $(BUILD)/$*
	rm -f $(BUILD)/$*/Vtb
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/$* -o Vtb --top-module tb \
	  -f dv/$*/files.f $(wildcard dv/$*/*.cpp) -LDFLAGS $(abspath $(MODEL_LIB)) -LDFLAGS -lm \
	  > $(BUILD)/$*/build.log 2>&1 || { tail -40 $(BUILD)/$*/build.log; exit 1; }

FORCE:

# Full-size measurements on the top-level testbench; each fails when its target is missed
RUN_SEED = +verilator+rand+reset+2 +verilator+seed+$(1)

# The measurements share one build of the top-level testbench in its own folder, remade only when
# a source is newer. Two makes started together would build into that folder at once, so the
# build runs in a sub-make under a lock, which finds the binary up to date once it gets the lock.
MEASURE_BIN     := $(BUILD)/measure/Vtb
MEASURE_SOURCES := $(MODEL_C) $(wildcard dv/model/*.h rtl/*.f rtl/*.sv rtl/sva/*.sv dv/top/*)

.PHONY: measure_bench
measure_bench: $(MEASURE_BIN)

ifdef MEASURE_LOCKED
$(MEASURE_BIN): $(MODEL_LIB) $(MEASURE_SOURCES)
	rm -f $@
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) -o Vtb --top-module tb \
	  -f dv/top/files.f $(wildcard dv/top/*.cpp) -LDFLAGS $(abspath $(MODEL_LIB)) -LDFLAGS -lm \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
else
$(MEASURE_BIN): $(MEASURE_SOURCES)
	mkdir -p $(@D) && flock $(@D)/build.lock $(MAKE) --no-print-directory MEASURE_LOCKED=1 $@
endif

latency: $(MEASURE_BIN)
	set -o pipefail; $(MEASURE_BIN) +test=latency +paced +rounds=100000 +exp_rounds=1000 +p=0.003 \
	  +seed=55 $(call RUN_SEED,55) | tee $(BUILD)/latency.log
	grep -q "TEST PASSED" $(BUILD)/latency.log

# ACCURACY_SEED draws another set of experiments
ACCURACY_SEED ?= 56

accuracy: $(MEASURE_BIN)
	set -o pipefail; $(MEASURE_BIN) +test=accuracy +experiments=10000 +p=0.01 +seed=$(ACCURACY_SEED) \
	  $(call RUN_SEED,$(ACCURACY_SEED)) | tee $(BUILD)/accuracy.log
	grep -q "TEST PASSED" $(BUILD)/accuracy.log

# Rate and latency run of the readout block on its top-level testbench, outside CI; make test runs
# the same test over 300 readouts
.PHONY: readout_rate
readout_rate: $(BUILD)/rdo_top/Vtb
	set -o pipefail; $(BUILD)/rdo_top/Vtb +test=rate +seed=212 +readouts=10000 +rounds=10 +fe_ps=8000 \
	  +clk_ps=15625 +phase_ps=2500 $(call RUN_SEED,212) | tee $(BUILD)/readout_rate.log
	grep -q "TEST PASSED" $(BUILD)/readout_rate.log

clean:
	rm -rf $(BUILD)

format:
	verible-verilog-format --flagfile verible.flags --inplace $$(cat $(RTL_F) $(SVA_F) | grep -v graph_pkg)

# Synthesis and slow-corner timing of the whole block on IHP SG13G2
FLOW_HOME   ?= /opt/orfs/flow
PDK_ROOT    ?= /opt/pdk
SYNTH_DIR   := $(BUILD)/synth
SYNTH_OUT   := $(SYNTH_DIR)/results/ihp-sg13g2/ufd/base
SRAM_SLOW   := $(addprefix $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/,$(addsuffix _slow_1p08V_125C.lib,\
               RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_1024x16_c2_bm_bist RM_IHPSG13_1P_512x16_c2_bm_bist \
               RM_IHPSG13_1P_1024x8_c2_bm_bist RM_IHPSG13_1P_256x16_c2_bm_bist))

synth:
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && TMPDIR=/tmp TERM=xterm UFD_ROOT=$(CURDIR) PDK_ROOT=$(PDK_ROOT) \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(JOBS) synth \
	  > $(abspath $(SYNTH_DIR)/flow.log) 2>&1 || { tail -30 $(abspath $(SYNTH_DIR)/flow.log); exit 1; }
	UFD_ROOT=$(CURDIR) PDK_ROOT=$(PDK_ROOT) UFD_NETLIST=$(SYNTH_OUT)/1_2_yosys.v UFD_SRAM_SLOW_LIBS="$(SRAM_SLOW)" \
	  UFD_TOP=ufd_top UFD_SDC=$(CURDIR)/syn/constraint.sdc UFD_CLOCK_PORTS=clk \
	  sta -no_init -no_splash -exit syn/timing.tcl > $(SYNTH_DIR)/timing.rpt 2>&1
	python3 syn/synth_report.py --stat $(SYNTH_DIR)/reports/ihp-sg13g2/ufd/base/synth_stat.txt \
	  --timing $(SYNTH_DIR)/timing.rpt

# Synthesis and slow-corner timing of the readout block, with its own config and constraints
RDO_SYNTH_DIR := $(BUILD)/readout_synth
RDO_SYNTH_OUT := $(RDO_SYNTH_DIR)/results/ihp-sg13g2/ufd_rdo/base
RDO_SRAM_SLOW := $(addprefix $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/,$(addsuffix _slow_1p08V_125C.lib,\
                 RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x16_c2_bm_bist))

.PHONY: readout_synth
readout_synth:
	mkdir -p $(RDO_SYNTH_DIR)
	cd $(RDO_SYNTH_DIR) && TMPDIR=/tmp TERM=xterm UFD_ROOT=$(CURDIR) PDK_ROOT=$(PDK_ROOT) \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/readout/config.mk NUM_CORES=$(JOBS) synth \
	  > $(abspath $(RDO_SYNTH_DIR)/flow.log) 2>&1 || { tail -30 $(abspath $(RDO_SYNTH_DIR)/flow.log); exit 1; }
	UFD_ROOT=$(CURDIR) PDK_ROOT=$(PDK_ROOT) UFD_NETLIST=$(RDO_SYNTH_OUT)/1_2_yosys.v UFD_SRAM_SLOW_LIBS="$(RDO_SRAM_SLOW)" \
	  UFD_TOP=ufd_rdo_top UFD_SDC=$(CURDIR)/syn/readout/constraint.sdc UFD_CLOCK_PORTS="clk fe_clk" \
	  sta -no_init -no_splash -exit syn/timing.tcl > $(RDO_SYNTH_DIR)/timing.rpt 2>&1
	python3 syn/synth_report.py --top ufd_rdo_top --clocks "64 and 125 MHz" --judge-hierarchical \
	  --stat $(RDO_SYNTH_DIR)/reports/ihp-sg13g2/ufd_rdo/base/synth_stat.txt --timing $(RDO_SYNTH_DIR)/timing.rpt

# Deliberate test bugs from each block's table, each applied to a copy of the tree. A readout
# unit's rows join once its tests kill them all; the receiver, the lane, the round assembler and
# the register block still have survivors (README, Known issues) and wait outside.
RDO_MUTANT_UNITS := ufd_rdo_cdc_fifo,ufd_rdo_disc,ufd_rdo_logical,ufd_rdo_shot_log,ufd_rdo_feedback
mutants:
	status=0; \
	python3 dv/mutants/run_mutants.py --work $(abspath $(BUILD)/mutants) --jobs $(JOBS) || status=1; \
	python3 dv/mutants/run_mutants.py --table dv/mutants/readout.tsv --waivers dv/mutants/readout_waivers.tsv \
	  --units $(RDO_MUTANT_UNITS) --work $(abspath $(BUILD)/readout_mutants) --jobs $(JOBS) || status=1; \
	exit $$status

# Coverage and formal targets live in their own fragments
-include mk/*.mk
