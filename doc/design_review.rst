Design review
=============

The plan of record was reviewed before design work, against the
requirements alone. Three reviewers worked concrete cases through the plan
and recomputed its budgets. The first looked for faults in ordinary
operation, the second in limits, errors and mode changes, and the third in
the budgets. Each row is a case that broke the plan, with the fix that the
design carries and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A fixed reorder ping-pong pair holds the pipeline for 4,080 cycles when
       a 4,096-point range transform is followed by two 16-point Doppler
       transforms, breaking the idle and busy targets and capping safe range
       load near 67 % at 4 RX x 4,096.
     - high
     - Each pipeline's two halves form one 8,192-entry ring, allocated per
       transform, written at base plus bit-reversed index and freed as read.
       Two row-interleaved banks keep the write and read streams apart.
     - ``make test``: ``test_back_to_back_mixed`` in ``test_fft_rate``
       (4,096 then three 16-point and 256 then two 8-point transforms, at
       most 8 idle cycles, busy within 5 %) and ``test_range_windows`` in
       ``test_fft_ring`` (windows across the ring halves)
   * - The pipeline held whenever its input had nothing, so the last
       transform of a frame or pass stayed inside and the frame never
       completed.
     - high
     - The pipeline advances with invalid samples between transforms. Only
       the consumer's backpressure holds it, through the reorder's skid
       buffer.
     - ``make test``: ``test_last_chirp_then_silence`` in
       ``test_range_frame_end`` (no input after the last chirp, every tile
       written and FRAME_DONE raised) and ``test_range_windows`` in
       ``test_fft_ring`` (the last transform drains with no further input)
   * - Azimuth transforms issued ahead filled the spectra buffers and the
       reorder while range priority held back the elevation transforms that
       would free them, so the pipeline held for good.
     - high
     - Every on-chip consumer that cannot stall reserves room for a
       transform's whole output before issue. Only the AXI write path holds
       a pipeline.
     - ``make test``: ``test_angle_load`` in ``test_angle_load`` (246
       detections while the next frame runs range at 80 % load, no hold, no
       dropped chirp, records exact). ``make acceptance``:
       ``test_angle_load_long`` (1,257 detections)
   * - The Doppler pass read range tiles still in the write path, and angle
       gathers read range-Doppler cells not yet written.
     - high
     - The sequencer counts each frame's outstanding writes. Doppler waits
       for every range tile's response, angle for every range-Doppler
       response.
     - ``make test``: ``test_frame_exact`` (two frames at up to 1 us read
       latency, the second with long AW and W backpressure at its end)
   * - A stored per-bin channel count in the NCI, left over by an aborted
       pass or random at power-up, corrupted later sums.
     - high
     - Channel 0 writes, later channels add, the last converts, all from the
       tag. Each range bin stays on one pipeline.
     - ``make test``: ``test_abort_mid_doppler`` in ``test_frame_abort``
       (random initial state in every run)
   * - A frame-start between the host's writes of size, loops and bin count
       latched an impossible profile.
     - high
     - Shadow sets take effect only after a commit, and a set that breaks a
       limit is refused with a configuration error.
     - ``make test``: ``test_registers`` in ``test_range_regs`` (committed
       invalid set refused), ``test_shadow_and_commit_rules`` in
       ``test_review_cases`` (a frame after a shadow write that cleared the
       commit keeps the old set), ``test_commit_meets_frame_start`` and
       ``test_shadow_write_meets_frame_start`` in ``test_review_cases``
       (commit and shadow writes meeting a frame-start)
   * - With post-processing a frame behind, both banks of a table were named
       by live descriptors, so every host write failed for a frame.
     - high
     - Two range window banks and four of every other table. A bank is busy
       only while a frame that still uses that table names it.
     - ``make test``: ``test_mode_change`` alternates range-window banks
       under traffic, ``test_frame_modes`` rewrites the range and Doppler
       window tables during every frame, and ``test_angle_tables_rewritten``
       in ``test_angle_traffic`` loads and commits the calibration and
       array-map banks of the next frame during each of four frames
   * - Both pipelines writing the last channel of a block in lockstep hit one
       map bank in the same cycle.
     - medium
     - Map in 8 banks by (k mod 2, d mod 4).
     - ``make test``: ``test_doppler_lockstep`` in ``test_frame_abort``
   * - About 520 eight-point transforms are in flight with equal latency for
       every size, so a small descriptor FIFO cut 16-point throughput to 6 %.
     - medium
     - Descriptor FIFO of 576 entries per pipeline, in RAM.
     - ``make test``: ``test_eight_point_stream`` in ``test_fft_rate``
       (1,500 8-point transforms at full rate, no hold)
   * - Chirp groups with an odd transform count missed their half deadline
       below 85 % load when valids could come every cycle.
     - high
     - Valids at least 8 cycles apart, so every profile at or below 85 % load
       has positive slack. The ingest serves two lanes per cycle.
     - ``make test``: ``test_range_load_r16_85`` (R = 16, 84.7 to 85.0 %
       load, one loaded frame), ``test_range_load_r16_84`` (R = 16, valids 9 and 10
       cycles apart), ``test_range_load_r15_83`` (R = 15, 9 cycles) and
       ``test_range_load_r13_81`` (R = 13, 8 cycles), at 1,024 points with
       the previous frame's Doppler and angle passes queued, no chirp
       missed. ``make acceptance``: ``test_range_load_long_r16_85``,
       ``test_range_load_long_r16_84``, ``test_range_load_long_r15_83`` and
       ``test_range_load_long_r13_81``
   * - CFAR in both directions at one cell per cycle cannot run in one pass,
       and the first pass's result had no storage.
     - medium
     - Two passes of one engine, Doppler then range, with a flag memory.
     - ``make test``: ``test_frame_edges`` (targets on every cube edge in
       both modes) and ``test_windows_wider_than_cube`` in the detection
       chain unit testbench (windows wider than the map in both modes)
   * - Shifts in S0 or S1 raised the mean rounding error to about 0.07 LSB.
     - medium
     - The default schedule shifts nowhere, and any shifts go late.
     - ``make test``: ``test_sqnr_default_schedule`` in
       ``test_fft_numeric`` (SQNR and mean error at 512 and 4,096 points) and
       ``test_mean_error_late_shift`` (one shift in each of S5 and S6)

Findings after the plan review
------------------------------

The rows below were found after the plan review, by the top-level tests and
by reading the design against its rules, as the range path, the angle pass,
blanking and the host port were built. They were not part of a separate
review. The first of them changed a rule of the interface.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - R = 12, N = 256, T = 3, L = 32 at 60 % load leaves a last group of one
       chirp. Its half and the group before it are both busy when the next
       frame's first chirps arrive, so they are dropped.
     - high
     - The host writes a group size that divides T x L, checked at commit.
       Dropped chirps count as positions, so no group is short.
     - ``make test``: ``test_short_last_group_60_percent`` in
       ``test_review_cases`` (this case at L = 16). ``make acceptance``:
       ``test_short_last_group_60_percent_long`` in
       ``test_review_cases_long`` (this case at L = 32)
   * - Alternating 4,096-point and 128-point frames with two range cubes
       aborted every long frame although the pair uses 64 % of capacity.
     - high
     - Three range cube bases. A frame is aborted only when a new frame needs
       its cube or its descriptor.
     - ``make test``: ``test_long_then_short`` in ``test_frame_sequence``
       (512-point frame then short frames, none aborted) and
       ``test_frame_modes``. ``make acceptance``: ``test_long_then_short_4k``
       in ``test_frame_sequence_long`` and ``test_frame_modes_long``
       (4,096-point and 128-point frames alternating)
   * - A dropped chirp left an older frame's tile in the cube, and the
       Doppler pass spread it into false detections, with no mark on the
       frame.
     - high
     - A chirp map per frame. The Doppler reader uses zero for a missing
       chirp, and the header marks the frame.
     - ``make test``: ``test_frame_drops``
   * - The end of a chirp or frame was undefined for extra or missing valids.
       At G = 1 a chirp's transforms had started before its extra valid came,
       and a short last chirp left its half open for good.
     - high
     - A chirp ends at its Nth valid and extra valids are counted.
       Frame-start or ``END_FRAME`` ends a frame, closes its half and counts
       missing chirps.
     - ``make test``: ``test_chirp_and_frame_ends`` in
       ``test_review_cases`` and ``test_directed_drops`` in
       ``test_range_drops``
   * - A frame-start could take a half-rewritten shadow set or a table bank
       that the host was reloading for the kept profile.
     - high
     - Any shadow write clears the commit. Banks of the kept profile and of a
       pending commit are busy.
     - ``make test``: ``test_shadow_and_commit_rules``,
       ``test_commit_meets_frame_start`` and
       ``test_shadow_write_meets_frame_start`` in ``test_review_cases``
   * - Reserving reorder ring space at issue covered the FFT latency too, so
       4,096-point range transforms idled the pipeline for about 4,100 cycles
       each while Doppler jobs waited.
     - high
     - Ring entries are taken at the FFT output and freed as they are read.
       A full ring holds the pipeline, which only the consumer's
       backpressure can cause.
     - ``make test``: ``test_range_with_queued_doppler`` in
       ``test_fft_rate`` (4,096-point range transforms with 256-point
       Doppler transforms queued, no idle input cycle)
   * - An APB write to a shadow register or COMMIT up to two cycles after the
       frame-start pin reached the frame that had already started, because the
       sequencer takes the set two cycles after the pin.
     - medium
     - Profile writes wait with PREADY low for five cycles from a frame-start,
       until the frame has taken its set and answered.
     - ``make test``: ``test_commit_meets_frame_start`` and
       ``test_shadow_write_meets_frame_start`` in ``test_review_cases``
       (a write in the frame-start cycle), and ``test_profile_write_wait``
       in the host port unit testbench (frame-starts from 6 cycles before
       to 7 cycles after a write's first access cycle)
   * - An empty detection list ended the peak grouping's pass before the
       angle pass had started, so the angle unit waited for an end of list
       that had already gone by.
     - high
     - The angle pass starts together with the CFAR and peak pass, so the
       end of the list always comes after it.
     - ``make test``: ``test_angle_empty_list`` in ``test_angle_exact``
   * - A frame-start that found no free descriptor slot left the ingest
       counting the new frame's chirps against the profile of the held
       frame in slot 0, so only part of them were dropped and the rest were
       counted as extra chirps or cut short.
     - high
     - A frame that is not taken has no chirp positions. Every chirp-start
       up to the next frame-start is one NO_BUFFER drop, and the ingest
       keeps the profile of the last frame taken.
     - ``make test``: ``test_refused_whole_frame`` and
       ``test_untaken_frame_positions`` in ``test_frame_abort``
   * - An APB read of a table bank waited without limit while a unit read
       the same bank in every cycle.
     - medium
     - Two entries per table word, and a unit's read of the second entry of
       a pair is served from the word it has just read, so a unit uses the
       memory at most every other cycle and an APB read waits at most one
       cycle.
     - ``make test``: ``test_table_read_bound`` in the host port unit
       testbench, and ``test_table_read_wait`` and
       ``test_table_read_wait_angle`` in ``test_table_read_wait``
   * - The hold of profile writes after a frame-start was a combinational
       path from ``fe_frame_start`` to ``apb_pready``.
     - medium
     - Every profile write takes one wait state, so the hold comes from a
       flop.
     - ``make test``: ``test_commit_meets_frame_start`` and
       ``test_shadow_write_meets_frame_start`` in ``test_review_cases``, and
       ``test_profile_write_wait`` in the host port unit testbench
   * - After a frame was aborted in its Doppler pass, the Doppler reader kept
       reading the rest of its range cube and took read bandwidth from the
       next frame.
     - medium
     - The reader issues no burst of an aborted pass and drains only the
       bursts in flight.
     - ``make test``: ``test_abort_mid_doppler`` in ``test_frame_abort``, and
       ``test_abort`` in the Doppler reader unit testbench
   * - The input engine left one idle cycle after every Doppler transform,
       6.25 % of a pipeline at L = 16.
     - medium
     - The next post-processing transform enters in the cycle after the last
       sample of the previous one.
     - ``make test``: ``test_doppler_rate`` in ``test_frame_abort`` (the
       Doppler pass of ``test_doppler_lockstep`` within 5 % of the ideal),
       and ``test_back_to_back`` in the sequencer input testbench (no idle
       cycle between post-processing transforms)
   * - Range transforms that became ready as a pipeline finished an angle
       transform waited 10 idle cycles at 81 % load: the sequencer took a job
       a cycle after it was offered, the second engine a cycle later, and the
       two read ports then lost a cycle each to a chirp-buffer bank conflict.
     - medium
     - A range job goes to an engine in the cycle it is offered, with its
       descriptor one cycle later. A read port starts a slot on its first
       pair, and that pair wins a bank conflict.
     - ``make test``: ``test_range_start_gap``, and
       ``test_two_ports_small_slots`` in the ingest unit testbench. ``make
       formal``: ``ingest_half_reads`` (no read port refused two cycles in a
       row) and ``sequencer_range_wait``. ``make acceptance``:
       ``test_range_load_long_r13_81_idle_gaps``
   * - After a frame that found no descriptor slot, the next frame took a
       free slot and the range cube of a live frame, and overwrote that cube
       during the live frame's Doppler pass without aborting it.
     - high
     - Each descriptor slot owns one range cube, so a taken frame never
       shares a cube with a live frame.
     - ``make test``: ``test_period_below`` in ``test_frame_period`` and
       ``test_overload_below`` in ``test_overload`` check every frame's range
       cube at its slot's base
   * - The specification gave no shortest frame period, and frames of a few
       thousand cycles queued behind post-processing until frames were
       aborted.
     - medium
     - The design chapter gives the shortest period as a formula whose
       terms follow the design step by step, and what the abort rule does
       below it.
     - ``make test``: ``test_period_keeps_up``, ``test_period_queues``,
       ``test_period_keeps_up_larger``, ``test_period_slow_memory``,
       ``test_period_angle`` (frames at P\ :sub:`min` of four profiles, none
       aborted, all exact, each post-processing time against the formula,
       frames one cycle faster queueing) and ``test_period_below`` in
       ``test_frame_period``. ``make acceptance``: ``test_period_keeps_up_4096``
       and ``test_period_queues_4096`` in ``test_frame_period_long``
   * - A chirp that found no free half and was also short or had a TX slot
       of T or above recorded only NO_BUFFER, so a front-end or TX-slot fault
       stayed hidden while the buffer was overloaded. The other causes also
       hid each other.
     - medium
     - Every cause that applies to a dropped chirp is recorded in
       ``DROP_CAUSE``, and the chirp counts once.
     - ``make test``: ``test_causes_in_taken_frame`` and
       ``test_causes_without_buffer`` in ``test_drop_causes``
   * - Two chirps of one loop with the same TX slot were both stored to the
       same range tiles. At T = 2, L = 16 and one lane, with position 2
       carrying slot 1, the frame counted 32 chirps stored and none dropped,
       set no drop cause or header bit, and the tile of the first chirp was
       overwritten.
     - high
     - A chirp whose TX slot equals that of an earlier chirp of its loop is
       dropped with cause TX_SLOT, and the earlier chirp keeps its tile.
     - ``make test``: ``test_repeated_slot_pair`` and
       ``test_repeated_slot_in_loop`` in ``test_drop_causes``, and
       ``test_repeated_tx_slot`` in the ingest unit testbench
   * - A SHORT or SPACING chirp counted its blanked samples up to the cut,
       although none of its samples reached a range transform.
     - low
     - The ingest holds the count of the chirp being written and adds it
       only when the chirp is stored, in one step.
     - ``make test``: ``test_causes_in_taken_frame`` in
       ``test_drop_causes`` (no blanked sample counted for a dropped chirp),
       ``test_blank_bursts`` (short chirp with a burst before the cut) and
       ``test_blank_header`` (spacing and TX-slot drops with bursts) in
       ``test_blanking``, and ``test_short_chirp_counts`` in the ingest unit
       testbench
   * - ``END_FRAME`` acting in the cycle after a frame-start, or a second
       frame-start one cycle after the first, reached the sequencer in the
       cycle of the slot decision. The decision won, the frame end was lost
       and the slot stayed in range processing until reset. An end that
       acted up to five cycles after the frame-start came before the ingest
       had latched the descriptor, so ``CHIRPS_DROPPED`` counted no MISSING
       chirps while the header reported T x L. Frame-starts up to two cycles
       apart answered one pending commit twice, and a refused set counted
       two configuration errors.
     - high
     - The sequencer holds an end that meets the slot decision for one cycle
       and gives it to the frame just decided. The ingest reads the answer to
       every frame-start three cycles after it, and a frame cut before then
       reports its T x L missing chirps in the next cycle. A commit answered
       in the two cycles before is not offered again.
     - ``make test``: ``test_range_only_sweep`` and ``test_post_sweep`` in
       ``test_end_frame`` (``END_FRAME`` from 2 cycles before to 8 after a
       frame-start), ``test_frame_start_pairs`` in ``test_end_frame``
       (frame-starts 1 to 6 cycles apart with a refused set pending) and
       ``test_end_near_start`` in the sequencer testbench
   * - L = 16 with Doppler GUARD 8 and TRAIN 32: the cyclic offsets 9 to 40
       wrap modulo 16 and count every bin several times, the cell under
       test (offsets 16 and 32) and its guard cells among them, so a target
       raises its own statistic and is missed. In ordered-statistic mode at
       RANK 64 the statistic is the target's own value, so it is never
       detected. Any L of 16 to 64 with GUARD + TRAIN above
       floor((L - 1) / 2) counts cells twice.
     - high
     - The cyclic window uses training offsets up to floor((L - 1) / 2) on
       each side only, so no cell counts twice and neither the cell under
       test nor a guard cell counts. The average and the rank take that
       count. A set whose Doppler GUARD leaves no training cell (L = 16 with
       GUARD 7 or 8) is refused at commit.
     - ``make test``: ``test_doppler_window_cut`` in the detection chain
       testbench (TRAIN 32 at L = 16 with GUARD 6 and 0 and at L = 32 with
       GUARD 8, both modes), ``test_cfar_cut`` (full frames at L = 32 with
       GUARD 8 and at L = 16 with GUARD 6, every target reported) and
       ``test_cfar_cut_refused`` (GUARD 7 and 8 at L = 16 refused, the old
       profile kept), and the model tests ``test_doppler_cells_counted_once``
       and ``test_doppler_training_count``

Review of the overload rule
---------------------------

The rule that replaced "abort the oldest frame and refuse the new one" was
reviewed once against the requirements and the plan, by a reviewer who had no
part in it. The rows below are its findings. The design carries every fix.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - R = 8, T = 1, L = 16, N = K = 16 at a 2,400-cycle frame period. A
       frame's range tail, about 5,200 cycles after its last chirp, outlasts
       two frame periods. Aborting the oldest frame whose input had ended
       killed every frame before its Doppler pass, so none completed.
     - high
     - Only a waiting frame (every range transform out of the pipelines,
       every range write response back, Doppler pass not started) can be
       aborted. With no waiting frame the new frame is refused, and the
       design chapter gives the minimum frame period at which that cannot
       happen.
     - ``make test``: ``test_overload_below`` in ``test_overload`` (each
       frame-start as the rule says, post-processing keeps completing
       frames) and ``test_period_below`` in ``test_frame_period``
   * - A frame whose input ends in the frame-start cycle, with 64 transforms
       still queued, was taken as the victim. The new frame took its slot, so
       the old frame's queued jobs and tiles were issued, addressed and
       counted as the new frame's.
     - high
     - The victim must have nothing queued or in flight, so a slot changes
       hands only when it is empty.
     - ``make test``: ``test_end_same_cycle`` in ``test_overload_edge``
       (frame-start in the cycle of a frame's last valid) and
       ``test_end_sweep`` in ``test_overload_sweep`` (one cycle before and
       one after), every tile in its own frame's cube. ``make acceptance``:
       ``test_end_sweep_long`` in ``test_overload_long`` (every cycle from 7
       before to 8 after)
   * - A range-only frame whose tiles had all landed counted as waiting, was
       aborted at every frame-start, never raised FRAME_DONE, and wrote an
       aborted header to an unprogrammed list base at address 0.
     - high
     - A range-only frame is never waiting. It is done when its last range
       write response returns.
     - ``make test``: ``test_overload_range_only`` in ``test_overload``
       (every frame done, no header written)
   * - Lists alternated by frame-number parity. With every other frame
       aborted, frames 0, 2 and 4 all wrote list 0 and overwrote the newest
       complete list before the host could read it.
     - medium
     - The list base alternates for each frame that starts its Doppler pass.
       A frame aborted while waiting writes no list or header, is counted,
       and its number is held in ``ABORTED_FRAME``.
     - ``make test``: ``test_overload_back_to_back`` and
       ``test_overload_middle`` in ``test_overload`` (completed lists in
       alternate bases, aborted frames without a header)
   * - A frame-start in the cycle a Doppler pass is granted saw that frame as
       waiting, aborted it, and gave its slot to the new frame while the
       Doppler reader started reads through that slot.
     - medium
     - A Doppler grant in the frame-start cycle counts as started, so that
       frame is not waiting.
     - ``make test``: ``test_grant_sweep`` in ``test_overload_sweep``
       (frame-start 40 and 2 cycles before and 12 after the first Doppler
       read, with outcomes on both sides of the grant). ``make acceptance``:
       ``test_grant_sweep_long`` in ``test_overload_long`` (every cycle from
       32 before to 16 after the first read). Both check that no frame whose
       reads were issued is aborted and no frame is refused while one frame
       is in range processing

The next frame's Doppler pass waits for the write response of the list
header of the frame before. Without that wait, the fix of the first row lets
the next Doppler pass start while the frame before still writes its header,
so two slots are in post-processing and a frame-start with one frame in
range processing is refused. ``test_grant_sweep`` checks that no such
frame-start is refused.

Because a frame-start never aborts a frame in post-processing, the host
command ``CTRL.ABORT_POST`` is the way to abort one. The tests of
``test_abort_command`` give it in each phase: the Doppler pass
(``test_abort_doppler_with_waiting``), the CFAR and peak pass
(``test_abort_cfar_peak``), the angle pass (``test_abort_angle``), while the
header waits for its response (``test_abort_during_header``) and with no
frame in post-processing (``test_abort_without_post``).
``test_abort_mid_doppler`` in ``test_frame_abort``, ``test_abort_at_offer``
in ``test_abort_offer`` and ``test_angle_abort`` also use it, to reach the
abort paths of the Doppler reader, the NCI and the angle unit while later
frames wait.

Review of Release 1.0
---------------------

Release 1.0 was reviewed once against the requirements, and the rows below
are its findings with their fixes.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A frame of N = 8 could not be committed, because a range tile held 16
       bins and the bin count had to be a multiple of 16. The pipelines run 8
       to 4,096 points, and range processing must work at every size.
     - high
     - The bin count is any multiple of 8. A transform whose K mod 16 is 8
       ends in a half tile, written as a 2-beat burst whose second beat is
       zero and read whole by the Doppler pass (interface chapter, section
       Range tiles).
     - ``make test``: ``test_eight_points`` and
       ``test_eight_point_read_errors`` in ``test_eight_points`` (8-point
       frames with the Doppler, detection and angle passes against the
       model), ``test_range_sizes`` (8 to 4,096 points) and the model tests
       of ``test_tile_model``
   * - The minimum frame period had two terms fitted to two measured
       profiles, so it could not be trusted at another profile.
     - medium
     - Every term is derived from the steps of the design (design chapter,
       section Frame period).
     - ``make test``: ``test_frame_period`` (four profiles, the angle-pass
       term among them). ``make acceptance``: ``test_frame_period_long``
       (4,096 points)
   * - The gate-level reset check chose the outputs it left out by name, so
       it counted sample, address and table outputs as control outputs and
       excused reset outputs such as ``host_seq_profile``.
     - medium
     - One table per block in the design chapter (section Gate-level reset)
       gives each output that may be unknown and its qualifier. The check of
       it found six outputs unknown after reset with no qualifier, and the
       RTL now makes them known from the reset.
     - ``make gate BLOCK=<unit>`` on every synthesized unit and submodule
   * - The detailed router of a unit with many macros grew to 10 to 15 GB, so
       five units were stopped for memory.
     - medium
     - The cause is the router's batch of up to 1,024 workers of about 12 MB
       each (design chapter, section Router memory). A block with macros
       gets a core sized from its macro rows, and such a block is laid out
       alone.
     - ``make pnr BLOCK=mrs_peak`` and the probes of the design chapter
   * - The FFT model test ``test_pipeline_model_order_and_speed`` asserted a
       wall-clock limit of 10 s and failed at 13 s on a loaded machine.
     - low
     - The test bounds the model's calls per output instead of seconds.
     - ``make test``: ``test_pipeline_model_order_and_speed``

Review of Doppler-division MIMO
-------------------------------

The DDM mode was reviewed once against the requirements and the plan before it
was built, and the chapter on Doppler-division MIMO carries the fixes below.
The test column names the tests that check each fix. Their outcome is in the
verification chapter.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - L = 128, M = 16 (L\ :sub:`d` = 8), Doppler GUARD 2 and TRAIN 8: the
       cyclic offsets 3 to 10 modulo 8 count every folded bin twice, the
       cell under test and its neighbours among them, so an 18 dB target
       raises its own statistic by about 5 dB and is missed.
     - high
     - The cyclic Doppler window takes training offsets up to
       floor((L\ :sub:`d` - 1) / 2) per side only, with L\ :sub:`d` = L / M
       in a DDM frame, and a set whose Doppler GUARD leaves no training cell
       is refused. The TDM row of the same fault is under Findings after the
       plan review.
     - ``make test``: ``test_ddm_short_maps`` in the detection chain
       testbench (TRAIN 32 at L\ :sub:`d` = 8 and 16 with the widest GUARD
       each accepts, both modes), ``test_ddm_cfar`` at the top (range
       window TRAIN 32 and GUARD 8, Doppler TRAIN 32 at L\ :sub:`d` = 8 and
       16 and at TDM L = 16, Doppler GUARD 8 refused at each), and the model
       test ``test_cfar_window_at_eight_folded_bins``. A Doppler GUARD of 8
       leaves no training cell at L\ :sub:`d` of 8 or 16, so it is tested
       as a refusal, not as a window.
   * - L = 128, M = 4, T = 3, b = (0, 1, 2): targets at (k = 100, d = 10)
       and (k = 100, d = 43, 3 dB weaker) fold to neighbouring cells j = 10
       and j = 11, so the 3 x 3 maximum drops the second although they are
       33 bins apart.
     - high
     - In a DDM frame a neighbour takes part in the 3 x 3 comparison only
       when its resolved Doppler bin is within one bin of the cell's,
       counted cyclically over L.
     - ``make test``: ``test_ddm_neighbouring_folded_cells`` in the detection
       chain testbench (the review case, both reported),
       ``test_ddm_neighbour_rotations`` at the top, and the model tests
       ``test_neighbour_rule_review_case`` and
       ``test_neighbour_rule_random_maps``
   * - M = 4, T = 2, b = (0, 2): rotations 1 and 3 give the same score, the
       tie rule picks 1, and the Doppler bin is off by L / 2 with the two
       transmitters' gathers swapped, for half of all targets and with no
       flag.
     - high
     - The limit check refuses a band table whose occupancy mask equals one
       of its non-trivial rotations.
     - ``make test``: ``test_ddm_rules`` and ``test_ddm_tables`` (600 random
       tables against every rotation) in the host testbench,
       ``test_ddm_refusals`` at the top (previous profile kept, the frames
       exact) and the model test ``test_limit_rule``
   * - The map was budgeted at 65,536 x 16 bits and the detection table at
       about 48 bits, so K = 2,048, L = 512 and M = 16 had no room for four
       rotation bits per cell.
     - medium
     - The map word holds the 16-bit value and the 4-bit rotation in the
       same 32-bit macros, and the detection table carries the rotation.
     - ``make test``: ``test_full_map`` in the NCI testbench (65,536 folded
       cells against the model) and the model test
       ``test_largest_folded_map``. ``make acceptance``: ``test_ddm_cells``
       (65,536 folded cells at the top)
   * - R = 3, L = 64, M = 4: a transmitter's gather of 3 beats at
       range-Doppler group 42 spans bytes 4,032 to 4,127 from its base and
       would cross a 4 KiB boundary as one burst.
     - medium
     - No change to the rule: every gather is split at 512-byte boundaries,
       and the DDM gathers follow it.
     - ``make test``: ``test_ddm_gather_boundary`` at the top (the AXI
       burst rules checked on the split gather) and in the angle testbench
       (the gather addresses of the case), and the model test
       ``test_gather_split_review_case``
