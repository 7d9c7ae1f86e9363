Verification
============

The block is verified with cocotb 2.1 on Verilator against one bit-exact,
transaction-level Python model (``dv/model/mrs_model``), written from this
specification. NumPy float64 FFTs bound the model's error independently.
Every simulation builds with assertions on and starts from a random initial
state (``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``). Every test has a cycle watchdog and compares
every output sample and tag field with the model.

Three invariants carry correctness:

* every accepted sample leaves the pipelines exactly once with its tag,
* a chirp-buffer half is never written while it is being read,
* a range job is served within its bound.

Each is asserted in every simulation by bound checkers and proved with
SymbiYosys at reduced sizes (``make formal``). The proofs and what they
leave out are described with their units: the FFT and reorder flow in the
FFT chapter, chirp-buffer ownership in the ingest chapter and the range-job
wait in the design chapter.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Proof
     - Size and depth
   * - Every accepted sample leaves the FFT once, in its place, with its tag
     - ``fft_flow``
     - 16-point build, unbounded (abc pdr)
   * - Every FFT output descriptor belongs to the transform of its first
       sample
     - ``fft_flow_desc``
     - 16-point build, unbounded (k-induction of depth 10), taking the
       descriptor push and pop ages that ``fft_flow`` proves
   * - Every kept reorder sample leaves once in its bin with its tag and
       value, dropped bins never leave
     - ``reorder_flow_bmc34``
     - 8-point transforms and a 16-entry ring, bounded at 34 cycles, which
       covers the outputs of the first transform and no ring wrap
   * - One followed sample of any transform leaves the reorder once, at the
       place of its bin in the window, with its tag and value
     - ``reorder_sample``
     - 8-point transforms and a 16-entry ring, k-induction of depth 6, not
       closed (see Reorder sample proof)
   * - A chirp-buffer half is written only while it is being filled
     - ``ingest_half_writes``
     - every profile within the limits, unbounded (k-induction)
   * - A read is granted only for a half that is being read, and no read
       meets a write to the same half
     - ``ingest_half_reads``
     - every profile within the limits, unbounded (k-induction)
   * - A read port refused a chirp-buffer bank is granted in the next cycle
       in which it asks
     - ``ingest_half_reads``, and as a helper in ``sequencer_range_wait``
     - every profile within the limits, unbounded (k-induction)
   * - A ready range job is taken within the largest transform plus 16
       advancing cycles
     - ``sequencer_range_wait``
     - 8- to 32-point range slots, Doppler and angle transforms of up to 32
       samples, unbounded (k-induction)

Reorder sample proof
--------------------

``reorder_sample`` checks the reorder alone, with no FFT in front, on the
build of 8-point transforms and a 16-entry ring (``LogMaxSize`` 3,
``Entries`` 16). The harness ``mrs_reorder_sample_fv`` leaves the input
sample, tag and descriptor, ``ro_sink_ready`` and the reset free, and keeps the
input to these rules of the reorder section of the FFT chapter:

* the samples of a transform are taken in consecutive advancing cycles, from
  the one marked first to the one marked last, all of one size,
* every transform has 8 points, the only size of this build,
* each transform has one descriptor, taken with its first sample, with an
  ``out_shift`` of at most 8,
* a range window has a ``bin_count`` of at least 1 and a ``bin_start`` plus
  ``bin_count`` of at most 8,
* ``host_ro_inject`` is 0.

The bound checker ``mrs_reorder_flow_chk`` lets the prover pick the followed
transform at any first sample and the followed sample within it. The followed
transform has free data, overflow flags and descriptor fields. Every other
transform has zero data, overflow flags, ``frame``, ``channel``, ``index``,
``aux``, ``fft_shift`` and ``out_shift``, with a free job and window. Only the
job, size and window steer the reorder, so the free values of the followed
transform stand for all (argued, not proved).

.. list-table:: Properties of reorder_sample
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_ro_sample_bin``
     - the n-th output sample of the followed transform carries bin
       ``bin_start`` + n (0 + n for other jobs)
   * - ``a_ro_sample_first``, ``a_ro_sample_last``
     - ``first`` is set on its first output sample only and ``last`` on the
       sample at the end of the window only
   * - ``a_ro_sample_origin``, ``a_ro_sample_shift``, ``a_ro_sample_overflow``
     - every output sample of the followed transform carries its job, frame,
       channel, index, aux, size, shift total and the OR of its overflow flags
   * - ``a_ro_flow_*``
     - the six properties of ``mrs_reorder_flow_chk`` in the FFT chapter, among
       them the value of the followed sample at its bin

The harness also asserts about 100 helper invariants, and
``mrs_reorder_fifo_view`` (bound to every ``mrs_fifo``) checks the level,
pointers and flags of each queue. The helpers tie the checker's count of open
transforms to the queues of the reorder (write stages, region store,
preparation queue, region being read, read stages, output queue and output
register), place the descriptor, window and rows of the followed transform by
the number of transforms ahead of it, keep the write base, read base, free
pointer and the write front of the skid buffer in step, and place the followed
sample in the hold register, the skid buffer, its ring entry, an output row
or the output register. They name internal signals of the reorder, so a
correct change there can fail the proof until they are updated.

The proof does not close. The base case holds for 6 cycles from reset, and
``make formal FORMAL_PROOFS=reorder_sample`` stops the induction step at its
600 s limit, so the target fails. It is left out of the proofs that
``make formal`` runs by default and is run by name. ``reorder_flow_bmc34``
is the bounded check of the first transform. A window across the two ring
halves
cannot occur in this build, because every 8-point region fills one half. It
needs mixed 8- and 16-point transforms on a 32-entry ring, which only the
``reduced`` group of the FFT testbench runs.

The table below gives four deliberate test bugs, each planted by hand in a
copy of the reorder, and what each check reported at commit 2977bf5. The
copies are not in the repository. A failed induction step names a helper
that the fault breaks but is not a trace from reset.

.. list-table:: Planted faults
   :header-rows: 1

   * - Fault
     - ``reorder_sample``
     - ``reorder_flow_bmc34``
   * - Read row one past ``cur_row_q``
     - induction step fails, ``a_inv_followed_row`` (176 s)
     - fails, ``a_only_followed_marked`` (75 s)
   * - First row of a region without the window offset
     - induction step fails, ``a_inv_prep`` (71 s)
     - fails, ``a_only_followed_marked`` (74 s)
   * - Free pointer one row ahead of the read
     - induction step fails, ``a_inv_cur`` (77 s)
     - passes (110 s), the hazard needs a ring wrap
   * - Ring space checked on the low address of a pair
     - induction step fails, ``a_inv_front`` (80 s)
     - passes (133 s), the hazard needs a ring wrap

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each shipped build, with the checkers,
       and the signed-select check of the ``mrs_top`` build that synthesis
       reads
   * - ``make elab``
     - Yosys ``read_slang`` of each shipped build, failing on a latch, a
       combinational loop, an undriven or a multiply driven net
   * - ``make test``
     - model self-tests, unit tests of the common modules, the unit
       testbenches (FFT and reorder, ingest, host port, sequencer, Doppler
       reader, detection chain, angle unit) and the top-level groups, with
       ``reduced_shifts`` on a reduced build of its own
   * - ``make formal``
     - the SymbiYosys proofs of ``dv/formal``, each failing on a failed,
       undecided or timed-out proof, and on a proof left with no assertion of
       a checker in ``rtl/checkers``
   * - ``make coverage``
     - the jobs of ``make test`` on coverage builds, then line and branch
       coverage of ``rtl/`` against 90 % and every ``c_`` cover property of
       the checkers (see the coverage chapter)
   * - ``make mutants``
     - the planted faults of the mutation table for the units whose tests
       pass, each against its row's test, after that test has passed on the
       unchanged sources (taken from ``make test`` or ``make coverage`` when
       it passed there on the same sources, otherwise run again)
   * - ``make lint-elab``
     - ``make lint`` and ``make elab`` side by side
   * - ``make ci-checks``
     - the jobs of ``make formal``, ``make coverage`` and ``make mutants`` in
       one pool of job slots, each mutant row after the coverage job that
       passes its test, then the summary of each, as ``bash .ci/run`` runs
       them
   * - ``make acceptance``
     - the long top-level groups, outside CI
   * - ``make reduced-tests``
     - the unit testbenches built at the reduced sizes of ``make pnr``, each
       with the tests that apply at those sizes, outside CI (design chapter,
       section Layout)

The parallel targets run ``JOBS`` jobs at a time, one per core up to eight.
Run under a parallel make (``make -j4 formal coverage``), a target takes that
make's job slots instead, and the Verilator builds of the testbenches take
free slots for their C++ compiles. ``make ci-checks`` starts the longest jobs
first, so that the run does not end on one late long job, and the top-level
groups that mutant rows wait for come early. A mutant row builds its
testbench with one thread, because rows already run one per slot. A proof
takes one slot, although smtbmc runs its base case and its induction step as
two solver processes.

The signed-select check (``scripts/lint_selects.py``) reads the AST that
slang dumps for ``mrs_top`` with ``SYNTHESIS`` defined. It fails on every
bit- or part-select typed signed that is sign-extended, is an operand of
arithmetic, of an ordering compare or of an arithmetic right shift, or is an
index, because synthesis and Verilator read such a select differently (design
chapter, section Layout). A select that is only tested for equality, or is
assigned or cast to a type of its own width, passes, and a context that the
check does not recognise fails.

Long runs
---------

A case that takes minutes at full length runs in CI in a shorter form that
exercises the same rule, and in full under ``make acceptance``. The full
lengths are not run in CI.

.. list-table::
   :header-rows: 1

   * - Case
     - In CI
     - In ``make acceptance``
   * - Range frame, bit-exact cube
     - ``test_range_accept`` (256 points)
     - ``test_range_accept4k`` (4,096 points)
   * - Range load at 80 %, every frame at 1,024 points
     - ``test_range_load`` and the 85, 84, 83 and 81 % groups (one loaded
       frame each)
     - ``test_range_load_long`` (three full frames)
   * - Short last group at 60 % load, back-to-back frames
     - ``test_review_cases`` (L = 16)
     - ``test_review_cases_long`` (L = 32)
   * - Mode changes between 4,096-point and 128-point frames
     - ``test_frame_modes`` (reduced frames)
     - ``test_frame_modes_long`` (full frames at 40 Msps)
   * - Long frame followed by short frames
     - ``test_frame_sequence``
     - ``test_frame_sequence_long`` (4,096 points)
   * - Angle pass under range load
     - ``test_angle_load``
     - ``test_angle_load_long`` (longer list)
   * - Point-target scenes, with and without the angle pass
     - ``test_frame_scenes``, ``test_angle_scenes`` (a few scenes)
     - ``test_frame_scenes_long``, ``test_angle_scenes_long`` (200 scenes)
   * - List overflow, header bit 48 at the top
     - ``test_detect`` (overflow in the detection chain testbench)
     - ``test_header_overflow``
   * - Frames at and one cycle below the shortest frame period
     - ``test_frame_period`` (16 to 64 points)
     - ``test_frame_period_long`` (4,096 points, K = 4,096)
   * - Frames faster than post-processing, frame-start swept over an event
     - ``test_overload`` (5 frames a period), ``test_overload_sweep`` (2
       offsets around the last valid, 3 around the Doppler read),
       ``test_overload_edge`` (the cycle of the last valid),
       ``test_overload_header`` (the cycle of a phase-ending response and
       the cycle after)
     - ``test_overload_long`` (16 frames a period, offsets -7 to +8 around
       the last valid and -32 to +16 around the Doppler read)

Test plan
---------

The scene cases count targets by their post-integration SNR. This is the SNR
per virtual channel in the target's cell after the range and Doppler
transforms, window and offset losses included, before the non-coherent sum
over the channels (formula in Point-target scenes).

.. list-table::
   :header-rows: 1

   * - Case
     - Where
     - State
   * - Bit-exact FFT and reorder at every size from 8 to 4,096, random data,
       schedules and descriptors, with and without backpressure
     - ``test_fft_exact``
     - passing
   * - Back-to-back sizes (4,096 then 16, 16, 16 and 256 then 8, 8), at most
       8 idle cycles, no hold, busy cycles within 5 %
     - ``test_fft_rate``
     - passing
   * - Stream of 8-point transforms at full rate
     - ``test_fft_rate``
     - passing
   * - 4,096-point range transforms with Doppler transforms queued, no idle
       input cycle
     - ``test_fft_rate``
     - passing
   * - SQNR at 512 and 4,096 points and mean rounding error over 100,000
       outputs under the default schedule and with late shifts
     - ``test_fft_numeric``
     - passing
   * - All-ones 4,096-point input under an aggressive schedule saturates and
       flags, never wraps, in the pipeline and at the top level
     - ``test_fft_numeric``, ``test_header_bits``
     - passing
   * - Size and schedule change on the cycle a transform ends, in the
       pipeline and at the top level (range to Doppler, Doppler to range,
       two range sizes)
     - ``test_fft_exact``, ``test_frame_sequence``
     - passing
   * - Range-bin window straddling the reorder halves and the ring end, at
       the first and at the last bin
     - ``test_fft_ring``
     - passing
   * - Backpressure mid-transform, drain with no further input, reset in
       mid-traffic, ECC injection
     - ``test_fft_ring``
     - passing
   * - Range frame 4 RX, 3 TX, 16 loops at 256 points, AXI backpressure,
       1 us latency and write errors, bit-exact cube
     - ``test_range_accept``
     - passing
   * - The same at 4,096 points
     - ``test_range_accept4k``, ``make acceptance``
     - passing in ``make acceptance``
   * - Range-only frames at every size from 8 to 4,096 points, 4 RX and one
       TX slot, the range window on with coefficients up to index 2,047,
       random bin windows of a multiple of 8 bins (partial tiles at some
       sizes), AW, W and B backpressure with up to 400 cycles of
       latency and three failing tiles at 4,096 points: every kept tile
       exact, counters and interrupts as the model, the write errors counted
       and the first failing address captured. Frames of 128 points and more
       take two chirps and ``END_FRAME``, so at 4,096 points each chirp fills
       a half
     - ``test_range_sizes``
     - passing
   * - Stage-shift fields on a build with ``FftLogMaxSize`` 10,
       ``AngleLogMaxAzimuth`` 3 and 4 lanes, each schedule with a shift in
       one field only. ``RANGE_SCHEDULE`` in one chirp each at n = 3 (S4,
       S6), 4 (S3, S4), 8 (S1, S2) and 10 (S0, S1), every kept bin exact, and
       each case gives other bins when every field acts one position later.
       Full frames with the angle pass and one field set in
       ``DOPPLER_SCHEDULE`` (S2 at L = 64, S5 at L = 16),
       ``AZIMUTH_SCHEDULE`` or ``ELEVATION_SCHEDULE`` (S4 and S6 at 8
       points), both cubes, the list and the counters exact. Every field
       from S0 to S6 is tried, S0 only as an inactive position
     - ``test_reduced_shifts`` (``make -C dv/tb/top reduced_shifts``)
     - passing
   * - Last chirp followed by no input, the frame completes
     - ``test_range_frame_end``
     - passing
   * - Drops: no free half, short chirp, extra valids, bad TX slot, valids
       closer than 8 cycles, missing positions
     - ``test_range_drops``, ``test_range_no_buffer``
     - passing
   * - Causes that meet in one chirp (short, TX slot of T, close valids, no
       free half in a frame without a slot): every cause in ``DROP_CAUSE``,
       one count, CHIRP_DROP and no blanked sample of a dropped chirp
       counted. The frame without a slot finds one frame in post-processing
       and two in range processing, and no frame is aborted
     - ``test_drop_causes``
     - passing
   * - A TX slot repeated within a loop: at T = 2 with one lane, position 2
       carrying slot 1, and at T = 3, repeats in the middle and at the end of
       a loop and after a short chirp of the same slot. Each repeat dropped
       as TX_SLOT, ``CHIRPS_DROPPED``, ``DROP_CAUSE`` and the header's drop
       count exact, every kept tile bit-exact and the tile of the first
       chirp of the slot not overwritten
     - ``test_repeated_slot_pair`` and ``test_repeated_slot_in_loop`` in
       ``test_drop_causes``
     - passing
   * - Valid spacing across chirps: a first valid 7, 8 and 9 cycles after
       the last valid of the chirp before, with the chirp-start between them
       or in the cycle of the valid, after extra valids (one of them 5 cycles
       after the Nth valid), after a valid outside a frame (9 cycles) and
       after a valid between a frame-start and its first chirp-start; each
       chirp stored or dropped as SPACING as the rule gives, the chirp before
       kept, ``CHIRPS_DROPPED``, ``DROP_CAUSE``, ``EXTRA_SAMPLES`` and the
       kept range tiles exact
     - ``test_valid_spacing``
     - passing
   * - A frame that finds no descriptor slot, because one frame is in
       post-processing and two are in range processing with their write
       responses held, loses every chirp as NO_BUFFER with more and with
       fewer chirps than T x L, and no frame is aborted
     - ``test_frame_abort``
     - passing
   * - Drop events of the ingest: cause bits of a short chirp, a chirp of
       TX slot T or above and close valids (the last valid too), alone and
       together; a valid 8 cycles after the one before stored; missing
       positions at ``END_FRAME`` and at a frame-start that cuts a short
       chirp; blanked samples of stored chirps only
     - ``test_drop_cause_bits`` (ingest unit testbench)
     - passing
   * - Drop events and range jobs of TX slots repeated in the middle and at
       the end of a loop and after a short chirp of the slot, a loop in
       permuted slot order kept, and a frame cut after two chirps followed by
       a frame whose first loop takes the same slots
     - ``test_repeated_tx_slot`` (ingest unit testbench)
     - passing
   * - Registers read from the interface chapter: reset values, access
       types, ones and zeros, reserved bits, PSLVERR cases, W1C, W1S and WC,
       agreement of the register header, its reset values included
     - ``test_regs_map``, ``test_range_regs``
     - passing
   * - ``apb_pstrb`` and ``apb_pprot`` ignored: every RW register word and a
       word of every table written with partial or no strobes and any
       protection code reads back whole, and W1S and W1C writes act with
       partial strobes
     - ``test_regs_map`` (``test_strobes_ignored``)
     - passing
   * - Every interrupt source set, masked, cleared and set again, with its
       counter. FRAME_OVERRUN comes from a frame-start that aborts the older
       of two waiting frames, named in ``ABORTED_FRAME``. Counter saturation
       and clear at a reduced width
     - ``test_irq``, ``test_host_counter``
     - passing
   * - W1C write and counter clear meeting an event
     - ``test_requests_meet``
     - passing
   * - Counter read in the cycle of an event returns the count before it:
       reads swept over a stray valid see 0 up to the event's cycle, which
       the counter clear sweep places, and 1 after it
     - ``test_requests_meet`` (``test_read_meets_event``)
     - passing
   * - LIST_OVERFLOW as an interrupt source: one frame of 6,144 peaks sets
       it with its enable off, the list header has bit 48 and a count of
       4,096, ``LIST_OVERFLOWS`` reads 1, irq follows the enable and the
       W1C write clears it
     - ``test_irq_overflow``
     - passing
   * - ``STATUS`` read in the cycle before and the cycle of each change:
       RANGE_ACTIVE and FRAMES_LIVE from t + 5, RANGE_ACTIVE cleared at
       b + 6 only when no other frame is in range processing, FRAMES_LIVE
       dropped at b + 6 (range-only) or h + 6, POST_ACTIVE from b + 7, or
       from h + 7 of the header before it for a frame that waited, and
       cleared at h + 6, FRAME_DONE from b + 7 or h + 7. A frame-start that
       aborts a waiting frame leaves FRAMES_LIVE at 3, and one that is not
       taken changes no field
     - ``test_status_timing``
     - passing
   * - Every AXI output, ``apb_pready``, ``apb_pslverr`` and ``irq`` at 0
       from the fall of ``rst_n`` in the access phase of a failing write,
       after a frame left the address, strobe, ready and irq outputs
       non-zero, and ``axi_bready`` and ``axi_rready`` back at 1 from the
       third edge after its rise
     - ``test_interface_rules``
     - passing
   * - irq from a + 2 after a write to ``IRQ_ENABLE`` or ``IRQ_STATUS``
       with access cycle a, and one cycle after an event sets its bit.
       ``apb_prdata`` is 0 in every read that returns PSLVERR. A
       chirp-start with no valids outside a frame and one beyond T x L each
       count one ``EXTRA_CHIRPS``, no ``EXTRA_SAMPLES``, and set
       EXTRA_SAMPLES
     - ``test_interface_rules``
     - passing
   * - A stray valid and a frame-start from two cycles before to two cycles
       after the access cycle of a write that sets or clears ``ENABLE``
       follow the old value up to the access cycle. ``ENABLE`` cleared in
       mid-chirp pauses the frame while a chirp-start, valids and a
       frame-start are ignored, and the frame completes exact. ``END_FRAME``
       with ``ENABLE`` at 0 ends the frame, the open chirp SHORT and the
       positions not reached MISSING
     - ``test_interface_rules``
     - passing
   * - ``FIRST_WRITE_ERROR_ADDR`` and ``FIRST_READ_ERROR_ADDR`` set to 0
       at once by a write to their count and re-armed by it, set to 0 and
       not re-armed by a write to either word (the low word only on the read
       side). A clear of ``AXI_WRITE_ERRORS`` swept over a failing response:
       the count reads 1 and the address is the failing burst exactly when
       the failure counts in or after the cycle of the clear, and a clear
       that comes after the failure leaves the count and the address at 0
     - ``test_interface_rules``
     - passing
   * - Two ``ERR_INJECT`` writes before the armed error is used give one
       error, DOUBLE when either write set it
     - ``test_interface_rules``
     - passing
   * - SINGLE and DOUBLE in one ``ERR_INJECT`` write arm one double-bit
       error in the chirp buffer alone and in the chirp buffer and both
       reorder rings: ``ECC_DOUBLE`` 1 and 3, ``ECC_SINGLE`` 0, only
       ECC_DOUBLE of the ECC interrupts
     - ``test_interface_rules`` (``test_err_inject_both_bits``)
     - passing
   * - FRAME_DONE only after every range tile, range-Doppler and list write
       of the frame has its response, with B responses 200 to 2,500 cycles
       late, for a frame with post-processing and a range-only frame
     - ``test_interface_rules``
     - passing
   * - ``ABORT_POST`` acting in the cycle of the last write response of a
       frame without the angle pass and 4 cycles after it aborts the frame
       (bit 49, count 0, every record written), 5 cycles after it has no
       effect. In a frame with the angle pass it has no effect 1,500 cycles
       after the last record's AW while that record waits 4,000 cycles for
       its response. The testbench takes the angle pass as ended by then,
       because the ports do not show its end. Header bits 50 to 52 of an
       aborted frame hold the read, write and double-bit errors answered
       before the command and the read and write errors answered after it.
       Bit 54 from a Doppler transform that drains after the command is not
       exercised
     - ``test_interface_rules``
     - passing
   * - APB table reads wait at most one cycle while units read the bank in
       every cycle
     - ``test_host``, ``test_table_read_wait``
     - passing
   * - Angle reads of one table against host writes and reads of the other
       table's bank of the same number, each alignment of a write's setup
       and completion cycle and a read's setup and completion cycle met by a
       memory read and by a pair-register read: every write taken without a
       wait and kept with the other entry of its pair, each unit read
       answered from the table it names with the other output unchanged,
       and a read waiting one cycle exactly when the unit reads its own bank
       memory in the read's setup cycle
     - ``test_angle_read_other_table`` (host port testbench)
     - passing
   * - Profile writes take one wait state and never reach a frame that has
       started; array-map rows counted for the limit check
     - ``test_host``, ``test_review_cases``, ``test_range_regs``
     - passing
   * - Every rule of the commit check with a set just inside and just outside
       each limit: lane mask, range size (8 points with K = 8 included),
       TX slots, ``LOG_LOOPS``, bin count (8, 24 and the non-multiples of 8),
       R x N, G x R x N, G, G x ``GROUP_COUNT``, ``BIN_START`` + K, K x L,
       a stage shift of 3 (active or not) and ``OUT_SHIFT`` in each of the
       four schedules, azimuth and elevation sizes (also with the angle pass
       off), both CFAR windows and the Doppler GUARD at 16 loops (6 taken,
       7 refused, also with ``POST_ENABLE`` and ``DOPPLER_ENABLE`` at 0);
       the refusals counted and interrupted
     - ``test_commit_rules`` (host port testbench)
     - passing
   * - Reset of the block in mid-traffic, APB access in the first cycle
       after reset
     - ``test_range_reset``
     - passing
   * - Reset while a Doppler pass aborted by ``ABORT_POST`` drains with read
       bursts in flight and a commit pending: every AXI valid and ready,
       ``apb_pready`` and ``irq`` low in reset, a read in the first cycle
       after it completed, every register at its reset value, calibration
       and range window entries kept, array-map
       entries reading 0 until written, then the next frame exact in slot 0
       with its list at ``LIST_BASE_0`` and ``FRAME_NUMBER`` 0
     - ``test_range_reset`` (``test_reset_in_post``)
     - passing
   * - Short last group at 60 % load, back-to-back frames
     - ``test_review_cases``, ``test_review_cases_long`` (``make
       acceptance``)
     - passing in CI and in ``make acceptance``
   * - Extra valids at G = 1, short last chirp, frame-start before T x L
       chirps, ``END_FRAME``, ignored chirp-starts
     - ``test_review_cases``
     - passing
   * - Shadow writes and commits meeting frame-start, table writes to the
       bank of the kept profile
     - ``test_review_cases``
     - passing
   * - Mode changes between range-only frames under traffic
     - ``test_mode_change``
     - passing
   * - Mode changes between full frames with the range and Doppler window
       tables, schedules, output shifts, CFAR settings and range-bin window
       rewritten during each frame, CA and OS alternating
     - ``test_frame_modes``, ``test_frame_modes_long`` (``make acceptance``)
     - passing in CI and in ``make acceptance``
   * - Consecutive full frames with other N, K and L, range-Doppler cubes
       of 12, 8, 4 and 12 KiB on one base or inside a larger one, a range
       cube inside an older one, a list base inside an older list's span and
       lists of different lengths, every frame's range cube, range-Doppler
       cube, list and header exact
     - ``test_frame_sizes``
     - passing
   * - Long frame followed by short frames, every frame completes and none
       is aborted
     - ``test_frame_sequence``, ``test_frame_sequence_long`` (``make
       acceptance``)
     - passing in CI and in ``make acceptance``
   * - Frames at the shortest frame period P\ :sub:`min` of the design
       chapter at N = 16, 32 and 64 (the last with 60 and 100 cycles of read
       and write latency, the Doppler window and CFAR windows of their own),
       at N = 32 with the angle pass and 125 records, and at N = K = 4,096:
       every frame-start taken in the lowest free slot, no abort, every frame
       exact, no frame waits for post-processing, each post-processing time
       within P\ :sub:`min`, and with no range transform in its Doppler pass
       the design chapter's sum with the latencies seen and the list length
       of the frame, up to the read slot and the spread of the write latency
       (with the angle pass and no range transform in the pass, at most that
       sum); the range term within its bound; range processing after the last
       valid within P\ :sub:`range`. P\ :sub:`min` takes a record for each
       target without the angle pass and the counted list length with it
     - ``test_period_keeps_up``, ``test_period_keeps_up_larger``,
       ``test_period_slow_memory``, ``test_period_angle_records`` and
       ``test_period_angle`` in ``test_frame_period``,
       ``test_period_keeps_up_4096`` in ``test_frame_period_long``
       (``make acceptance``)
     - ``test_frame_period`` passing in ``make -C dv/tb/top frame_period``.
       ``test_period_keeps_up_4096`` has a new Doppler window (GUARD 2,
       TRAIN 32) since its old one is refused, and was not run with it
   * - Frames one at a time, no range transform in a pass: lists of 0 to 8
       records at N = 16, noise frames of more than 200 records at N = K = 64
       with READ and WRITE of 2 and of 20 cycles, each pass exactly the design
       chapter's sum with its list length up to the read slot; the same noise
       frames at READ 16 and WRITE 13, where the read slot saves no cycle,
       at least one pass taking the sum exactly, so that a sum one cycle
       short fails; the grid scene of the angle pass with a calibration table
       of zeros, no record with an azimuth peak, at most the sum
     - ``test_period_list_lengths``, ``test_period_long_lists``,
       ``test_period_long_lists_slow``, ``test_period_long_lists_exact`` and
       ``test_period_angle_flat`` in ``test_frame_period``
     - passing in ``make -C dv/tb/top frame_period``
   * - Frames one cycle faster than the post-processing time measured at
       P\ :sub:`min` (N = 16 and N = K = 4,096): every frame after the first
       granted in the cycle after the one before leaves post-processing, the
       waits growing, no frame aborted, every frame exact
     - ``test_period_queues`` in ``test_frame_period``,
       ``test_period_queues_4096`` in ``test_frame_period_long``
       (``make acceptance``)
     - ``test_period_queues`` passing in ``make -C dv/tb/top frame_period``.
       ``test_period_queues_4096`` was not run with the new window either
   * - Frames 2,400 cycles apart, below both periods: every frame-start
       against the slot rule (lowest free slot, else the oldest waiting frame
       aborted, else not taken), every frame whose Doppler pass started
       completes exact, frames aborted while waiting and untaken frames write
       no header, ``FRAMES_ABORTED`` and ``ABORTED_FRAME``
     - ``test_period_below`` in ``test_frame_period``
     - passing
   * - Interference blanking: burst lengths, single and all lanes, chirp
       edges, overlapping ramps, threshold changed by commit, header bit 55
       and count, scene with bursts, dropped chirps with bursts counting
       nothing
     - ``test_ingest_blank`` (ingest unit testbench), ``test_blanking``
     - passing
   * - Both chirp-buffer read ports reading one half at N of 8, 16 and 32
       with 1 and 2 lanes and random consumer stalls, every sample exact,
       bank conflicts lost by both ports, no port refused two cycles in a row
     - ``test_two_ports_small_slots`` (ingest unit testbench)
     - passing
   * - ECC injection into the chirp buffer and both reorder rings under
       traffic, single-bit corrected and exact, double-bit counted and marked
     - ``test_ecc_traffic``
     - passing
   * - List header bits 48 and 50 to 55
     - ``test_header_bits``, ``test_header_overflow`` (``make acceptance``),
       ``test_blanking``
     - passing in CI and in ``make acceptance``
   * - NCI, CFAR and peak grouping chained, both CFAR modes, windows at the
       cube edges; ordered statistic with ties, RANK 1 and RANK at the cell
       count, windows shrinking at both edges
     - ``test_detect``
     - passing
   * - Maps of K = 8 in both CFAR modes and of K = 24, whose last block of
       Doppler transforms holds 8 bins, every cell and record exact
     - ``test_half_block_maps`` (detection chain testbench)
     - passing
   * - Range windows over more than 8 Doppler columns at K = 8: range TRAIN
       32 with GUARD 1 to 8 in both CFAR modes, with and without the Doppler
       pass, on TDM maps of L = 16 and DDM maps of Ld = 8 and 16 (NCI and
       loaded map), every cell and record exact. GUARD 7 and 8 leave no
       training cell in 8 range bins, so their lists are empty. The same at
       TRAIN 16, the longest window of the reduced CFAR, on a TDM map and a
       DDM map of Ld = 8
     - ``test_range_window_over_short_columns``,
       ``test_range_window_over_short_columns_train_16``,
       ``test_ddm_range_window_over_short_columns`` (detection chain
       testbench)
     - passing
   * - Cyclic Doppler window at 8 to 128 Doppler bins with GUARD 0 to 8 and
       TRAIN 1 to 32: the cells of every window recovered from the ordered
       statistic at each RANK, each counted once, never the cell under test
       or a guard cell, n = 2 x TD in both modes and RANK above n taking the
       largest; Doppler GUARD 7 and 8 at L = 16 refused by the model's
       commit check. Maps of 8 Doppler bins check the rule only, because a
       TDM frame has 16 loops or more
     - ``test_doppler_cells_counted_once``, ``test_doppler_training_count``,
       ``test_doppler_window_refusal`` (model tests)
     - passing
   * - TRAIN 32 with the Doppler window cut at floor((L - 1) / 2), GUARD 6
       and 0 at L = 16 and GUARD 8 at L = 32, in both modes with RANK 64
       and RANK 7, every cell and record exact
     - ``test_doppler_window_cut`` (detection chain testbench)
     - passing
   * - CFAR at TRAIN 32 and GUARD 8 in both modes, maps of 32 x 32 and
       64 x 128 cells: the range scan offers a cell in every cycle, and the
       first cell of the larger map comes later by exactly its extra
       Doppler-scan reads (TD + GUARD more on each side of a row, with TD 7
       at L = 32 and 32 at L = 128), so both scans read one cell per cycle
     - ``test_one_cell_per_cycle`` (detection chain testbench)
     - passing
   * - Full frame at 512 loops, so the Doppler window uses all 256
       coefficients, with 1 us reads: range cube, range-Doppler cube, list
       and header exact, 32 read bursts in flight
     - ``test_frame_loops``
     - passing
   * - Next frame's first CFAR cell refused by the peak grouping while it
       still sends the list of the frame before (no record taken for 24
       cycles of the wait), then taken; three frames in other slots and
       modes, every cell and record exact
     - ``test_peak_holds_cfar`` (detection chain testbench)
     - passing
   * - Full frame bit-exact: range cube, range-Doppler cube, list and
       header, 1 us read latency, long AW and W backpressure at the end
     - ``test_frame_exact``
     - passing
   * - Full frames at N = 8 with the angle pass: 4 RX, 3 TX and 16 loops in
       cell-averaging mode, then 3 RX, 2 TX and 32 loops in ordered-statistic
       mode, then a frame of K = 24 at 32 points, whose transforms end in a
       partial tile. AW, W, B, AR and R paused at random with up to 400 cycles
       of latency and long AW and W stalls in the second frame: range cube
       with the zero second beat of every partial tile, range-Doppler cube,
       list, header, read bursts and counters exact
     - ``test_eight_points`` (group ``eight_points``)
     - passing
   * - SLVERR on the unused second beat of partial tiles at N = 8: the
       Doppler data unchanged, header bit 51, ``AXI_READ_ERRORS`` and
       ``FIRST_READ_ERROR_ADDR`` as the model, then the same with a failing
       beat of kept bins
     - ``test_eight_point_read_errors`` (group ``eight_points``)
     - passing
   * - Point-target scenes, targets at 18 dB post-integration SNR or more
       found within one bin
     - ``test_frame_scenes``
     - passing
   * - Dropped chirp in a frame that reuses a cube with an old target, no
       false detection, header marked
     - ``test_frame_drops``
     - passing
   * - Full frame to the detection list, 200 random scenes
     - ``test_frame_scenes_long``, ``make acceptance``
     - passing in ``make acceptance``
   * - Range load at 80 to 85 % for R = 16, 15 and 13 at 1,024 points with
       the previous frame's Doppler and angle passes queued (A = 64, E = 8,
       185 to 556 detections): no chirp missed, no abort, every kept bin,
       list, header and angle record exact, range-job wait, busy cycles
       of each pipeline within 5 %
     - ``test_range_load``, ``_85``, ``_84``, ``_83``, ``_81``,
       ``test_range_load_long`` (``make acceptance``)
     - passing in CI and in ``make acceptance``
   * - Post-processing with the angle pass fits in the next frame at 80 %
       (R = 16) and 81 % (R = 13), and runs past it without an abort at 83,
       84 and 85 %
     - the same tests
     - passing
   * - At most 8 idle cycles between transforms with work queued, in the
       range load cases
     - ``*_idle_gaps`` tests of the range load groups and
       ``test_range_load_long_idle_gaps``
     - passing
   * - The same in the full-length R = 13 case
     - ``test_range_load_long_r13_81_idle_gaps`` (``make acceptance``)
     - passing in ``make acceptance``
   * - Range load at 85 % for R = 16 in three full frames: no chirp missed,
       every frame exact, busy cycles of each pipeline within 5 %, at most 8
       idle cycles with work queued
     - ``test_range_load_long_r16_85`` and
       ``test_range_load_long_r16_85_idle_gaps`` (``make acceptance``)
     - passing in ``make acceptance``
   * - A range transform that becomes ready on the cycle after an azimuth or
       elevation transform ends, or while a pipeline idles, starts within 8
       idle cycles
     - ``test_range_start_gap``
     - passing
   * - A ready range job is taken within 4,112 advancing cycles
     - sequencer checker, every top-level test
     - passing
   * - CFAR window at the cube edges in a full frame, both modes
     - ``test_frame_edges``
     - passing
   * - Ordered statistic at RANK = 2 x TRAIN with TRAIN = 32 in both
       directions, with the full 64-cell range window, with the range window
       cut at both cube edges and with the Doppler window wrapping, then a
       set with RANK above 2 x TRAIN and a set with RANK 0 refused
     - ``test_frame_rank``
     - passing
   * - TRAIN 0, 33 and 63 and GUARD 9 and 15 in ``CFAR_RANGE_WINDOW`` and
       in ``CFAR_DOPPLER_WINDOW``, each committed for its own frame-start:
       the set refused, ``CONFIG_ERRORS`` counted, CONFIG_ERROR raised,
       ``COMMIT.PENDING`` cleared, and the frame's cubes, list and header
       exact with the previous profile
     - ``test_cfar_refusals``
     - passing
   * - Full frames with TRAIN 32 in the Doppler window at L = 32 and GUARD 8
       (n = 14) and at L = 16 and GUARD 6 (n = 2), cell averaging and
       ordered statistic at RANK 64, every target reported, cubes, list and
       header exact
     - ``test_cfar_cut``
     - passing
   * - Doppler GUARD 8 with TRAIN 32 and GUARD 7 with TRAIN 1 at L = 16, and
       GUARD 7 in a set with ``DOPPLER_ENABLE`` or ``POST_ENABLE`` at 0: each
       set refused, ``CONFIG_ERRORS`` counted, CONFIG_ERROR raised,
       ``COMMIT.PENDING`` cleared, and the next frame exact with the previous
       profile (L = 32, GUARD 8)
     - ``test_cfar_cut`` (``test_cfar_cut_refused``)
     - passing
   * - Ordered statistic at K = 8 with GUARD + TRAIN above 32 in the range
       window, the Doppler pass off and both offsets 0: noise at N = 64 with
       TRAIN 32, GUARD 1 and RANK 54, then targets at both end bins at N = 32
       with TRAIN 27, GUARD 6 and RANK 17. Cubes, list with the statistics of
       its records, and header exact
     - ``test_cfar_columns_noise``
     - passing (``make -C dv/tb/top cfar_columns``)
   * - Range TRAIN 32 at K = 8 with GUARD 8, where no cell has a training
       cell and the list is empty, and with GUARD 1, in both modes, with the
       Doppler pass at TRAIN 32: a TDM frame at L = 128 with Doppler GUARD 8
       (n = 64), DDM frames at L\ :sub:`d` = 8 with Doppler GUARD 2, and an
       ordered-statistic DDM frame at L\ :sub:`d` = 16 with Doppler GUARD 6.
       Cubes, list and header exact
     - ``test_cfar_columns_tdm``, ``test_cfar_columns_ddm``
     - passing (``make -C dv/tb/top cfar_columns``)
   * - AXI read error while chirps keep coming
     - ``test_frame_read_error``
     - passing
   * - ``ABORT_POST`` in mid Doppler pass while two frames wait, the waiting
       frames exact, no read burst of the aborted pass issued after the
       abort; both pipelines ending a Doppler block together, the Doppler
       input span between the polls around it and the frame busy cycles of
       each pipeline within 5 %
     - ``test_frame_abort``
     - passing
   * - ``ABORT_POST`` while a Doppler transform of the aborted frame is
       offered and waits behind range transforms: it starts and is dropped,
       no other transform of the pass starts, no busy cycle is counted for
       it, the next frames exact
     - ``test_abort_offer``
     - passing
   * - ``ABORT_POST`` in the Doppler pass with a frame waiting, in the CFAR
       and peak pass with records in flight, and in the angle pass before
       every gather is issued: header with bit 49, count 0 and the slot, only
       a prefix of the list and exact range-Doppler beats before it, nothing
       after it, ``FRAMES_ABORTED``, ``ABORTED_FRAME``, FRAME_OVERRUN at the
       command and FRAME_DONE after the header's response, the waiting and
       the next frames exact.
       ``ABORT_POST`` while a header waits for its response, with no frame
       live and during range processing: no effect, nothing counted
     - ``test_abort_command``
     - passing
   * - Frames with the angle pass and 100 or more records each, back to back
       and 12,000 cycles apart (between the minimum range period and the
       post-processing period): no frame refused and no chirp dropped, a
       Doppler pass only after the header response of the frame before,
       every range cube exact at its slot's base, every completed list
       exact, consecutive lists in alternate bases, at least one frame per
       post-processing time less one, every aborted frame counted once with
       no header and the last one in ``ABORTED_FRAME``
     - ``test_overload``, ``test_overload_long`` (``make acceptance``)
     - passing in CI and in ``make acceptance``
   * - Range-only frames at the same periods: every frame done, no header,
       no abort
     - ``test_overload`` (``test_overload_range_only``)
     - passing
   * - Frames 2,400 cycles apart, below the minimum range period: every
       frame-start taken, taken in place of a waiting frame or refused with
       NO_BUFFER drops of all its chirps, counters, cubes and lists as the
       model
     - ``test_overload`` (``test_overload_below``)
     - passing
   * - Frame-start 1 cycle before and 1 cycle after the last valid of a
       frame (every cycle from 7 before to 8 after in acceptance), and 40
       and 2 cycles before and 12 after the first Doppler read of a waiting
       frame (every cycle from 32 before to 16 after in acceptance) while
       the frame before it writes its header: every range tile in its own
       frame's cube, no frame that read its cube aborted, counters as the
       model, both outcomes (waiting frame aborted, slot of the finished
       frame taken) across the grant offsets, and no frame refused, since
       only one frame is in range processing at these offsets
     - ``test_overload_sweep``, ``test_overload_long`` (``make
       acceptance``)
     - passing in CI and in ``make acceptance``
   * - Frame-start in the cycle of the last valid of a frame: the valid
       belongs to the new frame, so the chirp is dropped as SHORT, its
       tiles stay unwritten and the valid counts in ``EXTRA_SAMPLES``
     - ``test_overload_edge``
     - passing
   * - ``END_FRAME`` written with its access cycle from 2 cycles before to
       8 cycles after a frame-start, on a range-only frame without chirps and
       on a frame with chirps and post-processing. Every frame is done with
       ``STATUS`` at 0. When the command acts after the frame-start, T x L
       MISSING chirps count in ``CHIRPS_DROPPED`` and in the header's drop
       count, and when it acts in the frame-start cycle or before, the frame
       runs as usual. A second ``END_FRAME`` on the closed frame counts
       nothing. Counters, cubes and lists match the model, and so does the
       next frame. Two frame-starts 1 to 6 cycles apart with a refused set
       pending end the first frame with every position missing and count one
       refusal. In the sequencer alone, frame ends 1 to 4 cycles after their
       frame-start and frame-starts back to back, each cut by the next, give
       one FRAME_DONE per frame and take the commit once
     - ``test_end_frame``, ``test_end_near_start`` (sequencer testbench)
     - passing
   * - Frame-start in the cycle of the B handshake that ends a frame's
       phase and one cycle later. At the header response of the frame in
       post-processing the waiting frame is aborted, and one cycle later
       the finished frame's slot is taken and nothing is aborted. At the
       last range write response of a range-only frame, with three frames
       in range processing, the new frame is not taken, and one cycle later
       it takes that frame's slot. At the last range write response of a
       frame while another frame is in post-processing, the new frame is
       not taken, and one cycle later the frame now waiting is aborted.
       Tiles, counters and ``FRAMES_DONE`` as the model
     - ``test_overload_header``
     - passing
   * - Reset in an overloaded run, an APB read in the first cycle after
       ``rst_n`` rises, then a clean frame in slot 0 with its list at
       ``LIST_BASE_0``
     - ``test_overload`` (``test_overload_reset``)
     - passing
   * - Cube writer at its limit of 128 write bursts outstanding under 1,400
       to 1,600 cycles of B latency, never more, range cube exact
     - ``test_write_limit``
     - passing
   * - Burst rules of the memory port in a frame with the angle pass (A =
       16, E = 32) under random AW, W, B, AR and R backpressure and up to
       1 us of read latency: every valid held with a steady payload until its
       handshake, AWVALID raised with the WVALID of the first beat, the next
       write burst offered only after the address and the last beat of the
       one before, ``axi_bready`` 1 outside reset, write bursts of one or two
       beats and read bursts of at most 16, and the frame exact
     - ``test_axi_rules``
     - passing
   * - Peak grouping holding the CFAR cells of a small frame while it still
       sends the long list of the frame before, both frames exact
     - ``test_cfar_hold`` (by name only, not in ``make test``)
     - failing: both frames are exact, but no cell is held, because the
       next frame's Doppler pass starts only after the peak grouping's
       ``pk_seq_done`` (the held cell is reached in the detection chain
       testbench, see above)
   * - Angle gathers of 1 to 192 beats across 512-byte boundaries with read
       errors and 1 us latency, Doppler pass with gathers, aborts
     - ``test_doppler_reader``
     - passing
   * - Doppler passes of K = 8 and K = 24: every tile read whole in the
       bursts of whole blocks, only the transforms of kept bins offered and
       exact, read errors on a first beat and on the unused second beat of a
       partial tile reported
     - ``test_half_blocks`` (Doppler reader testbench)
     - passing
   * - Doppler buffer held full by slow pipelines against fast reads,
       transforms, gathers and the end of the pass exact
     - ``test_buffer_full`` (Doppler reader testbench)
     - passing
   * - Abort with 32 read bursts in flight and none answered: the pass ends
       only after the last beat of every burst, the next pass exact
     - ``test_abort_latency`` (Doppler reader testbench)
     - passing
   * - Sequencer angle phase, angle sizes and schedules, transforms back to
       back, range priority, blanking count in the header
     - ``test_sequencer_input``, ``test_sequencer_frames``
     - passing
   * - A shift of 1 or 2 in one field of each schedule register, every field
       in turn, and two drawn schedules: the tag of every sample at both FFT
       inputs carries the fields at the positions of the build, in the
       4,096-point and 16-point builds
     - ``test_schedule_fields`` (sequencer testbench, groups ``frames`` and
       ``reduced``)
     - passing
   * - Slot rule in the sequencer alone: lowest free slot, the older of two
       waiting frames aborted, refusal with two frames in range processing,
       list bases per Doppler start, ``ABORT_POST`` in each phase and in the
       cycle of a frame-start abort (both counted, ``ABORTED_FRAME`` in
       order), random frame-starts against the bound checker
     - ``test_slot_rule``, ``test_abort_post``, ``test_abort_both``,
       ``test_random_frames`` (sequencer testbench)
     - passing
   * - Angle unit against the angle model: several rows, unused channels,
       positions at or above A, single row, single column, empty map, zero
       detections, read errors, abort, backpressure, throughput, each table
       read once from the bank the frame names, with the table named on
       every read
     - ``test_angle`` (unit testbench)
     - passing
   * - Full frames with the angle pass bit-exact: mixed array, calibration,
       PHASE_STEP, 1 us reads with RVALID gaps; an empty list
     - ``test_angle_exact``
     - passing
   * - Angle pass with a long list while the next frame runs range at 80 %
       load: no chirp dropped, records exact, no pipeline hold
     - ``test_angle_load``, ``test_angle_load_long`` (``make acceptance``)
     - passing in CI and in ``make acceptance``
   * - AXI read error during the angle gathers
     - ``test_angle_read_error``
     - passing
   * - ``ABORT_POST`` in the angle pass while two frames wait, at most one
       record after the command, the waiting frames exact
     - ``test_angle_abort``
     - passing
   * - A 256-point azimuth transform of 192 channels clamps at 24 bits
       (header bit 54, ``FFT_OVERFLOWS``, its interrupt); azimuth and
       elevation outputs clamp at 16 bits, counted in
       ``OUTPUT_SATURATIONS`` with bit 54 clear
     - ``test_angle_numeric`` (``test_angle_clamp``)
     - passing
   * - Interference blanking on some lanes with the angle pass on, the next
       frame blanked while records are written
     - ``test_angle_numeric`` (``test_angle_blanking``)
     - passing
   * - AW and W stalls of 100 to 250 cycles through the angle pass, 1 us
       reads, the next frame at 80 % range load
     - ``test_angle_traffic`` (``test_angle_write_stalls``)
     - passing
   * - Calibration and array-map banks loaded and committed during each of
       four frames, each frame exact with its own tables, writes to busy
       banks refused until the angle pass ends
     - ``test_angle_traffic`` (``test_angle_tables_rewritten``)
     - passing
   * - Host writes to the free calibration and array-map banks of the bank
       numbers that the angle pass reads, from the end of a frame's chirps
       until its list header, each read back with the entry that shares its
       memory word. Calibration bank 1 with array-map bank 2, then the
       mirror on the tables so written. Writes to the busy banks are refused
       and leave their entries unchanged, ``BANK_BUSY`` shows the banks of
       the profile, and both frames are exact
     - ``test_angle_table_writes``
     - passing in ``make -C dv/tb/top angle_table_writes``
   * - Line and branch coverage of the RTL at 90 % or more, every ``c_``
       cover property hit
     - ``make coverage``
     - limits met in the run of the coverage chapter, in which the
       ``sizes`` group did not start
   * - Point-target scenes with azimuth, 200 in acceptance
     - ``test_angle_scenes``, ``test_angle_scenes_long`` (``make
       acceptance``)
     - passing in CI and in ``make acceptance``
   * - DDM frame at R = 4, T = 3, M = 4 and L = 64 bit-exact in both cubes,
       the list and the header, under AXI backpressure with one failed
       range-Doppler write (header bit 50, ``AXI_WRITE_ERRORS``, the first
       address, the beat not retried), then with the angle pass under long
       AW and W stalls
     - ``test_ddm_exact``
     - passing (``make test``)
   * - DDM frame at R = 16, T = 12, M = 16 and L = 256 (192 virtual
       channels) bit-exact with the angle pass
     - ``test_ddm_full`` (``make acceptance``)
     - passing in ``make -C dv/tb/top ddm_full`` (RTL of commit 5ecf42f), 0 words
       differ
   * - DDM point-target scenes over the whole Doppler span with an array
       map and calibration, at least 95 % of the targets found within one
       bin in range, resolved Doppler and azimuth, 200 in acceptance
     - ``test_ddm_scenes``, ``test_ddm_scenes_long`` (``make acceptance``)
     - ``test_ddm_scenes`` passing, 3 of 3 targets (``make test``).
       ``test_ddm_scenes_long`` written, not run
   * - DDM band tables: a tie between rotations, every DDM limit refused
       with the previous profile kept (symmetric tables, L = 16 at M = 4),
       two targets in one folded cell, two in neighbouring folded cells of
       different rotations, M = 2 and M = 16, a gather split at a 512-byte
       boundary at R = 3 under the burst rules, and 65,536 folded cells
     - ``test_ddm_bands``, ``test_ddm_cells`` (``make acceptance``)
     - ``test_ddm_bands`` passing, 6 of 6 (``make test``).
       ``test_ddm_cells`` written, not run
   * - CFAR with TRAIN 32 at L\ :sub:`d` = 8 and 16 and at TDM L = 16, the
       windows without a training cell refused
     - ``test_ddm_cfar``
     - passing (``make test``)
   * - TDM and DDM frames in turn, each profile committed during the frame
       before, and DDM frames with the angle pass back to back under the
       slot rule
     - ``test_ddm_modes``
     - passing, 2 of 2 (``make test``)
   * - ``ABORT_POST`` in each post-processing pass of a DDM frame, an AXI
       read error in its gathers, and a reset during a DDM frame with an
       APB read in the first cycle after it
     - ``test_ddm_abort``
     - passing, 5 of 5 (``make test``)

Frame owners of writes
----------------------

The top-level testbench gives every AXI write to the frame that owns its
address, and never goes by the order in which writes arrive. A frame owns the
regions below, placed at the bases that its descriptor took at its
frame-start (see the memory formats in the interface chapter). Frame f is the
f-th frame-start after reset, and the testbench records the cycle of each
``fe_frame_start``.

.. list-table::
   :header-rows: 1

   * - Region
     - Bytes
     - Live
   * - Range cube
     - K x V x L x 4 from ``RANGE_CUBE_BASE_s`` of the slot s that f took
     - from the frame-start of f to the frame-start of the next taken frame
       whose range cube overlaps it
   * - Range-Doppler cube
     - K x V x L x 4 from ``DOPPLER_CUBE_BASE``
     - from the first read of the Doppler pass of f, up to and including the
       list header of f
   * - Detection list
     - 4,097 x 32 from ``LIST_BASE_0`` or ``_1``, alternating over the frames
       that start a Doppler pass
     - as the range-Doppler cube

The slot of a frame comes from the frame-level model of the slot rule
(``FrameSlots`` in the model), which every top-level test uses. Outside the
overload tests the model runs on what the write side of the bus shows. A
frame with post-processing is done at the write response of its list header,
found by its frame number, and a range-only frame at the last response of its
range tiles. Until then the model keeps the frame in range processing, so a
frame-start takes the lowest free slot or is not taken. When a release falls
within 16 cycles of a frame-start, the model decides the frame-start with and
without that release, and the first range write after the frame-start picks
between the outcomes. Tests that see the slots inside the sequencer give the
model the slot of every frame and the waiting frames that were aborted, and
the model reports a slot that was not free at the frame-start. The tests of
the shortest frame period also decide every frame-start with the model, from
the phases of the slots seen in the cycle of the decision.

The overload tests give the testbench the slot of every frame and the
waiting frames that were aborted, as the frame-level model decides them from
the bus (see Frame slots under overload).

The live spans follow the frame flow of the design chapter. A Doppler pass
reads only after the responses of all range tiles of its frame, one frame at
a time is in post-processing, and the list header is the last write of a
frame. A frame that was aborted while waiting has never read, so it owns
nothing beyond its range cube, and a header at its list base has no owner.

A write that lies in no live region or in two, and a burst that runs past the
end of its region, fail every test that checks the memory or the write
bursts. Each frame's range tiles, range-Doppler beats, records and header are
then compared with the model write by write, each expected once. A later
frame that overwrites part of an older cube therefore cannot hide an error of
the older frame, which a check of the final memory alone would miss.

Frame slots under overload
--------------------------

When frames come faster than post-processing, the outcome of a frame-start
depends on the phase of every frame in the cycle of the decision, and the
testbench cannot predict those cycles. The overload tests therefore run the
frame-level model (``FrameSlots`` in the model) on the order of events seen
at the AXI ports, and check the block against what the model allows in that
order:

* a frame's range processing ends with the response of its last range tile,
  found by address at its slot's range cube base,
* its Doppler pass has started by its first read of that cube,
* its post-processing ends with the response of its list header, found by
  the frame number in the header.

A frame-start counts either end from the cycle after its B handshake. A
frame-start in the cycle of the handshake still finds the frame in its old
phase.

The Doppler pass starts a few cycles before its first read, and no earlier
than the frame's range end and the header response of the frame before it,
so the model refuses a Doppler pass while another frame is in
post-processing. The testbench also takes it to start at most 64 cycles
before its first read, because ``axi_arready`` is never held in these
tests. That bound is the testbench's, not the specification's. A frame-start in that gap, which would
abort the oldest waiting frame if it had not started, is decided by whether
that frame ever reads its cube. Every other frame-start has exactly one
outcome. The model then places each taken frame's range cube at its slot's
base, gives each Doppler pass its list base in turn and each header its
slot, and the memory, the write bursts, the lists and the counters are
compared with it as in the other full-frame tests.

The periods of the tests come from the design chapter, section Frame period:
the minimum range period P\ :sub:`range`, with the largest write latency that
the test gives its memory as WRITE, and P\ :sub:`min` with the same latencies, a
record for each target and its range term at the bound. Between the two
periods at most one frame is in range processing, so no frame-start may be
refused there. The grant sweep checks this around the Doppler grant of a
waiting frame, where the frame before gives up its slot at its header
response and the waiting frame starts its pass in the cycles after.

Point-target scenes
-------------------

A scene holds point targets of amplitude A per channel in complex Gaussian
noise of variance sigma\ :sup:`2` per part, generated with NumPy. Each target
sits at a random continuous range, Doppler and azimuth, up to half a bin from
a bin centre. Its post-integration SNR is its power per virtual channel in
its detection-map cell (k, d) after the range and Doppler transforms, against
the mean noise power of that cell per channel. The window losses and the loss
of the offset from the cell centre are included::

    SNR = A^2 * Gr * Gd / (2 sigma^2)
    G   = |sum over n of w[n] exp(j 2 pi delta n / M)|^2 / sum over n of w[n]^2

in each direction, with w the window (1 when off), delta the offset and M the
transform size. Without windows or offsets it reduces to N x L x
A\ :sup:`2` / (2 sigma\ :sup:`2`). The TX phase of each slot and the array
steering come from the array-map words that the model uses. A target counts
as found when a record lies within one bin of it in range and in Doppler and,
with the angle pass, its first or second azimuth peak lies within one azimuth
bin, counted cyclically. The scene tests print every miss.

Mutation testing
----------------

The mutation table (``dv/mutants/mutants.tsv``) holds deliberate test bugs:
one-line faults drawn from the RTL with ``shuf`` and a fixed list of operators,
each applied to a copy of the repository and run against the test named in
its row. A fault is killed when that test fails, including by its cycle
watchdog. A build error or a wall-clock time-out is not a kill. A unit's rows
join ``make mutants`` when its own tests pass. Rows are only added, and a
row leaves the table only when its line is gone or it does not build.

Rows are drawn with ``scripts/mutants.py draw``, which takes candidate lines
from the files given, or only from one block of them when you give
``--lines FIRST-LAST``, half of them control lines and half data lines,
and one operator for each. A plain copy, such as a header field taken from
a register, has no operator in the fixed list. Add
``--extra-operators zero-value`` to draw such a line with its right-hand
side replaced by zero. Commit the drawn rows before you run them. Run some
rows alone with ``scripts/mutants.py run --units UNIT --ids "ID ..."``
and an absolute ``--work`` folder, or ``make mutants MUTANT_UNITS=UNIT``.
Each row runs in a copy in a slot folder of the work folder, one slot per
running job, and its test log is kept in the ``logs`` folder there. A copy
in a slot keeps the paths of the copy before it, so ccache serves the
unchanged C++ of its testbench. Add ``--keep`` to give each row a copy of its
own that stays after the run.
A row that survives gets a new or a stronger test, and its test column then
names the test that kills it.

Two ingest rows are written by hand, because no operator of the list gives
their fault. ``ingest-015`` keeps the TX-slot mask of a loop at the loop's
end, so the next loop finds its slots taken, and runs against the
``drop_causes`` group of the top-level testbench. ``ingest-016`` leaves the
mask out of the TX_SLOT cause, so only a slot of T or above is dropped, and
runs against the ingest testbench, whose ``test_repeated_tx_slot`` repeats
slots within a loop.

The table holds 83 rows, two of them waived. Most rows run against a unit
testbench, the others against a top-level group.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Tests
   * - FFT
     - 5
     - FFT testbench ``exact``
   * - Reorder
     - 4
     - FFT testbench ``ring`` (3) and ``exact`` (1)
   * - Ingest
     - 17
     - ingest testbench (10), top-level ``drops`` (3), ``start_gap`` (3) and
       ``drop_causes`` (1)
   * - Host port
     - 10
     - host testbench (7), top-level ``regs`` (2) and ``accept`` (1)
   * - Sequencer
     - 13
     - sequencer testbench ``frames`` (10), top-level ``frame_end`` (3)
   * - Cube writer
     - 4
     - top-level ``accept`` (3) and ``frame_exact`` (1)
   * - Doppler reader
     - 8
     - Doppler reader testbench (6), top-level ``frame_read_error`` (2)
   * - NCI, CFAR, peak grouping
     - 6, 8, 5
     - NCI testbench (4), detection chain testbench (15)
   * - Angle unit
     - 5
     - angle unit testbench

The first three sequencer rows, the two waived ones among them, sit in the
job queues, the range input and the profile kept at a frame-start. The other
nine are drawn block by block from the
slot rule and the post-processing control, and each runs against the
``frames`` group of the sequencer testbench, whose bound checker follows
every slot and phase. With ``scripts/mutants.py run`` all nine are killed,
six by that checker and three by the list-base and ``ABORTED_FRAME`` checks
of the tests.

.. list-table::
   :header-rows: 1

   * - Block
     - Rows
   * - Waiting frames, the older waiting frame, the frame-start decision
       (``mrs_sequencer_frames``)
     - ``sequencer-004`` to ``006``
   * - ``ABORT_POST`` and its report beside a frame-start abort
       (``mrs_sequencer_frames``)
     - ``sequencer-007`` and ``008``
   * - List base at each Doppler start (``mrs_sequencer_frames``)
     - ``sequencer-009``
   * - End of the detection pass and its write wait (``mrs_sequencer_post``)
     - ``sequencer-010`` and ``011``
   * - Slot field of the list header (``mrs_sequencer_post``, zero-value)
     - ``sequencer-012``

The rows of the Doppler-division MIMO lines are drawn block by block from the
lines that DDM frames added, with seed 41. Each runs against one named test
of a unit testbench, given as ``TB_TESTS=NAME`` in its test column, so that a
row takes seconds instead of a whole group. A named test has no job of its
own in ``make test``, so its baseline is run again before the rows.

.. list-table::
   :header-rows: 1

   * - Block
     - Rows
     - Test
   * - Band fold, occupied bands and totals slots (``mrs_nci_fold``)
     - ``nci-004`` to ``006``
     - NCI ``test_corners``
   * - Folded sum into the map value (``mrs_nci_lane``)
     - ``nci-007``
     - NCI ``test_corners``
   * - Folded map size of the CFAR (``mrs_cfar``)
     - ``cfar-007`` and ``008``
     - detection chain ``test_ddm_short_maps``, loaded map
   * - Neighbour rule across rotations (``mrs_peak_window``)
     - ``peak-003`` and ``004``
     - detection chain ``test_ddm_neighbouring_folded_cells``, loaded map
   * - Rotation of the record (``mrs_peak_table``, zero-value)
     - ``peak-005``
     - detection chain ``test_ddm_neighbouring_folded_cells``, loaded map
   * - Gather requests per transmitter (``mrs_angle_request``)
     - ``angle-004`` and ``005``
     - angle ``test_ddm_small``
   * - TX_SLOTS rule and the folded-bin rule (``mrs_host_check``)
     - ``host-009`` and ``010``
     - host ``test_ddm_rules``
   * - One TX slot in the offered DDM descriptor (``mrs_host``)
     - ``host-011``
     - host ``test_ddm_registers``
   * - TX slot of a DDM chirp (``mrs_ingest_front``)
     - ``ingest-017``
     - ingest group ``ingest_ddm``

With ``scripts/mutants.py run`` 15 of these 17 rows are killed, seven by the
bound checkers, seven by the tests' comparison with the model or the
expected result, and one by the cycle watchdog of the ingest testbench.
``host-009`` survived the first version of ``test_ddm_rules``, which had no
TDM set at the TX_SLOTS limits, and is killed since those sets were added.
Two more rows were drawn, ``angle-003`` on the request stage's load enable
``in_valid && in_ready`` and ``sequencer-013`` on the enable of the map cell
target, and both survived. Both conditions were redundant. The angle unit
pushes a detection to the request stage only while the stage is ready, and
the map target is read only after the Doppler reader reports its end, from a
descriptor that holds through the pass. The RTL now takes every push (its
checker asserts that a push comes only while the stage is ready) and loads
the target in every cycle, so the lines of the two rows are gone and the rows
left the table under its rule. The table's two waivers are unchanged.

Known limits
------------

Proof scope
~~~~~~~~~~~

``reorder_flow_bmc34`` checks only the first outputs of the first 8-point
transform, with no ring wrap. Its run time grows too fast for the depth of
two wraps, and no proof covers a window across the ring halves, which only
the ``reduced`` group of the FFT testbench runs (FFT chapter, section Reorder
proof).

``fft_flow_desc`` is unbounded only together with ``fft_flow``, whose
descriptor properties it assumes. Its all-ones descriptor stands for every
value only because the FFT does not read descriptors, which is argued and not
proved.

``sequencer_range_wait`` takes range slots of 8 to 32 points and Doppler and
angle transforms of up to 32 samples. Larger slots are checked by the
range-wait checker in simulation only (design chapter, section Formal check
of the range wait).

``ingest_half_reads`` replaces the front end with free strobes that keep its
rules, and it rests on ``ingest_half_writes`` for its writes. Neither proof
alone covers the whole ingest (ingest chapter, section Formal check of
chirp-buffer ownership).

The FFT's RAM delay line and its shared round-and-clamp stage were each
checked once outside the repository, and the same check of the W8 rotator was
undecided after 900 s. No make target repeats them. The FFT testbench
compares every size with the model (FFT chapter, section Known limits).

Proof upkeep
~~~~~~~~~~~~

The unbounded ingest and range-wait proofs rest on helper invariants written
for the present read port, bank arbitration, job emitter and blanking flush.
The FFT flow checker reads internal state of ``mrs_fifo_ram``, ``mrs_fifo``
and ``mrs_ram_sp`` through its bind file. A correct change to any of these
can therefore fail ``make formal`` until the helpers are updated.

``make formal`` runs every harness in prove mode, so the cover statements of
the ingest and sequencer harnesses are not run. A cover run of the sequencer
harness for a wait of a whole largest transform stopped undecided at step 25.

Reduced builds and netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced layout builds of the CFAR, cube writer and Doppler reader are
linted and synthesized, not simulated. In one run outside ``make test`` the
reduced Doppler reader, 248 cells under the 40,000-cell limit, failed the
three rate tests of its testbench, which need more than one burst in flight.

Only ``reduced_shifts`` runs on a reduced ``mrs_top`` in ``make test``, and it
checks the stage-shift fields. Every other top-level group runs at the full
size. The model's commit check takes the azimuth and elevation sizes of the
full-size block and does not check the lane mask against
``IngestNumLanes``, so on a reduced build it takes sets that the block
refuses (interface chapter, section Parameters). ``reduced_shifts`` stops
when the block refuses a set that the model takes.

The signed-select check of ``make lint`` reads only the full-size ``mrs_top``
build. Selects at the reduced sizes of ``make pnr`` and ``make gate-top`` are
not checked (design chapter, section Layout).

``make gate-top`` runs only the 256-point range frame, with no Doppler,
detection or angle pass and no SDF, on a reduced netlist of 628,324 cells and
621 macros, about 70 % of the full size. The full-size netlist cannot be
simulated in a working day on an 8-core, 24 GB machine (design chapter,
section Top-level test on a netlist).

The gate-level runs have no SDF delays, so hold and clock skew are not
simulated. The copied flop models add 10 ps to avoid a race through the
zero-delay clock tree.

``make gate`` does not apply to the FFT stages laid out on their own
(``mrs_fft_bf``, ``mrs_fft_cmul``). Their outputs, ``valid`` included, come
from an unreset delay line, so the reset is checked on ``mrs_fft`` only.

The gate-level rule picks data outputs by name, so it also leaves out outputs
that are reset, such as ``host_seq_profile`` and ``seq_ing_frame_slot``. It
leaves out 21 of the 49 outputs of the sequencer
(``make gate BLOCK=mrs_sequencer``), and the routed sequencer netlist (RTL of
commit f48223c) passed only under an older rule.

The fakeram macros have one typical-corner timing model, used at both WC and
BC, so slack at a macro pin is not a true corner figure.

Numeric checks
~~~~~~~~~~~~~~

Under the default schedule the mean rounding error is 0 by construction,
because with no shift the output errors of a transform sum to exactly 0. With
one shift in S5 and S6 it is at most 0.0013 LSB at 512 points and 0.0003 LSB
at 4,096 points (``make test``, ``test_mean_error_late_shift``). No test uses
a shift in S0 or S1.

A 24-bit clamp in an azimuth transform is reached only at A = 256 and
V = 192, 0.03 % over the limit. Elevation transforms of at most 32 points
cannot clamp at 24 bits, so only their 16-bit clamp is tested.

Counter saturation, at a width of 8 bits, and two events on one counter in
one cycle (single-bit errors of the chirp buffer and both reorder rings in
``ECC_SINGLE``) are tested only in the counter unit test. No
top-level test reaches either, and saturation at the full 32 bits would need
2\ :sup:`32` events.

Range load cases
~~~~~~~~~~~~~~~~

In ``make test`` the 85 % load case and ``test_range_sizes`` reach 85 % and
4,096 points only in shortened frames. Their full-length forms are
``test_range_load_long`` and ``test_range_accept4k`` in ``make acceptance``
(see Long runs).

Under 80 to 85 % range load the angle pass moves only 1.06 to 1.78
detections per microsecond. The load cases in which post-processing fits in
the next frame therefore keep 48 and 64 range bins, and the testbench prints
their spare margin without checking it. In the full-length 83, 84 and 85 %
runs of ``make acceptance`` the loaded frame after the first sees only Doppler
work, and its angle work arrives in the frame after it. The load cases use
linear arrays only.

Doppler window rule in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The range-only profiles of the model carry no CFAR fields, so the model's
commit check cannot refuse a range-only set at L = 16 while
``CFAR_DOPPLER_WINDOW`` still holds GUARD 7 or 8 from an earlier write,
although the interface chapter refuses it. No test commits such a set.
``test_cfar_cut_refused`` covers the refusal with ``POST_ENABLE`` at 0
through a full profile, which carries the window. A TDM frame has 16 loops
or more, so the rule at 8 Doppler bins is checked in the model tests only.

In the load groups the wait of a transform that arrives while its pipeline
idles is printed, not asserted. ``test_range_start_gap`` asserts it. A range
job that becomes ready in the cycle after an angle transform ends is hit only
once or twice per run of ``test_range_start_gap``. With both pipelines idle
as a group closes, the second starts exactly 8 cycles after the offer, which
is the limit itself.

Cases checked in part
~~~~~~~~~~~~~~~~~~~~~

In ``make test`` the grant sweep tries three offsets from the first Doppler
read (-40, -2 and +12 cycles). Only ``test_grant_sweep_long`` in
``make acceptance`` sweeps every cycle, and it reaches a frame-start in the
cycle of a Doppler grant only when the first read comes within 32 cycles of
the grant. No test asserts that case.

The top-level testbench feeds its slot-rule model from the bus in two ways,
one for the overload tests and one with a 16-cycle margin for the others.
Some timelines also assume that a Doppler pass starts at most 64 cycles
before its first read (see Frame owners of writes and Frame slots under
overload).

Writes without an owner fail only the tests that check the memory or the
write bursts. The list-order, angle-throughput and header-timing checks pick
writes by list base and cycle window, and compare no data.

That Doppler reads wait for the write responses of the range tiles is checked
only by the bound checkers of the cube writer and sequencer, because the
testbench memory stores a beat when it is accepted.

``test_angle_abort`` checks that an abort cuts the record writes, not the
gathers. The frame still issues all 8 of its gathers.

``test_frame_modes`` does not assert that the frame before is still in
post-processing when the host rewrites its tables.

No test places a frame-start between two uncommitted shadow writes. The
shadow-write and commit covers at a frame-start are hit only in the host port
testbench.

The two pipelines writing the detection map in one cycle is a cover point,
not an assertion.

``test_table_read_wait_angle`` does not check that a host read met a unit
read of the same bank.

No bound checker asserts that an APB table read waits only for a unit read
of its own bank memory. Only ``test_angle_read_other_table`` in the host
port testbench checks it, for the calibration and array-map banks.

``test_angle_table_writes`` cannot see at the ports that a write met the
angle unit's copy of its tables. Its writes follow each other within 48
cycles from the end of the chirps to the list header, and the frame's first
gather must fall among them.

A CFAR set with TRAIN 0 also breaks the RANK rule, so at the ports its
refusal cannot be told apart from a RANK refusal.

In ``test_cfar_columns`` a wrong rank order in the range window need not
reach the list in the frames with range GUARD 8, which have no training
cell, in the N = 32 frame with GUARD 6 and in the DDM frames at
L\ :sub:`d` = 8. There it is caught only by the rank assertion of the CFAR
checker. Cell-averaging frames use no ranks.

The DDM target picker of the model (``random_targets``) can find no place
for a third target at K = 8 and L\ :sub:`d` = 8 with a margin of 2 bins. It
then loops without advancing simulated time, so no cycle watchdog stops it.
``test_cfar_columns`` takes a margin of 1, where three targets always fit.

The range cube of each descriptor slot came after the plan review and has
had no design review of its own. The overload rule built on it was reviewed
(design review chapter).

Statements read from the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The statements of the interface chapter below were read from the RTL, and no
test checks them:

* ``apb_pready`` and ``apb_pslverr`` are the only outputs with a
  combinational path from an input.
* Every event of a frame, an error response to its list header included, is
  recorded before its FRAME_DONE.
* The rows of section Requests that meet for ``END_FRAME`` meeting other
  front-end inputs, for a write to a ``FIRST_*_ERROR_ADDR`` word meeting a
  failing response, for a table access meeting a unit read of the same bank,
  for two AXI accesses to one address, for ``END_FRAME`` and ``ABORT_POST`` in
  one write and for a frame-start meeting ``ABORT_POST``.
* The cycles at which ``FRAME_NUMBER``, ``COMMIT``, ``CONFIG_ERRORS``,
  ``ABORTED_FRAME``, ``FRAMES_ABORTED`` and FRAME_OVERRUN follow a frame-start
  or ``ABORT_POST``, and the cycles of the frame-start decision and of a
  Doppler pass start. The grant sweep checks only the outcome of a
  frame-start near that start.
* A chirp-start in the cycle of a frame-start, a frame-start ignored with
  ``ENABLE`` at 0 holding a profile write, the banks of a committed set being
  busy from the cycle after the ``COMMIT`` write, an APB access held through a
  reset, and ``LIST_OVERFLOWS`` of a frame aborted after its CFAR and peak
  pass.
* The legal ranges of the parameters. No build at a value outside them was
  tried.

The row of section Requests that meet for a table write meeting a change of
``BANK_BUSY`` is not tested at the cycle of the change. Its statement that a
frame-start makes no free bank busy was read from the RTL.

Mutation and coverage
~~~~~~~~~~~~~~~~~~~~~

``sequencer-001`` and ``sequencer-002`` survive and are waived. They change
only which of two free pipelines takes a range job, a choice the
specification leaves free, and the memory contents, counters and range-job
wait stay the same (``make mutants``).


The coverage report lists an RTL file without coverage points and does not
fail on it.

Repeated test code
~~~~~~~~~~~~~~~~~~

Some verification code is written more than once. The FFT and reorder flow
checkers each hold their own sample-picking LFSR. Every ingest and sequencer
proof harness holds its own one-cycle reset, and the two that run the
pipeline input engine each connect their own instance of it. The Doppler
reader and host port testbenches keep their own reset sequences, because they
start the clock and release the reset at other edges. The slow AXI read model
is written once for the Doppler reader testbench and once, with burst checks,
for the top level. The top-level testbench feeds its one model of the slot
rule from the bus in two ways, and each way finds the header response in its
own code (see Frame owners of writes).

The unit testbench Makefiles add their Verilator arguments to
``COMPILE_ARGS`` and ``EXTRA_ARGS``. Give further arguments in the
environment (``COMPILE_ARGS=... make -C dv/tb/host``), because on the make
command line they replace the coverage and build-size arguments.

Limits of the layout, gate-level and frame-period checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate BLOCK=mrs_fft_bf`` fails by design. The butterfly laid out on its
own takes its outputs, ``valid`` included, from its unreset RAM delay line, so
the reset of the pipeline is checked on ``mrs_fft`` only. The multiplier
``mrs_fft_cmul`` resets the tag beside its product and passes.

The routed netlists of the laid-out modules were not run under the per-block
tables of the design chapter (section Gate-level reset), and their results
under the earlier name rules no longer apply. The sequencer's routed netlist
is of the RTL of commit f48223c.

The shortest frame period P_min is an upper bound. The bound of its range term
is argued from the scheduling rules and checked only at the profiles of the
frame period tests, with the cut Doppler window at the four of ``make -C
dv/tb/top frame_period`` and at 4,096 points only before the cut. Its angle
steps hold only while the populated rows times the azimuth size stay at most
256, and 36 of their fixed cycles are not counted stage by stage. They are
the steps of detections with two azimuth peaks, so a pass whose detections
have fewer ends well before the sum, about one FftLatency a wave sooner when
none has a peak. The read-latency limit at 512 loops, the write latency of
about 155 cycles above which the records slow down, range tiles written among
the records and a last group closed by the next frame-start are read from
the RTL and not measured (design chapter, section Frame period; ``make -C
dv/tb/top frame_period``, ``make acceptance``). The frame period tests set
their period from a WRITE of the given latency plus 3 cycles, while the
testbench memory answers 2 cycles after the given latency when it answers
one burst a cycle, so the runs at P\ :sub:`min` run 3 cycles above the
period of the latencies seen. Each pass is still checked against the sum
with the latencies seen.

``mrs_cube_writer`` is not tested at its reduced size (``PackerDepth`` 1). It
has no unit testbench, and ``mrs_top`` has no parameter for it. The other
reduced builds run only the unit tests that apply at their sizes, and the
tests left out are listed in the design chapter, section Layout (``make
reduced-tests``).
