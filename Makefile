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

.PHONY: all lint elab test mutants format clean join-sweep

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

TEST_LIST  ?= dv/tests.list
SIM_DIR    ?= $(BUILD)/sim

# Benches and mutant copies share one compiler cache, which make clean removes
CCACHE_DIR ?= $(abspath $(BUILD)/ccache)

# The longest tests, as bench/test and longest first by CPU time, start
# ahead of the list order so that none of them is left to run alone at the
# end. Their bench is built first.
TEST_FIRST ?= top/acceptance top/sort_64k top/groupby_collide top/groupby_full top/join_directed \
              top/capacity_sweep top/groupby_abort top/sort_equal top/sort_wrerr top/join_abort \
              top/filter_directed top/sort_runs_17 top/sort_reset top/join_left \
              top/groupby_overflow top/groupby_random top/groupby_wrerr top/filter_random \
              top/groupby_rate_8k

# Benches whose tests simulate for a few seconds in all are compiled at -O0,
# which saves more build time than their tests lose
QUICK_BENCHES ?= checkers srt_bnet srt_run

test:
	python3 dv/header/check_header.py
	CCACHE_DIR=$(CCACHE_DIR) SIM_DIR=$(SIM_DIR) TEST_FIRST="$(TEST_FIRST)" \
	  QUICK_BENCHES="$(QUICK_BENCHES)" dv/run_tests.sh $(TEST_LIST)

# Outside CI: the join bench's random tests over SWEEP_SEEDS seeds from
# SWEEP_FIRST, with stalls forced on the key stream and the record port
SWEEP_SEEDS ?= 200
SWEEP_FIRST ?= 1000

join-sweep:
	CCACHE_DIR=$(CCACHE_DIR) SWEEP_DIR=$(BUILD)/join_sweep \
	  dv/join/sweep.sh $(SWEEP_SEEDS) $(SWEEP_FIRST)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

# Units whose share of the mutant table runs in CI
MUTANT_UNITS ?= cmd rd flt wr tbl join hsh agg srt part like pwr
MUTANT_DIR   ?= $(BUILD)/mutants

# Mutant copies are built with the flags of the test benches, so that the
# files a mutant leaves unchanged come from the compiler cache
mutants:
	CCACHE_DIR=$(CCACHE_DIR) MUTANT_DIR=$(MUTANT_DIR) QUICK_BENCHES="$(QUICK_BENCHES)" \
	  dv/mutants/run.sh $(MUTANT_UNITS)

# Proofs of the rows marked proved, which make mutants runs beside the
# simulations. make formal-<id> runs one of them: eqy from reset on the
# module alone when dv/formal/<id>.eqy exists, otherwise sby on a miter under
# the configuration protocol, with the Yosys lemma dv/formal/<id>.ys when it
# exists. Each also runs its control fault, which must fail.
FORMAL_DIR     ?= $(BUILD)/formal
FORMAL_MUTANTS := $(shell awk -F'\t' '$$10 ~ /^proved:/ { print $$1 }' dv/mutants/mutants.tsv)

.PHONY: formal-mutants

formal-mutants: $(addprefix formal-,$(FORMAL_MUTANTS))

formal-m%:
	@if [ -f dv/formal/m$*.eqy ]; then \
	  FORMAL_DIR=$(FORMAL_DIR) dv/formal/eqy_mutant.sh m$*; \
	else \
	  FORMAL_DIR=$(FORMAL_DIR) dv/formal/sby_mutant.sh m$*; \
	fi

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# Runs outside CI, with the OpenROAD flow scripts in FLOW_HOME. The block is
# synthesized as its units and the glue, SYNTH_JOBS runs at a time, and
# SYNTH_TOP selects one unit instead. Each netlist is timed alone, and then
# all of them together as the block (synth-stitch). synth-sta repeats the
# timing on the netlists of the last block run, because the flow's synthesis
# takes only the clock period from the SDC.
SYNTH_TOP      ?= omq_top
SYNTH_JOBS     ?= 4
SYNTH_DIR      ?= $(if $(filter omq_top,$(SYNTH_TOP)),$(BUILD)/synth,$(BUILD)/synth_$(SYNTH_TOP))
SYNTH_RESULTS   = $(abspath $(SYNTH_DIR))/results/asap7/$(SYNTH_TOP)/base
SYNTH_SECTIONS  = "1 Summary" "2 Units" "3 Kept blocks" "4 Worst paths" "5 Hold paths" \
                  "6 Feed-through ports"
SYNTH_FLOW      = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                    DESIGN_CONFIG=$(abspath syn/config.mk) \
                    WORK_HOME=$(abspath $(SYNTH_DIR)) \
                    SYNTH_TOP=$(SYNTH_TOP) \
                    $(if $(SYNTH_MEMORY_MAX_BITS),SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS))
FLOW_VALUE      = $$($(SYNTH_FLOW) print-$(1) | sed -n 's/^$(1): //p')
SYNTH_LIBS      = $(call FLOW_VALUE,$(1)_LIB_FILES)
SYNTH_STA       = SYNTH_LIBS_WC="$(call SYNTH_LIBS,WC)" SYNTH_LIBS_BC="$(call SYNTH_LIBS,BC)" \
                  SYNTH_SDC=syn/constraints.sdc sta -no_init -no_splash -exit syn/sta.tcl

# Units are the instances in omq_top of modules with their own folder in rtl.
# The longest runs are started first.
SYNTH_UNITS    := $(filter $(notdir $(wildcard rtl/*)), \
                    $(shell sed -n 's/^ *omq_\([a-z0-9_]*\) \{1,\}u_[a-z0-9_]* .*/\1/p' rtl/top/omq_top.v))
SYNTH_FIRST    ?= srt agg join hsh
SYNTH_PARTS    ?= $(filter $(SYNTH_UNITS),$(SYNTH_FIRST)) $(filter-out $(SYNTH_FIRST),$(SYNTH_UNITS)) glue
SYNTH_COMBINED  = "1 Summary" "2 Units" "3 Worst paths" "4 Hold paths"
SYNTH_STITCHED  = $(SYNTH_SECTIONS) "7 Paths across units"
SYNTH_PART_TOP  = $(if $(filter glue,$(1)),omq_top,omq_$(1))
SYNTH_NETLISTS  = $(foreach part,$(filter $(SYNTH_PARTS),$(SYNTH_UNITS) glue), \
                    $(SYNTH_DIR)/$(part)/results/asap7/$(call SYNTH_PART_TOP,$(part))/base/1_2_yosys.v)

.PHONY: synth synth-block synth-sta synth-combine synth-stitch synth-one synth-unit-sta synth-check

# A negative setup or hold slack fails the target, after the reports are
# written
synth: $(if $(filter omq_top,$(SYNTH_TOP)),synth-block,synth-one)
	@$(MAKE) --no-print-directory synth-check

synth-check:
	@for report in $(SYNTH_DIR)/synth.rpt $(if $(filter omq_top,$(SYNTH_TOP)),$(SYNTH_DIR)/block.rpt); do \
	  awk -v report=$$report '/^  Worst setup slack / { setup = $$4 } /^  Failing endpoints / { setup_failing = $$3 } \
	    /^  Worst hold slack / { hold = $$4 } /^  Failing hold endpoints / { hold_failing = $$4 } \
	    END { if (setup == "" || hold == "") { print "synth: no worst setup and hold slack in " report; exit 1 } \
	          printf "synth: %s: worst setup slack %s ps, %s failing endpoints, worst hold slack %s ps, %s failing endpoints%s\n", \
	            report, setup, setup_failing, hold, hold_failing, setup < 0 || hold < 0 ? ", not met" : ""; \
	          exit (setup < 0 || hold < 0) }' $$report || status=1; \
	done; exit $${status:-0}

# Every unit and the glue run alone, each in its own folder and from one copy
# of rtl. A failed run fails the block after the other runs have finished.
synth-block:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not set"; exit 1; }
	@command -v sta >/dev/null || { echo "synth: sta not found"; exit 1; }
	@test -n "$(SYNTH_UNITS)" || { echo "synth: no units found in rtl/top/omq_top.v"; exit 1; }
	@command -v python3 >/dev/null || { echo "synth: python3 not found"; exit 1; }
	rm -rf $(SYNTH_DIR)/rtl $(SYNTH_DIR)/rtl.txt $(SYNTH_DIR)/synth.rpt $(SYNTH_DIR)/block.rpt
	mkdir -p $(SYNTH_DIR)
	cp -rp rtl $(SYNTH_DIR)/rtl
	printf '%s UTC, %s with %s changed files\n' "$$(date -u '+%F %H:%M')" \
	  "$$(git rev-parse --short HEAD)" "$$(git status --porcelain rtl | wc -l)" > $(SYNTH_DIR)/rtl.txt
	$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) SYNTH_RTL=$(abspath $(SYNTH_DIR))/rtl \
	  $(addprefix synth-part-,$(SYNTH_PARTS))
	$(MAKE) --no-print-directory synth-combine synth-stitch

# Timing only, on the netlists of the last block run
synth-sta:
	@test -f $(SYNTH_DIR)/rtl.txt || { echo "synth: no block run in $(SYNTH_DIR)"; exit 1; }
	@rm -f $(SYNTH_DIR)/synth.rpt $(SYNTH_DIR)/block.rpt
	$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) $(addprefix synth-sta-part-,$(SYNTH_PARTS))
	$(MAKE) --no-print-directory synth-combine synth-stitch
	@$(MAKE) --no-print-directory synth-check

synth-combine:
	python3 syn/combine.py $(SYNTH_DIR) $(filter $(SYNTH_PARTS),$(SYNTH_UNITS) glue)
	@for section in $(SYNTH_COMBINED); do \
	  grep -qx "$$section" $(SYNTH_DIR)/synth.rpt || { echo "synth: no $$section section"; exit 1; }; \
	done
	@cat $(SYNTH_DIR)/synth.rpt

# The whole block in one run: the unit netlists and the glue, linked at
# omq_top and timed with the block's ports only
synth-stitch:
	@for netlist in $(SYNTH_NETLISTS); do \
	  test -f $$netlist || { echo "synth: no netlist $$netlist"; exit 1; }; \
	done
	rm -f $(SYNTH_DIR)/block.rpt $(SYNTH_DIR)/block_paths.rpt
	SYNTH_NETLIST="$(SYNTH_NETLISTS)" SYNTH_DESIGN=omq_top SYNTH_STITCHED=1 \
	SYNTH_REPORT=$(SYNTH_DIR)/block.rpt SYNTH_PATHS=$(SYNTH_DIR)/block_paths.rpt \
	  $(SYNTH_STA) > $(SYNTH_DIR)/block.log 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/block.log; echo "synth: block timing failed, see $(SYNTH_DIR)/block.log"; exit 1; }
	@for section in $(SYNTH_STITCHED); do \
	  grep -qx "$$section" $(SYNTH_DIR)/block.rpt || { echo "synth: no $$section section in block.rpt"; exit 1; }; \
	done
	@cat $(SYNTH_DIR)/block.rpt

# The flow does not resynthesize when only syn/config.mk has changed, so
# every part starts from an empty folder
synth-part-%:
	@rm -rf $(SYNTH_DIR)/$*
	@mkdir -p $(SYNTH_DIR)/$*
	@echo "synth: $* started at $$(date -u +%T)"
	@$(MAKE) --no-print-directory synth-one SYNTH_DIR=$(SYNTH_DIR)/$* SYNTH_TOP=$(call SYNTH_PART_TOP,$*) \
	  $(if $(filter glue,$*),SYNTH_BLACKBOXES="$(addprefix omq_,$(SYNTH_UNITS))") \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/$*/synth.log; echo "synth: $* failed, see $(SYNTH_DIR)/$*/synth.log"; exit 1; }
	@echo "synth: $* finished at $$(date -u +%T)"

synth-sta-part-%:
	@$(MAKE) --no-print-directory synth-unit-sta SYNTH_DIR=$(SYNTH_DIR)/$* SYNTH_TOP=$(call SYNTH_PART_TOP,$*) \
	  > $(SYNTH_DIR)/$*/sta.log 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/$*/sta.log; echo "synth: timing of $* failed, see $(SYNTH_DIR)/$*/sta.log"; exit 1; }
	@echo "synth: $* timed at $$(date -u +%T)"

# abc stalls when TERM is unset or dumb, so TERM is forced for the flow
synth-one:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME not set"; exit 1; }
	@command -v sta >/dev/null || { echo "synth: sta not found"; exit 1; }
	TMPDIR=/tmp TERM=xterm $(SYNTH_FLOW) $(SYNTH_RESULTS)/1_2_yosys.v
	$(MAKE) --no-print-directory synth-unit-sta

synth-unit-sta:
	@test -f $(SYNTH_RESULTS)/1_2_yosys.v || { echo "synth: no netlist $(SYNTH_RESULTS)/1_2_yosys.v"; exit 1; }
	rm -f $(SYNTH_DIR)/synth.rpt $(SYNTH_DIR)/paths.rpt
	SYNTH_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v SYNTH_DESIGN=$(SYNTH_TOP) \
	SYNTH_REPORT=$(SYNTH_DIR)/synth.rpt SYNTH_PATHS=$(SYNTH_DIR)/paths.rpt \
	  $(SYNTH_STA)
	@for section in $(SYNTH_SECTIONS); do \
	  grep -qx "$$section" $(SYNTH_DIR)/synth.rpt || { echo "synth: no $$section section"; exit 1; }; \
	done
	@cat $(SYNTH_DIR)/synth.rpt

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# Runs outside CI. Every part of the last block run in SYNTH_DIR is laid out
# alone at full size by the flow, from its netlist and with the settings and
# SDC of synthesis. Parts run PNR_JOBS at a time, smallest first, each in its
# own folder, and a failed part fails the target after the others have run.
PNR_DIR      ?= $(BUILD)/pnr
PNR_JOBS     ?= 1
PNR_THREADS  ?= 4
PNR_TIMEOUT  ?= 24h
PNR_PARTS    ?= $(SYNTH_PARTS)
PNR_NETLIST   = $(SYNTH_DIR)/$(1)/results/asap7/$(call SYNTH_PART_TOP,$(1))/base/1_2_yosys.v
PNR_WORK      = $(abspath $(PNR_DIR)/$(1))/$(2)/asap7/$(call SYNTH_PART_TOP,$(1))/base
PNR_ORDER     = $(shell for part in $(PNR_PARTS); do \
                  cells=$$(sed -n 's/^  Cells  *//p' $(SYNTH_DIR)/$$part/synth.rpt 2>/dev/null); \
                  echo "$${cells:-0} $$part"; \
                done | sort -n | cut -d' ' -f2)
PNR_FLOW      = env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                  DESIGN_CONFIG=$(abspath syn/config.mk) \
                  WORK_HOME=$(abspath $(PNR_DIR)/$(1)) \
                  SYNTH_TOP=$(call SYNTH_PART_TOP,$(1)) \
                  SYNTH_NETLIST_FILES=$(2) \
                  NUM_CORES=$(PNR_THREADS)
PNR_GLUE      = $(MAKE) --no-print-directory $(PNR_DIR)/glue/glue.v > $(PNR_DIR)/glue/prepare.log 2>&1 || \
                  { tail -20 $(PNR_DIR)/glue/prepare.log; \
                    echo "pnr: glue netlist failed, see $(PNR_DIR)/glue/prepare.log"; exit 1; }
PNR_HEADING   = "Part      Cells  Core um2  Wall min  Peak MB  WC setup  WC hold  BC setup  BC hold   DRC  Open  Result"

.PHONY: pnr pnr-report

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME not set"; exit 1; }
	@command -v openroad >/dev/null || { echo "pnr: openroad not found"; exit 1; }
	@command -v yosys >/dev/null || { echo "pnr: yosys not found"; exit 1; }
	@test -x /usr/bin/time || { echo "pnr: /usr/bin/time not found"; exit 1; }
	@test -n "$(PNR_PARTS)" || { echo "pnr: no parts"; exit 1; }
	@mkdir -p $(PNR_DIR)
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-part-,$(PNR_ORDER))
	@rm -f $(PNR_DIR)/gate.status
	-@$(MAKE) --no-print-directory gate-reset gate-test > $(PNR_DIR)/gate.log 2>&1 && \
	  echo "gate-reset and gate-test  passed" > $(PNR_DIR)/gate.status || \
	  echo "gate-reset and gate-test  failed, see $(PNR_DIR)/gate.log" > $(PNR_DIR)/gate.status
	@$(MAKE) --no-print-directory pnr-report

# One line for every part of the block, from its last layout, and one for
# the gate-level checks. A part that was not laid out fails the report, as
# does a failed one or a missing gate-level result.
pnr-report:
	@mkdir -p $(PNR_DIR)
	@{ echo $(PNR_HEADING); \
	  for part in $(sort $(SYNTH_PARTS)); do \
	    if [ -s $(PNR_DIR)/$$part/pnr.rpt ]; then cat $(PNR_DIR)/$$part/pnr.rpt; \
	    elif [ -d $(PNR_DIR)/$$part ]; then echo "$$part  failed: no result, see $(PNR_DIR)/$$part"; \
	    else echo "$$part  failed: not laid out"; fi; \
	  done; \
	  cat $(PNR_DIR)/gate.status 2>/dev/null || echo "gate-reset and gate-test  failed: not run"; \
	  } > $(PNR_DIR)/pnr.rpt
	@cat $(PNR_DIR)/pnr.rpt
	@! grep -q "failed" $(PNR_DIR)/pnr.rpt

# The glue reads every unit as a black box, which the flow cannot place. Its
# layout netlist drops the unit instances and makes their pins ports of the
# glue (expose -evert), with the directions of the unit netlists.
$(PNR_DIR)/glue/glue.v: $(call PNR_NETLIST,glue) $(foreach unit,$(SYNTH_UNITS),$(call PNR_NETLIST,$(unit)))
	@mkdir -p $(dir $@)
	for unit in $(SYNTH_UNITS); do \
	  awk -v top=omq_$$unit '$$1 == "module" { keep = ($$2 ~ "^" top "\\("); header = keep } \
	    header { print; header = ($$0 !~ /\);$$/); next } \
	    keep && ($$1 == "input" || $$1 == "output" || $$1 == "inout") { print; next } \
	    keep && $$1 == "endmodule" { print; exit }' \
	    $(SYNTH_DIR)/$$unit/results/asap7/omq_$$unit/base/1_2_yosys.v; \
	done > $(PNR_DIR)/glue/units.v
	awk '/^  omq_[a-z0-9_]+ #\($$/ { name = $$1; skip = 1; next } \
	  skip && /^  \) u_[a-z0-9_]+ \($$/ { print "  " name " " $$2 " ("; skip = 0; next } \
	  !skip { print }' $(call PNR_NETLIST,glue) > $(PNR_DIR)/glue/glue_units.v
	yosys -q -l $(PNR_DIR)/glue/glue.log -p " \
	  read_liberty -lib $(call FLOW_VALUE,WC_LIB_FILES); \
	  read_verilog -lib $(PNR_DIR)/glue/units.v; \
	  read_verilog $(PNR_DIR)/glue/glue_units.v; \
	  hierarchy -check -top omq_top; \
	  expose -evert -sep __ omq_top/t:omq_*; \
	  select -assert-none t:omq_*; \
	  write_verilog -noattr $@"

# Each part runs the flow to the end from a copy of its netlist, and then
# the check of pnr.tcl on the routed result
pnr-part-%:
	@test -f $(call PNR_NETLIST,$*) || { echo "pnr: no netlist $(call PNR_NETLIST,$*), run make synth first"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@$(if $(filter glue,$*),$(PNR_GLUE))
	@cp $(if $(filter glue,$*),$(PNR_DIR)/glue/glue.v,$(call PNR_NETLIST,$*)) $(PNR_DIR)/$*/netlist.v
	@echo "pnr: $* started at $$(date -u +%T)"
	@/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt timeout $(PNR_TIMEOUT) \
	  $(call PNR_FLOW,$*,$(abspath $(PNR_DIR)/$*/netlist.v)) finish > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$*/flow.log; echo "pnr: $* failed, see $(PNR_DIR)/$*/flow.log"; \
	    echo "$*  failed: flow stopped after $$(sed -n 's/.*wall clock.*: //p' $(PNR_DIR)/$*/time.txt)," \
	      "$$(grep -h '^\[ERROR' $(PNR_DIR)/$*/flow.log | tail -1 | grep . || echo 'no error in the log, stopped from outside')" \
	      > $(PNR_DIR)/$*/pnr.rpt; exit 1; }
	@$(MAKE) --no-print-directory pnr-check-$*
	@echo "pnr: $* finished at $$(date -u +%T)"

# The check alone, on the routed result of the last layout of a part
pnr-check-%:
	@rm -f $(PNR_DIR)/$*/pnr.rpt $(PNR_DIR)/$*/paths.rpt
	@PNR_PART=$* PNR_RESULTS=$(call PNR_WORK,$*,results) PNR_REPORTS=$(call PNR_WORK,$*,reports) \
	PNR_LOGS=$(call PNR_WORK,$*,logs) PNR_SDC=$(abspath syn/constraints.sdc) \
	PNR_LIBS_WC="$(call FLOW_VALUE,WC_LIB_FILES)" PNR_LIBS_BC="$(call FLOW_VALUE,BC_LIB_FILES)" \
	PNR_RCX_RULES="$(call FLOW_VALUE,RCX_RULES)" PNR_TIME=$(PNR_DIR)/$*/time.txt \
	PNR_REPORT=$(PNR_DIR)/$*/pnr.rpt PNR_PATHS=$(PNR_DIR)/$*/paths.rpt \
	  timeout $(PNR_TIMEOUT) openroad -no_init -no_splash -threads $(PNR_THREADS) -exit syn/pnr.tcl \
	  > $(PNR_DIR)/$*/check.log 2>&1 || \
	  { tail -5 $(PNR_DIR)/$*/check.log; test -s $(PNR_DIR)/$*/pnr.rpt || \
	    echo "$*  failed: check stopped, see $(PNR_DIR)/$*/check.log" > $(PNR_DIR)/$*/pnr.rpt; \
	    echo "pnr: $* failed its check, see $(PNR_DIR)/$*/check.log"; exit 1; }
	@cat $(PNR_DIR)/$*/pnr.rpt

# ----------------------------------------------------------------------------
# Gate level
# ----------------------------------------------------------------------------

# Icarus runs on the netlists of a block run (SYNTH_DIR), part by part. The
# whole block does not fit, because Icarus needs about 10 kB a cell to build
# it. In each run the glue netlist and one part's netlist replace their RTL,
# every register starts unknown and the ASAP7 cell models are read from
# FLOW_HOME. gate-reset checks that the block leaves reset with every control
# output known, and gate-test runs one filter job whose expected image comes
# from the reference model. GATE_PARTS selects the parts.
GATE_DIR     ?= $(BUILD)/gate
GATE_PARTS   ?= $(SYNTH_UNITS) glue
GATE_SEED    ?= 7
GATE_MEM_KB  ?= 8000000
GATE_TIMEOUT ?= 3600
GATE_RUN      = SYNTH_DIR=$(SYNTH_DIR) GATE_DIR=$(GATE_DIR) GATE_JOB=$(GATE_DIR)/job \
                GATE_MEM_KB=$(GATE_MEM_KB) GATE_TIMEOUT=$(GATE_TIMEOUT) dv/gate/run_gate.sh

.PHONY: gate-reset gate-test gate-job

gate-reset:
	$(GATE_RUN) reset $(GATE_PARTS)

gate-test: gate-job
	$(GATE_RUN) job $(GATE_PARTS)

# The job and its expected image, from the reference model alone
gate-job:
	@command -v verilator >/dev/null || { echo "gate: verilator not found"; exit 1; }
	rm -rf $(GATE_DIR)/job
	mkdir -p $(GATE_DIR)/gen $(GATE_DIR)/job
	verilator --cc --exe --main --timing -Wno-fatal -Irtl/include --top-module tb_gate_gen \
	  --Mdir $(GATE_DIR)/gen --build -j 2 -o tb_gate_gen \
	  dv/model/omq_ref_pkg.sv dv/model/omq_gen_pkg.sv dv/gate/tb_gate_gen.sv > $(GATE_DIR)/gen/build.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/gen/build.log; echo "gate: job generator failed to build"; exit 1; }
	$(GATE_DIR)/gen/tb_gate_gen +SEED=$(GATE_SEED) +OUT=$(GATE_DIR)/job | tee $(GATE_DIR)/job/gen.log
	@grep -v '^- ' $(GATE_DIR)/job/gen.log | tail -n 1 | grep -q 'TEST PASSED' || \
	  { echo "gate: job generator failed"; exit 1; }

# ----------------------------------------------------------------------------
# Formatting and cleanup
# ----------------------------------------------------------------------------

format:
	@command -v verible-verilog-format >/dev/null || { echo "format: verible not found"; exit 1; }
	verible-verilog-format --flagfile=.verible-format --inplace $(FORMAT_FILES)

clean:
	rm -rf $(BUILD)
