[tasks]
prove
reset
attempt
cover
attempt_cover
prove_uplink
cover_uplink
reset_uplink
attempt_uplink

[options]
prove: mode prove
prove: depth 12
reset: mode bmc
reset: depth 66
attempt: mode bmc
attempt: depth 66
cover: mode cover
cover: depth 40
attempt_cover: mode cover
attempt_cover: depth 60
prove_uplink: mode prove
prove_uplink: depth 12
cover_uplink: mode cover
cover_uplink: depth 40
reset_uplink: mode bmc
reset_uplink: depth 66
attempt_uplink: mode bmc
attempt_uplink: depth 66
multiclock off

[engines]
prove: smtbmc yices
reset: abc bmc3
attempt: abc bmc3
cover: smtbmc yices
attempt_cover: smtbmc yices
prove_uplink: smtbmc yices
cover_uplink: smtbmc yices
reset_uplink: abc bmc3
attempt_uplink: abc bmc3

[script]
prove: read_slang -DFORMAL nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
cover: read_slang -DFORMAL nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
reset: read_slang -DFORMAL -DRX_FV_PROGRESS nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
attempt: read_slang -DFORMAL -DRX_FV_PROGRESS -DRX_FV_ATTEMPT nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
attempt_cover: read_slang -DFORMAL -DRX_FV_PROGRESS -DRX_FV_ATTEMPT nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
prove_uplink: read_slang -DFORMAL -G UPLINK=1 nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
cover_uplink: read_slang -DFORMAL -G UPLINK=1 nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
reset_uplink: read_slang -DFORMAL -DRX_FV_PROGRESS -G UPLINK=1 nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
attempt_uplink: read_slang -DFORMAL -DRX_FV_PROGRESS -DRX_FV_ATTEMPT -G UPLINK=1 nsk_pkg.sv nsk_sync_bit.sv nsk_sync_reset.sv nsk_tmr_reg.sv nsk_cfg_if.sv nsk_phase_if.sv nsk_lane_rx_if.sv nsk_step_if.sv nsk_rx_search.sv nsk_rx_cross.sv nsk_rx_lock.sv nsk_rx_lane.sv nsk_rx_lane_fv.sv --top nsk_rx_lane_fv
prep -top nsk_rx_lane_fv
select -assert-count 1 t:$dff c:*fall_q %i
delete t:$dff c:*fall_q %i
connect -set u_lane.u_cross.fall_q fall_model
opt_clean

[files]
../../rtl/nsk_pkg.sv
../../rtl/lib/nsk_sync_bit.sv
../../rtl/lib/nsk_sync_reset.sv
../../rtl/lib/nsk_tmr_reg.sv
../../rtl/if/nsk_cfg_if.sv
../../rtl/if/nsk_phase_if.sv
../../rtl/if/nsk_lane_rx_if.sv
../../rtl/if/nsk_step_if.sv
../../rtl/units/nsk_rx_search.sv
../../rtl/units/nsk_rx_cross.sv
../../rtl/units/nsk_rx_lock.sv
../../rtl/units/nsk_rx_lane.sv
nsk_rx_lane_fv.sv
