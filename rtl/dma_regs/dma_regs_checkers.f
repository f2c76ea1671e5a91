rtl/dma_regs/zm_dma_rd_checker.sv
rtl/dma_regs/zm_dma_wr_checker.sv
rtl/dma_regs/zm_dma_rd_share_checker.sv
