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

# top-level builds take longest, so they start first, the testbench with most variants
# ahead, and the unit tests follow. The cascade goes before them all, because its build
# of two chips and its runs are the longest chain of the test step.
PY_TESTS := $(patsubst test_%.py,%,$(notdir $(PY_FILES)))
FIRST_BASES := top_cascade
TOP_BASES := $(FIRST_BASES) $(filter-out $(FIRST_BASES),$(shell for tb in dv/top/tb_*.sv; do \
  name=$$(basename $$tb .sv); echo "$$(ls dv/top/$$name.*.args 2>/dev/null | wc -l) $${name:3}"; \
  done | sort -k1,1nr -k2 | cut -d' ' -f2))
TOP_TESTS := $(foreach base,$(TOP_BASES),$(filter $(base) $(base).%,$(TESTS)))

# unit tests whose run takes minutes start with the top-level builds, so that they do not
# end the test step alone
LONG_UNIT_TESTS := $(filter delay_gen,$(TESTS))
ORDERED_TESTS := $(LONG_UNIT_TESTS) $(TOP_TESTS) $(filter-out $(TOP_TESTS) $(LONG_UNIT_TESTS),$(TESTS))

test:
	@mkdir -p build/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix build/test/,$(addsuffix /status,$(ORDERED_TESTS))) || true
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
	@scripts/coverage.sh $(filter-out $(PY_TESTS),$(ORDERED_TESTS))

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
# SOURCE_REV a later revision whose RTL records the ports, FAST_FLOPS=1 the behavioural flops
gls:
	@if [ -z "$(DESIGN_NAME)" ] || [ -z "$(TB)" ]; then echo "gls: DESIGN_NAME and TB are needed"; exit 1; fi
	@scripts/gls.py $(DESIGN_NAME) $(TB) $(if $(PNR_DIR),--pnr $(PNR_DIR)) $(if $(NETLIST),--netlist $(NETLIST)) \
	  $(if $(INSTANCES),--instances '$(INSTANCES)') $(if $(SOURCE_REV),--source $(SOURCE_REV)) \
	  $(if $(filter 1,$(FAST_FLOPS)),--fast-flops) --jobs $(if $(filter command line,$(origin JOBS)),$(JOBS),2)

clean:
	rm -rf build

FORCE:
