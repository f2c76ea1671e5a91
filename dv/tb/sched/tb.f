-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
rtl/ingest/zm_ingest_pkg.sv
rtl/gram/zm_gram_pkg.sv
rtl/mf/zm_mf_pkg.sv
rtl/demap/zm_demap_pkg.sv
rtl/demap/zm_demap_tanh_pkg.sv
rtl/dma_regs/zm_dma_pkg.sv
-f rtl/sched/sched.f
rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
-f rtl/common/common_checkers.f
-f rtl/sched/sched_checkers.f
dv/tb/sched/tb_sched.sv
