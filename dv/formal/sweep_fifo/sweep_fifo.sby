# Sweep FIFO at depth 3 (the sweep engine's) and, to show the depth is not special, 2 and 4.
# prove: count, empty and full follow the pushes and pops, and a tracked entry keeps its data
#   and its place behind the entries pushed before it, so it reaches the head once and in order.
#   With every entry open to tracking, nothing is lost, duplicated or reordered. Unbounded, by
#   k-induction.
# cover: the tracked entry leaves a full FIFO, is dropped by a clear, and a push meets a pop.

[tasks]
prove_d3 prove
prove_d2 prove
prove_d4 prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove_d2: read_slang -D SYNTHESIS -G Depth=2 olv_sweep_fifo.sv sweep_fifo_formal.sv --top sweep_fifo_formal
prove_d3: read_slang -D SYNTHESIS -G Depth=3 olv_sweep_fifo.sv sweep_fifo_formal.sv --top sweep_fifo_formal
prove_d4: read_slang -D SYNTHESIS -G Depth=4 olv_sweep_fifo.sv sweep_fifo_formal.sv --top sweep_fifo_formal
cover: read_slang -D SYNTHESIS -G Depth=3 olv_sweep_fifo.sv sweep_fifo_formal.sv --top sweep_fifo_formal
prep -top sweep_fifo_formal

[files]
../../../rtl/olv_sweep_fifo.sv
sweep_fifo_formal.sv
