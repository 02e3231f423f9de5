[tasks]
depth1
depth2
depth3
depth4
depth5
reach

[options]
~reach: mode prove
reach: mode cover
reach: depth 12
reach: vcd off

[engines]
~reach: abc pdr
reach: smtbmc bitwuzla

[script]
depth1: read_slang -D FORMAL -G DEPTH=1 --top ok_fifo_formal ok_fifo.sv ok_fifo_order.sv ok_fifo_formal.sv
depth2: read_slang -D FORMAL -G DEPTH=2 --top ok_fifo_formal ok_fifo.sv ok_fifo_order.sv ok_fifo_formal.sv
depth3: read_slang -D FORMAL -G DEPTH=3 --top ok_fifo_formal ok_fifo.sv ok_fifo_order.sv ok_fifo_formal.sv
depth4: read_slang -D FORMAL -G DEPTH=4 --top ok_fifo_formal ok_fifo.sv ok_fifo_order.sv ok_fifo_formal.sv
depth5: read_slang -D FORMAL -G DEPTH=5 --top ok_fifo_formal ok_fifo.sv ok_fifo_order.sv ok_fifo_formal.sv
reach: read_slang -D FORMAL -G DEPTH=5 --top ok_fifo_formal ok_fifo.sv ok_fifo_order.sv ok_fifo_formal.sv
prep -top ok_fifo_formal
memory_map
opt -fast

[files]
../../../rtl/common/ok_fifo.sv
ok_fifo_order.sv
ok_fifo_formal.sv
