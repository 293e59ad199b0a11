# ============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# ============================================================================

PYTHON  ?= python3
BUILDS  := p64 p16 p8 p4
PYTEST  := $(PYTHON) -m pytest -q -ra -p no:cacheprovider

.PHONY: all ci lint test elab elab-product formal sweep clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

# ---- Per-landing CI ----------------------------------------------------------
ci: lint test elab

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module dt_rx rtl/dt_rx.vlt -f rtl/dt_rx_$*.f
	slang --top dt_rx -f rtl/dt_rx_$*.f

test:
	$(PYTEST) dv/tests

# The flattened checks run at P = 16 and 4. The product size takes about ten
# minutes even without flattening, so it runs per module in its own target.
elab: elab-p16 elab-p4

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p build/elab
	yosys -q -l build/elab/elab_$*.log -p "read_slang -f rtl/dt_rx_$*.f --top dt_rx; tcl syn/elab.tcl"

elab-product:
	mkdir -p build/elab
	yosys -q -l build/elab/elab_p64.log -p "read_slang -f rtl/dt_rx_p64.f --top dt_rx; tcl syn/elab_hier.tcl"

# ---- Outside per-landing CI --------------------------------------------------
formal:
	mkdir -p build/formal
	set -e; for f in formal/*.sby; do sby -f -d build/formal/$$(basename $$f .sby) $$f; done

sweep:
	$(PYTEST) dv/tests -m sweep

clean:
	rm -rf build
