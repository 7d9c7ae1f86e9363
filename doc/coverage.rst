Coverage
========

Code coverage is taken with Verilator's line and branch counters on the same
tests that ``make test`` runs. ``make coverage`` builds every testbench a
second time with ``--coverage-line --coverage-user``, runs every job of ``make
test`` on these builds with the same pass and fail checks, and then merges the
data files of all groups with ``verilator_coverage``. A test that fails still
leaves its data, so the report is written in either case, and the target fails
on a failed test as well as on a missed figure. You can therefore run ``make
coverage`` in place of ``make test``.

The coverage builds are switched by ``RTL_COVERAGE=1`` and are kept under
``build/coverage``, apart from the plain ones, so a plain ``make test`` is
unchanged. The name avoids ``COVERAGE``, which cocotb reads as a request for
Python coverage. Each testbench Makefile takes the same variable, for example::

    make -C dv/tb/top compile BUILD_DIR=$PWD/build/coverage/tb/top RTL_COVERAGE=1
    make -C dv/tb/top frame_exact BUILD_DIR=$PWD/build/coverage/tb/top RTL_COVERAGE=1

A group writes ``coverage_<group>.dat`` beside its results file.

Figures
-------

Lines and branches are counted in ``rtl/`` only. Checkers, testbenches and
macro models are left out, and so is every region of the exclusion file. The
check fails when either figure is below the limit, when a test job left no
data file, or when a cover property of the checkers was never hit.

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
   * - Lines of ``rtl/``, all units together
     - 90 %
   * - Branches of ``rtl/``, all units together
     - 90 %
   * - Cover properties of ``rtl/checkers``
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

Exclusions
----------

Exclusions are ``coverage_off`` lines of a Verilator configuration file,
``dv/coverage/exclusions.vlt``, read by the coverage builds only. Each names a
file and a line range and has a comment above it that gives the reason. A
region is excluded only when no legal stimulus can reach it, for example a
``default`` arm of a fully decoded case or a path that only a checker can see.
Line numbers move with the RTL, so an exclusion must be checked again whenever
its file changes.

Cover properties
----------------

The corner cases of the test plan that can be seen at a unit's ports or state
are written as named cover properties in the bound checkers. A cover property
inside a generate loop counts once, hit when any instance hits it.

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

The older, unnamed cover properties of the checkers are held to the same
rule.
