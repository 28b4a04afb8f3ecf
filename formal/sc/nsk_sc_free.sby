[tasks]
prove_16
prove_64
prove_256

[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
prove_16: read_slang --top nsk_sc_free_formal -DFORMAL --unroll-limit=100000 -G NUM_CELLS=16 -G CELL_W=4 -G NUM_TAILS=2 nsk_pkg.sv nsk_sc_merge_free.sv nsk_sc_free_formal.sv
prove_64: read_slang --top nsk_sc_free_formal -DFORMAL --unroll-limit=100000 -G NUM_CELLS=64 -G CELL_W=6 -G NUM_TAILS=4 nsk_pkg.sv nsk_sc_merge_free.sv nsk_sc_free_formal.sv
prove_256: read_slang --top nsk_sc_free_formal -DFORMAL --unroll-limit=100000 -G NUM_CELLS=256 -G CELL_W=8 -G NUM_TAILS=4 nsk_pkg.sv nsk_sc_merge_free.sv nsk_sc_free_formal.sv
prep -top nsk_sc_free_formal

[files]
../../rtl/nsk_pkg.sv
../../rtl/units/nsk_sc_merge_free.sv
nsk_sc_free_formal.sv
