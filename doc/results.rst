Measured results
================

Every figure below names the make target that measured it. The figures
against the requirements, with the long acceptance runs, the whole-block
synthesis, coverage, the mutation table and CI, are in the results table of
the overview (Mersing-RSP, section Measured results), and the units that miss
a target are listed under its known issues.

Simulation
----------

The top-level and unit tests below run in ``make test`` and in ``make
coverage``. Their full-length forms run in ``make acceptance`` (verification
chapter, section Long runs).

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - 8-point transforms at full rate
     - no hold
     - no hold, 1,500 transforms
     - ``make test`` (``test_fft_rate``)
   * - 4,096-point range transforms with queued 256-point transforms
     - no idle input cycle
     - 0 idle, advance never low
     - ``make test`` (``test_fft_rate``)
   * - Range-only frames at every size from 8 to 4,096 points, 4 RX, range
       window on, AW, W and B backpressure, 3 failing tiles at 4,096 points
     - every kept bin bit-exact
     - exact at all 10 sizes, partial tiles at 8, 1,024, 2,048 and 4,096
       points, 3 write errors counted, first address captured
     - ``make test`` (``test_range_sizes``)
   * - Full frames at N = 8 with the angle pass, and a 32-point frame of
       K = 24, under AXI backpressure
     - range cube, range-Doppler cube, list and header bit-exact
     - 0 words differ in 3 frames, 576 partial tiles written with a zero
       second beat, 2, 3 and 3 records with both azimuth peaks
     - ``make test`` (``test_eight_points``)
   * - SLVERR on the unused beat of a partial tile at N = 8
     - counted, header bit 51, Doppler data unchanged
     - 2 and 3 read errors counted, first address captured, both frames exact
     - ``make test`` (``test_eight_point_read_errors``)
   * - Chirps dropped at 60 % load with a short last group and no frame gap
     - none
     - none, 18,432 tiles exact at L = 16
     - ``make test`` (``test_review_cases``)
   * - Consecutive frames with other N, K and L, range-Doppler cubes of 12, 8,
       4 and 12 KiB in overlapping regions, 5, 1, 2 and 4 records
     - every frame bit-exact, every write given to one frame by address
     - 0 words differ, each of 1,744 write bursts given to one frame
     - ``make test`` (``test_frame_sizes``)
   * - Ordered statistic at RANK 64 with TRAIN 32, in the map and at truncated
       range edges, and RANK above 2 x TRAIN or 0 refused
     - bit-exact, refused sets counted
     - exact, both refused
     - ``make test`` (``test_frame_rank``)
   * - A chirp that is short, has a TX slot at or above T and comes too soon,
       in a taken frame and in a frame without a chirp-buffer slot
     - every cause that applies recorded, the chirp counted once, no blanked
       sample counted
     - all causes recorded, counted once, blanked count 0
     - ``make test`` (``test_drop_causes``)
   * - Frames at P\ :sub:`min` of the design chapter, 5 frames each with 2
       targets: N = L = K = 16 (R = 4), N = L = K = 32, and N = 64, L = 16, K
       = 32 (R = 8, T = 2) with 60 and 100 cycles of read and write latency
     - every frame exact, none aborted or waiting, each post-processing time
       within P\ :sub:`min`, and the design chapter's sum when no range
       transform delays its Doppler pass
     - all exact, none aborted or waiting, 2 records a frame. P\ :sub:`min`
       6,250, 11,386 and 18,851 cycles with D = 2. Post-processing 5,686,
       9,254 and 10,399 cycles against sums of 5,687, 9,255 and 10,400 (the
       read slot), 14,511 cycles when the next frame's range transforms,
       7,137 to 7,139 samples a pipeline, fall in the Doppler pass. Measured
       margins 564, 2,132 and 4,340 cycles
     - ``make -C dv/tb/top frame_period`` (``test_period_keeps_up``,
       ``_larger``, ``test_period_slow_memory``)
   * - Frames at P\ :sub:`min` at N = K = 4,096, L = 16, R = 4, T = 1, groups
       of one chirp, Doppler CFAR window TRAIN 32 and GUARD 8, 3 frames
     - as above
     - measured before the Doppler window was cut, and not re-run since: all
       exact, none aborted or waiting. P\ :sub:`min` 741,952 cycles.
       Post-processing 602,430 cycles against a sum of 602,432, the next
       frame's range transforms (98,184 to 98,185 samples a pipeline)
       falling after its Doppler pass. Measured margin 139,522 cycles, 2
       more than the range term's bound. Range processing after the last
       valid 16,527 cycles against P\ :sub:`range` 16,544. 2,137 s for this
       and the next 4,096-point run. These figures no longer stand, because
       GUARD 8 at L = 16 leaves no Doppler training cell, so the profile is
       refused at commit (Mersing-RSP, section Known issues)
     - ``make acceptance`` (``test_period_keeps_up_4096``)
   * - The same with the angle pass, N = 32, L = 16, K = 32, R = 4, T = 2, A = E
       = 8, linear array, 125 records a frame, each with two azimuth peaks, 3
       frames
     - every frame exact, none aborted or waiting, within P\ :sub:`min`, at
       most the design chapter's sum with no range transform in the pass
     - all exact, none aborted or waiting. P\ :sub:`min` 30,112 cycles.
       Post-processing 25,865 cycles against a sum of 25,885 without range
       transforms, 26,365 cycles with the next frame's 2,048 range samples a
       pipeline in the pass. Measured margin 3,747 cycles
     - ``make -C dv/tb/top frame_period`` (``test_period_angle``)
   * - One frame of the same scene with a calibration table of zeros, so that
       none of its 125 records has an azimuth peak
     - exact, at most the design chapter's sum
     - exact. Post-processing 16,728 cycles against a sum of 25,885
     - ``make -C dv/tb/top frame_period`` (``test_period_angle_flat``)
   * - Post-processing of lists of 0 to 8 records, N = L = K = 16, one frame
       at a time
     - every frame exact, the design chapter's sum with each list length
     - exact. 0, 1, 2, 3, 5 and 8 records took 5,671, 5,685, 5,686, 5,687,
       5,690 and 5,693 cycles, each 1 below its sum (the read slot)
     - ``make -C dv/tb/top frame_period`` (``test_period_list_lengths``)
   * - Post-processing of noise frames, lane mask 0x3, T = 1, N = K = 64, L =
       32, ordered statistic in both scans with TRAIN 4, GUARD 1, RANK 1 and
       offsets 0, one frame at a time, 3 frames each at READ and WRITE of 2
       and of 20 cycles, and at READ 16 and WRITE 13
     - as above, and at READ 16 and WRITE 13, where the read slot saves no
       cycle, at least one pass its sum exactly
     - exact. 230, 232 and 227 records took 11,649, 11,651 and 11,645
       cycles at 2 cycles, and 235, 238 and 231 records 11,727, 11,731 and
       11,722 cycles at 20 cycles, each 1 below its sum (the read slot).
       225, 235 and 217 records took 11,691, 11,703 and 11,681 cycles at
       READ 16 and WRITE 13, each its sum
     - ``make -C dv/tb/top frame_period`` (``test_period_long_lists``,
       ``_slow``, ``_exact``)
   * - Range processing after the last valid of a frame, the four profiles of
       ``make test`` above
     - within P\ :sub:`range` with W the largest post-processing transform
     - 4,767, 6,319, 5,394 to 5,395 and 4,783 cycles against 4,784, 6,352,
       5,444 and 4,800
     - ``make -C dv/tb/top frame_period`` (``test_frame_period``)
   * - Frames one cycle faster than the post-processing time at P\ :sub:`min`,
       N = L = K = 16, 5 frames 5,685 cycles apart. That is 565 cycles below
       P\ :sub:`min`: the 560 of the range term's bound, which no range
       transform takes up in these frames, the read slot, the three write
       responses of 2 cycles where P\ :sub:`min` takes 3, and the one cycle
     - each frame after the first granted in the cycle after the one before
       leaves post-processing, waits growing, every frame exact
     - as expected, waits of 1, 2, 5, 5 and 7 cycles, none aborted
     - ``make -C dv/tb/top frame_period`` (``test_period_queues``)
   * - The same at N = K = 4,096, 3 frames 602,429 cycles apart, 139,523
       below P\ :sub:`min` (the range term's bound of 139,520, the read slot,
       one shorter write response and the one cycle)
     - as above
     - measured before the Doppler window was cut, and not re-run since: as
       expected, waits of 1, 20,469 and 49,129 cycles, none aborted. The
       next frame's range transforms delayed the last Doppler samples of the
       first two passes by 16,389 and 24,579 cycles, and those passes took
       622,898 and 631,088 cycles. These figures no longer stand, for the
       reason above
     - ``make acceptance`` (``test_period_queues_4096``)
   * - Frames 2,400 cycles apart, below both periods, N = L = K = 16
     - the slot rule at each frame-start
     - 4 of 10 frames complete, 4 aborted while waiting, 2 not taken, each as
       the rule says
     - ``make -C dv/tb/top frame_period`` (``test_period_below``)
   * - Range-only frames at periods of 8,512 and 12,000 cycles
     - every frame done
     - all 5 done, no header, no abort
     - ``make test`` (``test_overload_range_only``)
   * - Frames 2,400 cycles apart, below the minimum range period of 5,277
       cycles (write latency 0, W at 512)
     - each frame-start as the rule says
     - 4 completed, 4 aborted while waiting, 2 refused with every chirp a
       NO_BUFFER drop, each refusal with two frames in range processing
     - ``make test`` (``test_overload_below``)
   * - Frame-start swept over a frame's last valid and over a Doppler grant
     - every tile in its own frame's cube, no frame aborted once its reads are
       issued, no refusal with one frame in range processing
     - as required at every offset run
     - ``make test`` (``test_end_sweep``, ``test_grant_sweep``,
       ``test_end_same_cycle``)
   * - Frame-start in the cycle of, and one cycle after, the B handshake that
       ends a frame's list header or its range processing
     - the slot rule of the interface chapter, a response seen from the next
       cycle
     - as required at both offsets in all three cases
     - ``make test`` (``test_overload_header``)
   * - Reset in the middle of an overload run, APB read in the first cycle
       after it
     - read completed, next frame exact
     - completed after 3 wait cycles, next frame exact in slot 0 and list base
       0
     - ``make test`` (``test_overload_reset``)
   * - ``ABORT_POST`` in the Doppler, CFAR and peak and angle passes, during
       the header, with no frame in post-processing and in range processing
     - aborted header, counted, ``ABORTED_FRAME``, FRAME_OVERRUN before
       FRAME_DONE, next frame exact; no effect in the last three
     - as required
     - ``make test`` (``test_abort_command``)
   * - Valid gaps of 7, 8 and 9 cycles across a chirp boundary, after an extra
       valid and after a valid of no chirp
     - SPACING exactly when the gap is below 8
     - as the model, every kept tile exact
     - ``make test`` (``test_valid_spacing``)
   * - TRAIN 0, 33 and 63 and GUARD 9 and 15 in both CFAR directions
     - refused, counted, previous profile kept
     - all 10 refused, frames exact with the old profile
     - ``make test`` (``test_cfar_refusals``)
   * - Doppler GUARD 8 with TRAIN 32 and GUARD 7 at L = 16, also with
       ``DOPPLER_ENABLE`` or ``POST_ENABLE`` at 0
     - refused, counted, previous profile kept
     - all 3 refused, frames exact with the old profile
     - ``make test`` (``test_cfar_cut_refused``)
   * - Doppler transform whose first sample waits when its frame is aborted by
       ``ABORT_POST``
     - at most one dropped per pipeline, no busy cycle for it
     - one per pipeline, busy cycles as the model
     - ``make test`` (``test_abort_offer``)
   * - Angle pass with a long list while the next frame runs range at 80 % load
     - no chirp dropped, records exact, no lasting hold
     - 246 detections, hold 0 cycles
     - ``make test`` (``test_angle_load``)
   * - Angle unit throughput at V = 12, A = 16, 4 rows and V = 192, A = 64, 3
       rows
     - stated, no target
     - 2.72 and 1.40 detections per microsecond
     - ``make test`` (angle unit testbench, ``test_throughput_*``)

Synthesis
---------

Each unit was synthesized at full size with ``make synth BLOCK=<unit>`` at
one thread. The host port, NCI, ingest and angle unit took commit d1ec300,
the cube writer and Doppler reader commit bd44809, the CFAR the RTL of its
cut Doppler window (commit 81604b4), and the other units the RTL of Release
1.0. The slack is the worst setup
slack at the slow corner after synthesis, with no wire load.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Worst setup slack (ps)
     - Wall time (s)
   * - ``mrs_fft``
     - 157,467
     - 47
     - 37,047.1
     - +744.8
     - 989
   * - ``mrs_reorder``
     - 23,065
     - 16
     - 20,854.4
     - +1,399.5
     - 99
   * - ``mrs_ingest``
     - 89,478
     - 32
     - 70,308.0
     - +1,098.9
     - 295
   * - ``mrs_host``
     - 34,114
     - 28
     - 14,102.1
     - +907.9
     - 144
   * - ``mrs_sequencer``
     - 20,794
     - 0
     - 3,150.2
     - +1,012.4
     - 137
   * - ``mrs_doppler_reader``
     - 52,494
     - 69
     - 30,908.7
     - +709.4
     - not recorded
   * - ``mrs_cube_writer``
     - 49,292
     - 1
     - 7,455.1
     - +1,043.1
     - not recorded
   * - ``mrs_nci``
     - 24,867
     - 260
     - 104,197.0
     - +205.4
     - 72
   * - ``mrs_cfar``
     - 49,453
     - 8
     - 9,077.6
     - +960.1
     - about 150
   * - ``mrs_peak``
     - 11,852
     - 80
     - 29,277.0
     - +478.1
     - 83
   * - ``mrs_angle``
     - 242,666
     - 113
     - 73,035.7
     - +485.5
     - 621
   * - ``mrs_top``
     - 950,188
     - 727
     - 468,302.8
     - +205.4
     - about 4,800

``mrs_top`` took commit 503f6d1 (``make synth``), whose RTL is that of the
Doppler-division MIMO release with the angle unit's own logic in
``mrs_angle_pass`` and ``mrs_angle_records``. It was not synthesized again
after the ingest's own logic moved into ``mrs_ingest_input`` and
``mrs_ingest_events`` (commit 7db1b95, proven equivalent to the earlier
parent). Its macros are 655 of 256 x 32, 30 of 2,048 x 39, 30 of 128 x 64 and
12 of 256 x 34. ``check_setup`` reported no line, and the worst BC hold slack
before hold repair is -1.9 ps, from a flop of a 4,096-point FFT delay line
into its RAM macro, which the layout's hold repair covers (design chapter,
section Timing constraints).

The units that Doppler-division MIMO changes were synthesized again on
commit 496337f, the same way, on a machine shared with a layout run, so the
wall times are longer than alone. The NCI grew by its two fold engines and
their totals buffers, which take 24 more macros, and its map words, 4 bits
wider, fill spare bits of the same macros. The peak grouping's memories,
wider by the rotation, map to 64 macros of 256 x 32 and two of 2,048 x 39,
where its earlier RTL took 64 of 256 x 32 and sixteen of 256 x 34.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Worst setup slack (ps)
     - Wall time (s)
   * - ``mrs_nci``
     - 68,172
     - 284
     - 118,070.9
     - +205.4
     - 515
   * - ``mrs_cfar``
     - 50,500
     - 8
     - 9,250.8
     - +996.6
     - 298
   * - ``mrs_peak``
     - 11,861
     - 66
     - 30,188.6
     - +495.6
     - 69
   * - ``mrs_host``
     - 35,674
     - 28
     - 14,300.1
     - +981.8
     - 198
   * - ``mrs_sequencer``
     - 21,799
     - 0
     - 3,312.7
     - +1,093.3
     - 66
   * - ``mrs_ingest``
     - 89,514
     - 32
     - 70,307.9
     - +967.1
     - 523
   * - ``mrs_angle``
     - 245,676
     - 113
     - 73,368.3
     - +432.4
     - 1,569

Gate-level reset
----------------

``make gate`` simulates a netlist in Icarus from unknown flop values through
reset with every data input at zero, and checks every output against the
block's table of outputs that may be unknown (design chapter, section
Gate-level reset). The runs of ``mrs_host``, ``mrs_nci``, ``mrs_ingest``,
``mrs_angle``, ``mrs_ingest_blank``, ``mrs_ingest_lanes`` and
``mrs_angle_issue`` took commit d1ec300, ``mrs_cube_writer`` and
``mrs_doppler_reader`` commit bd44809, ``mrs_cfar`` the RTL of its cut Doppler
window (commit 81604b4), and the others the RTL of Release 1.0. Each unit ran on its full-size netlist from
``make synth BLOCK=<unit>``, and each submodule and FFT stage on its netlist
from ``make -C syn synth-only BLOCK=<module> SIZE=reduced``, the size that
``make pnr`` lays out. The FFT stages have the parameters of the 4,096-point
pipeline's entry stage at both sizes. ``mrs_reset_sync`` and
``mrs_sink_route`` ran on their routed netlists from ``make pnr`` at commit
c68a5ba, the sink router with no clock or reset port. The number in
parentheses counts the listed outputs that were unknown in the run while
their qualifiers were inactive.

.. list-table::
   :header-rows: 1

   * - Module
     - Netlist
     - Outputs checked
     - Outputs listed (unknown in the run)
     - Result
   * - ``mrs_fft``
     - synthesized, full size
     - 0
     - 3 (2)
     - passed
   * - ``mrs_reorder``
     - synthesized, full size
     - 5
     - 2 (2)
     - passed
   * - ``mrs_reorder``
     - routed, reduced size, commit 0400ff9 (section Layout)
     - 5
     - 2 (2)
     - passed
   * - ``mrs_ingest``
     - synthesized, full size
     - 20
     - 5 (5)
     - passed
   * - ``mrs_host``
     - synthesized, full size
     - 16
     - 1 (1)
     - passed
   * - ``mrs_host``
     - routed, full size, commit efe64bb (section Layout)
     - 16
     - 1 (1)
     - passed
   * - ``mrs_sequencer``
     - synthesized, full size
     - 40
     - 9 (9)
     - passed
   * - ``mrs_sequencer``
     - routed, full size, RTL of commit 3e14130 (section Layout)
     - 40
     - 9 (9)
     - passed
   * - ``mrs_sequencer``
     - routed, full size, commit efe64bb (section Layout)
     - 40
     - 9 (9)
     - passed
   * - ``mrs_doppler_reader``
     - synthesized, full size
     - 21
     - 10 (10)
     - passed
   * - ``mrs_cube_writer``
     - synthesized, full size
     - 25
     - 0
     - passed
   * - ``mrs_nci``
     - synthesized, full size
     - 4
     - 0
     - passed
   * - ``mrs_cfar``
     - synthesized, full size
     - 5
     - 1 (1)
     - passed
   * - ``mrs_cfar``
     - routed, MaxTrain 16, RTL of commit efe64bb (section Layout)
     - 5
     - 1 (1)
     - passed
   * - ``mrs_peak``
     - synthesized, full size
     - 6
     - 1 (1)
     - passed
   * - ``mrs_peak``
     - routed, full size, RTL of commit 3e14130 (section Layout)
     - 6
     - 1 (1)
     - passed
   * - ``mrs_angle``
     - synthesized, full size
     - 10
     - 12 (12)
     - passed
   * - ``mrs_ingest_front``
     - synthesized at 4 lanes
     - 43
     - 0
     - passed
   * - ``mrs_ingest_blank``
     - synthesized at 4 lanes
     - 5
     - 9 (9)
     - passed
   * - ``mrs_ingest_lanes``
     - synthesized at 4 lanes
     - 6
     - 5 (5)
     - passed
   * - ``mrs_ingest_read``
     - synthesized
     - 7
     - 8 (8)
     - passed
   * - ``mrs_ingest_jobs``
     - synthesized
     - 2
     - 3 (3)
     - passed
   * - ``mrs_ingest_buffer``
     - synthesized
     - 2
     - 2 (2)
     - passed
   * - ``mrs_ingest_buffer``
     - routed, reduced size, commit 0400ff9 (section Layout)
     - 2
     - 2 (2)
     - passed
   * - ``mrs_angle_tables``
     - synthesized
     - 11
     - 5 (5)
     - passed
   * - ``mrs_angle_tables``
     - routed, commit efe64bb (section Layout)
     - 12
     - 5 (5)
     - passed
   * - ``mrs_angle_request``
     - synthesized
     - 4
     - 3 (3)
     - passed
   * - ``mrs_angle_intake``
     - synthesized
     - 2
     - 5 (5)
     - passed
   * - ``mrs_angle_issue``
     - synthesized
     - 10
     - 5 (5)
     - passed
   * - ``mrs_angle_spectra``
     - synthesized at 16-point azimuth
     - 5
     - 9 (9)
     - passed
   * - ``mrs_angle_pick``
     - synthesized
     - 3
     - 3 (3)
     - passed
   * - ``mrs_reset_sync``
     - routed, commit c68a5ba (section Layout)
     - 1
     - 0
     - passed
   * - ``mrs_sink_route``
     - routed, commit c68a5ba (section Layout), no clock or reset, every
       output checked from the first phase
     - 13
     - 0
     - passed
   * - ``mrs_fft_bf``
     - synthesized, entry stage
     - 0
     - 3 (0)
     - failed, ``out_re``, ``out_im`` and ``out_tag`` unknown while their
       qualifier ``out_tag[21]`` is unknown
   * - ``mrs_fft_cmul``
     - synthesized, entry stage
     - 1
     - 2 (2)
     - passed
   * - ``mrs_sequencer``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_fft_bf``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_fft_cmul``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_ingest_front``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_ingest_blank``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_ingest_lanes``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_ingest_read``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_ingest_jobs``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_angle_tables``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_angle_request``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_angle_intake``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_angle_issue``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_angle_spectra``
     - routed
     - not run
     - not run
     - not run under these tables
   * - ``mrs_angle_pick``
     - routed
     - not run
     - not run
     - not run under these tables

Only the butterfly fails, because its ``valid`` comes from its unreset delay
line, as the design chapter describes. The read data of the host port and
the NCI, the look-ahead samples of the ingest and the pool bases of the angle
issue stage, which no output qualifies, are known from the phase with the
clock stopped on. The routed netlists of the earlier layouts were not
simulated under these tables, and their results under the earlier name rules
no longer apply.

Layout
------

Present flow
~~~~~~~~~~~~

The runs in this table took the flow with reset recovery and removal timed in
its repairing stages (design chapter, section Floorplan and routing
settings). Each is judged by the report step of ``make pnr``, and the slacks
are read with routed parasitics. Detailed routing ran at 8 threads behind the
route lock. The runs of commits 503f6d1 and 11ad1ed, which have no macro,
were not run again after commit c68a5ba, whose constraint file writes the
same constraints for a block with flops and whose report adds the count of
sequential cells. The cube writer and the Doppler reader ran with hold
repaired to 20 ps and were not run again with the 50 ps of a block with
macros (commit 046b4a1), so their misses stand. The runs of
``mrs_reset_sync`` and ``mrs_sink_route`` are in the table below.

.. list-table::
   :header-rows: 1

   * - Module
     - Make target
     - Size and commit
     - Cells, macros
     - Routed nets
     - DRC violations
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - Cell and macro area, core use, die
     - Wall time
     - Verdict
   * - ``mrs_fft``
     - ``make pnr BLOCK=mrs_fft PNR_CORES=2``
     - 16 points, commit e919a41, hold repaired to 50 ps
     - 31,348, 6
     - 31,493, none unrouted
     - 0
     - +625.8, +72.1
     - +1,515.7, +13.0
     - 4,240.8 and 2,250.4 um2, 32.8 % of 19,782.1 um2, 116.64 x 174.96 um
     - 9,452 s, 7,090 s of it in routing behind the lock, 12.9 GB peak
     - passed
   * - ``mrs_fft``, first attempt
     - the same
     - 16 points, commit 503f6d1, hold repaired to 20 ps
     - 30,768, 6
     - 30,913, none unrouted
     - 0
     - +628.3, +19.9
     - +1,512.8, -4.9
     - 4,198.6 and 2,250.4 um2, 32.6 % of 19,782.1 um2, 116.64 x 174.96 um
     - 4,035 s
     - failed, BC hold of a flop into a descriptor FIFO macro
   * - ``mrs_cube_writer``
     - ``make pnr BLOCK=mrs_cube_writer PNR_CORES=2``
     - one packer entry, commit 503f6d1, hold repaired to 20 ps
     - 40,272, 1
     - 41,658, none unrouted
     - 0
     - +799.9, +4.8
     - +1,358.6, -12.5
     - 5,995.2 and 361.2 um2, 28.4 % of 22,404.2 um2, 108.00 x 213.84 um
     - 7,352 s, 15.7 GB peak
     - failed, BC hold of a flop into the burst address macro; the reset removal checks meet (+32.8 ps)
   * - ``mrs_doppler_reader``
     - ``make pnr BLOCK=mrs_doppler_reader PNR_CORES=2``
     - one read burst, commit b8e9f61, rows 5 um from the macros, hold repaired to 20 ps
     - 45,995, 69
     - 48,971, none unrouted
     - 0
     - +645.9, +51.1
     - +1,415.3, -1.3
     - 6,124.1 and 24,277.4 um2, 34.6 % of 87,970.8 um2, 225.94 x 395.28 um
     - 11,305 s, 19.3 GB peak
     - failed, BC hold of a flop into a bank macro
   * - ``mrs_angle_pass``
     - ``make pnr BLOCK=mrs_angle_pass PNR_CORES=1 PNR_ROUTE_CORES=2``
     - full, commit 11ad1ed, 6 % core use, pins two tracks apart
     - 2,447, none
     - 3,078, none unrouted
     - 0
     - +905.1, +35.5
     - +1,441.0, +23.6
     - 292.0 um2, 7.7 % of 3,793.0 um2, 63.68 um square
     - 1,609 s
     - passed
   * - ``mrs_angle_pass``, first attempt
     - the same
     - full, commit 503f6d1, 25 % core use, pins one track apart
     - 2,432, none
     - 3,068, none unrouted
     - 2
     - +990.9, +36.1
     - +1,443.2, +26.2
     - 286.6 um2, 31.7 % of 904.7 um2, 32.22 um square
     - 2,053 s
     - failed, two M5 spacing violations beside the clock pin
   * - ``mrs_angle_records``
     - ``make pnr BLOCK=mrs_angle_records PNR_CORES=1 PNR_ROUTE_CORES=2``
     - full, commit 503f6d1
     - 2,956, none
     - 3,748, none unrouted
     - 0
     - +1,138.7, +35.6
     - +1,335.5, +26.0
     - 334.9 um2, 30.1 % of the core, 35.52 um square
     - 1,377 s
     - passed
   * - ``mrs_ingest_input``
     - ``make pnr BLOCK=mrs_ingest_input PNR_CORES=1 PNR_ROUTE_CORES=2``
     - 4 lanes, commit 11ad1ed
     - 730, none
     - 854, none unrouted
     - 0
     - +1,555.2, +23.4
     - +1,786.0, +19.0
     - 100.9 um2, 31.7 % of 318.5 um2, 19.95 um square
     - 467 s
     - passed
   * - ``mrs_ingest_events``
     - ``make pnr BLOCK=mrs_ingest_events PNR_CORES=1 PNR_ROUTE_CORES=2``
     - full, commit 11ad1ed
     - 682, none
     - 723, none unrouted
     - 0
     - +1,481.1, +32.5
     - +1,491.4, +26.0
     - 70.8 um2, 24.9 % of 283.8 um2, 19.01 um square
     - 474 s
     - passed

Earlier runs
~~~~~~~~~~~~

The runs below use the stock OpenROAD flow on ASAP7 at 400 MHz, and each is
judged by the report step of ``make pnr`` (design chapter, section Layout). WC
and BC slacks are read with routed parasitics, and the setup slack after
global routing is the flow's own WC figure. The sequencer and the host port
took the RTL of commit f48223c. The butterfly's stages before detailed
routing come from a run of commit f36a24b, whose butterfly RTL is the same,
and its second attempt ran CTS and global routing again.

.. list-table::
   :header-rows: 1

   * - Module
     - Make target
     - Size
     - Cells, macros
     - Routed nets
     - DRC violations
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - WC setup after global routing (ps)
     - Cell and macro area, core use, die
     - Wall time
     - Verdict
   * - ``mrs_sequencer``
     - ``make pnr BLOCK=mrs_sequencer PNR_CORES=4``
     - full, RTL of commit f48223c
     - 24,118, none
     - 25,093, none unrouted
     - 0
     - +698.2, +4.3
     - +1,122.3, +8.0
     - +639.7
     - 3,487.5 um2, 27.7 % of 12,579.4 um2, 114.29 x 114.29 um
     - 7,689 s, 4,933 s of it in detailed routing
     - passed
   * - ``mrs_fft_bf``, first attempt
     - ``make pnr BLOCK=mrs_fft_bf``, detailed routing resumed at 4 threads
     - entry butterfly of the 4,096-point pipeline with its 2,048-sample RAM
       delay line
     - 5,392, 20
     - 5,985, none unrouted
     - 0
     - +1,205.9, +45.4
     - +1,621.9, -1.6
     - not recorded
     - 700.6 and 7,022.4 um2, 25.4 % of 30,460 um2, 176.72 um square
     - 4,993 s of detailed routing, earlier stages from the run of commit
       f36a24b
     - failed, BC hold
   * - ``mrs_fft_bf``, second attempt
     - ``make pnr BLOCK=mrs_fft_bf`` with hold repaired to 20 ps, CTS and
       global routing again, detailed routing at 6 threads
     - the same
     - 5,543, 20
     - 6,136, none unrouted
     - 0
     - +1,226.7, +43.1
     - +1,645.6, +16.4
     - not recorded
     - 712.5 and 7,022.4 um2, 25.4 % of 30,460 um2, 176.72 um square
     - 133 s of CTS and global routing and 1,288 s of detailed routing, earlier
       stages from the run of commit f36a24b
     - passed
   * - ``mrs_fft_cmul``
     - ``make pnr BLOCK=mrs_fft_cmul PNR_CORES=2``
     - entry multiplier of the 4,096-point pipeline with its twiddle ROM, full
     - 22,343, none
     - 22,386, none unrouted
     - 0
     - +663.3, +40.3
     - +1,325.7, +28.8
     - +687.3
     - 2,585.8 um2, 24.7 % of 10,488.0 um2, 104.54 x 104.54 um
     - 7,074 s
     - passed
   * - ``mrs_host``
     - ``make pnr BLOCK=mrs_host``, 3 threads up to global routing, detailed
       routing at 5
     - full, RTL of commit f48223c
     - 34,147 and 28 after synthesis
     - stopped for memory at 15.2 GB, first detailed-routing pass 30 % done
       with 1,704 violations
     - not reached
     - not reached
     - not reached
     - +420.8
     - not reached
     - 5,818 s from synthesis to the end of global routing, 7 minutes of it
       stalled for memory, then 18 minutes of detailed routing
     - not routed
   * - ``mrs_reorder``
     - ``make pnr BLOCK=mrs_reorder PNR_CORES=2``, first attempt
     - full
     - 23,065, 16 after synthesis
     - stopped for memory at 9.7 GB, first detailed-routing pass 10 % done with
       0 violations
     - not reached
     - not reached
     - not reached
     - +1,066.2
     - not reached
     - 979 s to the end of CTS, then global routing and 22 minutes of detailed
       routing
     - not routed
   * - ``mrs_reorder``
     - detailed routing of the first attempt run again from its global route at
       2 threads
     - full
     - the same
     - stopped for memory at 13.3 GB, first pass 50 % done with 1,363
       violations
     - not reached
     - not reached
     - not reached
     - +1,066.2
     - not reached
     - 35 minutes of detailed routing
     - not routed
   * - ``mrs_peak``
     - ``make pnr BLOCK=mrs_peak PNR_CORES=2``
     - full
     - 11,852, 80 after synthesis
     - stopped for memory at 7.3 GB in the first detailed-routing pass
     - not reached
     - not reached
     - not reached
     - +299.3
     - not reached
     - 1,064 s to the end of CTS, then global routing and 9 minutes of detailed
       routing
     - not routed
   * - ``mrs_cube_writer``
     - ``make pnr BLOCK=mrs_cube_writer PNR_CORES=4``
     - one packer entry
     - 39,210, 1 after synthesis
     - stopped for memory at 12.6 GB, first detailed-routing pass 30 % done
       with 1,640 violations
     - not reached
     - not reached
     - not reached
     - +770.4
     - not reached
     - 2,885 s, 14 minutes of it in detailed routing
     - not routed
   * - ``mrs_ingest_front``
     - ``make pnr BLOCK=mrs_ingest_front PNR_CORES=1``, first attempt
     - 4 lanes
     - 1,795 after synthesis
     - stopped with 2 violations (M5 spacing between the clock net and two data
       pins on the die edge), unchanged through 11 repair iterations
     - not reached
     - not reached
     - not reached
     - +532.3
     - not reached
     - 24 minutes of detailed routing
     - failed, DRC
   * - ``mrs_ingest_front``
     - ``make pnr BLOCK=mrs_ingest_front PNR_CORES=1``, second attempt, 8 %
       core use and pins two tracks apart
     - 4 lanes
     - 2,329, none
     - 2,477, none unrouted
     - 0
     - +480.5, +30.0
     - +1,051.6, +29.7
     - +424.3
     - 285.5 um2, 9.3 % of 3,075.6 um2, 57.61 x 57.61 um
     - 1,464 s
     - passed
   * - ``mrs_ingest_blank``
     - ``make pnr BLOCK=mrs_ingest_blank PNR_CORES=1``
     - 4 lanes
     - 5,253, none
     - 5,410, none unrouted
     - 0
     - +1,262.6, +33.4
     - +1,625.6, +22.6
     - +1,226.8
     - 714.0 um2, 26.2 % of 2,729.5 um2, 54.46 x 54.46 um
     - 2,702 s
     - passed
   * - ``mrs_ingest_buffer``
     - ``make pnr BLOCK=mrs_ingest_buffer PNR_CORES=1``
     - full (no size parameter)
     - not recorded
     - stopped for memory at 9.3 GB in the first repair iteration of detailed
       routing, 30 % done with 840 violations
     - not reached
     - not reached
     - not reached
     - +954.4
     - not reached
     - not recorded
     - not routed
   * - ``mrs_ingest_lanes``
     - ``make pnr BLOCK=mrs_ingest_lanes PNR_CORES=4``
     - 4 lanes
     - 19,717, none
     - 19,967, none unrouted
     - 0
     - +664.2, +44.7
     - +1,390.8, +30.6
     - +637.4
     - 2,523.0 um2, 25.5 % of 9,883.1 um2, 101.55 x 101.55 um
     - 1,977 s
     - passed
   * - ``mrs_ingest_read``
     - ``make pnr BLOCK=mrs_ingest_read PNR_CORES=1``
     - full (no size parameter)
     - 3,938, none
     - 4,009, none unrouted
     - 0
     - +1,081.2, +30.6
     - +1,449.4, +23.8
     - +1,051.9
     - 560.3 um2, 26.2 % of 2,141.6 um2, 48.43 x 48.43 um
     - 2,044 s
     - passed
   * - ``mrs_ingest_jobs``
     - ``make pnr BLOCK=mrs_ingest_jobs PNR_CORES=1``
     - full (no size parameter)
     - 3,088, 16
     - 3,526, none unrouted
     - 0
     - +1,412.4, +49.8
     - +1,702.5, +17.2
     - +1,341.9
     - 375.7 um2 and 5,617.9 um2, 25.3 % of 23,710.1 um2, 156.12 x 156.12 um
     - 4,323 s
     - passed
   * - ``mrs_angle_intake``
     - ``make pnr BLOCK=mrs_angle_intake PNR_CORES=4``
     - full (no size parameter)
     - 25,145, 1
     - 25,221, none unrouted
     - 0
     - +445.5, +20.9
     - +1,271.5, +1.1
     - +390.3
     - 3,178.7 um2 and 351.1 um2, 25.0 % of 14,132.7 um2, 120.99 x 120.99 um
     - 2,962 s
     - passed
   * - ``mrs_angle_issue``
     - ``make pnr BLOCK=mrs_angle_issue PNR_CORES=4``
     - full (no size parameter)
     - 19,373, 24
     - 21,002, none unrouted
     - 0
     - +452.1, +71.2
     - +992.4, +20.9
     - +376.7
     - 2,463.3 um2 and 8,426.9 um2, 25.6 % of 42,596.0 um2, 208.54 x 208.54 um
     - 3,857 s
     - passed
   * - ``mrs_angle_request``
     - ``make pnr BLOCK=mrs_angle_request PNR_CORES=1``
     - full (no size parameter)
     - 2,867, none
     - 2,990, none unrouted
     - 0
     - +955.8, +25.6
     - +1,342.8, +19.9
     - +901.4
     - 373.9 um2, 26.1 % of 1,435.0 um2, 40.03 x 40.03 um
     - 1,559 s
     - passed
   * - ``mrs_angle_pick``
     - ``make pnr BLOCK=mrs_angle_pick PNR_CORES=1``
     - full (no size parameter)
     - 3,245, none
     - 3,276, none unrouted
     - 0
     - +995.9, +21.3
     - +1,527.9, +16.6
     - +934.9
     - 442.9 um2, 25.3 % of 1,753.7 um2, 43.97 x 43.97 um
     - 2,106 s
     - passed
   * - ``mrs_angle_spectra``
     - ``make pnr BLOCK=mrs_angle_spectra PNR_CORES=2``
     - 16-point azimuth
     - 13,551, none
     - 14,130, none unrouted
     - 0
     - +937.1, +35.6
     - +1,542.8, +25.7
     - +888.5
     - 1,804.3 um2, 25.9 % of 6,978.6 um2, 85.68 x 85.68 um
     - 3,298 s
     - passed
   * - ``mrs_angle_tables``
     - ``make pnr BLOCK=mrs_angle_tables PNR_CORES=1``, detailed routing run
       again from its global route at 3 threads
     - full (no size parameter)
     - 14,186, none
     - 14,108, none unrouted
     - 0
     - +1,149.3, +32.5
     - +1,439.9, +20.2
     - +1,119.7
     - 2,273.7 um2, 25.6 % of 8,889.5 um2, 96.40 x 96.40 um
     - 5,669 s, including a first detailed routing at one thread stopped for
       memory at 50 % of its first pass
     - passed
   * - ``mrs_peak``, first attempt with the core from its macro rows
     - ``make pnr BLOCK=mrs_peak PNR_CORES=6``
     - full, commit 3e14130
     - 11,852, 80 after synthesis
     - stopped by the kernel for memory at 18.1 GB at 10 % of the second
       detailed-routing pass, while the 16-point FFT was routed beside it.
       The first pass ended with 2,926 violations at a peak of 17.6 GB
     - not reached
     - not reached
     - not reached
     - +362.1
     - 381.0 x 222.5 um die
     - 30.6 minutes of the first detailed-routing pass
     - not routed
   * - ``mrs_peak``, second attempt
     - ``make pnr BLOCK=mrs_peak``, detailed routing run again alone at 8
       threads from the global route of the first attempt
     - full, RTL of commit 3e14130 (unchanged up to commit 0400ff9)
     - 14,528, 80
     - 16,768, none unrouted
     - 0
     - +399.0, +66.2
     - +1,225.3, +31.0
     - +362.1
     - 1,695.6 and 28,472.6 um2, 36.1 % of 83,471.3 um2, 381.02 x 222.48 um
     - 2,481 s of detailed routing and fill at a peak of 18.7 GB, six
       passes (2,926, 277, 100, 18, 18 and 0 violations)
     - passed
   * - ``mrs_fft``, 16 points
     - ``make pnr BLOCK=mrs_fft PNR_CORES=2``
     - 16 points, commit 3e14130
     - 31,424 after synthesis, none
     - stopped to free the machine for CI at 60 % of the second
       detailed-routing pass, 2,344 violations. The first pass ended with
       4,823 violations at a peak of 10.0 GB
     - not reached
     - not reached
     - not reached
     - +563.9
     - 116.6 x 175.0 um die
     - 21.0 minutes of the first detailed-routing pass
     - not routed
   * - ``mrs_reorder``
     - ``make pnr BLOCK=mrs_reorder``, stages to global routing at one
       thread, detailed routing alone at 8 threads
     - reduced size of ``syn/config.mk``, commit 0400ff9
     - 23,847, 16
     - 24,209, none unrouted
     - 0
     - +1,017.4, +38.3
     - +1,654.6, +7.7
     - +963.3
     - 3,495.6 and 17,761.4 um2, 41.1 % of the core, 181.01 x 291.60 um
     - 5,210 s, 1,238 s of it in detailed routing and fill at a peak of 16.1
       GB, six passes (4,274, 200, 83, 1, 1 and 0 violations)
     - passed
   * - ``mrs_ingest_buffer``
     - ``make pnr BLOCK=mrs_ingest_buffer``, stages to global routing at one
       thread, detailed routing alone at 8 threads
     - reduced size of ``syn/config.mk``, commit 0400ff9 with the core sizing
       of commit 97c9b6a
     - 10,267, 16
     - 10,984, none unrouted
     - 0
     - +1,060.8, +60.3
     - +1,315.9, +31.3
     - +967.9
     - 1,224.4 and 54,191.6 um2, 61.8 % of the core, 247.97 x 367.20 um
     - 6,393 s, 1,511 s of it in detailed routing and fill at a peak of 13.5
       GB, five passes (3,142, 480, 370, 11 and 0 violations)
     - passed
   * - ``mrs_cube_writer``, second attempt
     - ``make pnr BLOCK=mrs_cube_writer``, detailed routing alone at 8
       threads from the global route of the first attempt
     - one packer entry, RTL of commit 3e14130 (unchanged up to commit
       0400ff9)
     - 40,232, 1
     - 41,612, none unrouted
     - 0
     - +878.8, +2.2
     - +1,373.0, -15.5
     - +829.2
     - 5,994.9 and 361.2 um2, 28.4 % of the core, 108.00 x 213.84 um
     - 1,438 s of detailed routing and fill at a peak of 15.6 GB, five
       passes (9,144, 989, 527, 27 and 0 violations)
     - failed, BC hold
   * - ``mrs_doppler_reader``, second attempt
     - ``make pnr BLOCK=mrs_doppler_reader``, global routing of the first
       attempt's CTS result at one thread, detailed routing alone at 8
       threads
     - one read burst, RTL of commit 3e14130 (unchanged up to commit 0400ff9)
     - 39,855 after synthesis, 69
     - stopped to free the machine for CI at 10 % of the second
       detailed-routing pass. The first pass ended with 8,952 violations at
       a peak of 21.8 GB
     - not reached
     - not reached
     - not reached
     - +406.5, after a hold repair of 2 hours 12 minutes at one thread
     - 225.1 x 395.3 um die
     - 16 minutes of detailed routing
     - not routed
   * - ``mrs_fft``, 16 points, second attempt
     - ``make pnr BLOCK=mrs_fft``, detailed routing run again at 4 threads
       from the global route of the first attempt, beside the sequencer's
     - 16 points, RTL of commit 3e14130 (unchanged up to commit 0400ff9)
     - 31,424 after synthesis, none
     - stopped by the kernel for memory at 20 % of the second
       detailed-routing pass at 11.1 GB, with the sequencer's router and
       the simulations beside it. The first pass ended with 4,823
       violations
     - not reached
     - not reached
     - not reached
     - +563.9
     - 116.6 x 175.0 um die
     - 16.5 minutes of detailed routing
     - not routed
   * - ``mrs_sequencer``
     - ``make pnr BLOCK=mrs_sequencer PNR_CORES=2``
     - full, commit 3e14130
     - 20,794 after synthesis, none
     - stopped to free the machine for CI at 30 % of the second
       detailed-routing pass, 3,430 violations. The first pass ended with
       4,712 violations at a peak of 9.0 GB
     - not reached
     - not reached
     - not reached
     - +768.5
     - 114.3 um square die
     - 13.3 minutes of the first detailed-routing pass
     - not routed
   * - ``mrs_sequencer``, second attempt
     - ``make pnr BLOCK=mrs_sequencer``, detailed routing run again at 4
       threads from the global route of the first attempt
     - full, RTL of commit 3e14130 (unchanged up to commit 0400ff9)
     - 24,165, none
     - 25,139, none unrouted
     - 0
     - +811.9, +33.8
     - +1,170.3, +22.7
     - +768.5
     - 3,493.7 um2, 27.8 % of the core, 114.25 um square die
     - 1,682 s of detailed routing and fill at a peak of 10.0 GB, five
       passes (4,712, 296, 143, 1 and 0 violations)
     - passed
   * - ``mrs_cube_writer``
     - ``make pnr BLOCK=mrs_cube_writer PNR_CORES=2``
     - one packer entry, commit 3e14130
     - 38,934 after synthesis, 1
     - detailed routing held at its start for lack of memory and stopped
       for CI
     - not reached
     - not reached
     - not reached
     - +829.2
     - 108.0 x 213.8 um die
     - not recorded
     - not routed
   * - ``mrs_doppler_reader``
     - ``make pnr BLOCK=mrs_doppler_reader PNR_CORES=2``
     - one read burst, commit 3e14130
     - 39,855 after synthesis, 69
     - stopped in global routing to free memory for the peak grouping and
       the FFT
     - not reached
     - not reached
     - not reached
     - not reached, +452.2 after CTS
     - 225.1 x 395.3 um die
     - not recorded
     - not routed
   * - ``mrs_angle_tables``
     - ``make pnr BLOCK=mrs_angle_tables``, stages to global routing at 2
       threads, detailed routing at 6 beside other runs
     - full (no size parameter), commit efe64bb
     - 14,454, none
     - 14,370, none unrouted
     - 0
     - +1,188.3, +32.5
     - +1,439.5, +26.0
     - +1,135.4
     - 2,299.5 um2, 25.7 % of 8,955.8 um2, 96.84 um square
     - 2,324 s, 1,863 s of it in detailed routing and fill at a peak of 7.4
       GB, four passes (3,272, 296, 197 and 0 violations)
     - passed
   * - ``mrs_cfar``, first attempt
     - ``make pnr BLOCK=mrs_cfar``, stages to global routing at 2 threads,
       detailed routing at 8 beside other runs
     - MaxTrain 16, commit efe64bb
     - 31,042, 8
     - 31,404, none unrouted
     - 2, M5 metal spacing between ``clk`` and the data pins
       ``seq_frames[1240]`` and ``[1241]`` beside the clock pin on the die
       edge, unchanged through the stubborn-tile iterations
     - +469.7, +40.9
     - +1,360.7, +18.4
     - +449.1
     - 4,202.8 and 2,809.0 um2, 32.3 % of 21,694.1 um2, 152.06 x 146.88 um
     - 3,370 s, 2,166 s of it in detailed routing and fill at a peak of
       14.5 GB
     - failed, DRC
   * - ``mrs_host``
     - ``make pnr BLOCK=mrs_host``, stages to global routing at 2 threads,
       detailed routing alone at 8
     - full (no size parameter), commit efe64bb
     - 38,713, 28
     - 40,314, none unrouted
     - 0
     - +502.0, +32.4
     - +1,212.1, +11.7
     - +447.0
     - 4,963.3 and 9,951.7 um2, 35.7 % of 41,766.5 um2, 163.30 x 261.36 um
     - 4,731 s, of it 25 minutes waiting for memory and 1,306 s in detailed
       routing and fill at a peak of 20.2 GB, five passes (8,192, 721, 385,
       2 and 0 violations)
     - passed
   * - ``mrs_sequencer``
     - ``make pnr BLOCK=mrs_sequencer``, stages to global routing at 2
       threads, detailed routing alone at 8 after a first detailed routing
       beside two other runs was stopped by the kernel for memory at 9.2 GB
     - full, commit efe64bb
     - 25,522, none
     - 26,543, none unrouted
     - 0
     - +815.6, +44.4
     - +1,183.3, +29.1
     - +772.0
     - 3,687.7 um2, 27.9 % of 13,198.5 um2, 117.08 um square
     - 5,307 s with the stopped attempt, 556 s of it in the second detailed
       routing and fill at a peak of 11.9 GB, five passes (4,829, 367, 133,
       3 and 0 violations)
     - passed
   * - ``mrs_cfar``, second attempt
     - ``make pnr BLOCK=mrs_cfar`` with the pins two tracks apart
       (``syn/config.mk``), stages to global routing at 2 threads, detailed
       routing alone at 8
     - MaxTrain 16, RTL of commit efe64bb
     - 31,030, 8
     - 31,394, none unrouted
     - 0
     - +399.3, +14.3
     - +1,369.4, +15.0
     - +378.8
     - 4,205.3 and 2,809.0 um2, 32.3 % of 21,694.1 um2, 152.06 x 146.88 um
     - 2,649 s, of it 14 minutes waiting for memory and 860 s in detailed
       routing and fill at a peak of 14.8 GB, five passes (8,151, 827, 502,
       10 and 0 violations)
     - passed
   * - ``mrs_reset_sync``
     - ``make pnr BLOCK=mrs_reset_sync PNR_CORES=1 PNR_ROUTE_CORES=1``
     - full (no size parameter), commit c68a5ba
     - 13, none (5 after synthesis)
     - 15, none unrouted
     - 0
     - +1,853.9, +34.7
     - +1,933.6, +24.4
     - +1,851.3
     - 1.5 um2, 48.1 % of 3.1 um2, 3.95 x 3.95 um
     - 327 s
     - passed
   * - ``mrs_sink_route``
     - ``make pnr BLOCK=mrs_sink_route PNR_CORES=1 PNR_ROUTE_CORES=1``
     - full (no size parameter), commit c68a5ba, virtual clock
     - 40, none (337 after synthesis)
     - 133, none unrouted
     - 0
     - +1,290.7, +53.0
     - +1,404.0, +35.8
     - +1,284.0
     - 3.2 um2, 3.3 % of 96.6 um2, 11.99 x 11.99 um
     - 280 s
     - passed

Laid out and passing on the RTL of commit efe64bb, which the later commits
leave unchanged, are the host port, the sequencer, the CFAR at MaxTrain 16 and
``mrs_angle_tables``. Laid out and passing on earlier RTL are the reorder, the
chirp buffer ``mrs_ingest_buffer``, the FFT's entry butterfly with its RAM
delay line and entry multiplier with its 4,096-point twiddle ROM, the ingest
submodules ``mrs_ingest_front``, ``mrs_ingest_blank``, ``mrs_ingest_lanes``,
``mrs_ingest_read`` and ``mrs_ingest_jobs``, the angle submodules
``mrs_angle_intake``, ``mrs_angle_issue``, ``mrs_angle_request``,
``mrs_angle_pick`` and ``mrs_angle_spectra``, and the peak grouping on the RTL
just before Doppler-division MIMO. The FFT at 16 points, the cube writer and
the Doppler reader missed after two attempts each, and the NCI has no layout.
The glue logic of ``mrs_ingest``, ``mrs_angle`` and ``mrs_angle_lane``
outside the laid-out submodules has no layout target of its own.

The reset synchronizer and the sink router passed on the RTL of commit
c68a5ba. The synchronizer's worst hold slack at both corners is the removal
check of its flops from ``rst_n_in``, for which the flow placed one hold
buffer, and its recovery slack is +1,966.2 ps at WC and +1,983.5 ps at BC
(``make pnr BLOCK=mrs_reset_sync``). The sink router has no flop and is
timed against the virtual clock (design chapter, section Timing
constraints). CTS found no clock net in it and went on. The flow's buffer
removal before placement took out the 325 buffers that synthesis put on its
ports, so its 308 feedthrough bits are wires from the input pins to the
output pins, and 40 cells remain.

The constraints of a block with flops are the same as before the virtual
clock was added. The 16-point ``mrs_fft`` was synthesized with
``make -C syn synth-only BLOCK=mrs_fft SIZE=reduced`` once with the
constraint file of commit 503f6d1 and once with that of commit c68a5ba,
which gave the same netlist of 31,424 cells. Read into OpenSTA on that
netlist and written back with ``write_sdc``, both files give the same 829
lines, 544 of them port delays from the clock pin of
``desc_in[0]$_DFFE_PP_``, and the flow's own ``1_synth.sdc`` is the same in
both runs. On the netlist of ``mrs_reset_sync`` the two files also give the
same constraints. No make target runs this comparison.

The ingest front end failed its first attempt on two M5 spacing violations
where the clock net met data pins on the die edge. Its 2,009 pins filled
three quarters of the 2,668 pin slots of a 33.5 um die. ``syn/config.mk``
gives it 8 % core use and pins two tracks apart, and with them its second
attempt passed. The butterfly failed its first attempt on BC hold (-1.6 ps,
a flop to a fakeram write-data pin), and its second, with hold repaired to
20 ps (``HOLD_SLACK_MARGIN``), passed. The CFAR met the ingest front end's
fault on its first attempt, two M5 spacing violations between the clock net
and the data pins beside the clock pin, and passed with its pins two tracks
apart.

Where the figures come from
---------------------------

The synthesis figures come from the ORFS synthesis step with no wire load and
no placement. The fakeram macros have a single typical-corner timing model,
which the layout report uses at both corners. The layout of the sequencer and
the host port was run on the RTL of commit f48223c, and the butterfly's
layout stages before detailed routing on commit f36a24b. Every other figure
was measured on the RTL of Release 1.0.
