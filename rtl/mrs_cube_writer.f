rtl/cube_writer/mrs_cube_writer_address.sv
rtl/cube_writer/mrs_cube_writer_tile.sv
rtl/cube_writer/mrs_cube_writer_beat.sv
rtl/cube_writer/mrs_cube_writer_list.sv
rtl/cube_writer/mrs_cube_writer_arbiter.sv
rtl/cube_writer/mrs_cube_writer_issue.sv
rtl/cube_writer/mrs_cube_writer_track.sv
rtl/cube_writer/mrs_cube_writer.sv
