-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/dft/dft.f
-f rtl/demap/demap.f
-f rtl/dma_regs/dma_regs.f
-f rtl/inv/inv.f
-f rtl/ingest/ingest.f
-f rtl/gram/gram.f
-f rtl/mf/mf.f
-f rtl/prec/prec.f
-f rtl/sched/sched.f
-f rtl/dfe/dfe.f
-f rtl/dlw/dlw.f
rtl/top/zm_top.sv
-f rtl/sched/sched_dl.f
