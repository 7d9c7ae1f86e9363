rtl/angle/mrs_angle_cmul.sv
rtl/angle/mrs_angle_request.sv
rtl/angle/mrs_angle_intake.sv
rtl/angle/mrs_angle_tables.sv
rtl/angle/mrs_angle_pick.sv
rtl/angle/mrs_angle_spectra.sv
rtl/angle/mrs_angle_issue.sv
rtl/angle/mrs_angle_lane.sv
rtl/angle/mrs_angle_pass.sv
rtl/angle/mrs_angle_records.sv
rtl/angle/mrs_angle.sv
