# Coder range and outstanding-bit bounds, full proof by k-induction with packet FIFOs of 8 and 16 entries
[tasks]
fifo8
fifo16

[options]
mode prove
timeout 120
depth 8

[engines]
smtbmc yices

[script]
fifo8: read_slang -DSYNTHESIS -G FIFO_DEPTH=8 jr_pkg.sv jr_cabac_pkg.sv jr_fifo.sv jr_cabac_pack.sv jr_cabac_bac.sv jr_cabac_bac_props.sv --top jr_cabac_bac_props
fifo16: read_slang -DSYNTHESIS -G FIFO_DEPTH=16 jr_pkg.sv jr_cabac_pkg.sv jr_fifo.sv jr_cabac_pack.sv jr_cabac_bac.sv jr_cabac_bac_props.sv --top jr_cabac_bac_props
prep -top jr_cabac_bac_props
# Map the LPS table to logic. Left as a memory, its contents would be free state
# at the start of the induction step.
memory_map -rom-only
opt -fast

[files]
../../rtl/pkg/jr_pkg.sv
../../rtl/cabac/jr_cabac_pkg.sv
../../rtl/common/jr_fifo.sv
../../rtl/cabac/jr_cabac_pack.sv
../../rtl/cabac/jr_cabac_bac.sv
../../formal/jr_cabac_bac_props.sv
