# Dursey-L2 slice: lint, tests, elaboration checks, proofs and implementation flows

export DSY_ROOT := $(CURDIR)
export TMPDIR ?= /tmp
BUILD := $(DSY_ROOT)/build
JOBS ?= $(shell nproc)
# Mutant rows build two compile threads each
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))

RTL_F := rtl/dsy_l2_slice.f
TOP := dsy_l2_slice

# Shipped builds: the default and the lower end of every parameter
BUILD_DEFAULT :=
BUILD_SMALL := -GCAPACITY_KIB=128 -GNUM_WAYS=8 -GNUM_PORTS=4 -GNUM_MSHRS=32 -GNUM_PARTS=1
BUILDS := default small

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F)
SLANG := slang --top $(TOP) -f $(RTL_F) --error-limit=50

.PHONY: all lint test coverage elab formal model synth pnr pnr_unit gls synth_unit time_unit mutants clean

all: lint test elab

lint:
	$(VERILATOR_LINT) $(BUILD_DEFAULT)
	$(VERILATOR_LINT) $(BUILD_SMALL)
	$(SLANG) -Wextra $(BUILD_DEFAULT)
	$(SLANG) -Wextra $(BUILD_SMALL)
	@echo "lint: every shipped build is clean"

test:
	scripts/run_tests.sh $(BUILD)/test $(JOBS)

# Reads the counters of the last make test, and runs the suite first when there is none
coverage:
	scripts/coverage.sh $(BUILD)/coverage $(BUILD)/test $(JOBS)

elab:
	scripts/elab.sh $(BUILD)/elab

formal:
	scripts/run_formal.sh $(BUILD)/formal $(JOBS)

model:
	scripts/run_model.sh $(BUILD)/model

# Full size unless SYNTH_KIB is given, for example 128 for the size that pnr places
SYNTH_KIB ?= 1024

synth:
	scripts/run_flow.sh synth $(BUILD)/synth_$(SYNTH_KIB)k $(SYNTH_KIB)

pnr:
	scripts/run_flow.sh pnr $(BUILD)/pnr

# One hardened tile through route and the router's DRC check: make pnr_unit UNIT=tag_pipe
UNIT_KIB ?= 128

pnr_unit:
	scripts/run_flow.sh unit $(BUILD)/pnr_$(UNIT)_$(UNIT_KIB)k $(UNIT) $(UNIT_KIB)

# Data-array bench with every bank from the routed data-bank tile: make pnr_unit UNIT=data_bank first
gls:
	scripts/run_gls.sh $(BUILD)/gls

# One unit alone, through synthesis and floorplan timing: make synth_unit UNIT=atomic_alu
UNIT ?= atomic_alu
UNIT_WORK := $(or $(DSY_FLOW_DIR),$(TMPDIR)/dsy_flow)/$(UNIT)
UNIT_REPORTS := $(UNIT_WORK)/reports/asap7/dsy_$(UNIT)/base

synth_unit:
	mkdir -p $(UNIT_WORK) $(BUILD)/synth_$(UNIT)
	cd $(UNIT_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(DSY_ROOT)/syn/$(UNIT)/config.mk \
		WORK_HOME=$(UNIT_WORK) floorplan > $(BUILD)/synth_$(UNIT)/flow.log 2>&1
	cp $(UNIT_REPORTS)/synth_stat.txt $(UNIT_REPORTS)/2_floorplan_final.rpt $(BUILD)/synth_$(UNIT)/
	grep -E 'period_min|worst slack max|tns max' $(BUILD)/synth_$(UNIT)/2_floorplan_final.rpt

# One unit through synthesis alone, timed like the slice in make synth: make time_unit UNIT=tag_pipe
TIME_WORK := $(or $(DSY_FLOW_DIR),$(TMPDIR)/dsy_flow)/time_$(UNIT)
TIME_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(DSY_ROOT)/syn/$(UNIT)/config.mk \
	WORK_HOME=$(TIME_WORK)

time_unit:
	mkdir -p $(TIME_WORK) $(BUILD)/time_$(UNIT)
	cd $(TIME_WORK) && $(TIME_FLOW) clean_all > $(BUILD)/time_$(UNIT)/flow.log 2>&1
	cd $(TIME_WORK) && $(TIME_FLOW) synth >> $(BUILD)/time_$(UNIT)/flow.log 2>&1
	cd $(TIME_WORK) && DSY_STA_TOP=dsy_$(UNIT) DSY_STA_SDC=$(DSY_ROOT)/syn/$(UNIT)/constraint.sdc \
		DSY_STA_LIBS="$$($(TIME_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
		DSY_STA_NETLIST="$$($(TIME_FLOW) -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')/1_2_yosys.v" \
		sta -no_splash -exit $(DSY_ROOT)/syn/sta_unit.tcl > $(BUILD)/time_$(UNIT)/timing.rpt 2>&1; \
		rc=$$?; grep -m1 'worst setup slack' $(BUILD)/time_$(UNIT)/timing.rpt || \
		{ echo "time_unit: no timing result"; exit 1; }; exit $$rc

mutants:
	scripts/run_mutants.sh $(BUILD)/mutants $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
