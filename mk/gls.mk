# Gate-level test of the netlist from make synth or make pnr in Icarus, against the reference model
GLS_DIR         := $(BUILD)/gls
GLS_NETLIST     ?= $(SYNTH_OUT)/1_2_yosys.v
GLS_PNR_NETLIST ?= $(PNR_DIR)/results/ihp-sg13g2/ufd/base/6_final.v
GLS_SEED        ?= 2
GLS_ROUNDS      ?= 6
GLS_P           ?= 0.01
GLS_TIMEOUT     ?= 20000
IVERILOG        ?= iverilog
VVP             ?= vvp
STDCELL_V       := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SRAM_V          := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GLS_SRAMS       := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_1024x16_c2_bm_bist \
                   RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist \
                   RM_IHPSG13_1P_256x16_c2_bm_bist
GLS_MODELS      := $(STDCELL_V)/sg13g2_stdcell.v $(STDCELL_V)/sg13g2_udp.v \
                   $(addprefix $(SRAM_V)/,$(addsuffix .v,$(GLS_SRAMS))) \
                   $(SRAM_V)/RM_IHPSG13_1P_core_behavioral_bm_bist.v

.PHONY: gls gls_pnr

# The layout's netlist, in a folder of its own
gls_pnr: GLS_NETLIST = $(GLS_PNR_NETLIST)
gls_pnr: GLS_DIR = $(BUILD)/gls_pnr

# Specify blocks stay in, because the bench gives every flop its clock-to-output delay by SDF
# through them. The SRAM models take FUNCTIONAL, which leaves out their specify block and the
# delayed nets that it drives. Icarus reports an SDF line that it cannot apply and carries on,
# so any SDF message in the log fails the run.
gls gls_pnr: $(MODEL_LIB)
	@test -f $(GLS_NETLIST) || { echo "no netlist at $(GLS_NETLIST)"; exit 1; }
	mkdir -p $(GLS_DIR)
	$(CC) $(CFLAGS_C) dv/gls/gls_vectors.c $(MODEL_LIB) -lm -o $(GLS_DIR)/gls_vectors
	$(GLS_DIR)/gls_vectors $(GLS_SEED) $(GLS_ROUNDS) $(GLS_P) $(GLS_DIR)
	python3 dv/gls/reset_flops.py --netlist $(GLS_NETLIST) --out $(GLS_DIR) \
	  --stdcell-lib $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
	  --sram-libs $(foreach m,$(GLS_SRAMS),$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(m)_typ_1p20V_25C.lib)
	$(IVERILOG) -g2012 -gspecify -DFUNCTIONAL -I$(GLS_DIR) -o $(GLS_DIR)/gls.vvp -s tb \
	  dv/gls/tb.sv $(GLS_NETLIST) $(GLS_MODELS) > $(GLS_DIR)/compile.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/compile.log; exit 1; }
	@start=$$(date +%s); \
	( cd $(GLS_DIR) && $(VVP) -n gls.vvp +vectors=. +timeout=$(GLS_TIMEOUT) > gls.log 2>&1 ); \
	rc=$$?; \
	grep -m 20 -v "^ERROR" $(GLS_DIR)/gls.log; grep -m 20 "^ERROR" $(GLS_DIR)/gls.log; \
	echo "vvp exit $$rc after $$(( $$(date +%s) - start )) s"; \
	[ $$rc -eq 0 ] && grep -q "^GLS PASSED" $(GLS_DIR)/gls.log && ! grep -q "^SDF" $(GLS_DIR)/gls.log

# Gate-level release check and short test of the readout block's netlist from make readout_synth
GLS_RDO_DIR         := $(BUILD)/gls_rdo
GLS_RDO_NETLIST     ?= $(RDO_SYNTH_OUT)/1_2_yosys.v
GLS_RDO_SEED        ?= 3
GLS_RDO_EXPERIMENTS ?= 3
GLS_RDO_SRAMS       := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x16_c2_bm_bist
GLS_RDO_MODELS      := $(STDCELL_V)/sg13g2_stdcell.v $(STDCELL_V)/sg13g2_udp.v \
                       $(addprefix $(SRAM_V)/,$(addsuffix .v,$(GLS_RDO_SRAMS))) \
                       $(SRAM_V)/RM_IHPSG13_1P_core_behavioral_bm_bist.v

# One run per reset release: name, clk edges with rst_n low, fe_clk edges with fe_rst_n low,
# released together or apart, and the clk phase in ps. No phase is 0, 25 or 100 ps modulo 125 ps,
# so no edge of one clock falls on an edge of the other or on a flop output 0.1 ns after one.
GLS_RDO_CASES := together:1:1:1:2718 core_first:2:9:0:5431 fe_first:6:2:0:3911 long:8:16:1:7777

.PHONY: gls_rdo

# readout_synth also judges area and timing, and it fails on those even with a good netlist
$(RDO_SYNTH_OUT)/1_2_yosys.v:
	$(MAKE) --no-print-directory readout_synth BUILD=$(BUILD) || \
	  { test -f $@ && echo "readout_synth missed its own limits; the gate-level test uses its netlist"; }

gls_rdo: $(MODEL_LIB) $(GLS_RDO_NETLIST)
	@test -f $(GLS_RDO_NETLIST) || { echo "no netlist at $(GLS_RDO_NETLIST)"; exit 1; }
	mkdir -p $(GLS_RDO_DIR)
	$(CC) $(CFLAGS_C) -Isw -Idv/gls dv/gls_rdo/gls_rdo_vectors.c $(MODEL_LIB) -lm -o $(GLS_RDO_DIR)/gls_rdo_vectors
	$(GLS_RDO_DIR)/gls_rdo_vectors $(GLS_RDO_SEED) $(GLS_RDO_EXPERIMENTS) $(GLS_RDO_DIR)
	python3 dv/gls_rdo/netlist_flops.py --netlist $(GLS_RDO_NETLIST) --out $(GLS_RDO_DIR) \
	  --stdcell-lib $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
	$(IVERILOG) -g2012 -gspecify -DFUNCTIONAL -I$(GLS_RDO_DIR) -o $(GLS_RDO_DIR)/gls_rdo.vvp -s tb \
	  dv/gls_rdo/tb.sv $(GLS_RDO_NETLIST) $(GLS_RDO_MODELS) > $(GLS_RDO_DIR)/compile.log 2>&1 \
	  || { tail -20 $(GLS_RDO_DIR)/compile.log; exit 1; }
	@status=0; \
	for spec in $(GLS_RDO_CASES); do \
	  IFS=: read -r name core fe together phase <<< "$$spec"; \
	  mkdir -p $(GLS_RDO_DIR)/$$name; start=$$(date +%s); \
	  ( cd $(GLS_RDO_DIR)/$$name && $(VVP) -n ../gls_rdo.vvp +vectors=.. +traffic=1 +core_low=$$core \
	    +fe_low=$$fe +together=$$together +phase_ps=$$phase > gls.log 2>&1 ); \
	  rc=$$?; log=$(GLS_RDO_DIR)/$$name/gls.log; \
	  grep -m 20 -v "^ERROR" $$log; grep -m 20 "^ERROR" $$log; \
	  if [ $$rc -eq 0 ] && grep -q "^GLS PASSED" $$log && ! grep -q "^SDF" $$log; then verdict=passed; \
	  else verdict=FAILED; status=1; fi; \
	  echo "gls_rdo $$name $$verdict, vvp exit $$rc after $$(( $$(date +%s) - start )) s"; \
	done; exit $$status
