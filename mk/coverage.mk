# Line, branch and cover-point coverage over every test in dv/**/tests.list
COV_DIR            := $(BUILD)/cov
VERILATOR_COVERAGE ?= verilator_coverage
COV_VFLAGS         := --coverage-line --coverage-user
COV_SOURCES        ?=
# RTL file lists whose files are judged. Another block's list joins once that block has coverage tests.
COV_RTL_LISTS      ?= rtl/ufd.f
# Some testbenches hold initial blocks of many thousand lines, which take the C++ compiler tens of
# minutes at -O1. At -Og they build in a minute or two and run nearly as fast as at -O1, and
# two to three times faster than at -O0.
COV_OPT            ?= -Og

.PHONY: coverage

# The stem is shorter than the one of $(BUILD)/%/Vtb, so make picks this rule under $(COV_DIR)
$(COV_DIR)/%/Vtb: $(MODEL_LIB) FORCE
	mkdir -p $(COV_DIR)/$*
	rm -f $(COV_DIR)/$*/Vtb
	$(VERILATOR) $(VFLAGS) -CFLAGS $(COV_OPT) $(COV_VFLAGS) -Mdir $(COV_DIR)/$* -o Vtb --top-module tb \
	  -f dv/$*/files.f $(COV_SOURCES) $(wildcard dv/$*/*.cpp) \
	  -LDFLAGS $(abspath $(MODEL_LIB)) -LDFLAGS -lm \
	  > $(COV_DIR)/$*/build.log 2>&1 || { tail -40 $(COV_DIR)/$*/build.log; exit 1; }

coverage: $(MODEL_LIB)
	python3 dv/coverage/run_coverage.py --build $(BUILD) --jobs $(JOBS) \
	  --verilator-coverage $(VERILATOR_COVERAGE) $(addprefix --rtl-list ,$(COV_RTL_LISTS))
