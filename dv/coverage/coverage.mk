# Coverage build options

# Set COVERAGE=1 to build the tests with line, branch and cover-point
# coverage. Each test run then writes its data to the file named in cov_file.

# Split the registration of coverage points into small functions, because the
# compiler spends many minutes on one function of 18,000 points at -O2.
# Create the data file's folder as the run is expanded, because the
# simulation stops when it cannot open the file.
ifneq ($(COVERAGE),)
COV_VFLAGS := --coverage-line --coverage-user --output-split-cfuncs 1000 $(ROOT)/dv/coverage/coverage.vlt
cov_file = +verilator+coverage+file+$(1)$(shell mkdir -p $(dir $(1)))
else
COV_VFLAGS :=
cov_file =
endif
