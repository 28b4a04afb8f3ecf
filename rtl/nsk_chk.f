rtl/chk/nsk_upset_pkg.sv
rtl/chk/nsk_tmr_reg_chk.sv
rtl/chk/nsk_rx_lane_chk.sv
rtl/chk/nsk_tx_lane_chk.sv
rtl/chk/nsk_tx_series_chk.sv
rtl/chk/nsk_ddmtd_chk.sv
rtl/chk/nsk_cal_chk.sv
rtl/chk/nsk_time_chk.sv
rtl/chk/nsk_fc_arb_chk.sv
rtl/chk/nsk_dom_chk.sv
rtl/chk/nsk_agg_chk.sv
rtl/chk/nsk_regs_chk.sv
rtl/chk/nsk_sc_fwd_chk.sv
rtl/chk/nsk_sc_merge_chk.sv
rtl/chk/nsk_reset_tree_chk.sv
rtl/chk/nsk_cov_rx_lane.sv
rtl/chk/nsk_cov_tx_lane.sv
rtl/chk/nsk_cov_ddmtd.sv
rtl/chk/nsk_cov_time.sv
rtl/chk/nsk_cov_fc_arb.sv
rtl/chk/nsk_cov_sc_fwd.sv
rtl/chk/nsk_cov_sc_merge.sv
rtl/chk/nsk_cov_regs.sv
