BUILD ?= build
BUILDS := gateway telemetry
TOP_gateway := rdm_gateway
TOP_telemetry := rdm_telemetry
UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/runs)))
UNITS := $(notdir $(patsubst %/,%,$(UNIT_DIRS)))
TOP_TB := dv/top

VERILATOR_WAIVERS := dv/lint/waivers.vlt

LONG_DIRS := $(patsubst %/,%,$(sort $(dir $(wildcard dv/unit/*/runs_long dv/top/*/runs_long))))

.PHONY: all lint lint-verilator lint-slang elab test test-units test-top test-long mutants clean
.PHONY: $(addprefix test-,$(UNITS))

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "verilator lint $$b"; \
	  verilator --lint-only -Wall $(VERILATOR_WAIVERS) -f rtl/$$b.f --top-module $(TOP_$$b); \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  echo "slang lint $$b"; \
	  slang -q -Weverything -Werror -Wno-unused -f rtl/$$b.f --top $(TOP_$$b); \
	done

elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(BUILDS); do \
	  echo "yosys elab $$b"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$b.log -c syn/elab.tcl -- $$b $(TOP_$$b) || exit 1; \
	done

test: test-units test-top

test-units: $(addprefix test-,$(UNITS))

$(addprefix test-,$(UNITS)): test-%:
	@dv/scripts/run_unit.sh dv/unit/$* $(BUILD)/unit/$*

test-top:
	@set -e; for b in $(BUILDS); do \
	  dv/scripts/run_unit.sh $(TOP_TB)/$$b $(BUILD)/top/$$b; \
	done

test-long:
	@set -e; for d in $(LONG_DIRS); do \
	  dv/scripts/run_unit.sh $$d $(BUILD)/long/$$(basename $$d) $$d/runs_long; \
	done

mutants:
	@dv/mutants/run.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
