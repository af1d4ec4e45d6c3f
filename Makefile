# Ukiah-UFD build and test entry points
SHELL       := /bin/bash
BUILD       ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)
RTL_F       := rtl/ufd.f
SVA_F       := rtl/ufd_sva.f
CC          ?= gcc
CFLAGS_C    := -O2 -std=c11 -Wall -Wextra -Werror -Idv/model
MODEL_C     := $(wildcard dv/model/*.c)
MODEL_LIB   := $(BUILD)/model/libufdmodel.a
VFLAGS      := --binary --timing --assert -j $(JOBS) -Wall -Wno-fatal --x-assign unique --x-initial unique \
               -CFLAGS -O1 -CFLAGS -I$(CURDIR)/dv/model

.PHONY: lint test elab synth latency accuracy mutants format clean

lint:
	$(VERILATOR) --lint-only -Wall --top-module ufd_top -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall --top-module ufd_top -f $(RTL_F) -f $(SVA_F)
	$(SLANG) --top ufd_top -f $(RTL_F) -Weverything -Wno-unused-but-set-variable
	$(SLANG) --top ufd_top -f $(RTL_F) -f $(SVA_F) -Weverything -Wno-unused-but-set-variable

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test:
	python3 dv/run_tests.py --build $(BUILD)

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
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/$* -o Vtb --top-module tb \
	  -f dv/$*/files.f $(wildcard dv/$*/*.cpp) -LDFLAGS $(CURDIR)/$(MODEL_LIB) -LDFLAGS -lm \
	  > $(BUILD)/$*/build.log 2>&1 || { tail -40 $(BUILD)/$*/build.log; exit 1; }

FORCE:

clean:
	rm -rf $(BUILD)

format:
	verible-verilog-format --flagfile verible.flags --inplace $$(cat $(RTL_F) $(SVA_F) | grep -v graph_pkg)
