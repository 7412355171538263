SHELL := /bin/bash

TOP := rkb_top
RTL_LIST := rtl/rkb.f
WAIVERS := rtl/lint_waivers.vlt
JOBS ?= $(shell nproc)

TB_FILES := $(sort $(shell find dv -name 'tb_*.sv' 2>/dev/null))
VARIANT_FILES := $(sort $(shell find dv -name 'tb_*.*.args' 2>/dev/null))
VARIANTS := $(patsubst tb_%.args,%,$(notdir $(VARIANT_FILES)))
PY_FILES := $(sort $(shell find dv -name 'test_*.py' 2>/dev/null))
TESTS := $(patsubst tb_%.sv,%,$(notdir $(TB_FILES))) $(VARIANTS) $(patsubst test_%.py,%,$(notdir $(PY_FILES)))

.PHONY: all lint test elab cases coverage formal mutants synth pnr gls clean FORCE

all: lint test elab

lint:
	@status=0; \
	echo "lint: verilator"; \
	verilator --lint-only -Wall -f $(RTL_LIST) $(WAIVERS) --top-module $(TOP) || status=1; \
	echo "lint: slang"; \
	slang -f $(RTL_LIST) --top $(TOP) -Werror || status=1; \
	if [ $$status -ne 0 ]; then echo "lint: failed"; exit 1; fi; \
	echo "lint: passed"

PY_TESTS := $(patsubst test_%.py,%,$(notdir $(PY_FILES)))

# make walks its goals in order, so the runs expected to take longest go first and pull
# their builds ahead, from the times in scripts/test_times.txt
test:
	@mkdir -p build/test
	@order=$$(scripts/run_tests.sh order $(TESTS)) || exit 1; \
	if [ -n "$$order" ]; then \
	  $(MAKE) --no-print-directory -k -j$(JOBS) $$(printf 'build/test/%s/status ' $$order) || true; \
	fi
	@scripts/run_tests.sh report $(TESTS)

# the recipe joins the job server, so the C++ compiles of all builds share JOBS
build/test/%/build.status: FORCE
	@echo "build: tb_$*"
	+@scripts/run_tests.sh build $*

build/test/%/status: FORCE
	@echo "test: $*"
	@scripts/run_tests.sh exec $*

$(foreach test,$(filter-out $(PY_TESTS),$(TESTS)),$(eval build/test/$(test)/status: build/test/$(firstword $(subst ., ,$(test)))/build.status))

elab:
	@ELAB_LIST=$(RTL_LIST) ELAB_TOP=$(TOP) scripts/elab.sh

cases:
	@for generator in dv/model/gen_cases.py dv/model/gen_cascade_cases.py; do \
	  if [ ! -f $$generator ]; then echo "cases: $$generator is missing"; exit 1; fi; \
	done
	python3 dv/model/gen_cases.py
	python3 dv/model/gen_cascade_cases.py

# line, branch and cover point coverage merged from the runs of make test
coverage:
	@scripts/coverage.sh $(filter-out $(PY_TESTS),$(TESTS))

# every dv/formal/*/*.sby
formal:
	@scripts/formal.sh

# each row of dv/mutants/mutants.tsv applied to a copy and run against its test
mutants:
	@python3 scripts/run_mutants.py $(MUTANT_ARGS)

# synthesis and timing of one module, the whole design unless DESIGN_NAME is given
synth:
	@scripts/syn_flow.sh synth $(or $(DESIGN_NAME),rkb_top)

# place and route of one unit, which must fit the machine
pnr:
	@scripts/syn_flow.sh pnr $(or $(DESIGN_NAME),rkb_bf_lane)

# the unit's ports recorded in a top-level test and replayed on its routed netlist,
# PNR_DIR picks another layout folder, NETLIST a synthesized netlist, INSTANCES a subset,
# SOURCE_REV the recording revision where it is not the netlist's, FAST_FLOPS=1 the
# behavioural flops, RECORD_ONLY=1 stops after the recording, which needs no netlist
gls:
	@if [ -z "$(DESIGN_NAME)" ] || [ -z "$(TB)" ]; then echo "gls: DESIGN_NAME and TB are needed"; exit 1; fi
	@scripts/gls.py $(DESIGN_NAME) $(TB) $(if $(PNR_DIR),--pnr $(PNR_DIR)) $(if $(NETLIST),--netlist $(NETLIST)) \
	  $(if $(INSTANCES),--instances '$(INSTANCES)') $(if $(SOURCE_REV),--source $(SOURCE_REV)) \
	  $(if $(filter 1,$(FAST_FLOPS)),--fast-flops) $(if $(EDGES),--edges $(EDGES)) $(if $(LOCK),--lock $(LOCK)) \
	  $(if $(filter 1,$(RECORD_ONLY)),--record-only) \
	  --jobs $(if $(filter command line,$(origin JOBS)),$(JOBS),2)

clean:
	rm -rf build

FORCE:
