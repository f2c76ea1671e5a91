rtl/ingest/zm_ingest_pkg.sv
rtl/ingest/zm_ingest_frame.sv
rtl/ingest/zm_ingest_read_mux.sv
rtl/ingest/zm_ingest_store.sv
rtl/ingest/zm_ingest.sv
