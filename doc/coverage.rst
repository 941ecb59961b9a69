Code coverage
=============

Code coverage of the RTL is measured with Verilator over the unit tests of ``make test``. Every unit test that simulates RTL is built with line coverage (``--coverage-line``) and with the cover properties of the bound checkers (``--coverage-user``), and it writes its data as it runs with its usual seeds. ``make coverage`` then merges the data with ``verilator_coverage`` and reports every file listed in ``rtl/plk.f``, so no simulation runs twice. Toggle coverage is not collected. The goal is 90 % of the lines and 90 % of the branches of the design, with every exclusion given a reason and every cover property of the checkers hit or listed with the reason that no test reaches it.

Coverage makes a simulation about three times slower. One burst scene on the fast top-level build took 117 s of CPU with coverage against 36 s without it, and the data and cover points of testbench and checker files are not the cause (``dv/coverage/coverage.vlt`` turns them off and the time stays the same). At that cost the top-level tests alone would take make ci on two cores far past its limit, so the top-level tests (``tb-*``) and the statistical runs (``chain-ber``, ``chain-ber-seed`` and ``acq-measure``) build without coverage and are not part of the figures. The cover properties of ``plk_top_chk`` are therefore not measured.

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

The coverage builds register every coverage point in one function, which the compiler needs many minutes for at ``-O2`` in the top-level builds. ``dv/coverage/coverage.mk`` therefore adds ``--output-split-cfuncs 1000`` to the coverage options.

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

The figures below were reported by the script of ``make coverage`` (``--report-only``) over the data of 17 tests, each run with the coverage builds of ``make coverage`` (``COVERAGE=1``) one at a time at ``JOBS=2``. The tests ran in four batches, because the run was restarted after an RTL edit forced the top-level build to start again. The RTL was edited between the batches, so the data covers RTL from commit 13abaf0 up to 21afb97. A gap listed below in a file that changed between batches may therefore sit a few lines off. A complete ``make coverage`` run, with every registered test on one RTL version, has not been made. These tests were not run: ``acq-256``, ``acq-strong``, ``acq-split``, ``acq-measure``, ``chz16``, ``chz_acq1024``, ``rot-ctx8``, ``formal`` and every top-level test except ``tb-regs`` and ``tb-burst-fast``. The three 16-channel acquisition runs of ``acq-ch16`` are counted. ``test-acq-measure`` writes its coverage data from its C++ main. A reduced run of 32 preambles with ``COVERAGE=1`` wrote it, and the full test was not run with coverage.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24

   * - Module
     - Lines hit
     - Branches hit
   * - plk_ram_sp
     - 4 / 4
     - 4 / 4
   * - plk_ram_1r1w
     - 3 / 3
     - 4 / 4
   * - plk_rst_sync
     - 3 / 3
     - 2 / 2
   * - plk_acq
     - 27 / 27
     - 10 / 10
   * - plk_acq_cand
     - 357 / 359
     - 234 / 250
   * - plk_acq_chirp_rom
     - 514 / 514
     - 512 / 512
   * - plk_acq_cordic
     - 47 / 47
     - 25 / 28
   * - plk_acq_dechirp
     - 68 / 68
     - 32 / 32
   * - plk_acq_fft_bf
     - 28 / 28
     - 27 / 27
   * - plk_acq_fft_tw
     - 47 / 47
     - 5 / 5
   * - plk_acq_mulcmp
     - 45 / 45
     - 2 / 2
   * - plk_acq_reader
     - 48 / 48
     - 21 / 21
   * - plk_acq_release
     - 163 / 165
     - 127 / 139
   * - plk_acq_resolve
     - 201 / 201
     - 79 / 83
   * - plk_acq_spec
     - 176 / 179
     - 69 / 70
   * - plk_acq_twiddle_rom
     - 513 / 513
     - 511 / 511
   * - plk_chz
     - 123 / 123
     - 56 / 56
   * - plk_chz_fft
     - 101 / 101
     - 36 / 36
   * - plk_chz_pfb
     - 64 / 64
     - 20 / 20
   * - plk_chz_ring
     - 75 / 75
     - 32 / 32
   * - plk_chz_round
     - 2 / 2
     - 4 / 4
   * - plk_cpi
     - 146 / 146
     - 61 / 61
   * - plk_cpi_buf
     - 32 / 32
     - 17 / 17
   * - plk_cpi_rot
     - 23 / 23
     - 5 / 5
   * - plk_ctx
     - 236 / 237
     - 115 / 116
   * - plk_ctx_hist
     - 24 / 24
     - 11 / 11
   * - plk_ctx_row
     - 119 / 119
     - 29 / 29
   * - plk_in
     - 97 / 97
     - 58 / 58
   * - plk_llr
     - 79 / 79
     - 34 / 34
   * - plk_llr_log
     - 66 / 66
     - 64 / 64
   * - plk_llr_recip
     - 258 / 258
     - 256 / 256
   * - plk_mf
     - 99 / 99
     - 31 / 31
   * - plk_mf_taps
     - 37 / 37
     - 35 / 35
   * - plk_out
     - 130 / 130
     - 67 / 67
   * - plk_pil
     - 312 / 312
     - 103 / 103
   * - plk_pil_cordic
     - 19 / 19
     - 4 / 4
   * - plk_pil_est
     - 311 / 311
     - 142 / 142
   * - plk_pil_mul
     - 5 / 5
     - 0 / 0
   * - plk_pil_rec
     - 1060 / 1060
     - 1058 / 1058
   * - plk_reg
     - 250 / 250
     - 109 / 109
   * - plk_rot
     - 127 / 127
     - 33 / 33
   * - plk_rot_hb
     - 35 / 35
     - 10 / 10
   * - plk_rot_sin
     - 258 / 258
     - 256 / 256
   * - plk_rot_tok_delay
     - 19 / 19
     - 12 / 12
   * - plk_tim
     - 109 / 109
     - 35 / 35
   * - plk_tim_cordic
     - 49 / 49
     - 22 / 22
   * - plk_tim_farrow
     - 35 / 35
     - 3 / 3
   * - Total
     - 6544 / 6552 (99.9 %)
     - 4382 / 4419 (99.2 %)

The line goal and the branch goal are met over this data. The run still fails, because cover properties are missed and because the tests that were not run give no data.

Lines and branches not hit
--------------------------

None of the items below can be excluded, because the design reaches them in normal operation or because no proof that it cannot has been made.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - File
     - Lines
     - What is missing and the test that would reach it
   * - rtl/plk_acq_cand.v
     - 556-558, and 16 arms between 569 and 732
     - Candidate rows that return to accumulation and several confirmation test arms. ``acq-strong``, ``acq-split`` and ``acq-256`` were not run and may reach them.
   * - rtl/plk_acq_release.v
     - 292-294, and 12 arms between 274 and 322
     - Release of a balanced confirmation that adopts the offset of a neighbour's confirmation. ``acq-split`` puts equal split peaks on air and was not run.
   * - rtl/plk_acq_resolve.v
     - 4 arms at 359, 457, 479 and 482
     - A power excess below zero and three resolve arms. ``acq-strong`` and ``acq-split`` were not run.
   * - rtl/plk_acq_spec.v
     - 389-391
     - The wrap of the last bin pair to word 0 for the down-chirp spectrum. No run put the down-chirp peak on the last bin.
   * - rtl/plk_acq_cordic.v
     - 3 arms at 76-78
     - The pre-rotation of an input vector with negative I. Whether the unit can present one has not been decided, so it is not excluded.
   * - rtl/plk_ctx.v
     - 652-653
     - An end report (``pil_end_valid``) or lost report (``chz_lost_valid``) for the context that waits in the issue stage, arriving after its grant cycle while ``chz_tok_ready`` is low. ``test-ctx`` would need end and lost reports timed against stalled issues.

Cover points
------------

The cover points are the ``cover property`` statements of the bound checkers in ``dv/checkers/``. Over the data above, 5 of 66 of them were not hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Case and the test that would reach it
   * - plk_acq_chk c_take_back
     - A crossing taken back by the acquisition unit. The acquisition scenes not run (``acq-strong``, ``acq-split``) or ``tb-acq-edge``.
   * - plk_cpi_chk c_queue_two
     - Two entries queued at once in the interpolator. Not reached by ``test-pil``, ``test-pil-small`` or ``test-chain``. A pilot unit case with two contexts closing segments in consecutive tokens is needed.
   * - plk_ctx_chk c_free_alloc
     - A context freed in the cycle of an allocation. ``test-ctx`` does not time a free against an allocation.
   * - plk_grid_chk c_late_sync
     - A sync word found late in the burst. ``test-chain`` and ``tb-chain`` (not run) hold late-sync cases.
   * - plk_top_chk c_in_stall
     - Input backpressure at the top level. ``tb-counters`` and ``tb-capacity`` flood the input and were not run.

Run time
--------

The table gives the wall time of each test in the coverage runs above, one test at a time at ``JOBS=2`` and a load average of 15 to 21 on the shared 8-core machine. Build and run are counted together.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Test
     - Time (s)
     - Note
   * - tb-regs
     - 1752
     - Includes the build of the fast top level, about 1680 s
   * - chain
     - 413
     -
   * - pil-small
     - 250
     -
   * - ctx
     - 210
     - Two builds
   * - pil
     - 208
     -
   * - acq-512
     - 207
     -
   * - acq-ch16
     - 189
     - Three runs on one build
   * - chain-ber-seed
     - 186
     -
   * - acq-1024
     - 159
     -
   * - acq-fft
     - 153
     - Three builds
   * - tb-burst-fast
     - 127
     - Two scenarios on the fast build, already built
   * - out
     - 121
     - Two builds
   * - reg
     - 106
     - Two builds
   * - rot
     - 93
     -
   * - chz
     - 37
     -
   * - in
     - 27
     -

The top-level builds take most of the time. The coverage build of ``plk_tb_top`` for the fast configuration took about 28 minutes with two compile jobs, and ``make coverage`` needs three of them (fast, default and ctx32_acq1024). Every RTL edit rebuilds all three. Summed over all registered tests, with the top-level scenario lengths scaled from ``tb-burst-fast``, a complete ``make coverage`` at ``JOBS=2`` takes about three hours. It does not fit into a CI stage of half an hour, even with 8 jobs, so it must run outside the per-landing CI (for example nightly), or the CI must build the tests once with coverage and use those builds for ``make test`` as well.
