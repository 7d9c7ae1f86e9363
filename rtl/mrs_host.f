rtl/host/mrs_host_counter.sv
rtl/host/mrs_host_events.sv
rtl/host/mrs_host_tables.sv
rtl/host/mrs_host_rows.sv
rtl/host/mrs_host_check.sv
rtl/host/mrs_host.sv
