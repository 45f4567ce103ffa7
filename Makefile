# Dover-RX build and check targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
BUILDS := large small
# Modules checked on their own as well as inside both builds
UNITS := $(filter-out dvr_rx %_pkg %_if,$(basename $(notdir $(wildcard rtl/dvr_*.sv))))

.PHONY: all lint test elab regs clean

all: lint test elab

# Verilator -Wall and slang on both builds and on every unit
lint:
	@set -e; \
	for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; verilator --lint-only -Wall -F rtl/dvr_$$b.f --top-module dvr_rx; \
	  echo "lint: slang $$b"; slang -q -F rtl/dvr_$$b.f --top dvr_rx; \
	done; \
	for u in $(UNITS); do \
	  echo "lint: $$u"; \
	  verilator --lint-only -Wall rtl/dvr_unit_lint.vlt -F rtl/dvr_files.f --top-module $$u; \
	  slang -q --allow-toplevel-iface-ports -F rtl/dvr_files.f --top $$u; \
	done; \
	echo "lint: clean"

test:
	python3 dv/run_tests.py --build $(BUILD)/tests --jobs $(JOBS)

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab; set -e; \
	for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -F rtl/dvr_$$b.f --top dvr_rx; \
	    hierarchy -check -top dvr_rx; proc; flatten; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	done; \
	for u in $(UNITS); do \
	  echo "elab: $$u"; \
	  yosys -q -l $(BUILD)/elab/$$u.log -p "read_slang --allow-toplevel-iface-ports -F rtl/dvr_files.f --top $$u; \
	    hierarchy -check -top $$u; proc; flatten; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	done; \
	echo "elab: clean"

# Mutants of the committed table, for the units whose own tests pass
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?=
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 4 > 0 ? $$(nproc) / 4 : 1 )))
.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  $(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS)) \
	  $(if $(strip $(EQUIV_IDS)),--equivalent $(EQUIV_IDS))

# Survivors proved equivalent to the original RTL
EQUIV_IDS ?= M002 M003 M015 M033
.PHONY: equiv
equiv:
	python3 dv/mutants/equiv.py --work $(BUILD)/equiv $(EQUIV_IDS)

regs:
	python3 sw/gen_regs.py

clean:
	rm -rf $(BUILD)
