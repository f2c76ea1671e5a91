rtl/ingest/zm_ingest_frame_checker.sv
rtl/ingest/zm_ingest_store_checker.sv
