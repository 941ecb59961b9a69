# Coverage build options

# Set COVERAGE=1 to build the tests with line, branch and cover-point
# coverage. Each test run then writes its data to the file named in cov_file.

# Create the data file's folder as the run is expanded, because the
# simulation stops when it cannot open the file
ifneq ($(COVERAGE),)
COV_VFLAGS := --coverage-line --coverage-user
cov_file = +verilator+coverage+file+$(1)$(shell mkdir -p $(dir $(1)))
else
COV_VFLAGS :=
cov_file =
endif
