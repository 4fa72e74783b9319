# Dursey-L2 slice: lint, tests, elaboration checks, proofs and implementation flows

export DSY_ROOT := $(CURDIR)
export TMPDIR ?= /tmp
BUILD := $(DSY_ROOT)/build
JOBS ?= $(shell nproc)

RTL_F := rtl/dsy_l2_slice.f
TOP := dsy_l2_slice

# Shipped builds: the default and the lower end of every parameter
BUILD_DEFAULT :=
BUILD_SMALL := -GCAPACITY_KIB=128 -GNUM_WAYS=8 -GNUM_PORTS=4 -GNUM_MSHRS=32 -GNUM_PARTS=1
BUILDS := default small

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F)
SLANG := slang --top $(TOP) -f $(RTL_F) --error-limit=50

.PHONY: all lint test elab formal model synth pnr mutants clean

all: lint test elab

lint:
	$(VERILATOR_LINT) $(BUILD_DEFAULT)
	$(VERILATOR_LINT) $(BUILD_SMALL)
	$(SLANG) -Wextra $(BUILD_DEFAULT)
	$(SLANG) -Wextra $(BUILD_SMALL)
	@echo "lint: every shipped build is clean"

test:
	scripts/run_tests.sh $(BUILD)/test $(JOBS)

elab:
	scripts/elab.sh $(BUILD)/elab

formal:
	scripts/run_formal.sh $(BUILD)/formal

model:
	scripts/run_model.sh $(BUILD)/model

# Full size unless SYNTH_KIB is given, for example 128 for the size that pnr places
SYNTH_KIB ?= 1024

synth:
	scripts/run_flow.sh synth $(BUILD)/synth_$(SYNTH_KIB)k $(SYNTH_KIB)

pnr:
	scripts/run_flow.sh pnr $(BUILD)/pnr

mutants:
	scripts/run_mutants.sh $(BUILD)/mutants $(JOBS)

clean:
	rm -rf $(BUILD)
