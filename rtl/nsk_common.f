rtl/nsk_pkg.sv
rtl/lib/nsk_sync_bit.sv
rtl/lib/nsk_sync_reset.sv
rtl/lib/nsk_sync_handshake.sv
rtl/lib/nsk_ram_sp.sv
rtl/lib/nsk_ram_dp.sv
rtl/lib/nsk_tmr_reg.sv
rtl/lib/nsk_reset_reg.sv
rtl/if/nsk_cfg_if.sv
rtl/if/nsk_stat_if.sv
rtl/if/nsk_phase_if.sv
rtl/if/nsk_lane_rx_if.sv
rtl/if/nsk_lane_tx_if.sv
rtl/if/nsk_dn_rx_if.sv
rtl/if/nsk_time_if.sv
rtl/if/nsk_member_if.sv
rtl/if/nsk_domcmd_if.sv
rtl/if/nsk_agg_if.sv
rtl/if/nsk_slot_if.sv
rtl/if/nsk_eq_if.sv
rtl/if/nsk_step_if.sv
rtl/if/nsk_echo_if.sv
rtl/if/nsk_scdn_if.sv
rtl/if/nsk_credit_if.sv
rtl/if/nsk_upreply_if.sv
rtl/if/nsk_inband_if.sv
rtl/if/nsk_sc_alloc_if.sv
rtl/units/nsk_rx_search.sv
rtl/units/nsk_rx_cross.sv
rtl/units/nsk_rx_lock.sv
rtl/units/nsk_rx_lane.sv
rtl/units/nsk_tx_series.sv
rtl/units/nsk_tx_lane.sv
rtl/units/nsk_ddmtd_det.sv
rtl/units/nsk_ddmtd_avg.sv
rtl/units/nsk_ddmtd.sv
rtl/units/nsk_cal_pkg.sv
rtl/units/nsk_cal_echo.sv
rtl/units/nsk_cal_settings.sv
rtl/units/nsk_cal_ports.sv
rtl/units/nsk_cal.sv
rtl/units/nsk_time_queue.sv
rtl/units/nsk_time.sv
rtl/units/nsk_arb_select.sv
rtl/units/nsk_fc_arb.sv
rtl/units/nsk_dom_ctrl.sv
rtl/units/nsk_dom.sv
rtl/units/nsk_agg_max.sv
rtl/units/nsk_agg.sv
rtl/units/nsk_sc_weight.sv
rtl/units/nsk_sc_fwd_reserve.sv
rtl/units/nsk_sc_fwd_queue.sv
rtl/units/nsk_sc_fwd_age.sv
rtl/units/nsk_sc_fwd_pool.sv
rtl/units/nsk_sc_fwd_port.sv
rtl/units/nsk_sc_fwd.sv
rtl/units/nsk_sc_merge_rx.sv
rtl/units/nsk_sc_merge_stage.sv
rtl/units/nsk_sc_merge_acct.sv
rtl/units/nsk_sc_merge_send.sv
rtl/units/nsk_sc_merge_free.sv
rtl/units/nsk_sc_merge_receive.sv
rtl/units/nsk_sc_merge.sv
rtl/units/nsk_regs_count.sv
rtl/units/nsk_regs_upset.sv
rtl/units/nsk_regs_port.sv
rtl/units/nsk_regs_dom.sv
rtl/units/nsk_regs_glb_pkg.sv
rtl/units/nsk_regs_glb_settings.sv
rtl/units/nsk_regs_glb.sv
rtl/units/nsk_regs.sv
rtl/nsk_top.sv
