BUILD ?= build
BUILDS := gateway telemetry
TOP_gateway := rdm_gateway
TOP_telemetry := rdm_telemetry
UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/runs)))
UNITS := $(notdir $(patsubst %/,%,$(UNIT_DIRS)))
TOP_TB := dv/top
TOP_JOBS ?= 3


LONG_DIRS := $(patsubst %/,%,$(sort $(dir $(wildcard dv/unit/*/runs_long dv/top/*/runs_long))))

.PHONY: all lint lint-verilator lint-slang lint-format lint-doc elab test test-model test-units test-top test-long acquire-sweep mutants synth synth-whole-gateway pnr pnr-gls clean
.PHONY: $(addprefix test-,$(UNITS)) $(addprefix test-top-,$(BUILDS))

all: lint elab test

lint: lint-verilator lint-slang lint-format lint-doc

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall -f rtl/$*.f --top-module $(TOP_$*)

# shared packages leave parameters, types and imports unused in one build or the other, so
# slang's unused group is off; Verilator -Wall still checks unused signals, each waived by name
lint-slang-%:
	slang -q -Weverything -Werror -Wno-unused -f rtl/$*.f --top $(TOP_$*)

lint-format:
	@for f in $(sort $(wildcard rtl/*.sv)); do verible-verilog-format --verify $$f || exit 1; done

# every document parses, with its includes, without a docutils warning
lint-doc:
	@for f in $(wildcard doc/*.rst); do python3 -m docutils --halt=warning --report=warning $$f /dev/null || exit 1; done

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- $* $(TOP_$*)

test: test-model test-units test-top

# the C model against its own references, and the SciPy filter designs against the committed sets
test-model:
	@dv/scripts/model_check.sh $(BUILD)/model-check 200000
	@python3 dv/scripts/design_filters.py

test-units: $(addprefix test-,$(UNITS))

$(addprefix test-,$(UNITS)): test-%:
	@dv/scripts/run_unit.sh dv/unit/$* $(BUILD)/unit/$*

test-top: $(addprefix test-top-,$(BUILDS))

# top-level runs are long, so several of them run side by side
$(addprefix test-top-,$(BUILDS)): test-top-%:
	@RUN_JOBS=$(TOP_JOBS) dv/scripts/run_unit.sh $(TOP_TB)/$* $(BUILD)/top/$*

# the BER sweep and the longest random seeds take more than the default 900 s on a shared machine
test-long:
	@set -e; for d in $(LONG_DIRS); do \
	  RUN_TIMEOUT=$${RUN_TIMEOUT:-7200} dv/scripts/run_unit.sh $$d $(BUILD)/long/$$(basename $$d) long; \
	done

# every acquisition channel at 6 dB of both builds, drawn or fixed, from the CI and long lists,
# outside CI: one line per channel with its lock points, and a failure for any failed run that
# is not in the known list
ACQUIRE_RUNS := ctrl_acquire_(drawn_.*|s[0-9].*)

acquire-sweep:
	@for b in $(BUILDS); do mkdir -p $(BUILD)/sweep/$$b; for list in ci long; do \
	  RUN_JOBS=$(TOP_JOBS) RUN_ONLY='$(ACQUIRE_RUNS)' dv/scripts/run_unit.sh $(TOP_TB)/$$b $(BUILD)/sweep/$$b $$list >$(BUILD)/sweep/$$b/$$list.out; \
	done; done; \
	for b in $(BUILDS); do for r in $$(awk '$$1 ~ /^$(ACQUIRE_RUNS)$$/ && !seen[$$1]++ { print $$1 }' $(TOP_TB)/$$b/runs*); do \
	  cat $(BUILD)/sweep/$$b/$$r.log 2>/dev/null | awk -v run=$$b/$$r '/^sweep:/ { line = $$0 } /^TEST PASSED/ { ok = 1 } \
	    END { print run, (line == "" ? "sweep: no lock points" : line), (ok ? "PASS" : "FAIL") }'; \
	done; done | tee $(BUILD)/sweep/table | awk '$$NF == "FAIL" { print $$1 }' | grep -vxF -f dv/known_failures.txt | sed 's/$$/ failed/' | (! grep .)

synth: $(addprefix synth-,$(BUILDS))

# the gateway goes unit by unit; synth-whole-gateway is the one-run flow, which needs more memory
synth-%:
	syn/synth.sh $* $(BUILD)/synth/$*

synth-whole-gateway:
	syn/synth.sh gateway $(BUILD)/synth/gateway_whole rdm_gateway

# Layout with the OpenROAD flow, outside CI. The telemetry build is taken whole. The gateway goes
# unit by unit, and a unit too large to route here is taken as one of its parts or only through
# placement (PNR_PLACE). The table fails on a missing stage, a DRC or a negative slack.
PNR_ROUTE := telemetry:rdm_telemetry gateway:rdm_dropout gateway:rdm_commit gateway:rdm_obuf \
  gateway:rdm_compact gateway:rdm_regs gateway:rdm_ictl gateway:rdm_demap_sync_search \
  gateway:rdm_demap_sync_fly gateway:rdm_demap_sync_out
PNR_PLACE := $(addprefix gateway:,rdm_mfilt_lane rdm_interp rdm_carrier_ff rdm_carrier_fll \
  rdm_carrier_track rdm_demap_sync_corr rdm_demap_sync_coh rdm_decim rdm_front rdm_derot rdm_ted rdm_demap)

pnr:
	@for row in $(PNR_ROUTE); do syn/pnr.sh $${row%%:*} $(BUILD)/pnr $${row#*:} finish || true; done
	@for row in $(PNR_PLACE); do syn/pnr.sh $${row%%:*} $(BUILD)/pnr $${row#*:} place || true; done
	-@$(MAKE) --no-print-directory pnr-gls
	python3 syn/pnr_summary.py $(BUILD)/pnr $(addsuffix :finish,$(PNR_ROUTE)) $(addsuffix :place,$(PNR_PLACE))
	@grep -q 'TEST PASSED' $(BUILD)/gls/commit.log

# the routed rdm_commit in Icarus from X: every output known after reset
ASAP7_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

pnr-gls:
	@mkdir -p $(BUILD)/gls
	iverilog -g2012 -s rdm_gls_commit_tb -o $(BUILD)/gls/commit.vvp $(ASAP7_CELLS) \
	  $(BUILD)/pnr/results/asap7/rdm_gateway/rdm_commit/6_final.v rtl/rdm_pkg.sv syn/rdm_gls_commit_tb.sv
	vvp -n $(BUILD)/gls/commit.vvp >$(BUILD)/gls/commit.log
	@tail -n 2 $(BUILD)/gls/commit.log

.PHONY: coverage formal formal-slow formal-long $(FORMAL_TARGETS)

# line and branch coverage of the CI runs of every bench, merged over both builds
coverage:
	@TOP_JOBS=$(TOP_JOBS) dv/scripts/coverage.sh $(BUILD)/coverage

# SymbiYosys proofs at small sizes, and the same properties in Verilator. Each task is its own
# job, the slowest first, so that make -j runs them side by side.
FORMAL_SLOW := obuf/obuf.banks obuf/obuf.wrap obuf/obuf.pads obuf/obuf.bmc obuf/obuf.progress ictl/ictl.wsum4 ictl/ictl.lanes4
FORMAL_ALL := $(shell dv/formal/run.sh --list)
FORMAL_ITEMS := $(foreach item,$(FORMAL_SLOW),$(filter $(item),$(FORMAL_ALL))) $(filter-out $(FORMAL_SLOW),$(FORMAL_ALL))
FORMAL_TARGETS := $(addprefix formal-task-,$(subst /,--,$(FORMAL_ITEMS)))

formal: $(FORMAL_TARGETS)
	@dv/formal/run.sh --skipped

# the slow proofs alone, which CI starts first
formal-slow: $(addprefix formal-task-,$(subst /,--,$(filter $(FORMAL_ALL),$(FORMAL_SLOW))))

$(FORMAL_TARGETS): formal-task-%:
	@dv/formal/run.sh $(BUILD)/formal $(subst --,/,$*)

# the proofs at the gateway size that take too long for CI
formal-long:
	@FORMAL_LONG=1 FORMAL_TIMEOUT=7200 dv/formal/run.sh $(BUILD)/formal-long

# a mutant runs only if its bench passed here without it, so the unit benches go first
mutants: test-units
	@dv/mutants/run.sh $(BUILD)/mutants $(BUILD)/unit

clean:
	rm -rf $(BUILD)
