# Uaru-LPM build and check targets.

SHELL      := /bin/bash
PYTHON     ?= build/venv/bin/python
TOP        := uaru_top
RTL_F      := rtl/uaru.f
SVA_F      := rtl/sva.f
WAIVERS    := rtl/lint/verilator_waivers.vlt
export TMPDIR ?= /tmp

# Parallel jobs: pytest workers, mutant copies run side by side
NPROC       := $(shell nproc)
JOBS        ?= $(NPROC)
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
# Wall-clock limit per mutant run in seconds. A run that hits it fails, so it is set for a machine
# that also runs the suite, where one unit build can take several minutes.
MUTANT_TIMEOUT ?= 2400
# make ci drops the runs of each named test without a mutant, because the suite beside it runs
# every one of those tests on the same sources and fails the CI run if one fails
MUTANT_ARGS ?=
# The gate-level test needs a synthesized netlist, so it runs from make pnr only
# Wall-clock limit per test in seconds, without the Verilator build and the wait for one.
# dv/conftest.py gives the tests on the full-size build FULL_SIZE_TIMEOUT instead. The signal
# method fails the test and kills its simulator but keeps the worker. The thread method ends the
# worker, and pytest-xdist then runs the same test again on each replacement worker.
TEST_TIMEOUT      ?= 1800
FULL_SIZE_TIMEOUT ?= 3600
PYTEST      := $(PYTHON) -m pytest -q -n $(JOBS) --dist loadgroup --durations=30 -m "not long" \
               --timeout $(TEST_TIMEOUT) --timeout-method signal \
               -o full_size_timeout=$(FULL_SIZE_TIMEOUT) --ignore=dv/gate dv

.PHONY: all ci lint elab test coverage mutants venv model formal synth pnr gate hostfill clean

all: ci

# CI
# The suite runs once, on the coverage builds, and gives both the test verdict and the coverage.
# Every target runs even when an earlier one fails, and each keeps its own log in build/logs.
# On six cores or more the targets run side by side, and the suite and the mutants share the
# cores that lint, elab and the proofs leave. On a smaller machine they run one after another,
# lint beside elab, so the wall-clock limits of the proofs and the mutant runs never see more
# jobs than cores, and slang (about 6 GB on the full design) never meets the suite's builds.
CI_WIDE := $(shell test $(NPROC) -ge 6 && echo 1)
ifeq ($(CI_WIDE),1)
ci: venv
	$(MAKE) --no-print-directory -k -j 4 timed-coverage timed-mutants timed-formal timed-checks \
	  JOBS=$$(( $(NPROC) - 3 )) MUTANT_JOBS=2 MUTANT_ARGS=--no-baseline
else
ci: venv
	status=0; \
	$(MAKE) --no-print-directory timed-formal || status=1; \
	$(MAKE) --no-print-directory -k -j 2 timed-lint timed-elab || status=1; \
	$(MAKE) --no-print-directory timed-coverage || status=1; \
	$(MAKE) --no-print-directory timed-mutants MUTANT_JOBS=$(NPROC) MUTANT_ARGS=--no-baseline || status=1; \
	exit $$status
endif

# Elab and then lint, in one slot of the wide CI
timed-checks:
	status=0; \
	$(MAKE) --no-print-directory timed-elab || status=1; \
	$(MAKE) --no-print-directory timed-lint || status=1; \
	exit $$status

# A target with its wall time and the CPU time of every process it started, for the CI log
timed-%:
	@mkdir -p build/logs; \
	TIMEFORMAT="=== make $* took %0R s wall, %0U s user and %0S s system CPU"; \
	time { $(MAKE) --no-print-directory $* 2>&1 | tee build/logs/$*.log; status=$${PIPESTATUS[0]}; }; \
	echo "=== make $* exit $$status"; exit $$status

# The stamp holds the package list, so a venv from an older list is brought up to date
VENV_PACKAGES := cocotb==2.1.0 cocotbext-axi==0.1.28 pytest pytest-xdist pytest-timeout==2.4.0

venv:
	@test "$$(cat build/venv/.done 2>/dev/null)" = "$(VENV_PACKAGES)" || { \
	  python3 -m venv build/venv && \
	  build/venv/bin/pip install --quiet $(VENV_PACKAGES) && \
	  echo "$(VENV_PACKAGES)" > build/venv/.done; }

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
	$(PYTEST)

# COVERAGE
# Line, branch and cover-point coverage of the whole suite, on builds with Verilator coverage.
coverage: venv
	rm -rf build/coverage
	status=0; \
	UARU_COVERAGE=1 $(PYTEST) || status=1; \
	$(PYTHON) dv/coverage/report.py || status=1; \
	exit $$status

# MUTANTS
# Deliberate one-line faults, each applied to a copy under build/mutants.
mutants: venv
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) $(MUTANT_ARGS)

# HOST TABLE FILL (outside CI)
# Host routes into the full-size table at 50 % and 90 % load and from empty to 64K routes, about
# 7 million clocks and half an hour on a shared machine.
hostfill: venv
	$(PYTHON) -m pytest -q -s -m long dv/unit/cuckoo/test_cuckoo.py

# MURPHI MODELS (outside CI, needs the rumur package)
model:
	mkdir -p build/model
	rumur --threads 2 --output build/model/slot.c model/uaru_slot_pipeline.m
	cc -O2 -mcx16 -o build/model/slot build/model/slot.c -lpthread
	build/model/slot
	rumur --threads 2 --output build/model/msg.c model/uaru_update_messages.m
	cc -O2 -mcx16 -o build/model/msg build/model/msg.c -lpthread
	build/model/msg

# PROOFS
# Every SymbiYosys task runs in its own work folder, longest first and two at
# a time. sby exits non-zero on anything but PASS, so a failed, undecided or
# timed-out task fails the target.
FORMAL_TASKS := result_path.order result_path.latency buddy_alloc.prove buddy_alloc.bmc30 \
                result_path.cover counter_forward.prove reclaim_queue.prove maint_order.prove \
                counter_forward.cover maint_order.cover intake_ready.prove intake_ready.cover
FORMAL_JOBS  ?= 2

formal:
	rm -rf build/formal
	mkdir -p build/formal
	$(MAKE) --no-print-directory -k -O -j$(FORMAL_JOBS) $(FORMAL_TASKS:%=formal-%); \
	  status=$$?; grep -h 'DONE' build/formal/*/logfile.txt; exit $$status

formal-%:
	sby_file=$$(ls formal/uaru_$(basename $*).sby formal/*/uaru_$(basename $*).sby 2>/dev/null); \
	  test -f "$$sby_file" && cd $$(dirname $$sby_file) && \
	  sby -f -d $(CURDIR)/build/formal/$* $$(basename $$sby_file) $(patsubst .%,%,$(suffix $*))

# SYNTHESIS AND LAYOUT
# The stock OpenROAD flow in FLOW_HOME, outside CI. Results land in build/syn.
ORFS      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk
# Every unit of uaru_top, smallest first by standard cells at the small build. The units above
# 40,000 cells (fabric, statistics, ACL walker and leaf matcher, route engine and route lookup) are
# replaced by their sub-modules, and a module.variant name is one set of parameters from
# syn/config.mk. Two sub-modules are still too large, so the host table is laid out as one of its
# eight slot banks and the long-prefix array at half its entries.
PNR_UNITS = uaru_init_engine uaru_long_prefix_repair uaru_counter_exec uaru_long_prefix_select \
  uaru_scrub uaru_route_dispatch uaru_ecc_ram.acl_node uaru_acl_leaf_lane uaru_ecc_ram.route_result \
  uaru_ecc_ram.acl_root uaru_route_result uaru_route_lp uaru_result_out uaru_trie_root \
  uaru_ecc_ram.host_slot uaru_acl_cmd uaru_trie_level.l2 uaru_route_host uaru_acl_leaf_select \
  uaru_buddy_alloc.l4 uaru_mem_inject uaru_ecc_ram.trie_l4 uaru_ecc_ram.trie_root \
  uaru_acl_walk_level.l8 uaru_route_copy uaru_ecc_ram.acl_lane uaru_nexthop uaru_route_walk \
  uaru_reclaim_queue uaru_key_intake uaru_maint_arbiter uaru_ecc_ram.lp_golden \
  uaru_counter_bank.rule uaru_counter_bank.next_hop uaru_route_control uaru_error_log uaru_host_if \
  uaru_long_prefix_array.half

# The whole block at full size unless SYNTH_SIZE and SYNTH_UNIT name a smaller build
SYNTH_SIZE ?= full
SYNTH_UNIT ?= uaru_top
SYNTH_REPORT = build/syn/synth_$(SYNTH_SIZE)$(if $(filter-out uaru_top,$(SYNTH_UNIT)),_$(SYNTH_UNIT))_report.txt

synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	$(ORFS) UARU_SIZE=$(SYNTH_SIZE) UARU_UNIT=$(SYNTH_UNIT) synth
	$(ORFS) UARU_SIZE=$(SYNTH_SIZE) UARU_UNIT=$(SYNTH_UNIT) run RUN_SCRIPT=$(CURDIR)/syn/synth_report.tcl \
	  RUN_LOG_NAME_STEM=synth_report
	cat $(SYNTH_REPORT)

pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	failed=; for unit in $(PNR_UNITS); do \
	  { $(ORFS) UARU_SIZE=small UARU_UNIT=$$unit finish && \
	    $(ORFS) UARU_SIZE=small UARU_UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check; \
	  } || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "Layout failed:$$failed"; exit 1; }
	$(ORFS) UARU_SIZE=small synth
	iverilog -g2012 -s uaru_gate_reset_tb -o build/syn/gate_reset.vvp build/syn/results/asap7/uaru/small/1_2_yosys.v \
	  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
	  dv/models/*.sv syn/uaru_gate_reset_tb.sv
	vvp -n build/syn/gate_reset.vvp | tee build/syn/gate_reset.log
	grep -q '^PASS' build/syn/gate_reset.log
	$(MAKE) --no-print-directory gate GATE_NETLIST=build/syn/results/asap7/uaru/small/1_2_yosys.v

# One top-level cocotb test on a synthesized netlist of the small uaru_top in Icarus
GATE_NETLIST ?= build/syn/results/asap7/uaru/small/1_2_yosys.v

gate: venv
	@test -f "$(GATE_NETLIST)" || { echo "netlist $(GATE_NETLIST) is missing"; exit 1; }
	UARU_NETLIST=$(abspath $(GATE_NETLIST)) $(PYTHON) -m pytest -q dv/gate/test_gate.py

clean:
	rm -rf build
