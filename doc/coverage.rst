Coverage
========

Code coverage is taken with Verilator's line and branch counters on the same
tests that ``make test`` runs. ``make coverage`` builds every testbench a
second time with ``--coverage-line --coverage-user``, runs every job of ``make
test`` on these builds with the same pass and fail checks, and then merges the
data files of all groups with ``verilator_coverage``. The report is written
even when a test job failed, and the target fails on a failed job as well as
on a missed figure. You can therefore run ``make coverage`` in place of ``make
test``.

The coverage builds are switched by ``RTL_COVERAGE=1`` and are kept under
``build/coverage``, apart from the plain ones, so a plain ``make test`` is
unchanged. The name avoids ``COVERAGE``, which cocotb reads as a request for
Python coverage. Each testbench Makefile takes the same variable, for example::

    make -C dv/tb/top compile BUILD_DIR=$PWD/build/coverage/tb/top RTL_COVERAGE=1
    make -C dv/tb/top frame_exact BUILD_DIR=$PWD/build/coverage/tb/top RTL_COVERAGE=1

A group writes ``coverage_<group>.dat`` beside its results file. The groups
that build a reduced design of their own (``reduced`` and ``reduced8`` of the
FFT testbench, ``reduced_shifts`` of the top level) do the same, and their
data is merged with the rest, because they run the same RTL with other
parameters.

Figures
-------

Lines and branches are counted in ``rtl/`` only. Checkers, testbenches and
macro models are left out, and so is every region of the exclusion file. The
check fails when either figure is below the limit, when a test job left no
data file, when an exclusion no longer matches the text it names (see
Exclusions below), or when a cover property labelled ``c_`` was never hit.
A branch is one arm of an ``if``, a ``case`` or a conditional operator,
counted once for all instances of its module.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
   * - Lines of ``rtl/``, all units together
     - 90 %
   * - Branches of ``rtl/``, all units together
     - 90 %
   * - Cover properties of ``rtl/checkers`` labelled ``c_``
     - every one hit at least once

The report prints the figures per unit (one folder of ``rtl/``) and in total,
the exclusions with their reasons, and every cover property with its count.
It writes these files under ``build/coverage``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``uncovered.txt``
     - every line and branch never reached, per file, with its source text
   * - ``annotated/``
     - the sources annotated by ``verilator_coverage --annotate``
   * - ``merged.dat``, ``merged.info``
     - the merged data, and the same in lcov form

``make coverage-report`` repeats the merge and the check on the data of the
last run.

Results
-------

``make coverage`` in ``bash .ci/run`` on a clean clone of commit e6c6630 gave
these figures, after the exclusions below. The reset-profile function of the
package is excluded, because ``mrs_host`` and ``mrs_sequencer_frames`` call it
only to set the constant ``ResetProfile``, so it is evaluated at elaboration
and no simulation reaches its points. The host port testbench checks the
reset values that it gives (``test_reset_profile``), and so does
``test_regs_map`` at the top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - angle
     - 799 of 803 (99.5 %)
     - 258 of 260 (99.2 %)
   * - cfar
     - 451 of 461 (97.8 %)
     - 125 of 128 (97.7 %)
   * - common
     - 115 of 115 (100.0 %)
     - 54 of 54 (100.0 %)
   * - cube_writer
     - 264 of 264 (100.0 %)
     - 108 of 108 (100.0 %)
   * - doppler_reader
     - 510 of 513 (99.4 %)
     - 207 of 208 (99.5 %)
   * - fft
     - 2,324 of 2,325 (100.0 %)
     - 120 of 120 (100.0 %)
   * - host
     - 589 of 589 (100.0 %)
     - 154 of 154 (100.0 %)
   * - ingest
     - 818 of 818 (100.0 %)
     - 294 of 296 (99.3 %)
   * - nci
     - 546 of 554 (98.6 %)
     - 130 of 132 (98.5 %)
   * - peak
     - 315 of 315 (100.0 %)
     - 90 of 90 (100.0 %)
   * - pkg
     - 20 of 20 (100.0 %)
     - 4 of 4 (100.0 %)
   * - reorder
     - 339 of 339 (100.0 %)
     - 126 of 126 (100.0 %)
   * - sequencer
     - 617 of 617 (100.0 %)
     - 229 of 232 (98.7 %)
   * - all
     - 7,707 of 7,733 (99.7 %)
     - 1,899 of 1,912 (99.3 %)

All 70 cover properties labelled ``c_`` were hit in that run, the DDM ones
among them, and so were 43 of the other 44 (an unlabelled cover of the
Doppler reader's checker was missed). The whole CI run took 1,505 s of wall
time with eight jobs, with a two-core simulation beside it for part of the
run. The coverage builds take about 31 %
longer than the plain ones (figure of commit a7b27c6), so CI runs ``make
coverage`` in place of ``make test``. The largest uncovered areas are these:

* 40 entries of the CFAR reciprocal table, for training cell counts that no
  test configures,
* the CFAR send state, entered only when the peak stage has not yet taken the
  last cell of a range pass as the scan ends (the peak grouping refuses cells
  only after the last cell of a pass, so the held-cell test of the detection
  chain does not reach it either),
* the saturating rounding of the angle multiplier and of the Doppler
  reader's window product, which no test drives to full scale,
* the saturation of the ECC pending counts in the ingest and of the blanking
  count in the sequencer,
* the constant function ``pair_level`` of the NCI fold engine, evaluated at
  elaboration only like the excluded functions, which has no exclusion yet.

The cube writer at its limit of outstanding write bursts and a Doppler
transform dropped at its start because its frame was aborted are reached by
the top-level groups ``write_limit`` and ``abort_offer`` (6,941 cycles at 128
outstanding bursts, and one dropped transform on each pipeline).

The held CFAR cell is not reached from the top level. The sequencer starts
the next frame's Doppler pass 3 cycles after the peak grouping's
``pk_seq_done``, so the CFAR never meets a busy peak grouping. The top-level
group ``cfar_hold`` runs a long list followed by a small frame, fails on this
and runs by name only. The detection chain testbench holds the peak grouping
from its record output instead. In ``test_peak_holds_cfar`` it takes no
record of a frame's list until the next frame's first cell has waited 24
cycles, and it checks every cell and record of the three frames against the
model. The sequencer gives the NCI, the CFAR and the peak grouping one frame
slot, so the testbench drives the peak grouping's slot on its own and keeps
it on the frame whose list is being sent until its ``pk_seq_done``. The
coverage job of that testbench alone hits the cover property
``c_cell_held`` in ``mrs_cfar_chk.sv`` twice, once for each held frame, and
the cover is required, so ``make coverage`` fails when it is missed::

    make test-job-detect RTL_COVERAGE=1
    make coverage-report

Run this way, the report holds the data of the detection chain only, so its
figures are not those of the table above. The full run of the table counts
the cover twice as well.

The DDM cover properties were also run on the unit testbenches alone, each
coverage job with its own ``BUILD`` folder and followed by
``make coverage-report``, for example::

    make test-job-nci RTL_COVERAGE=1 BUILD=$PWD/build/cov-nci
    make coverage-report BUILD=$PWD/build/cov-nci

Every DDM cover property was hit in these runs, at the default seeds of the
testbenches:

.. list-table::
   :header-rows: 1

   * - Job
     - DDM cover properties hit
     - Fewest hits
   * - ``test-job-nci``
     - the 21 of the NCI checker
     - 28 (``c_fold_bands_8``)
   * - ``test-job-detect``
     - the 21 of the NCI checker, the 2 of the CFAR checker and the 4 of
       the peak grouping checker
     - 25 (``c_fold_rotation_13``)
   * - ``test-job-angle``
     - ``c_ddm_gather_split``, ``c_ddm_twelve_transmitters``
     - 17 (``c_ddm_gather_split``)
   * - ``test-job-host``
     - ``c_ddm_set_valid``, ``c_ddm_set_refused``
     - 29 (``c_ddm_set_refused``)

The report of a single job can fail on the line and branch limits, because
the data of the other testbenches is missing, but it still lists every cover
property with its count. The angle and host port jobs fail on them in this
way (49.8 % of the lines and 88.6 % of the branches).

Exclusions
----------

Exclusions are ``coverage_off`` lines of a Verilator configuration file,
``dv/coverage/exclusions.vlt``, read by the coverage builds only. Each names a
file and a line range and has a comment above it that gives the reason. A
region is excluded only when no legal stimulus can reach it, for example a
``default`` arm of a fully decoded case or a path that only a checker can see.

Because Verilator takes line numbers, every exclusion also names the text of
the lines it excludes, in comments directly above its ``coverage_off`` line::

    // first: default: begin
    // last: end
    coverage_off -file "*rtl/cfar/mrs_cfar.sv" -lines 166-168

A one-line exclusion has a single ``line:`` comment instead. The text is
compared with the file after leading and trailing blanks are removed. The
report fails when the pattern does not match exactly one file of ``rtl/``,
when the range runs past the end of the file, or when the first or last line
no longer holds the named text, so an exclusion whose lines have moved can
never silently exclude other code. When this happens, find the block again
and correct the line numbers, not the text. You can run the check alone,
without coverage data, with::

    python3 scripts/coverage_report.py --dir build/coverage --threshold 90 \
      --exclusions dv/coverage/exclusions.vlt --exclusions-only

Cover properties
----------------

The corner cases of the test plan that can be seen at a unit's ports or state
are written as cover properties in the bound checkers, each labelled with the
prefix ``c_``. Every cover property with this prefix must be hit. A cover
property inside a generate loop counts once, hit when any instance hits it.

.. list-table::
   :header-rows: 1

   * - Case
     - Checker
     - Cover property
   * - A 4,096-point transform leaves with its overflow flag set
     - FFT
     - ``c_overflow_full_size``
   * - Size or schedule change on the first sample after a transform's last
     - FFT
     - ``c_change_at_end``
   * - Backpressure in mid-transform
     - FFT, reorder
     - ``c_hold_mid_transform``, ``c_output_held``
   * - Range-bin window across the reorder halves, at the first and at the
       last bin
     - reorder
     - ``c_window_across_halves``, ``c_window_at_first_bin``,
       ``c_window_at_last_bin``
   * - Double-bit ECC error marked on a reorder output
     - reorder
     - ``c_ecc_marked``
   * - Range to Doppler, Doppler to range and two range sizes back to back
       on one pipeline
     - sequencer
     - ``c_range_to_doppler``, ``c_doppler_to_range``,
       ``c_range_size_change``
   * - Abort in the angle pass
     - sequencer
     - ``c_angle_abort``
   * - Chirp dropped with neither chirp-buffer half free
     - ingest
     - ``c_drop_no_free_half``
   * - AXI read error while chirps keep coming
     - Doppler reader
     - ``c_read_error_with_chirps``
   * - AXI read error inside an angle gather
     - angle
     - ``c_gather_error``
   * - AW and W backpressure
     - cube writer
     - ``c_address_held``, ``c_data_held``
   * - Shadow write and commit on the cycle of a frame-start
     - host port
     - ``c_shadow_write_at_start``, ``c_commit_at_start``
   * - CFAR range window cut at either cube edge, cell averaging and ordered
       statistic
     - CFAR
     - ``c_average_edge_left``, ``c_average_edge_right``,
       ``c_order_edge_left``, ``c_order_edge_right``
   * - Ordered statistic at rank 1 and at the training cell count
     - CFAR
     - ``c_order_rank_one``, ``c_order_rank_all``
   * - Ordered-statistic range window whose outer training positions lie
       more than 8 range columns apart
     - CFAR
     - ``c_order_window_columns``
   * - DDM fold at M = 2, 4, 8 and 16
     - NCI
     - ``c_fold_bands_2``, ``c_fold_bands_4``, ``c_fold_bands_8``,
       ``c_fold_bands_16``
   * - Every rotation 0 to 15 chosen by the DDM fold
     - NCI
     - ``c_fold_rotation_0`` to ``c_fold_rotation_15``
   * - Tie between rotations for the smallest nonzero score
     - NCI
     - ``c_fold_tie``
   * - DDM cell of a rotation other than 0, and a DDM detection
     - CFAR
     - ``c_ddm_rotation``, ``c_ddm_detection``
   * - DDM neighbour left out of the 3x3 comparison, also when it would
       have beaten a detected cell and when the cell is a peak only because
       of that
     - peak grouping
     - ``c_ddm_neighbour_ignored``, ``c_ddm_stronger_ignored``,
       ``c_ddm_peak_by_rule``
   * - DDM neighbour of another rotation taken across the folded-bin wrap
     - peak grouping
     - ``c_ddm_wrap_neighbour``
   * - DDM gather split at a 512-byte boundary, and the gathers of T = 12
     - angle
     - ``c_ddm_gather_split``, ``c_ddm_twelve_transmitters``
   * - DDM set committed, taken and refused
     - host port
     - ``c_ddm_set_valid``, ``c_ddm_set_refused``

The checkers also hold unlabelled cover properties. The report lists them
with their counts, but a miss among them does not fail the check.
