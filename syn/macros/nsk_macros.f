syn/macros/nsk_sram_1p_model.sv
syn/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
syn/macros/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
syn/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
syn/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
syn/macros/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
