Code coverage
=============

Code coverage of the RTL is measured with Verilator over the unit tests of ``make test``. Every unit test that simulates RTL is built with line coverage (``--coverage-line``) and with the cover properties of the bound checkers (``--coverage-user``), and it writes its data as it runs with its usual seeds. ``make coverage`` then merges the data with ``verilator_coverage`` and reports every file listed in ``rtl/plk.f``, so no simulation runs twice. Toggle coverage is not collected. The goal is 90 % of the lines and 90 % of the branches of the design, with every exclusion given a reason and every cover property of the checkers hit or listed with the reason that no test reaches it.

Coverage makes a simulation about three times slower. One burst scene on the fast top-level build took 117 s of CPU with coverage (built with ``--output-split-cfuncs 1000``, which the compile time of that build needed) against 36 s without it. Turning coverage off for the testbench and checker files (a Verilator ``coverage_off`` configuration) left the time the same, and it made ``test-acq-fft`` fail, so it is not used. At that cost the top-level tests alone would take make ci on two cores far past its limit, so the top-level tests (``tb-*``) and the statistical runs (``chain-ber``, ``chain-ber-seed`` and ``acq-measure``) build without coverage and are not part of the figures. The cover properties of ``plk_top_chk`` are therefore not measured.

Running the coverage target
---------------------------

You run ``make test`` and then ``make coverage``. make ci does both in one job pool, with the merge after the last test. make test builds with coverage because ``COVERAGE`` is 1 by default, and it removes the data of earlier runs before it starts. A build made with ``COVERAGE=`` writes no data, so you must not mix it into a run that you want to report. The mutant runs build without coverage and are never merged.

.. code-block:: sh

   make test JOBS=8
   make coverage

``make coverage`` takes the tests in ``COV_TESTS``, which holds every registered test except those that simulate no RTL (``model``, ``model-review`` and ``pymodel``) and those in ``COV_OFF_TESTS`` of the Makefile, which build without coverage. It prints one line per design file, the exclusions, the lines and branches not hit and the cover properties, and ends with ``1 passed, 0 failed`` or ``0 passed, 1 failed``. The run fails when a named test left no coverage data, when a file of ``rtl/plk.f`` has no data, when an exclusion has no reason, cannot be placed or matches nothing, when a cover property is neither hit nor listed, when a listed cover property was hit or no longer exists, or when either total is under 90 %. A test listed as failing in the known issues may stop before it writes its data. It is then reported on a line of its own and does not fail the merge.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output in build/coverage/
     - Contents
   * - summary.txt
     - The table, exclusions, lines not hit and cover property list printed at the end of the run
   * - merged.dat
     - Data of all runs merged by verilator_coverage
   * - coverage.info
     - The same data in lcov format (``verilator_coverage --write-info``)
   * - annotated/
     - Sources annotated with hit counts, with every count under 1 marked. Exclusions are not applied here.

A coverage build registers every coverage point in one function, which the compiler needed more than a quarter of an hour for at ``-O2`` in a build of the whole block. This is one more reason why the top-level tests build without coverage.

How the figures are counted
---------------------------

Every coverage point names the source lines of its statement or arm. A line is counted when a point spans it, and it is hit when any point that spans it was hit in any build. A branch is one arm of an ``if``, ``else if``, ``else``, ``case`` item or ``?:``. Arms are identified by file, line and column and summed over every instance and every parameter build, so an arm that only one build can reach (an odd twiddle of ``plk_chz_fft`` exists only at 32 channels) counts as hit when that build hits it. The operands of ``&&`` and ``||`` are not counted as branches because expression coverage is not enabled. Lines in testbenches and checkers are never counted.

A file that holds only instances and wires (``plk_top`` and ``plk_acq_fft``) has no line or branch point. It is listed apart and does not fail the run. Its logic is counted in the files that it instantiates.

A cover property is hit when any instance in any build hit it at least once.

Adding a test
-------------

A test fragment takes part in the coverage run through two variables defined in ``dv/coverage/coverage.mk``. ``$(COV_VFLAGS)`` is added to the Verilator command line, and ``$(call cov_file,PATH)`` is added to every run of the simulation. Both are empty when ``COVERAGE`` is set empty. The data must be written below ``build/<test name>/``, because the script finds the data of each test there. ``cov_file`` creates the folder, because a simulation stops when it cannot open its data file.

.. code-block:: make

   @$(VERILATOR) $(IN_TB_FLAGS) $(COV_VFLAGS) -GSEED=3 --Mdir $(BUILD)/in $(IN_TB_SRC)
   @$(BUILD)/in/Vtb_plk_in +verilator+rand+reset+2 +verilator+seed+21 \
       $(call cov_file,$(BUILD)/in/coverage.dat)

A test that runs one build several times must give each run its own file. ``test-acq-ch16`` runs the 16-channel scene build three times and writes ``acq-ch16-review/``, ``acq-ch16/disable/`` and ``acq-ch16/reset/``. Every ``coverage.dat`` below the build folder is merged, so a run that writes outside its test folder still counts, except below ``build/mutants/``. The top-level runner ``dv/tb/plk_tb_run.sh`` starts several scenarios on one build at once. When ``TB_COV_DIR`` is set it gives each scenario the file ``$TB_COV_DIR/<build>.<scenario>.<seed>/coverage.dat``, and ``dv/tb/test.mk`` sets it to the folder of the test. Note that a scenario that stops on a failed check or the watchdog writes no data.

A C++ harness writes the data itself. The channelizer harness writes ``coverage.dat`` in its working folder, so ``test-chz`` runs it from its build folder.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclude.txt`` and ``dv/coverage/exclude_twiddle.txt`` and are applied when the report is made, so a change needs no rebuild. Each entry names the design file and the exact text of the first line of the excluded arm or block. The comment above a group of entries gives their reason:

.. code-block:: text

   # The sine table decodes all 256 values of its 8-bit index, so its default item
   # can never be selected.
   rtl/plk_rot_sin.v: default: value = 15'd0;

The text must appear on exactly one line of the file, so an exclusion follows its line when the RTL is edited. Every point whose first line is that line is dropped. The run fails when an entry has no reason, or when its text is missing, appears twice, or matches no point. Only items that the design can never reach are excluded. An excluded item that was hit is listed as ``HIT`` for review. A table that is read through a register (the twiddle table) decodes the register's random power-up value once before reset, so one hit of a row there is expected.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Excluded items and reason
   * - rtl/plk_rot_sin.v
     - Default item of the sine table. The table decodes all 256 values of its 8-bit index.
   * - rtl/plk_llr_recip.v
     - Default item of the noise reciprocal table. The table decodes all 256 values of its 8-bit index.
   * - rtl/plk_llr_log.v
     - Default item of the decibel mantissa table. The table decodes all 64 values of its 6-bit index.
   * - rtl/plk_acq_chirp_rom.v
     - Default item of the chirp table. The table decodes all 512 values of its 9-bit index.
   * - rtl/plk_acq_twiddle_rom.v
     - Default item, and 513 of the 1024 rows. A stage of block size B reads row n3 (n1 + 2 n2) x 1024 / B with n3 below B / 4, for the block sizes above 4 of the 256, 512 and 1024-point builds, so no stage reads the other rows. ``dv/coverage/twiddle_rows.py`` writes the row list, and you run it again when the table or the FFT changes.

Results
-------

This chapter gives no figures, because no complete ``make test`` with coverage has been recorded on the present design. The README gives the figures of the last complete run of ``make coverage`` with the commit that it measured. An earlier run over 17 of the tests, on RTL that has changed since, gave 99.9 % of the lines and 99.2 % of the branches.

Cover points not hit
--------------------

The cover points are the ``cover property`` statements of the bound checkers in ``dv/checkers/``. A point that no test of make coverage hits is listed in ``dv/coverage/unhit.txt`` with the reason, in the same form as the exclusions (``plk_cpi_chk: c_queue_two`` after a comment). The run fails on a point that is neither hit nor listed, and on a listed point that was hit or does not exist. A listed point of a checker that no test of make coverage binds (``plk_top_chk``) is reported as not measured.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - plk_top_chk c_in_stall
     - plk_in raises s_axis_tready in the first cycle after reset and keeps it high, because an overrun drops samples inside plk_in instead of stalling the port. The point cannot be hit outside reset, where the checker does not count it. plk_top_chk is bound only in the top-level tests, which build without coverage.
   * - plk_cpi_chk c_queue_two
     - Two symbol writes waiting in the write queue of plk_cpi. Each token of plk_pil writes at most one symbol, and plk_pil passes its input tokens on at a fixed latency with the TOKEN_GAP of 4 cycles that its input keeps (asserted by ``a_token_gap`` of plk_pil_chk), so writes come at least 4 cycles apart. A write leaves the queue within three cycles, because readout is withheld in the cycle after a write was passed over, so the queue is empty when the next write comes. No test of the block can reach the point, and the queue logic for two or more writes is not exercised.
