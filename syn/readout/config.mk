# OpenROAD flow configuration of ufd_rdo_top on IHP SG13G2; UFD_ROOT is the repository
export DESIGN_NAME = ufd_rdo_top
export DESIGN_NICKNAME = ufd_rdo
export PLATFORM = ihp-sg13g2

export SYNTH_HDL_FRONTEND = slang
export ABC_AREA = 1
# The hierarchy is kept. Flattened, ABC's area script buffered nearly every net of this block
# and gave 81,246 cells against 42,932 with the units kept apart, with the same flops and macros.
export SYNTH_HIERARCHICAL ?= 1
# Radix-4 Booth multipliers for the sixteen 16 x 12 products of the discriminator, which took
# each lane from 6,487 cells to 4,754 (the flow's default maps adders only)
export SYNTH_OPERATIONS_ARGS = -booth
export VERILOG_FILES = $(addprefix $(UFD_ROOT)/,$(shell grep -v '^\s*$$' $(UFD_ROOT)/rtl/ufd_rdo.f))
export SDC_FILE = $(UFD_ROOT)/syn/readout/constraint.sdc

SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x16_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
export CORNERS = slow fast

export SYNTH_INSBUF = 0
