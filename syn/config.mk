# OpenROAD flow configuration of ufd_top on IHP SG13G2; UFD_ROOT is the repository
export DESIGN_NAME = ufd_top
export DESIGN_NICKNAME = ufd
export PLATFORM = ihp-sg13g2

export SYNTH_HDL_FRONTEND = slang
export ABC_AREA = 1
export SYNTH_HIERARCHICAL ?= 0
export VERILOG_FILES = $(addprefix $(UFD_ROOT)/,$(shell grep -v '^\s*$$' $(UFD_ROOT)/rtl/ufd.f))
export SDC_FILE = $(UFD_ROOT)/syn/constraint.sdc

SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_1024x16_c2_bm_bist \
              RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist \
              RM_IHPSG13_1P_256x16_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export CORNERS = slow fast

export SYNTH_INSBUF = 0

# Floorplan
# A wide core, so that each edge holds one row of five macros with their pins facing the logic
export DIE_AREA = 0 0 3000 860
export CORE_AREA = 20 20 2980 840
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(UFD_ROOT)/syn/macro_place.tcl
export PDN_TCL = $(UFD_ROOT)/syn/pdn.tcl
export POST_PDN_TCL = $(UFD_ROOT)/syn/macro_power.tcl

# Placement, clock tree and routing
# The cells fill about a quarter of the rows, so a moderate density leaves the routers room near
# the macro pins. Hold repair aims 0.20 ns past the SDC's hold uncertainty, to allow for the
# change from global-route to extracted parasitics, which moved hold slack by up to 0.37 ns with
# the platform's wire RC and by less with the fitted one below. A run may set another margin on
# the make command line.
export PLACE_DENSITY = 0.50
export HOLD_SLACK_MARGIN ?= 0.20

# The repairs work against global-route estimates, and the extraction of the first layout with
# the 1.0 ns transition limit put the port nets about 30 % above them (1.315 ns at
# m_axis_tdata[4], estimated at 1.00 ns). Slew and capacitance are therefore repaired with a
# margin, which also covers SRAM outputs that came out 0.01 to 0.02 pF over their 0.06 pF limit.
export SLEW_MARGIN ?= 30
export CAP_MARGIN ?= 20

# Wire RC for the estimates before extraction, fitted to an extracted layout of this block. The
# platform's values put about three times the resistance on Metal2 and Metal3, and the tree and
# the hold repair then worked to a clock 0.5 ns later than the routed one.
export LAYER_PARASITICS_FILE = $(UFD_ROOT)/syn/layer_rc.tcl
export TNS_END_PERCENT = 100

# Slack per corner, cells, area and unrouted nets for pnr_report.py
export POST_FINAL_REPORT_TCL = $(UFD_ROOT)/syn/layout_report.tcl

# Decap cells break rule M1.b of the DRC deck, so only fill cells go into the gaps
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
