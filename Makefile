# aurochs-dcoh build and test targets

BUILDS    ?= large small
BUILD_DIR ?= build

# Every runner below takes its job slots from this make, so -j sets the load
# of the whole run. Without -j, make runs as many jobs as there are cores.
CORES := $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(CORES)
endif

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))

# Unit benches are found by their folder, and top-level builds are listed
# here. Both lists start with the longest, so that a run ends on short jobs.
UNIT_FOUND   := $(patsubst dv/unit/%/run.sh,%,$(wildcard dv/unit/*/run.sh))
UNIT_ORDER   := evict data maint tag mshr snoop common memport regs dmhome port bias
UNIT_BENCHES := $(filter $(UNIT_FOUND),$(UNIT_ORDER)) $(sort $(filter-out $(UNIT_ORDER),$(UNIT_FOUND)))
TOP_BUILDS   := large small grid_16_128_4_512_16 grid_4_64_1_256_8 selftest

# Grid points, named grid_WAYS_SETS_PORTS_WIDTH_MSHRS, that make grid runs
# outside CI. The first two also run in make test.
GRID_POINTS := grid_4_64_1_256_8 grid_16_128_4_512_16 grid_16_64_4_512_192 \
	grid_8_64_2_256_32 grid_4_128_3_512_64 grid_8_32_4_256_8 grid_16_64_1_512_192

.PHONY: all ci lint test elab coverage model unit top measure mutants synth clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))
.PHONY: $(addprefix unit-,$(UNIT_BENCHES)) $(addprefix top-,$(TOP_BUILDS))
.PHONY: grid $(addprefix grid-,$(GRID_POINTS))

all: ci

ci: lint test elab coverage mutants

# Lint each shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator $*"
	$(VERILATOR) --lint-only -Wall --assert -Irtl/include $(LINT_WAIVERS) -f rtl/au_$*.f --top-module au_dcoh
	@echo "lint: slang $*"
	$(SLANG) --std 1800-2017 -Wextra -f rtl/au_$*.f --top au_dcoh
	@echo "lint-$*: 1 passed, 0 failed"

# Elaborate each shipped build in Yosys and check for latches, loops and bad drivers.
# The stack limit is lifted because Yosys once overflowed the default 8 MiB
# stack in opt_clean on the large build, in a run that passed when repeated.
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: yosys $*"
	ulimit -s unlimited; TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -D SYNTHESIS -f rtl/au_$*.f --top au_dcoh; tcl syn/elab_check.tcl"
	@echo "elab-$*: 1 passed, 0 failed"

# Self-checking unit and top-level tests, the longer top-level builds first.
# They are built with coverage unless COVERAGE=0, and each run leaves its
# coverage data beside its log.
COVERAGE ?= 1

test: top unit

unit: $(addprefix unit-,$(UNIT_BENCHES))

$(addprefix unit-,$(UNIT_BENCHES)): unit-%:
	+COVERAGE=$(COVERAGE) BUILD_DIR=$(BUILD_DIR) bash dv/unit/$*/run.sh

top: $(addprefix top-,$(TOP_BUILDS))

$(addprefix top-,$(TOP_BUILDS)): top-%:
	+COVERAGE=$(COVERAGE) BUILD_DIR=$(BUILD_DIR) bash dv/run_top.sh --build $* --list ci

# Merge the coverage data of make test, print the figures per unit, and
# check the targets and the cover points
COVERAGE_TOPS := $(filter-out selftest,$(TOP_BUILDS))

coverage: test
	+BUILD_DIR=$(BUILD_DIR) bash dv/coverage/run.sh $(COVERAGE_TOPS) -- $(UNIT_BENCHES)

measure:
	+BUILD_DIR=$(BUILD_DIR) bash dv/run_top.sh --build large --list measure
	+BUILD_DIR=$(BUILD_DIR) bash dv/run_top.sh --build small --list measure

# Grid test list on every grid point, outside CI
grid: $(addprefix grid-,$(GRID_POINTS))

$(addprefix grid-,$(GRID_POINTS)): grid-%:
	+BUILD_DIR=$(BUILD_DIR) bash dv/run_top.sh --build $* --list grid

# Mutants of the units whose own tests pass. They start once the unit
# benches have passed, so that every mutant's test is known to pass on the
# design, and most of each mutant's build comes from the object cache. They
# are built with coverage like the benches, only so that the cache serves
# them, and their coverage data is not used.
.PHONY: mutants
mutants: unit
	+COVERAGE=$(COVERAGE) UNIT_ORDER="$(UNIT_ORDER)" BUILD_DIR=$(BUILD_DIR) bash dv/mutants/run.sh

# Synthesis and timing on ASAP7 with the OpenROAD flow, outside CI
SYNTH_BUILDS ?= large small
NUM_CORES    ?= 3
SYNTH_DIR     = $(abspath $(BUILD_DIR)/synth)
# Run the flow serially. Its rule for the Yosys netlist names two targets, so
# under -j it starts two identical Yosys runs on the same files.
SYNTH_FLOW    = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(NUM_CORES)

synth: $(addprefix synth-,$(SYNTH_BUILDS))

# Run one build, or one unit of it with UNIT=<module>
synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: $* $(if $(UNIT),unit $(UNIT),whole block)"
	TMPDIR=/tmp $(SYNTH_FLOW) AU_BUILD=$* AU_TOP=$(or $(UNIT),au_dcoh) \
	  FLOW_VARIANT=$*$(if $(UNIT),_$(UNIT)) synth
	@echo "synth: timing $* $(UNIT)"
	TMPDIR=/tmp $(SYNTH_FLOW) AU_BUILD=$* AU_TOP=$(or $(UNIT),au_dcoh) \
	  FLOW_VARIANT=$*$(if $(UNIT),_$(UNIT)) RUN_SCRIPT=$(abspath syn/timing.tcl) \
	  RUN_LOG_NAME_STEM=au_timing run
	python3 syn/report.py $(SYNTH_DIR) $*$(if $(UNIT),_$(UNIT))

# Protocol and pipeline models, outside CI
model:
	bash dv/murphi/run_models.sh

clean:
	rm -rf $(BUILD_DIR)
