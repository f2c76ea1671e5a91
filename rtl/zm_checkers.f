rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
-f rtl/common/common_checkers.f
-f rtl/dft/dft_checkers.f
-f rtl/demap/demap_checkers.f
-f rtl/dma_regs/dma_regs_checkers.f
-f rtl/inv/inv_checkers.f
-f rtl/ingest/ingest_checkers.f
-f rtl/gram/gram_checkers.f
-f rtl/mf/mf_checkers.f
-f rtl/prec/prec_checkers.f
-f rtl/dfe/dfe_checkers.f
-f rtl/sched/sched_checkers.f
-f rtl/dlw/dlw_checkers.f
-f rtl/sched/sched_dl_checkers.f
