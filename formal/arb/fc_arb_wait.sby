[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nsk_pkg.sv nsk_cfg_if.sv nsk_lane_rx_if.sv nsk_time_if.sv nsk_domcmd_if.sv nsk_member_if.sv nsk_echo_if.sv nsk_scdn_if.sv nsk_slot_if.sv nsk_arb_select.sv nsk_fc_arb.sv nsk_fc_arb_fv.sv --top nsk_fc_arb_fv
prep -top nsk_fc_arb_fv

[files]
../../rtl/nsk_pkg.sv
../../rtl/if/nsk_cfg_if.sv
../../rtl/if/nsk_lane_rx_if.sv
../../rtl/if/nsk_time_if.sv
../../rtl/if/nsk_domcmd_if.sv
../../rtl/if/nsk_member_if.sv
../../rtl/if/nsk_echo_if.sv
../../rtl/if/nsk_scdn_if.sv
../../rtl/if/nsk_slot_if.sv
../../rtl/units/nsk_arb_select.sv
../../rtl/units/nsk_fc_arb.sv
nsk_fc_arb_fv.sv
