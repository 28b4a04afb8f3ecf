[tasks]
prove_16
prove_1024

[options]
mode prove
depth 3
multiclock off

[engines]
smtbmc bitwuzla

[script]
prove_16: read_slang --top nsk_sc_free_formal -DFORMAL --unroll-limit=100000 -G NUM_CELLS=16 -G CELL_W=4 -G NUM_TAILS=2 nsk_sc_merge_free.sv nsk_sc_free_formal.sv
prove_1024: read_slang --top nsk_sc_free_formal -DFORMAL --unroll-limit=100000 -G NUM_CELLS=1024 -G CELL_W=10 -G NUM_TAILS=8 nsk_sc_merge_free.sv nsk_sc_free_formal.sv
prep -top nsk_sc_free_formal

[files]
../../rtl/units/nsk_sc_merge_free.sv
nsk_sc_free_formal.sv
