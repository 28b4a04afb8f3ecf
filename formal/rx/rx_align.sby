[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 80
prove: mode prove
cover: mode cover
cover: depth 80
multiclock off

[engines]
bmc: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
prep -top nsk_rx_lane_fv
select -assert-count 1 t:$dff c:*fall_q %i
setparam -set CLK_POLARITY 1 t:$dff c:*fall_q %i

[files]
../../rtl/nsk_pkg.sv
../../rtl/lib/nsk_sync_bit.sv
../../rtl/lib/nsk_sync_reset.sv
../../rtl/lib/nsk_tmr_reg.sv
../../rtl/if/nsk_cfg_if.sv
../../rtl/if/nsk_phase_if.sv
../../rtl/if/nsk_lane_rx_if.sv
../../rtl/units/nsk_rx_search.sv
../../rtl/units/nsk_rx_cross.sv
../../rtl/units/nsk_rx_lock.sv
../../rtl/units/nsk_rx_lane.sv
nsk_rx_lane_fv.sv
