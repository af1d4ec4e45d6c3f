# Layout of the whole block in the OpenROAD flow, then the checks of pnr_report.py
PNR_DIR := $(BUILD)/pnr

.PHONY: pnr

# The report also runs after a failed flow, to show how far it got
pnr:
	mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && TMPDIR=/tmp TERM=xterm UFD_ROOT=$(CURDIR) PDK_ROOT=$(PDK_ROOT) \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(JOBS) finish \
	  > $(abspath $(PNR_DIR)/flow.log) 2>&1 \
	  || { tail -30 $(abspath $(PNR_DIR)/flow.log); python3 syn/pnr_report.py --flow $(PNR_DIR); exit 1; }
	python3 syn/pnr_report.py --flow $(PNR_DIR)

# Wire RC fitted to the extraction of the last finished layout, for the estimates of the next one
.PHONY: pnr_rc
pnr_rc:
	rm -f $(PNR_DIR)/results/ihp-sg13g2/ufd/base/6_net_rc.csv
	cd $(PNR_DIR) && TMPDIR=/tmp TERM=xterm UFD_ROOT=$(CURDIR) PDK_ROOT=$(PDK_ROOT) \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk write_net_rc \
	  > $(abspath $(PNR_DIR)/net_rc.log) 2>&1 || { tail -20 $(abspath $(PNR_DIR)/net_rc.log); exit 1; }
	python3 syn/fit_layer_rc.py --nets $(PNR_DIR)/results/ihp-sg13g2/ufd/base/6_net_rc.csv \
	  --out syn/layer_rc.tcl
