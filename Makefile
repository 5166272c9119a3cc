BUILDS := metro_p8 metro_p64 campus_p8 campus_p64
ELAB_BUILDS := metro_p8 campus_p8
BUILD_DIR ?= build
export TMPDIR := /tmp

.PHONY: all lint test test-campus test-p64 test-tr-p64-long tr-pullin-sweep elab elab-full mutants mutant-proofs synth pnr gate clean control \
  target1 target2 target3 target4 sweep slips outage monitor-tolerance coverage coverage-report formal

all: lint test elab

lint:
	bash syn/lint.sh $(BUILDS)

test:
	bash dv/scripts/run_tests.sh

coverage:
	COVERAGE=1 COVERAGE_TOP=1 BUILD_DIR=$(abspath $(BUILD_DIR)) bash dv/scripts/run_tests.sh; tests=$$?; \
	  BUILD_DIR=$(abspath $(BUILD_DIR)) python3 dv/coverage/report.py && [ $$tests -eq 0 ]

coverage-report:
	BUILD_DIR=$(abspath $(BUILD_DIR)) python3 dv/coverage/report.py

formal:
	BUILD_DIR=$(abspath $(BUILD_DIR)) bash dv/formal/run_formal.sh

test-campus:
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_campus.sh

test-p64:
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_p64.sh metro campus

test-tr-p64-long:
	BUILD_DIR=$(BUILD_DIR) UNIT_PLUSARGS=+pullin_seeds=9 bash dv/scripts/run_unit.sh tr_p64

tr-pullin-sweep:
	BUILD_DIR=$(BUILD_DIR) bash dv/scripts/tr_pullin_sweep.sh

elab:
	bash syn/elab.sh $(ELAB_BUILDS)

elab-full:
	bash syn/elab.sh $(BUILDS)

mutants:
	bash dv/mutants/run_mutants.sh

mutant-proofs:
	tail -n +2 dv/mutants/equivalent.tsv | cut -f2 | sed 's/ (.*//' | \
	  while read -r proof; do bash $$proof || exit 1; done

target1:
	status=0; \
	BUILD_DIR=$(abspath $(BUILD_DIR)) python3 dv/float/targets.py target1 || status=1; \
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_control.sh target1 || status=1; \
	exit $$status

target2:
	status=0; \
	BUILD_DIR=$(abspath $(BUILD_DIR)) python3 dv/float/targets.py target2 || status=1; \
	BUILD_DIR=$(abspath $(BUILD_DIR)) python3 dv/float/targets.py target2 --no-build --level 24 --offsets 0,0.25,0.5 || status=1; \
	exit $$status

monitor-tolerance:
	python3 dv/float/monitor_tolerance.py

control:
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_control.sh control

target3:
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_control.sh target3

target4:
	status=0; \
	for group in target4 target4_p64 target4_campus_p64; do \
	  BUILD_DIR=$(BUILD_DIR) bash dv/top/run_control.sh $$group || status=1; \
	done; \
	exit $$status

outage:
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_control.sh outage

sweep:
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_control.sh sweep

slips:
	BUILD_DIR=$(BUILD_DIR) bash dv/top/run_control.sh slips

synth:
	SBR_SYN_DIR=$(BUILD_DIR)/syn bash syn/synth.sh metro_p64 campus_p64

pnr:
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(abspath $(BUILD_DIR))/syn/pnr NUM_CORES=$$(nproc) finish

gate:
	BUILD_DIR=$(abspath $(BUILD_DIR)) bash syn/pnr/gate.sh $(or $(patsubst sbr_%,%,$(SBR_TOP)),$(SBR_UNIT),ctl)

clean:
	rm -rf $(BUILD_DIR)
