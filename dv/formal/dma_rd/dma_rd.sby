# ============================================================================
# dma_rd.sby : zm_dma_rd_mgr reorder buffer, two clients, two slots
# ============================================================================

[tasks]
order
progress

[options]
order: mode bmc
order: depth 18
progress: mode prove

[engines]
order: abc bmc3
progress: abc pdr

[script]
order: read_slang -G PROGRESS=0 --top zm_dma_rd_formal zm_pkg.sv zm_dma_pkg.sv zm_ram_pkg.sv zm_ram_1r1w.sv zm_fifo.sv zm_dma_split.sv zm_dma_rd_mgr.sv zm_dma_rd_formal.sv
progress: read_slang -G PROGRESS=1 --top zm_dma_rd_formal zm_pkg.sv zm_dma_pkg.sv zm_ram_pkg.sv zm_ram_1r1w.sv zm_fifo.sv zm_dma_split.sv zm_dma_rd_mgr.sv zm_dma_rd_formal.sv
prep -top zm_dma_rd_formal

[files]
build/formal/packages/zm_pkg.sv
build/formal/packages/zm_dma_pkg.sv
rtl/common/zm_ram_pkg.sv
rtl/common/zm_ram_1r1w.sv
rtl/common/zm_fifo.sv
rtl/dma_regs/zm_dma_split.sv
rtl/dma_regs/zm_dma_rd_mgr.sv
dv/formal/dma_rd/zm_dma_rd_formal.sv
