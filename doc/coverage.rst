Code coverage
=============

Code coverage of the RTL is measured with Verilator. Every unit test that simulates RTL is rebuilt with line coverage (``--coverage-line``) and with the cover properties of the bound checkers (``--coverage-user``), and it runs with its usual seeds. The data of all runs is merged with ``verilator_coverage`` and reported for every file listed in ``rtl/plk.f``. Toggle coverage is not collected. The goal is 90 % of the lines and 90 % of the branches of the design, with every exclusion given a reason.

Running the coverage target
---------------------------

You start a full run with ``make coverage``. It builds into ``build/coverage/`` and runs every registered test except those that simulate no RTL (``model``, ``model-review``, ``chain-ber`` and ``pymodel``). To run a subset you name the tests in ``COV_TESTS``:

.. code-block:: sh

   make coverage COV_TESTS="in reg ctx"

The run prints the test results as they arrive, then one line per design file and the cover properties. It ends with ``1 passed, 0 failed`` or ``0 passed, 1 failed``. The run fails when a test fails, when a named test writes no coverage data, when a file of ``rtl/plk.f`` has no data, or when either total is under 90 %.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output in build/coverage/
     - Contents
   * - summary.txt
     - The table and cover property list printed at the end of the run
   * - merged.dat
     - Data of all runs merged by verilator_coverage
   * - coverage.info
     - The same data in lcov format (``verilator_coverage --write-info``)
   * - annotated/
     - Sources annotated with hit counts, with every count under 1 marked
   * - logs/
     - One log per test

Every test build compiles the exclusion file in, so the script removes every build below ``build/coverage/`` except the model library when ``dv/coverage/exclude.vlt`` has changed since the last run. The model library is built once before the tests start, because parallel tests that find it out of date would otherwise rebuild it at the same time.

How the figures are counted
---------------------------

A line is counted from the ``DA`` records of the lcov export. It is hit when a coverage point on that line was hit in any build. A branch is one arm of an ``if``, ``else if``, ``else``, ``case`` item or ``?:``. Arms are identified by file, line and column and summed over every instance and every parameter build, so an arm that only one build can reach (an odd twiddle of ``plk_chz_fft`` exists only at 32 channels) counts as hit when that build hits it. The operands of ``&&`` and ``||`` are not counted as branches because expression coverage is not enabled. Lines in testbenches and checkers are never counted.

A cover property is hit when any instance in any build hit it at least once.

Adding a test
-------------

A test fragment takes part in the coverage run through two variables defined in ``dv/coverage/coverage.mk``. ``$(COV_VFLAGS)`` is added to the Verilator command line, and ``$(call cov_file,PATH)`` is added to every run of the simulation. Both are empty unless ``COVERAGE=1``. The data must be written below ``build/coverage/<test name>/``, because the script looks for ``coverage.dat`` files there.

.. code-block:: make

   @$(VERILATOR) $(IN_TB_FLAGS) $(COV_VFLAGS) -GSEED=3 --Mdir $(BUILD)/in $(IN_TB_SRC)
   @$(BUILD)/in/Vtb_plk_in +verilator+rand+reset+2 +verilator+seed+21 \
       $(call cov_file,$(BUILD)/in/coverage.dat)

A C++ harness writes the data itself. The channelizer harness writes ``coverage.dat`` in its working folder, so ``test-chz`` runs it from its build folder. A test that runs one build several times must give each run its own file.

Exclusions
----------

Exclusions are ``coverage_off`` lines in ``dv/coverage/exclude.vlt``, each preceded by its reason. They name a file and line, so an exclusion must be moved when its file changes. Only items that the design can never reach are excluded.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - File
     - Line
     - Reason
   * - rtl/plk_rot_sin.v
     - 270
     - Default item of the sine table. The table decodes all 256 values of its 8-bit index, so the default can never be selected.

Results
-------

The figures below were measured with ``make coverage COV_TESTS="in reg chz chz16 chz_acq1024 ctx out rot rot-ctx8"``, which names every unit test whose fragment writes coverage data today. All nine tests passed.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Module
     - Lines hit
     - Branches hit
     - Tests
   * - plk_in
     - 83 / 83
     - 38 / 38
     - in
   * - plk_reg
     - 250 / 250
     - 109 / 109
     - reg
   * - plk_chz
     - 123 / 123
     - 56 / 56
     - chz, chz16, chz_acq1024
   * - plk_chz_fft
     - 101 / 101
     - 36 / 36
     - chz, chz16, chz_acq1024
   * - plk_chz_pfb
     - 64 / 64
     - 20 / 20
     - chz, chz16, chz_acq1024
   * - plk_chz_ring
     - 75 / 75
     - 32 / 32
     - chz, chz16, chz_acq1024
   * - plk_chz_round
     - 2 / 2
     - 4 / 4
     - chz, chz16, chz_acq1024
   * - plk_ctx
     - 240 / 241
     - 115 / 116
     - ctx
   * - plk_ctx_hist
     - 24 / 24
     - 11 / 11
     - ctx
   * - plk_ctx_row
     - 114 / 119
     - 29 / 29
     - ctx
   * - plk_out
     - 130 / 130
     - 67 / 67
     - out
   * - plk_rot
     - 127 / 127
     - 33 / 33
     - rot, rot-ctx8
   * - plk_rot_hb
     - 35 / 35
     - 10 / 10
     - rot, rot-ctx8
   * - plk_rot_sin
     - 258 / 258
     - 256 / 256
     - rot, rot-ctx8
   * - plk_rot_tok_delay
     - 19 / 19
     - 12 / 12
     - rot, rot-ctx8
   * - plk_mf
     - 102 / 102
     - 29 / 29
     - rot, rot-ctx8
   * - plk_mf_taps
     - 37 / 37
     - 35 / 35
     - rot, rot-ctx8
   * - plk_tim
     - 109 / 109
     - 35 / 35
     - rot, rot-ctx8
   * - plk_tim_cordic
     - 49 / 49
     - 22 / 22
     - rot, rot-ctx8
   * - plk_tim_farrow
     - 35 / 35
     - 3 / 3
     - rot, rot-ctx8
   * - plk_ram_sp
     - 4 / 4
     - 4 / 4
     - chz, out
   * - plk_ram_1r1w
     - 3 / 3
     - 4 / 4
     - chz, ctx, out, rot
   * - Total of the modules above
     - 1984 / 1990 (99.7 %)
     - 960 / 961 (99.9 %)
     -

The target is not met for the design as a whole, because 26 of the 48 files in ``rtl/plk.f`` have no data at all. These are the acquisition unit (``plk_acq*``, 15 files), the pilot, interpolator and soft-bit stages (``plk_pil*``, ``plk_cpi*``, ``plk_llr*``, 10 files), ``plk_top`` and ``plk_rst_sync``. Their tests (``test-acq-*``, ``test-chain``, ``test-pil``, ``test-pil-small`` and ``test-tb-*``) do not yet pass ``$(COV_VFLAGS)`` and a data file, so ``make coverage`` fails until they do. ``plk_top`` and ``plk_rst_sync`` are only reached by the top-level tests. The top-level runner shares one build between several tests, so it must also be given the test name to write each run's data below ``build/coverage/<test name>/``.

Lines and branches not hit
--------------------------

The modules with data miss the following items. None of them can be excluded, because the design reaches them in normal operation.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - File
     - Lines
     - What is missing and the test that would hit it
   * - rtl/plk_ctx.v
     - 647-648
     - An end report (``pil_end_valid``) or lost report (``chz_lost_valid``) for the context that waits in the issue stage, arriving after its grant cycle while its token is still held by ``chz_tok_ready`` low. The context manager test would need end and lost reports timed against stalled issues.
   * - rtl/plk_ctx_row.v
     - 105-111
     - The body of ``after_frame`` runs only when a close finds no swap (or overrun) in the context's history but the newest stamp from the channelizer lies at or before the end frame. The test would need a coefficient swap or overrun stamped within about one preamble before the burst was allocated.

Cover points
------------

The cover points are the ``cover property`` statements of the bound checkers in ``dv/checkers/``. The checkers of the acquisition, pilot, interpolator, soft-bit and top-level units were not run with coverage, so their cover points have no data.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Checker
     - Cover points
   * - plk_in_chk
     - All 5 hit: c_overrun, c_reserve, c_pending, c_full, c_stall
   * - plk_reg_chk
     - All 8 hit: c_error, c_write_irq_event, c_disable, c_all_held, c_held_release, c_snap_while_held, c_coef, c_irq
   * - plk_chz_chk
     - All 7 hit: c_backpressure, c_swap, c_acq_lost, c_tok_lost, c_acq_back_to_back, c_port_write, c_port_full_round
   * - plk_ctx_chk
     - 7 of 8 hit. Missed: c_free_alloc (a context is freed in the cycle of an allocation)
   * - plk_out_chk
     - All 4 hit: c_stall, c_header_only, c_buf_full, c_partial_word
   * - plk_rot_chk
     - All 3 hit: c_update_applied, c_update_with_token, c_rate_output
   * - plk_mf_chk
     - The one cover point hit: c_back_to_back
   * - plk_tim_chk
     - Both hit: c_wrap_short, c_wrap_long

Test time
---------

Times were measured on an 8-core machine shared with other builds, so they are upper bounds. Build and run is the wall time of ``make test-<name>`` into an empty build folder, and run is a second ``make test-<name>`` with the build up to date. These two columns were taken at a load average of 5 to 21, except for the three channelizer tests, which were taken at 27 to 35. The coverage column is the wall time of the test in the ``make coverage`` run that rebuilt every test, four at a time, at a load average of 30 to 48.

.. list-table::
   :header-rows: 1
   :widths: 22 14 22 18 24

   * - Test
     - Builds
     - Build and run (s)
     - Run (s)
     - Coverage (s)
   * - ctx
     - 2
     - 65
     - 7.1
     - 1163
   * - out
     - 2
     - 58
     - 0.6
     - 842
   * - chz_acq1024
     - 1
     - 53
     - 14
     - 344
   * - chz
     - 1
     - 48
     - 9.4
     - 354
   * - rot-ctx8
     - 1
     - 38
     - 10
     - 445
   * - chz16
     - 1
     - 37
     - 4.1
     - 280
   * - reg
     - 2
     - 36
     - 0.9
     - 730
   * - rot
     - 1
     - 31
     - 12
     - 547
   * - in
     - 1
     - 10
     - 0.4
     - 193

Most of the time is spent compiling, and load stretches it most. ``test-ctx`` is the slowest: its two builds of ``tb_ctx`` took 58 s at low load and about ten minutes at a load average of 32, while both simulations take 7 s. A coverage run that rebuilt every test took 24 minutes of wall time at that load. A later run at a load average of about 20, which rebuilt only the channelizer, context manager and rotator tests, took 4 minutes. CI time can be cut in these ways:

* Pass the seed as a plusarg instead of ``-GSEED``, so that one build per parameter set serves every seed.
* Compile the C++ of short simulations at ``-O1``, as ``test-rot`` already does. Every test here simulates for under 15 s.
* Keep ``-Wall`` in ``make lint`` only. The ``ctx`` and ``out`` test builds also run it.
* Run the coverage builds on the half-hour tier only, or let ``make test`` use them, so that each test is compiled once per CI run.
* Run fewer builds at once. The runner starts half as many tests as there are cores and each starts its own parallel compile, so the machine is oversubscribed.
