BUILDS := metro_p8 metro_p64 campus_p8 campus_p64
BUILD_DIR ?= build
export TMPDIR := /tmp

.PHONY: all lint test elab mutants clean

all: lint test elab

lint:
	bash syn/lint.sh $(BUILDS)

test:
	bash dv/scripts/run_tests.sh

elab:
	bash syn/elab.sh $(BUILDS)

mutants:
	bash dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)
