rtl/ufd_graph_pkg.sv
rtl/ufd_pkg.sv
rtl/ufd_ctrl_if.sv
rtl/ufd_layer_if.sv
rtl/ufd_row_if.sv
rtl/ufd_seed_if.sv
rtl/ufd_fusion_if.sv
rtl/ufd_predecoder.sv
rtl/ufd_defect_extractor.sv
rtl/sva/ufd_handshake_checker.sv
rtl/sva/ufd_predecoder_checker.sv
rtl/sva/ufd_defect_extractor_checker.sv
dv/unit/extractor/tb.sv
