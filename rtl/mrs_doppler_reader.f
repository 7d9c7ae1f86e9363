rtl/doppler_reader/mrs_doppler_reader_issue.sv
rtl/doppler_reader/mrs_doppler_reader_gather.sv
rtl/doppler_reader/mrs_doppler_reader_return.sv
rtl/doppler_reader/mrs_doppler_reader_fill.sv
rtl/doppler_reader/mrs_doppler_reader_map.sv
rtl/doppler_reader/mrs_doppler_reader_lane.sv
rtl/doppler_reader/mrs_doppler_reader.sv
