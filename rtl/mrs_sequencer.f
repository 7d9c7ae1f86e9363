rtl/sequencer/mrs_sequencer_frames.sv
rtl/sequencer/mrs_sequencer_input.sv
rtl/sequencer/mrs_sequencer_jobs.sv
rtl/sequencer/mrs_sequencer_post.sv
rtl/sequencer/mrs_sequencer.sv
rtl/sequencer/mrs_sink_route.sv
