# Scoreboard of a 4x4-block CTU (DIM 4), full proof by k-induction
[options]
mode prove
timeout 120
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS jr_sb.sv jr_sb_props.sv --top jr_sb_props
prep -top jr_sb_props

[files]
../../rtl/rdo/jr_sb.sv
../../formal/jr_sb_props.sv
