rtl/nsk_pkg.sv
rtl/units/nsk_arb_select.sv
formal/arb/nsk_arb_select_fv.sv
