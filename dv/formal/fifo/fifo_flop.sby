# ============================================================================
# fifo_flop.sby : zm_fifo in flops, unbounded proof
# ============================================================================

[tasks]
depth1
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -G DEPTH=1 --top zm_fifo_formal zm_fifo.sv zm_fifo_formal.sv
depth4: read_slang -G DEPTH=4 --top zm_fifo_formal zm_fifo.sv zm_fifo_formal.sv
depth3: read_slang -G DEPTH=3 --top zm_fifo_formal zm_fifo.sv zm_fifo_formal.sv
prep -top zm_fifo_formal

[files]
rtl/common/zm_fifo.sv
dv/formal/fifo/zm_fifo_formal.sv
