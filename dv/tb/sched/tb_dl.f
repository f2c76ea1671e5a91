-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
rtl/gram/zm_gram_pkg.sv
rtl/inv/zm_inv_pkg.sv
rtl/dma_regs/zm_dma_pkg.sv
rtl/prec/zm_prec_pkg.sv
rtl/dlw/zm_dlw_pkg.sv
-f rtl/sched/sched_dl.f
rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
-f rtl/common/common_checkers.f
-f rtl/sched/sched_dl_checkers.f
dv/tb/sched/tb_sched_dl.sv
