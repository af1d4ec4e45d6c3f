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
