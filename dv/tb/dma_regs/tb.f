-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/dma_regs/dma_regs.f
rtl/if/zm_stream_checker.sv
-f rtl/common/common_checkers.f
-f rtl/dma_regs/dma_regs_checkers.f
+incdir+dv/tb/dma_regs
dv/tb/dma_regs/zm_dma_tb_axi_mem.sv
dv/tb/dma_regs/zm_dma_regs_tb.sv
dv/tb/dma_regs/zm_dma_tb_header.cpp
