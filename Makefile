BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR := /tmp

# Every target runs on all cores unless -j is given. The Verilator C++ builds are
# sub-makes on the same jobserver, so the total stays at JOBS.
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

VARIANTS := lr sr
RTL_LR := rtl/stg_pam4rx_lr.f
RTL_SR := rtl/stg_pam4rx_sr.f
RTL_FILES := $(shell cat $(RTL_LR) $(RTL_SR) rtl/sva_lr.f | sort -u)
DV_FILES := $(wildcard dv/tb/*.sv dv/ref/*.sv dv/ref/*.svh dv/unit/*/*.sv dv/unit/*/*.svh dv/top/*.sv dv/top/*.svh)

# The test tasks of the benches are kept out of line (no_inline_task), so that a test program
# does not become one coroutine of several hundred thousand lines. They use the variables of
# their bench, which Verilator reports as IMPURE.
VFLAGS := --cc --exe --timing --assert -O2 --x-assign unique --x-initial unique \
	--output-split 20000 --output-split-cfuncs 2000 \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-WIDTH -Wno-CASEINCOMPLETE -Wno-IMPURE \
	--error-limit 20

.PHONY: all lint elab test coverage formal bench-times mutants timing synth pnr clean

all: lint elab test

# LINT
LINT_CHECKS := wall wall16 sva slang slang_sva
lint: $(foreach v,$(VARIANTS),$(foreach c,$(LINT_CHECKS),$(BUILD)/lint/$(v)_$(c).ok)) $(BUILD)/lint/views.ok

LINT_RTL = rtl/lint.vlt -f rtl/stg_pam4rx_$*.f --top-module stg_pam4rx_$*

$(BUILD)/lint/%_wall.ok: $(RTL_FILES) rtl/lint.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall $(LINT_RTL)
	@touch $@

$(BUILD)/lint/%_wall16.ok: $(RTL_FILES) rtl/lint.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall $(LINT_RTL) -GLANES=16
	@touch $@

# The checkers are linted at 16 lanes: the LR rule below with -GLANES=160 took 84 CPU s, most
# of it elaborating the datapath again, and every 160-lane top bench compiles them anyway.
$(BUILD)/lint/%_sva.ok: $(RTL_FILES) rtl/lint.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only $(LINT_RTL) -f rtl/sva_$*.f -GLANES=16
	@touch $@

$(BUILD)/lint/%_slang.ok: $(RTL_FILES)
	@mkdir -p $(@D)
	$(SLANG) -q --top stg_pam4rx_$* -f rtl/stg_pam4rx_$*.f
	@touch $@

$(BUILD)/lint/%_slang_sva.ok: $(RTL_FILES)
	@mkdir -p $(@D)
	$(SLANG) -q --top stg_pam4rx_$* -f rtl/stg_pam4rx_$*.f -f rtl/sva_$*.f
	@touch $@

# Every flat-port view that synthesis or layout reads must connect every port of its unit,
# or the unconnected logic is folded away or left untimed there
VIEW_FILES := $(wildcard syn/units/*.sv) dv/formal/stg_slicer_flat.sv dv/formal/stg_decode_flat.sv
$(BUILD)/lint/views.ok: $(RTL_FILES) $(VIEW_FILES) syn/units.txt syn/pnr_units.txt
	@mkdir -p $(@D)
	@{ grep -v '^#' syn/units.txt; grep -v '^#' syn/pnr_units.txt | awk '{$$4 = ""; $$0 = $$0; $$1 = $$1; print}'; } | sort -u | \
	 while read -r top variant label params; do \
	  view=$$(ls $(VIEW_FILES) | grep "/$$top.sv$$") || continue; \
	  set -- $$params; overrides=""; \
	  while [ $$# -ge 2 ]; do overrides="$$overrides -G $$1=$$2"; shift 2; done; \
	  echo "view $$top $$variant $$label"; \
	  $(SLANG) -q --top $$top -f rtl/stg_pam4rx_$$variant.f $$view $$overrides \
	    -Werror=unconnected-port || exit 1; \
	done
	@touch $@

# ELABORATION
elab: $(foreach v,$(VARIANTS),$(BUILD)/elab/$(v).ok)

$(BUILD)/elab/%.ok: $(RTL_FILES) syn/elab.tcl
	@mkdir -p $(@D)
	VARIANT=$* FILELIST=rtl/stg_pam4rx_$*.f LANES=160 $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl
	@touch $@

include dv/builds.mk

# TESTS
# Every test is a target of its own, so it starts as soon as its bench is built and shares the
# job slots with the builds. Tests of the 160-lane benches come first.
TEST_LINES := $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1 ":" $$2 ":" $$3}' dv/tests.list)
TEST_LINES := $(foreach line,$(TEST_LINES),$(if $(findstring 160/,$(line)),$(line))) \
	$(foreach line,$(TEST_LINES),$(if $(findstring 160/,$(line)),,$(line)))
test_field = $(word $(1),$(subst :, ,$(2)))
TEST_GROUPS := $(sort $(foreach line,$(TEST_LINES),$(call test_field,1,$(line))))
group_results = $(foreach line,$(1),$(BUILD)/results/$(call test_field,2,$(line)))
bench_lines = $(foreach line,$(TEST_LINES),$(if $(findstring :$(1)/,$(line)),$(line)))

define test_rule
$(BUILD)/results/$(2): $(BUILD)/$(3) FORCE
	@BUILD=$(BUILD) dv/run_tests.sh --one $(2)
endef
$(foreach line,$(TEST_LINES),$(eval $(call test_rule,$(call test_field,1,$(line)),$(call test_field,2,$(line)),$(call test_field,3,$(line)))))

# LONG CHAINS
# The 160-lane benches, longest first, are built and tested each by a make of its own, which
# make test starts before anything else. Make starts every job that can start before it comes
# back to a target whose prerequisites have finished, so in one make these compiles and tests
# would wait until every other bench had started to build.
CHAIN_BENCHES := top_lr160 top_sr160 mon160 cdr_lr160 cdr_sr160
CHAIN_LINES := $(foreach bench,$(CHAIN_BENCHES),$(call bench_lines,$(bench)))
OTHER_LINES := $(filter-out $(CHAIN_LINES),$(TEST_LINES))
OTHER_BENCHES := $(foreach bench,$(BENCHES),$(if $(filter $(CHAIN_BENCHES),$(notdir $(patsubst %/,%,$(dir $(bench))))),,$(bench)))

define chain_rule
.PHONY: chain-$(1)
chain-$(1):
	+@$$(MAKE) --no-print-directory $(call group_results,$(call bench_lines,$(1)))
endef
$(foreach bench,$(CHAIN_BENCHES),$(eval $(call chain_rule,$(bench))))

test: $(addprefix chain-,$(CHAIN_BENCHES)) $(call group_results,$(OTHER_LINES)) $(OTHER_BENCHES)
	@BUILD=$(BUILD) dv/run_tests.sh --summary all

define test_group
.PHONY: test-$(1)
test-$(1): $(call group_results,$(filter $(1):%,$(TEST_LINES)))
	@BUILD=$(BUILD) dv/run_tests.sh --summary $(1)
endef
$(foreach group,$(TEST_GROUPS),$(eval $(call test_group,$(group))))

# LR SYMBOL ERROR RATE ON THE CHANNELS OF OTHER LOSS (outside CI)
SER_CHANNELS_LIST := dv/ser_channels.list
SER_CHANNEL_LINES := $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1 ":" $$2 ":" $$3}' $(SER_CHANNELS_LIST))

define ser_channel_rule
$(BUILD)/results/$(1): $(BUILD)/$(2) FORCE
	@BUILD=$(BUILD) TEST_LIST=$(SER_CHANNELS_LIST) dv/run_tests.sh --one $(1)
endef
$(foreach line,$(SER_CHANNEL_LINES),$(eval $(call ser_channel_rule,$(call test_field,2,$(line)),$(call test_field,3,$(line)))))

.PHONY: ser-channels
ser-channels: $(call group_results,$(SER_CHANNEL_LINES))
	@BUILD=$(BUILD) TEST_LIST=$(SER_CHANNELS_LIST) dv/run_tests.sh --summary all

# S-CURVE AND EYE SWEEPS of the clock-recovery bench with the preset taps (outside CI), each
# channel scaled by the gain that the AGC would apply, in whole VGA steps
SWEEP_RUNS := lr:lr:0 lr:lr_24db:-1.0 lr:lr_32db:1.5 sr:sr:0 sr:sr_9db:-1.75 sr:sr_15db:1.5

.PHONY: sweep
sweep: $(BUILD)/cdr_lr32/Vstg_cdr_tb $(BUILD)/cdr_sr32/Vstg_cdr_tb
	@mkdir -p $(BUILD)/sweep
	@for run in $(SWEEP_RUNS); do \
	  set -- $$(echo $$run | tr : ' '); \
	  $(BUILD)/cdr_$${1}32/Vstg_cdr_tb +TEST=sweep +pulse=dv/tests/cases/pulse_$$2.txt \
	    +channel_gain_db=$$3 +verilator+coverage+file+$(BUILD)/sweep/$$2.dat > $(BUILD)/sweep/$$2.log 2>&1 || { tail -5 $(BUILD)/sweep/$$2.log; exit 1; }; \
	done
	python3 dv/scripts/scurve_zeros.py $(foreach run,$(SWEEP_RUNS),$(BUILD)/sweep/$(word 2,$(subst :, ,$(run))).log)

.PHONY: FORCE
FORCE:

# COVERAGE of the runs of the last make test, which builds every bench with it
coverage:
	BUILD=$(BUILD) python3 dv/coverage.py

bench-times:
	@BUILD=$(BUILD) python3 dv/bench_times.py

# FORMAL
include dv/formal/formal.mk

# MUTANTS (deliberate test bugs, applied to copies)
mutants:
	+BUILD=$(BUILD) dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

# UNIT AND FULL-SIZE SYNTHESIS AND TIMING (outside CI)
timing:
	BUILD=$(BUILD) syn/unit_timing.sh

SYNTH_LANES ?= 160
synth:
	BUILD=$(BUILD) LANES=$(SYNTH_LANES) syn/synth.sh

# UNIT LAYOUT (outside CI)
pnr:
	BUILD=$(BUILD) syn/pnr.sh

# GATE-LEVEL SIMULATION (outside CI)
include dv/gate/gate.mk
