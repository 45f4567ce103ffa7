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

# One case per core, with a quarter as many builds of four threads beside them
TEST_JOBS ?= $(shell nproc)
test:
	python3 dv/run_tests.py --build $(BUILD)/tests --jobs $(TEST_JOBS)

# With make -j, coverage and mutants still wait for test when both are goals
# of the same run, because they read what test leaves behind
AFTER_TEST := $(filter test,$(MAKECMDGOALS))
coverage mutants: | $(AFTER_TEST)

# Line, branch and cover-point figures merged from the data that make test
# leaves in every case folder. Nothing is simulated here, and missing data fail.
COVERAGE_LIMIT ?= 90
.PHONY: coverage
coverage:
	python3 dv/coverage/report.py --tests $(BUILD)/tests --work $(BUILD)/coverage --limit $(COVERAGE_LIMIT)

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

# Mutants of the committed table, for the units whose own tests pass. A bench case
# that passed in make test on the same sources stands for its unmutated run.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?=
MUTANT_JOBS ?= $(JOBS)
.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --baseline $(BUILD)/tests $(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS)) \
	  $(if $(strip $(EQUIV_IDS)),--equivalent $(EQUIV_IDS))

# Survivors proved equivalent to the original RTL
EQUIV_IDS ?= M002 M003 M005 M015 M023 M033 M034 M037 M056 M057 M067
.PHONY: equiv
equiv:
	python3 dv/mutants/equiv.py --work $(BUILD)/equiv $(EQUIV_IDS)

# SymbiYosys proofs and covers of dv/formal on small instances, FORMAL_JOBS at a time
# The limit is per task. CI runs the proofs beside make test, where the longest
# task took 136 s on a loaded machine, so the limit leaves room for that.
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 600
.PHONY: formal
formal:
	python3 dv/formal/run.py --work $(BUILD)/formal --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# Each proof against the fault of dv/formal/faults.tsv planted in a copy, every one has to fail
.PHONY: formal_faults
formal_faults:
	python3 dv/formal/run.py --faults --work $(BUILD)/formal_faults --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

regs:
	python3 sw/gen_regs.py

clean:
	rm -rf $(BUILD)

# Last sample to last payload byte in every mode against 20 us, outside CI
.PHONY: latency
latency:
	python3 dv/tb/top_e2e/extra.py --build $(BUILD)/latency --jobs $(JOBS) latency_full

# Long top-level sweep over MCS, guards, modes and lengths, outside CI
.PHONY: sweep
sweep:
	python3 dv/tb/top_e2e/extra.py --build $(BUILD)/sweep --jobs $(JOBS) mcs_full

# Word-width study of the prep: its integer model against every row of the mimo bench, then
# the SINR loss against the floating-point prep per width, outside CI
QUANT_CHANNELS ?= 150
.PHONY: quant
quant:
	python3 dv/run_tests.py --build $(BUILD)/quant --jobs $(JOBS) --no-model --no-coverage mimo
	python3 dv/tb/mimo/quant.py check $(BUILD)/quant/mimo.*
	python3 dv/tb/mimo/quant.py study $(QUANT_CHANNELS)

# Synthesis and OpenSTA timing in IHP SG13G2 with the OpenROAD flow in FLOW_HOME, run by hand and not in CI
SYN_WORK = $(abspath $(BUILD))/syn
SYN_UNITS ?= dvr_fe dvr_agc_det dvr_sync dvr_fft_win dvr_fft dvr_fdbuf dvr_chest dvr_track \
  dvr_mimo_prep dvr_coef_store dvr_mimo_det dvr_demap dvr_deint dvr_viterbi dvr_hdr dvr_payload \
  dvr_pkt_ctrl dvr_outbuf dvr_regs
SYN_TOPS ?= dvr_rx dvr_rx_small
override SYN_TOPS := $(if $(filter units,$(SYN_TOPS)),$(SYN_UNITS),$(SYN_TOPS))
SYN_PARAMS_dvr_rx = NUM_CHAINS 4 NUM_STREAMS 4
SYN_PARAMS_dvr_rx_small = NUM_CHAINS 2 NUM_STREAMS 2
SYN_JOBS ?= 3
SYN_FLOW = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_JOBS) DESIGN_NAME=$(patsubst %_small,%,$*) DESIGN_NICKNAME=$* \
  VERILOG_TOP_PARAMS="$(SYN_PARAMS_$*)" SYNTH_SCRIPT=$(CURDIR)/syn/synth.tcl
.PHONY: synth $(addprefix synth-,$(SYN_TOPS))

synth: $(addprefix synth-,$(SYN_TOPS))
	python3 syn/report.py --work $(SYN_WORK) --units $(SYN_TOPS)

# Elaboration, then one Yosys process per unique module (syn/synth.py), then timing
$(addprefix synth-,$(SYN_TOPS)): synth-%:
	@test -d "$(FLOW_HOME)" || { echo "synth: set FLOW_HOME to the OpenROAD flow"; exit 1; }
	@mkdir -p $(SYN_WORK)/sta
	@start=$$(date +%s); \
	{ $(SYN_FLOW) do-yosys-canonicalize && $(SYN_FLOW) do-yosys; } > $(SYN_WORK)/$*.log 2>&1 || \
	  { tail -n 30 $(SYN_WORK)/$*.log; exit 1; }; \
	echo "synth: $* synthesized in $$(( $$(date +%s) - start )) s"
	@vars() { for v in "$$@"; do $(SYN_FLOW) -s print-$$v | sed -n 's/^[A-Z_]*: //p'; done; }; \
	results=$(SYN_WORK)/results/ihp-sg13g2/$*/base; start=$$(date +%s); \
	DVR_STA_LEFS="$$(vars TECH_LEF SC_LEF ADDITIONAL_LEFS)" DVR_STA_SLOW_LIBS="$$(vars SLOW_LIB_FILES)" \
	  DVR_STA_FAST_LIBS="$$(vars FAST_LIB_FILES)" DVR_STA_NETLIST=$$results/1_2_yosys.v \
	  DVR_STA_TOP=$(patsubst %_small,%,$*) DVR_STA_SDC=$$results/1_synth.sdc \
	  DVR_STA_UNITS=100000000 \
	  openroad -no_init -no_splash -threads $(SYN_JOBS) -exit syn/sta.tcl > $(SYN_WORK)/sta/$*.txt 2>&1 || \
	  { tail -n 30 $(SYN_WORK)/sta/$*.txt; exit 1; }; \
	echo "synth: $* timed in $$(( $$(date +%s) - start )) s"

# Gate-level runs of a netlist from make synth, outside CI: the gate bench on
# the RTL first, then the reset from an unknown state and one top_e2e packet
# on the whole netlist in Icarus, and unit benches on their units' netlists in
# Verilator. GATE_CASES picks the case folders of GATE_SCENARIO, all when empty.
GATE_TOP ?= dvr_rx_small
GATE_STEPS ?= e2e_rtl e2e_four_state reset e2e unit:viterbi unit:fft
GATE_SCENARIO ?= smoke
GATE_CASES ?= case01
.PHONY: gate
gate:
	python3 dv/gate/run_gate.py --work $(SYN_WORK) --build $(abspath $(BUILD))/gate --top $(GATE_TOP) \
	  --scenario $(GATE_SCENARIO) $(if $(GATE_CASES),--e2e-cases $(GATE_CASES)) --jobs $(JOBS) $(GATE_STEPS)

# Unit by unit layout with the OpenROAD flow in FLOW_HOME through routing and the final
# report, run by hand and not in CI. Every unit by default, the longest runs first,
# PNR_PARALLEL at a time on PNR_JOBS cores each (PNR_JOBS_<unit> where set).
# PNR_PARAMS_<unit> gives a unit's parameters and PNR_SETTINGS_<unit> its floorplan
# settings. -k lets every layout finish, and the report then fails on every unit that missed.
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_UNITS ?= dvr_chest dvr_mimo_prep dvr_sync dvr_fe dvr_mimo_det dvr_track dvr_viterbi \
  dvr_agc_det dvr_outbuf dvr_fft dvr_deint dvr_demap dvr_coef_store dvr_fft_win dvr_fdbuf \
  dvr_pkt_ctrl dvr_regs dvr_payload dvr_hdr
PNR_JOBS ?= 2
PNR_JOBS_dvr_mimo_prep ?= 4
PNR_PARALLEL ?= 3
PNR_FLOW = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
  WORK_HOME=$(PNR_WORK) NUM_CORES=$(or $(PNR_JOBS_$*),$(PNR_JOBS)) DESIGN_NAME=$* DESIGN_NICKNAME=$* \
  VERILOG_TOP_PARAMS="$(PNR_PARAMS_$*)" $(PNR_SETTINGS_$*)
PNR_PARAMS_dvr_fdbuf = NUM_CHAINS 4
PNR_PARAMS_dvr_coef_store = NUM_STREAMS 4
PNR_PARAMS_dvr_fft_win = NUM_CHAINS 4
PNR_PARAMS_dvr_agc_det = NUM_CHAINS 4
PNR_PARAMS_dvr_pkt_ctrl = NUM_CHAINS 4 NUM_STREAMS 4
PNR_PARAMS_dvr_regs = NUM_CHAINS 4 NUM_STREAMS 4
PNR_PARAMS_dvr_hdr = NUM_STREAMS 4
PNR_PARAMS_dvr_payload = NUM_STREAMS 4
PNR_PARAMS_dvr_chest = NUM_CHAINS 4 NUM_STREAMS 4
# The sync unit, the detector and the prep are laid out at the small build's size
PNR_PARAMS_dvr_sync = NUM_CHAINS 2
PNR_PARAMS_dvr_mimo_det = NUM_CHAINS 2 NUM_STREAMS 2
PNR_PARAMS_dvr_mimo_prep = NUM_CHAINS 2 NUM_STREAMS 2
PNR_PARAMS_dvr_track = NUM_CHAINS 4 NUM_STREAMS 4
# Macro rows wider than the square core that 50 % utilization gives: a flatter core makes
# room for each row (five in each row of the coefficient store, four in the lower row of
# the correlator, two 703 um or 685 um macros in the others). The prep's 17 macros of
# 703 um stand in four rows of five and four (syn/pnr/macros.tcl), because two rows of
# nine gave a core of 8.8 by 0.7 mm whose clock tree and wires cost it setup. The
# coefficient store's macros take most of its area, so its core is also sized for 35 % to
# leave a band for the logic between the two rows.
# The coefficient store's hold repair at its nine macros needs more buffers than the flow's
# cap in the clock tree step (syn/pnr/cts_repair.tcl). Routed hold slack at macro inputs
# came out up to 0.22 ns (0.27 ns in the coefficient store) under what global routing
# estimated, so the units whose macros were added or moved since the first layouts aim
# their repair 0.4 ns over the hold time, and the coefficient store 0.5 ns. At 0.4 ns the
# prep's repair after global routing ran about 3,000 passes without raising its worst
# endpoint (a macro write register) past 0.317 ns, so the prep aims 0.3 ns. The correlator
# aims 0.3 ns as well, still clear of the 0.22 ns its routed hold lost at a macro input,
# because at 0.4 ns its hold repair put delay cells on the first gates of its cfg input
# paths, which the short paths into its cfg registers share, and it missed setup there.
# The detector has no macro and repairs with the template's margin.
PNR_SETTINGS_dvr_coef_store = CORE_UTILIZATION=35 CORE_ASPECT_RATIO=0.15 \
  SKIP_CTS_REPAIR_TIMING=1 POST_CTS_TCL=$(CURDIR)/syn/pnr/cts_repair.tcl HOLD_SLACK_MARGIN=0.5
PNR_SETTINGS_dvr_fft_win = CORE_ASPECT_RATIO=0.4
PNR_SETTINGS_dvr_fdbuf = CORE_ASPECT_RATIO=0.55
PNR_SETTINGS_dvr_agc_det = CORE_ASPECT_RATIO=0.25 HOLD_SLACK_MARGIN=0.3
PNR_SETTINGS_dvr_deint = CORE_ASPECT_RATIO=0.6 HOLD_SLACK_MARGIN=0.4
PNR_SETTINGS_dvr_mimo_prep = CORE_ASPECT_RATIO=0.4 DVR_MACRO_ROWS=4 HOLD_SLACK_MARGIN=0.3
PNR_SETTINGS_dvr_sync = CORE_ASPECT_RATIO=0.7 HOLD_SLACK_MARGIN=0.4
.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-,$(PNR_UNITS)); \
	status=$$?; python3 syn/pnr/report.py --work $(PNR_WORK) --units $(PNR_UNITS) && exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -d "$(FLOW_HOME)" || { echo "pnr: set FLOW_HOME to the OpenROAD flow"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@echo "$(subst $(CURDIR)/,,$(strip $(PNR_PARAMS_$*) $(PNR_SETTINGS_$*)))" > $(PNR_WORK)/$*.params
	@start=$$(date +%s); \
	$(PNR_FLOW) finish > $(PNR_WORK)/$*.log 2>&1 || { tail -n 30 $(PNR_WORK)/$*.log; exit 1; }; \
	echo "pnr: $* laid out in $$(( $$(date +%s) - start )) s"

# Target runs below resume from earlier logs with TARGET_REUSE=passed, or only print with all
TARGET_REUSE ?=
TARGET_FLAGS = --build $(BUILD)/targets --jobs $(JOBS) $(if $(TARGET_REUSE),--reuse $(TARGET_REUSE))

# Packets at 3 dB SNR per chain in both builds, detected fraction against 99%, outside CI
DETECT_PACKETS ?= 1000
.PHONY: detect
detect:
	python3 dv/tb/top_targets/extra.py $(TARGET_FLAGS) --packets $(DETECT_PACKETS) detect

# Cause-1 records on noise after packets and on noise alone with DET.PLATEAU 8 and chain 0
# searching, in both builds and in the model, outside CI
.PHONY: noise_rates
noise_rates:
	python3 dv/tb/top_targets/noise_rates.py --build $(BUILD)/noise_rates --cases $(BUILD)/noise_rates/cases \
	  --jobs $(JOBS)

# PER of 4,095-byte BPSK packets at +-200 kHz and +-40 ppm against zero offsets, loss against 0.5 dB,
# outside CI. Every finished simulation is appended to dv/tb/top_targets/offsets_results.tsv, and
# a run skips what the file holds for the same sources.
OFFSET_PACKETS ?= 100
OFFSET_FLAGS ?= --builds small large
.PHONY: offsets
offsets:
	python3 dv/tb/top_targets/extra.py $(TARGET_FLAGS) $(OFFSET_FLAGS) --packets $(OFFSET_PACKETS) offsets

# PER of the design and the model for MCS 7 with all streams, loss at 10% PER against 1.0 dB, outside CI
IMPL_PACKETS ?= 400
.PHONY: impl_loss
impl_loss:
	python3 dv/tb/top_targets/extra.py $(TARGET_FLAGS) --packets $(IMPL_PACKETS) impl_loss
