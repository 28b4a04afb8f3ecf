rtl/nsk_pkg.sv
rtl/if/nsk_cfg_if.sv
rtl/if/nsk_lane_rx_if.sv
rtl/if/nsk_time_if.sv
rtl/if/nsk_domcmd_if.sv
rtl/if/nsk_member_if.sv
rtl/if/nsk_echo_if.sv
rtl/if/nsk_scdn_if.sv
rtl/if/nsk_slot_if.sv
rtl/units/nsk_arb_select.sv
rtl/units/nsk_fc_arb.sv
rtl/chk/nsk_fc_arb_chk.sv
formal/arb/nsk_arb_select_fv.sv
formal/arb/nsk_fc_arb_fv.sv
