# aurochs-dcoh build and test targets

BUILDS    ?= large small
BUILD_DIR ?= build
JOBS      ?= 4

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
UNIT_TESTS   := common port data tag mshr evict

.PHONY: all ci lint test elab model unit top measure mutants synth clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix unit-,$(UNIT_TESTS))

all: ci

ci: lint test elab mutants

# Lint each shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator $*"
	$(VERILATOR) --lint-only -Wall --assert -Irtl/include $(LINT_WAIVERS) -f rtl/au_$*.f --top-module au_dcoh
	@echo "lint: slang $*"
	$(SLANG) --std 1800-2017 -Wextra -f rtl/au_$*.f --top au_dcoh

# Elaborate each shipped build in Yosys and check for latches, loops and bad drivers
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: yosys $*"
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -D SYNTHESIS -f rtl/au_$*.f --top au_dcoh; tcl syn/elab_check.tcl"

# Self-checking unit and top-level tests
test: unit top

unit: $(addprefix unit-,$(UNIT_TESTS))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	bash dv/unit/$*/run.sh

top:
	bash dv/run_top.sh --build selftest --list ci
	bash dv/run_top.sh --build large --list ci
	bash dv/run_top.sh --build small --list ci
	bash dv/run_top.sh --build grid_4_64_1_256_8 --list ci
	bash dv/run_top.sh --build grid_16_128_4_512_16 --list ci

measure:
	bash dv/run_top.sh --build large --list measure

# Mutants of the units whose own tests pass
.PHONY: mutants
mutants:
	bash dv/mutants/run.sh

# Synthesis and timing on ASAP7 with the OpenROAD flow, outside CI
SYNTH_BUILDS ?= large small
NUM_CORES    ?= 3
SYNTH_DIR     = $(abspath $(BUILD_DIR)/synth)
SYNTH_FLOW    = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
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
