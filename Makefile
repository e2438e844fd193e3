SHELL := bash
.ONESHELL:
.SHELLFLAGS := -eu -o pipefail -c

BUILD     ?= build
JOBS      ?= $(shell nproc)
PYTHON    ?= /usr/bin/python3
VERILATOR ?= verilator
export BUILD PYTHON VERILATOR

# testbench builds share one compiler cache, so a mutant recompiles only what its fault changes
OBJCACHE       ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

# every folder under rtl/ with a files.f is a lint and elab root named alr_<folder>
LINT_ROOTS := $(sort $(patsubst rtl/%/files.f,%,$(wildcard rtl/*/files.f)))
UNIT_TESTS := $(sort $(patsubst %/test.f,%,$(wildcard dv/unit/*/test.f dv/top/*/test.f)))
FORMAL     := $(sort $(wildcard dv/formal/*/*.sby))

# cores that are not yet a unit of their own, as file list:top module
EXTRA_ROOTS := rtl/cabac/hpc.f:alr_cabac_hpc

.PHONY: all lint elab test model bound formal mutants synth coverage clean format

all: lint elab test

# one job per root and build, the whole design first
lint:
	@mkdir -p $(BUILD)/lint
	lint_one() {
	  local top=$$1 list=$$2 build=$$3 params
	  params=$$(echo "$$build" | tr ',' '\n' | grep -- '=' | sed 's/^/-G/' | tr '\n' ' ' || true)
	  if { $(VERILATOR) --lint-only -Wall --top-module $$top rtl/lint_waivers.vlt -f $$list $$params \
	      && slang --quiet -Werror --top $$top -f $$list $$(echo $$params | sed 's/-G/-G /g'); } \
	      > $(BUILD)/lint/$$top.$$build.log 2>&1; then
	    echo "lint $$top $$build"
	  else
	    echo "lint $$top $$build failed"
	    cat $(BUILD)/lint/$$top.$$build.log
	    return 1
	  fi
	}
	export -f lint_one
	for root in $(filter top,$(LINT_ROOTS)) $(filter-out top,$(LINT_ROOTS)); do
	  for build in $$(cat rtl/$$root/builds 2>/dev/null || echo "default"); do
	    echo "alr_$$root rtl/$$root/files.f $$build"
	  done
	done > $(BUILD)/lint/jobs
	for pair in $(EXTRA_ROOTS); do
	  echo "$${pair##*:} $${pair%%:*} default"
	done >> $(BUILD)/lint/jobs
	xargs -P $(JOBS) -L 1 bash -c 'lint_one "$$@"' _ < $(BUILD)/lint/jobs

elab:
	@mkdir -p $(BUILD)/elab
	elab_one() {
	  local top=$$1 list=$$2
	  if TOP=$$top FILES=$$list yosys -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl \
	      > $(BUILD)/elab/$$top.out 2>&1; then
	    echo "elab $$top"
	  else
	    echo "elab $$top failed"
	    cat $(BUILD)/elab/$$top.out
	    return 1
	  fi
	}
	export -f elab_one
	for root in $(filter top,$(LINT_ROOTS)) $(filter-out top,$(LINT_ROOTS)); do
	  echo "alr_$$root rtl/$$root/files.f"
	done > $(BUILD)/elab/jobs
	for pair in $(EXTRA_ROOTS); do
	  echo "$${pair##*:} $${pair%%:*}"
	done >> $(BUILD)/elab/jobs
	xargs -P $(JOBS) -L 1 bash -c 'elab_one "$$@"' _ < $(BUILD)/elab/jobs

model:
	$(MAKE) -C dv/model BUILD=$(abspath $(BUILD))/model

bound:
	$(PYTHON) dv/scripts/mb_bound.py

test: $(if $(wildcard dv/model/Makefile),model)
	@mkdir -p $(BUILD)/test
	dv/bin/run_tests $(UNIT_TESTS)

formal:
	@mkdir -p $(BUILD)/formal
	dv/bin/run_formal $(FORMAL)

clean:
	rm -rf $(BUILD)

format:
	verible-verilog-format --inplace --flagfile=.verible-format $$(git ls-files '*.sv')

mutants:
	dv/bin/mutants run

# synthesis and slow-corner timing of one block: make synth SYN_UNIT=cabac
SYN_UNIT ?= top
SYN_DIR   = $(abspath $(BUILD))/synth/$(SYN_UNIT)
ORFS      = $(MAKE) --no-print-directory -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(SYN_UNIT) WORK_HOME=$(SYN_DIR)

synth:
	@mkdir -p $(SYN_DIR)
	$(ORFS) synth > $(SYN_DIR)/synth.log 2>&1 || { tail -30 $(SYN_DIR)/synth.log; exit 1; }
	netlist=$$(ls $(SYN_DIR)/results/asap7/alr_$(SYN_UNIT)/base/1_synth.v 2>/dev/null || ls $(SYN_DIR)/results/asap7/alr_$(SYN_UNIT)/base/1_2_yosys.v)
	libs=$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
	STA_LIBS="$$libs" STA_NETLIST=$$netlist DESIGN_NAME=alr_$(SYN_UNIT) SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  sta -no_init -exit syn/sta.tcl > $(SYN_DIR)/sta_wc.txt 2>&1
	grep -E "^(wns|tns|worst slack|block|path|macro|ram) " $(SYN_DIR)/sta_wc.txt
	stat=$(SYN_DIR)/reports/asap7/alr_$(SYN_UNIT)/base/synth_stat.txt
	# a unit small enough to be flattened has no hierarchy section and names its own module
	sed -n '/=== design hierarchy ===/,$$p' $$stat | grep -m1 -E "^ +[0-9]+ +[0-9.E+]+ cells$$" \
	  || grep -m1 -E "^ +[0-9]+ +[0-9.E+]+ cells$$" $$stat
	grep "Chip area for top module" $$stat || grep "Chip area for module '.alr_$(SYN_UNIT)'" $$stat

# place and route at both corners, one block after another: make pnr PNR_UNIT=regs
# Units past 40,000 cells are laid out as their parts, named after the module without alr_.
# The parts past 40,000 cells come last (see doc/timing.rst, Layout).
PNR_UNITS ?= regs rc nbr nal fetch \
  cd_load cd_mbprep cd_blkprep cd_engine cd_rank cd_decide \
  fd_fetch fd_pred16 fd_pred8 fd_ref fd_satd fd_sched \
  chroma_pred chroma_sad chroma_transform chroma_dc chroma_dequant chroma_inverse chroma_fill \
  chroma_out \
  se_read se_seq se_gen se_reg_queue se_byp_queue \
  cabac_front cabac_hpc_range cabac_hpc_window cabac_hpc_ctx cabac_merge cabac_low cabac_emit \
  cabac_pack cabac_hold \
  chroma_quant se_prep rec_fwd rec_dc rec_dequant rec_inv rec_quant se_coef_buf
PNR_UNIT  ?= $(PNR_UNITS)
PNR_DIR    = $(abspath $(BUILD))/pnr

.PHONY: pnr
pnr:
	@failed=""
	for unit in $(PNR_UNIT); do
	  mkdir -p $(PNR_DIR)/$$unit
	  echo "pnr alr_$$unit"
	  $(MAKE) --no-print-directory -C $(PNR_DIR)/$$unit -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$$unit LAYOUT=1 WORK_HOME=$(PNR_DIR)/$$unit \
	    NUM_CORES=$(JOBS) finish > $(PNR_DIR)/$$unit/flow.log 2>&1 \
	    || { tail -20 $(PNR_DIR)/$$unit/flow.log; failed="$$failed $$unit"; }
	done
	$(PYTHON) syn/pnr_table.py $(addprefix $(PNR_DIR)/,$(PNR_UNIT))
	[ -z "$$failed" ] || { echo "flow failed:$$failed"; exit 1; }

coverage: $(if $(wildcard dv/model/Makefile),model)
	dv/bin/coverage $(UNIT_TESTS)

# gate-level simulation of synthesized units in Icarus, one at a time
# (dv/bin/gls also sets up top, which takes the netlist of a whole-design synthesis)
GLS_UNITS ?= regs nal rc nbr fetch cd cabac chroma fd se rec

.PHONY: gls
gls:
	dv/bin/gls $(GLS_UNITS)
