rtl/nsk_pkg.sv
rtl/if/nsk_cfg_if.sv
rtl/if/nsk_stat_if.sv
rtl/if/nsk_lane_rx_if.sv
rtl/if/nsk_dn_rx_if.sv
rtl/if/nsk_scdn_if.sv
rtl/if/nsk_sc_alloc_if.sv
rtl/if/nsk_upreply_if.sv
rtl/if/nsk_credit_if.sv
rtl/lib/nsk_ram_sp.sv
rtl/lib/nsk_ram_dp.sv
rtl/lib/nsk_tmr_reg.sv
rtl/units/nsk_sc_merge_rx.sv
rtl/units/nsk_sc_merge_stage.sv
rtl/units/nsk_sc_merge_acct.sv
rtl/units/nsk_sc_merge_send.sv
rtl/units/nsk_sc_merge_rate.sv
rtl/units/nsk_sc_merge_free.sv
rtl/units/nsk_sc_merge_receive.sv
rtl/units/nsk_sc_weight.sv
rtl/units/nsk_sc_merge.sv
rtl/chk/nsk_sc_merge_chk.sv
formal/sc/nsk_sc_merge_fv.sv
formal/sc/nsk_sc_far_end.sv
formal/sc/nsk_sc_formal.sv
