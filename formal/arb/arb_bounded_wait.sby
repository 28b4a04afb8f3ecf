[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nsk_pkg.sv nsk_arb_select.sv nsk_arb_select_fv.sv --top nsk_arb_select_fv
prep -top nsk_arb_select_fv

[files]
../../rtl/nsk_pkg.sv
../../rtl/units/nsk_arb_select.sv
nsk_arb_select_fv.sv
