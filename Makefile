# Uaru-LPM build and check targets.

SHELL      := /bin/bash
PYTHON     ?= build/venv/bin/python
TOP        := uaru_top
RTL_F      := rtl/uaru.f
SVA_F      := rtl/sva.f
WAIVERS    := rtl/lint/verilator_waivers.vlt
export TMPDIR ?= /tmp

.PHONY: all ci lint elab test venv clean

all: ci

ci: lint elab test

venv: build/venv/.done

build/venv/.done:
	python3 -m venv build/venv
	build/venv/bin/pip install --quiet cocotb==2.1.0 cocotbext-axi==0.1.28 pytest
	touch $@

# LINT
lint:
	verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $(RTL_F)
	verilator --lint-only -Wall --top-module $(TOP) +define+UARU_SIZE_SMALL $(WAIVERS) -f $(RTL_F)
	verilator --lint-only -Wall --top-module $(TOP) --assert $(WAIVERS) -f $(RTL_F) -f $(SVA_F)
	slang --top $(TOP) -f $(RTL_F)
	slang --top $(TOP) -f $(RTL_F) -f $(SVA_F)

# ELABORATION CHECKS
elab:
	mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -c syn/elab.tcl

# TESTS
test: venv
	$(PYTHON) -m pytest -q -p no:cacheprovider dv

clean:
	rm -rf build
