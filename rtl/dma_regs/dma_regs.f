rtl/dma_regs/zm_dma_pkg.sv
rtl/dma_regs/zm_dma_split.sv
rtl/dma_regs/zm_dma_desc_check.sv
rtl/dma_regs/zm_dma_ring_fetch.sv
rtl/dma_regs/zm_dma_rd_mgr.sv
rtl/dma_regs/zm_dma_wr_mgr.sv
rtl/dma_regs/zm_dma_cpl_ring.sv
rtl/dma_regs/zm_dma_apb_regs.sv
rtl/dma_regs/zm_dma_regs.sv
