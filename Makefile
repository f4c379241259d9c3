# ============================================================================
# Makefile : lint, elaboration, tests and formatting
# ============================================================================

TOP    ?= omq_top
RTL_F  ?= rtl/omq_top.f
BUILD  ?= build
MACROS := rtl/macros/fakeram7_256x256.v rtl/macros/fakeregfile_128x64.v

# Verible settings live in .verible-format
FORMAT_FILES = $(shell find rtl dv -name '*.v' -o -name '*.sv')

# The macros and the clock gate are read as black boxes, so any latch left
# after proc is unintended. check -assert fails on multiple drivers, undriven
# nets and combinational loops of the flattened design.
ELAB_SCRIPT = \
  read_verilog -lib $(MACROS); \
  read_slang -f $(RTL_F) --top $(TOP) --blackboxed-module omq_cg; \
  hierarchy -check -top $(TOP); \
  proc; \
  select -assert-none t:$$*latch* t:$$_DLATCH*; \
  check -assert

.PHONY: all lint elab test mutants format clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint:
	@command -v verilator >/dev/null || { echo "lint: verilator not found"; exit 1; }
	@command -v slang >/dev/null || { echo "lint: slang not found"; exit 1; }
	verilator --lint-only -Wall -Wno-UNUSEDPARAM $(MACROS) -f $(RTL_F) --top-module $(TOP)
	slang -q $(MACROS) -f $(RTL_F) --top $(TOP)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab:
	@command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab.log -p '$(ELAB_SCRIPT)'

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

TEST_LIST ?= dv/tests.list

# Benches and mutant copies share one compiler cache, which make clean removes
CCACHE_DIR ?= $(abspath $(BUILD)/ccache)

test:
	python3 dv/header/check_header.py
	CCACHE_DIR=$(CCACHE_DIR) dv/run_tests.sh $(TEST_LIST)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

# Units whose share of the mutant table runs in CI
MUTANT_UNITS ?= cmd rd flt wr tbl join hsh

mutants:
	CCACHE_DIR=$(CCACHE_DIR) dv/mutants/run.sh $(MUTANT_UNITS)

# ----------------------------------------------------------------------------
# Formatting and cleanup
# ----------------------------------------------------------------------------

format:
	@command -v verible-verilog-format >/dev/null || { echo "format: verible not found"; exit 1; }
	verible-verilog-format --flagfile=.verible-format --inplace $(FORMAT_FILES)

clean:
	rm -rf $(BUILD)
