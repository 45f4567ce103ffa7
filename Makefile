# Dover-RX build and check targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
BUILDS := large small
# Modules checked on their own as well as inside both builds
UNITS := $(filter-out dvr_rx %_pkg %_if,$(basename $(notdir $(wildcard rtl/dvr_*.sv))))

.PHONY: all lint test elab regs clean

all: lint test elab

# Lint and elaboration run one check per build and per unit, CHECK_JOBS at a
# time, each with its own log under BUILD. -k lets every check finish before
# the target fails, and a failing check prints its log.
CHECK_JOBS ?= $(JOBS)
LINT_CHECKS := $(addprefix lint-,$(BUILDS) $(UNITS))
ELAB_CHECKS := $(addprefix elab-,$(BUILDS) $(UNITS))
.PHONY: $(LINT_CHECKS) $(ELAB_CHECKS)

define check
start=$$(date +%s); log=$(BUILD)/$(1)/$(2).log; \
if ( $(3) ) > $$log 2>&1; then \
  echo "$(1): $(2) ($$(( $$(date +%s) - start )) s)"; \
else \
  cat $$log; echo "$(1): $(2) FAILED, see $$log"; exit 1; \
fi
endef

# Verilator -Wall and slang on both builds and on every unit
lint:
	@mkdir -p $(BUILD)/lint
	@$(MAKE) --no-print-directory -k -j$(CHECK_JOBS) $(LINT_CHECKS) || { echo "lint: failed"; exit 1; }
	@echo "lint: clean"

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(call check,lint,$*,verilator --lint-only -Wall -F rtl/dvr_$*.f --top-module dvr_rx && \
	  slang -q -F rtl/dvr_$*.f --top dvr_rx)

$(addprefix lint-,$(UNITS)): lint-%:
	@$(call check,lint,$*,verilator --lint-only -Wall rtl/dvr_unit_lint.vlt -F rtl/dvr_files.f --top-module $* && \
	  slang -q --allow-toplevel-iface-ports -F rtl/dvr_files.f --top $*)

test:
	python3 dv/run_tests.py --build $(BUILD)/tests --jobs $(JOBS)

# Yosys elaboration: no latch, loop, undriven or multiply driven net. Yosys
# keeps its full log next to the check's, and a failure shows the end of it.
ELAB = yosys -q -l $(BUILD)/elab/$(1).yosys.log -p "$(2); hierarchy -check -top $(3); proc; \
  flatten; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" || \
  { tail -n 40 $(BUILD)/elab/$(1).yosys.log; false; }

elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -k -j$(CHECK_JOBS) $(ELAB_CHECKS) || { echo "elab: failed"; exit 1; }
	@echo "elab: clean"

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(call check,elab,$*,$(call ELAB,$*,read_slang -F rtl/dvr_$*.f --top dvr_rx,dvr_rx))

$(addprefix elab-,$(UNITS)): elab-%:
	@$(call check,elab,$*,$(call ELAB,$*,read_slang --allow-toplevel-iface-ports -F rtl/dvr_files.f --top $*,$*))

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
EQUIV_IDS ?= M002 M003 M005 M015 M023 M033 M034 M037
.PHONY: equiv
equiv:
	python3 dv/mutants/equiv.py --work $(BUILD)/equiv $(EQUIV_IDS)

regs:
	python3 sw/gen_regs.py

clean:
	rm -rf $(BUILD)

# Last sample to last payload byte in every mode against 20 us, outside CI
.PHONY: latency
latency:
	python3 dv/tb/top_e2e/extra.py --build $(BUILD)/latency --jobs $(JOBS) latency_full
