rtl/ingest/mrs_ingest_front.sv
rtl/ingest/mrs_ingest_lanes.sv
rtl/ingest/mrs_ingest_blank.sv
rtl/ingest/mrs_ingest_buffer.sv
rtl/ingest/mrs_ingest_read.sv
rtl/ingest/mrs_ingest_jobs.sv
rtl/ingest/mrs_ingest_input.sv
rtl/ingest/mrs_ingest_events.sv
rtl/ingest/mrs_ingest.sv
