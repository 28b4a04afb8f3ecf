[tasks]
bmc
prove
cover
prove_far
cover_far
bmc_far
prove_far_32
bmc_kept

[options]
bmc: mode bmc
bmc: depth 9
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
prove_far: mode prove
prove_far: depth 2
cover_far: mode cover
cover_far: depth 40
bmc_far: mode bmc
bmc_far: depth 30
prove_far_32: mode prove
prove_far_32: depth 2
bmc_kept: mode bmc
bmc_kept: depth 24
multiclock off

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove_far: smtbmc bitwuzla
cover_far: smtbmc bitwuzla
bmc_far: abc bmc3
prove_far_32: smtbmc bitwuzla
bmc_kept: abc bmc3

[script]
bmc: read_slang --top nsk_sc_formal -DFORMAL nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_formal.sv
prove: read_slang --top nsk_sc_formal -DFORMAL nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_formal.sv
cover: read_slang --top nsk_sc_formal -DFORMAL nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_formal.sv
prove_far: read_slang --top nsk_sc_formal -DFORMAL -G FAR_END=1 nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_far_end.sv nsk_sc_formal.sv
cover_far: read_slang --top nsk_sc_formal -DFORMAL -G FAR_END=1 -G NUM_PORTS=1 nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_far_end.sv nsk_sc_formal.sv
bmc_far: read_slang --top nsk_sc_formal -DFORMAL -G FAR_END=1 -G NUM_PORTS=1 -DFAR_GOALS_ONLY nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_far_end.sv nsk_sc_formal.sv
bmc_kept: read_slang --top nsk_sc_formal -DFORMAL -G FAR_END=1 -G FAR_KEPT=1 -G NUM_PORTS=1 -DFAR_GOALS_ONLY nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_far_end.sv nsk_sc_formal.sv
prove_far_32: read_slang --top nsk_sc_formal -DFORMAL -G FAR_END=1 -G REPLY_WINDOW=32 nsk_pkg.sv nsk_cfg_if.sv nsk_stat_if.sv nsk_lane_rx_if.sv nsk_dn_rx_if.sv nsk_time_if.sv nsk_scdn_if.sv nsk_sc_alloc_if.sv nsk_upreply_if.sv nsk_credit_if.sv nsk_ram_sp.sv nsk_ram_dp.sv nsk_tmr_reg.sv nsk_sc_merge_rx.sv nsk_sc_merge_stage.sv nsk_sc_merge_acct.sv nsk_sc_merge_send.sv nsk_sc_merge_rate.sv nsk_sc_merge_free.sv nsk_sc_merge_receive.sv nsk_sc_weight.sv nsk_sc_merge.sv nsk_sc_merge_fv.sv nsk_sc_far_end.sv nsk_sc_formal.sv
prep -top nsk_sc_formal

[files]
../../rtl/nsk_pkg.sv
../../rtl/if/nsk_cfg_if.sv
../../rtl/if/nsk_stat_if.sv
../../rtl/if/nsk_lane_rx_if.sv
../../rtl/if/nsk_dn_rx_if.sv
../../rtl/if/nsk_time_if.sv
../../rtl/if/nsk_scdn_if.sv
../../rtl/if/nsk_sc_alloc_if.sv
../../rtl/if/nsk_upreply_if.sv
../../rtl/if/nsk_credit_if.sv
../../rtl/lib/nsk_ram_sp.sv
../../rtl/lib/nsk_ram_dp.sv
../../rtl/lib/nsk_tmr_reg.sv
../../rtl/units/nsk_sc_merge_rx.sv
../../rtl/units/nsk_sc_merge_stage.sv
../../rtl/units/nsk_sc_merge_acct.sv
../../rtl/units/nsk_sc_merge_send.sv
../../rtl/units/nsk_sc_merge_rate.sv
../../rtl/units/nsk_sc_merge_free.sv
../../rtl/units/nsk_sc_merge_receive.sv
../../rtl/units/nsk_sc_weight.sv
../../rtl/units/nsk_sc_merge.sv
nsk_sc_merge_fv.sv
nsk_sc_far_end.sv
nsk_sc_formal.sv
