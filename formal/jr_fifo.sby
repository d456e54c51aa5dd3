# jr_fifo ordering and occupancy, proved at WIDTH 4 with DEPTH 3 and DEPTH 4
[tasks]
depth3
depth4

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
depth3: read_slang -DSYNTHESIS -G DEPTH=3 jr_fifo.sv jr_fifo_props.sv --top jr_fifo_props
depth4: read_slang -DSYNTHESIS -G DEPTH=4 jr_fifo.sv jr_fifo_props.sv --top jr_fifo_props
prep -top jr_fifo_props
# Map the storage to flops. A three-entry memory breaks the conversion of a PDR
# counterexample into a trace.
memory_map
opt -fast

[files]
../../rtl/common/jr_fifo.sv
../../formal/jr_fifo_props.sv
