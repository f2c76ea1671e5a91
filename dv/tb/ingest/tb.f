-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/ingest/ingest.f
rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
-f rtl/common/common_checkers.f
-f rtl/ingest/ingest_checkers.f
dv/tb/ingest/tb_ingest.sv
