# Structural checks of the whole design: latches, loops, undriven and multiply driven nets
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
foreach macro {RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_1024x16_c2_bm_bist
               RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist
               RM_IHPSG13_1P_256x16_c2_bm_bist} {
  yosys read_liberty -lib $sram_dir/${macro}_typ_1p20V_25C.lib
}

# One block per run: its file list and top come from the environment
set file_list $::env(ELAB_LIST)
set top $::env(ELAB_TOP)

yosys read_slang -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -nolatches -force-detailed-loop-check
yosys stat
