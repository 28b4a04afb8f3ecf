rtl/nsk_pkg.sv
rtl/lib/nsk_sync_bit.sv
rtl/lib/nsk_sync_reset.sv
rtl/lib/nsk_tmr_reg.sv
rtl/if/nsk_cfg_if.sv
rtl/if/nsk_phase_if.sv
rtl/if/nsk_lane_rx_if.sv
rtl/if/nsk_step_if.sv
rtl/units/nsk_rx_search.sv
rtl/units/nsk_rx_cross.sv
rtl/units/nsk_rx_lock.sv
rtl/units/nsk_rx_lane.sv
formal/rx/nsk_rx_lane_fv.sv
