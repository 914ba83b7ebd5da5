# Quince-PHY build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# Run the compiled kernels of galois on one thread. Numba otherwise starts a
# thread per core in every job that make and the test runner run side by side.
export NUMBA_NUM_THREADS ?= 1

TOPS := qph_gmii_top qph_axis_top
TOP_LISTS := $(wildcard $(addprefix rtl/,$(addsuffix .f,$(TOPS))))
UNIT_LIST := rtl/qph_units.f
UNITS := $(shell sed -n 's/^\/\/ unit: //p' $(UNIT_LIST))
RTL_SRCS := $(shell find rtl -name '*.sv' -o -name '*.svh')

VERILATOR ?= verilator
MODEL_BUILD_JOBS ?= 2
# The DPI wrappers of the reference model copy large fixed-size arrays one
# element at a time. At -O1 they take a sixth of the compile time of the top
# model and under 5 % of the run time of a case that calls the model every
# cycle, so they are compiled at -O0, without the precompiled header that GCC
# rejects under other optimization flags.
DPI_PARTS := 0 1 2 3
DPI_VFLAGS := $(foreach part,$(DPI_PARTS), \
  -MAKEFLAGS --eval=%_qph_model_dpi__$(part).o:CXXFLAGS+=-O0 \
  -MAKEFLAGS --eval=%_qph_model_dpi__$(part).o:VK_PCH_I_FAST=)
SIM_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -Irtl/common \
  --build-jobs $(MODEL_BUILD_JOBS) --output-groups 0 -LDFLAGS "-lm" \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 $(DPI_VFLAGS)
# With COVERAGE=1 every model counts the lines and branches of the RTL and the
# cover points of dv/coverage. The counters about double the CPU time of the
# cases, so they are off unless asked for. The testbench files are left
# uninstrumented in coverage.vlt because their counters would only slow the
# cases down, and so are the exclusions of kind off, written to a
# configuration file of their own.
COVERAGE ?= 0
COVERAGE_OFF := $(abspath $(BUILD))/coverage/off.vlt
COVERAGE_VFLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt $(COVERAGE_OFF) \
  -f dv/coverage/cover.f
VFLAGS := $(SIM_VFLAGS) $(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))
VLINT := $(VERILATOR) --lint-only -Wall -Irtl/common rtl/lint_waivers.vlt

# The models of the long top-level cases run about a quarter faster at -O2.
# top_mixed has one short case and is compiled at -O1 like the unit models.
O2_TBS := top top_axis top_full top_axis_full
TOP_VFLAGS := -MAKEFLAGS OPT_FAST=-O2

TB_LISTS := $(wildcard dv/tb/*/files.f)
CASE_LISTS := $(wildcard dv/tb/*/cases.txt)
TBS := $(patsubst dv/tb/%/files.f,%,$(TB_LISTS))

.PHONY: all lint test test-long coverage elab model mutants formal clean $(addprefix tb-,$(TBS))

all: lint elab test

# Lint: every unit alone, then every shipped top
lint:
	@echo "lint: generated register files"; python3 sw/gen_regs.py --out $(BUILD)/regs > /dev/null
	@diff -u sw/qph_regs.h $(BUILD)/regs/qph_regs.h && diff -u rtl/mgmt/qph_regs_pkg.sv $(BUILD)/regs/qph_regs_pkg.sv
	@set -e; for unit in $(UNITS); do \
	  echo "lint: verilator $$unit"; \
	  $(VLINT) -f $(UNIT_LIST) --top-module $$unit; \
	done; \
	for list in $(TOP_LISTS); do \
	  top=$$(basename $$list .f); \
	  echo "lint: verilator $$top"; \
	  $(VLINT) -f $$list --top-module $$top; \
	  echo "lint: slang $$top"; \
	  slang -q -Irtl/common -f $$list --top $$top -Wextra; \
	done; \
	echo "lint: slang units"; \
	slang -q -Irtl/common -f $(UNIT_LIST) $(addprefix --top ,$(UNITS))

# Elaboration check in Yosys
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for top in $(UNITS) $(basename $(notdir $(TOP_LISTS))); do \
	  list=$(UNIT_LIST); [ -f rtl/$$top.f ] && list=rtl/$$top.f; \
	  echo "elab: $$top"; \
	  yosys -q -l $(BUILD)/elab/$$top.log -p "read_slang -Irtl/common -f $$list --top $$top; \
	    proc; flatten; opt_clean; check -assert -noinit; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" > /dev/null \
	    || { echo "elab: $$top FAILED, see $(BUILD)/elab/$$top.log"; exit 1; }; \
	done

# Verilator models, one per testbench, rebuilt when a folder named in their
# list, or in a list that it includes at any depth, changes. The case lists
# are read only by the runner.
included_lists = $(foreach list,$(shell sed -n 's|^-f \(dv/[^ ]*\)|\1|p' $(1)),$(list) $(call included_lists,$(list)))
tb_dirs = $(sort $(dir $(shell sed -n 's|^\(-f \)\{0,1\}\(dv/[^ ]*\)|\2|p' \
  dv/tb/$(1)/files.f $(call included_lists,dv/tb/$(1)/files.f))))

.SECONDEXPANSION:
$(BUILD)/%/Vtb: dv/tb/%/files.f $(RTL_SRCS) $(COVERAGE_OFF) $(wildcard dv/coverage/*.sv dv/coverage/*.f dv/coverage/*.vlt) \
  $$(filter-out $(CASE_LISTS),$$(wildcard dv/tb/%/*) $$(wildcard $$(addsuffix *,$$(call tb_dirs,$$*))))
	@mkdir -p $(BUILD)/$*
	@echo "build: $*"
	@$(VERILATOR) $(VFLAGS) $(if $(filter $(O2_TBS),$*),$(TOP_VFLAGS)) -f dv/tb/$*/files.f \
	  --top-module $$(sed -n 's|^// top: ||p' dv/tb/$*/files.f | grep . || echo tb_$*) \
	  '-DQPH_TB_BUILD_DIR="$(BUILD)/$*"' \
	  -Mdir $(BUILD)/$* -o Vtb > $(BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$*/build.log; exit 1; }

# Exclusions that are not instrumented at all
$(COVERAGE_OFF): dv/coverage/exclusions.txt
	@mkdir -p $(@D)
	@awk 'BEGIN {print "`verilator_config"} !/^#/ && $$2 == "off" {split($$1, where, ":"); \
	  printf "coverage_off -file \"%s\" -lines %s\n", where[1], where[2]}' $< > $@

# Test vectors of the testbenches that have a generator
VECTOR_TBS := $(patsubst dv/tb/%/gen_vectors.py,%,$(wildcard dv/tb/*/gen_vectors.py))

$(BUILD)/%/vectors.done: dv/tb/%/gen_vectors.py
	@mkdir -p $(BUILD)/$*
	@echo "vectors: $*"
	@python3 $< --out $(BUILD)/$* > $(BUILD)/$*/vectors.log 2>&1 \
	  || { tail -20 $(BUILD)/$*/vectors.log; exit 1; }
	@touch $@

# Testbenches with cases in each suite, so that a suite builds only its models
suite_tbs = $(shell for tb in $(TBS); do \
  awk '!/^\#/ && NF && $(1)/suite=long/ {found = 1} END {exit !found}' dv/tb/$$tb/cases.txt && echo $$tb; done)
SHORT_TBS := $(call suite_tbs,!)
LONG_TBS := $(call suite_tbs,)

VECTORS := $(addprefix $(BUILD)/,$(addsuffix /vectors.done,$(VECTOR_TBS)))

models: $(addprefix $(BUILD)/,$(addsuffix /Vtb,$(TBS))) $(VECTORS)

# Reference model driver and library, outside Verilator
MODEL_SRCS := $(filter-out %/qph_dpi.c %/qph_cli.c,$(wildcard dv/model/*.c)) dv/channel/qph_channel.c
MODEL_DEPS := $(MODEL_SRCS) $(wildcard dv/model/*.h dv/channel/*.h)
MODEL_CFLAGS := -O2 -std=c11 -Wall -Wextra

model: $(BUILD)/model/qph_cli $(BUILD)/model/libqph_model.so

$(BUILD)/model/qph_cli: $(MODEL_DEPS) dv/model/qph_cli.c
	@mkdir -p $(@D)
	@echo "build: model"
	@gcc $(MODEL_CFLAGS) -o $@ $(MODEL_SRCS) dv/model/qph_cli.c -lm

$(BUILD)/model/libqph_model.so: $(MODEL_DEPS)
	@mkdir -p $(@D)
	@gcc $(MODEL_CFLAGS) -shared -fPIC -o $@ $(MODEL_SRCS) -lm

# Everything that the cases of one testbench need, for the test runner
$(addprefix tb-,$(TBS)): tb-%: $(BUILD)/%/Vtb
$(addprefix tb-,$(VECTOR_TBS)): tb-%: $(BUILD)/%/vectors.done
tb-model: model

# The runner builds the models on the jobs of the cases, one compile each,
# top-level models first because they take longest. Cases start as soon as
# their model is built, so no job idles while the last models compile.
test:
	@python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --make \
	  $(filter top%,$(SHORT_TBS)) $(filter-out top%,$(SHORT_TBS))

# Line and branch coverage of the RTL and the cover points, merged from the
# data files that the cases of make test leave in their folders. With
# COVERAGE_TBS set it reports on those testbenches alone, without the targets.
COVERAGE_TBS ?=

coverage:
	@python3 dv/coverage/report.py --build $(BUILD) \
	  $(if $(COVERAGE_TBS),--partial $(COVERAGE_TBS),$(filter top%,$(SHORT_TBS)) $(filter-out top%,$(SHORT_TBS)))

# Full-size target measurements and repeated kinds, marked suite=long in cases.txt
test-long:
	@python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --make --suite long \
	  $(filter top%,$(LONG_TBS)) $(filter-out top%,$(LONG_TBS))

# Mutation testing of the units marked for CI in dv/mutants/units.txt
MUTANT_UNITS ?= $(shell awk '!/^\#/ && $$7 == "yes" {print $$1}' dv/mutants/units.txt)
MUTANT_TBS := $(sort $(foreach unit,$(MUTANT_UNITS),$(shell awk '$$1 == "$(unit)" {print $$2}' dv/mutants/units.txt)))

# The unchanged design runs on the models of make test, so only mutants are
# built here. With ccache installed every build compiles through it, and a
# mutant recompiles only the generated files that its line changes.
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_DIR CCACHE_SLOPPINESS

mutants: $(addprefix $(BUILD)/,$(addsuffix /vectors.done,$(VECTOR_TBS))) $(addprefix $(BUILD)/,$(addsuffix /Vtb,$(MUTANT_TBS)))
	@python3 dv/mutants/run.py --build $(BUILD)/mutants --vectors $(BUILD) --models $(BUILD) --jobs $(JOBS) $(MUTANT_UNITS)

# SymbiYosys proofs of dv/formal, two at a time
FORMAL_JOBS ?= 2

formal:
	@python3 dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

clean:
	rm -rf $(BUILD)

# Synthesis and layout of one top, see doc/implementation.rst
SYNTH_TOP ?= $(if $(wildcard rtl/qph_gmii_top.f),qph_gmii_top,qph_thp)
PNR_TOP ?= qph_thp
PNR_PARAMS ?=
SYN_BUILD ?= build_syn
GATES_TOPS ?= qph_gmii_top qph_axis_top

.PHONY: synth pnr gates

synth:
	@syn/synth.sh $(SYNTH_TOP) $(SYN_BUILD)

pnr:
	@syn/pnr.sh $(PNR_TOP) $(SYN_BUILD) '$(PNR_PARAMS)'

# Gate-level checks of the synthesized tops, see doc/implementation.rst
gates:
	@QPH_VFLAGS='$(SIM_VFLAGS)' syn/gates.sh $(SYN_BUILD) $(GATES_TOPS)
