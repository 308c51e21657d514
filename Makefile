BUILD ?= build
JOBS ?= 4
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR := /tmp

VARIANTS := lr sr
RTL_LR := rtl/stg_pam4rx_lr.f
RTL_SR := rtl/stg_pam4rx_sr.f
RTL_FILES := $(shell cat $(RTL_LR) $(RTL_SR) rtl/sva_lr.f | sort -u)
DV_FILES := $(wildcard dv/tb/*.sv dv/ref/*.sv dv/ref/*.svh dv/unit/*/*.sv dv/unit/*/*.svh dv/top/*.sv dv/top/*.svh)

VFLAGS := --binary --timing --assert -j 2 -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-WIDTH -Wno-CASEINCOMPLETE \
	--error-limit 20

.PHONY: all lint elab test test-ctl test-mlse test-ffe test-top mutants timing clean

all: lint elab test

# LINT
lint: $(foreach v,$(VARIANTS),$(BUILD)/lint/$(v).ok)

$(BUILD)/lint/%.ok: $(RTL_FILES) rtl/lint.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/stg_pam4rx_$*.f --top-module stg_pam4rx_$*
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/stg_pam4rx_$*.f --top-module stg_pam4rx_$* -GLANES=16
	$(VERILATOR) --lint-only rtl/lint.vlt -f rtl/stg_pam4rx_$*.f -f rtl/sva_$*.f --top-module stg_pam4rx_$*
	$(SLANG) -q --top stg_pam4rx_$* -f rtl/stg_pam4rx_$*.f
	$(SLANG) -q --top stg_pam4rx_$* -f rtl/stg_pam4rx_$*.f -f rtl/sva_$*.f
	@touch $@

# ELABORATION
elab: $(foreach v,$(VARIANTS),$(BUILD)/elab/$(v).ok)

$(BUILD)/elab/%.ok: $(RTL_FILES) syn/elab.tcl
	@mkdir -p $(@D)
	VARIANT=$* FILELIST=rtl/stg_pam4rx_$*.f LANES=160 $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl
	@touch $@

include dv/builds.mk

# TESTS
test: $(ALL_BINARIES)
	BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh all

test-ctl: $(CTL_BINARIES)
	BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh ctl

test-mlse: $(MLSE_BINARIES)
	BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh mlse

test-ffe: $(FFE_BINARIES)
	BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh ffe

test-top: $(TOP_BINARIES)
	BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh top

# MUTANTS (deliberate test bugs, applied to copies)
mutants:
	BUILD=$(BUILD) dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)

# UNIT SYNTHESIS AND TIMING (outside CI)
timing:
	BUILD=$(BUILD) syn/unit_timing.sh
