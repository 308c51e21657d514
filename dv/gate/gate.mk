# Gate-level simulation of the synthesized 16-lane netlists, outside CI. The netlists come
# from make synth at GATE_LANES lanes and the cell models from the flow's platform.

GATE_LANES := 16
GATE_DIR := $(BUILD)/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_VARIANTS ?= sr lr
IVERILOG ?= iverilog
VVP ?= vvp

gate_netlist = $(GATE_DIR)/synth/results/asap7/stg_pam4rx_$(1)_$(1)_$(GATE_LANES)/base/1_2_yosys.v

.PHONY: gate gate-replay-lr
gate: $(foreach v,$(GATE_VARIANTS),$(GATE_DIR)/reset_$(v).pass) $(GATE_DIR)/prbs31_sr.pass \
	$(GATE_DIR)/replay_lr.pass
gate-replay-lr: $(GATE_DIR)/replay_lr.pass

# NETLISTS
# The netlists are those of make synth, with the core wires that the top-level testbench
# observes kept by name. Only the netlist is needed here, so the timing step is left out and
# the summary of the run, which then fails on the missing timing, is not judged.
GATE_OBSERVE := u_core.flip u_core.in_tag u_core.cmd_pulse
GATE_SYNTH_FILES = $(shell cat rtl/stg_pam4rx_$(1).f) $(wildcard syn/*.sh syn/*.tcl syn/*.mk syn/*.sv \
	syn/*.txt syn/units/*.sv) dv/formal/stg_slicer_flat.sv dv/formal/stg_decode_flat.sv

# The list of kept wires is written to a file that changes only with the list, so that a new
# wire re-synthesizes the netlists and an unrelated edit here does not.
$(GATE_DIR)/observe.txt: FORCE
	@mkdir -p $(@D)
	@echo "$(GATE_OBSERVE)" | cmp -s - $@ || echo "$(GATE_OBSERVE)" > $@

define gate_synth
$(call gate_netlist,$(1)): $(call GATE_SYNTH_FILES,$(1)) $(GATE_DIR)/observe.txt
	rm -f $$@
	-BUILD=$(GATE_DIR) LANES=$(GATE_LANES) VARIANTS=$(1) SYN_OBSERVE="$(GATE_OBSERVE)" \
		SYNTH_STEPS="elab synth" syn/synth.sh
	test -f $$@
endef
$(foreach v,sr lr,$(eval $(call gate_synth,$(v))))

# RESET FROM X (Icarus, with the platform's cell models)
# The models give a notice for every ifnone path they contain, which is left in the log.
define gate_reset
$(GATE_DIR)/reset_$(1).vvp: dv/gate/stg_gate_reset_tb.v dv/gate/fakeregfile_128x64.v $(call gate_netlist,$(1))
	@mkdir -p $$(@D)
	$(IVERILOG) -g2012 -o $$@ -s stg_gate_reset_tb $(if $(filter lr,$(1)),-DGATE_LR) \
		$$(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v $$^ \
		> $(GATE_DIR)/reset_$(1).compile.log 2>&1 || (grep -v "sorry: ifnone" $(GATE_DIR)/reset_$(1).compile.log; false)

$(GATE_DIR)/reset_$(1).pass: $(GATE_DIR)/reset_$(1).vvp
	$(VVP) -n $$< 2>&1 | head -c 1000000 > $(GATE_DIR)/reset_$(1).log
	@tail -1 $(GATE_DIR)/reset_$(1).log
	grep -q "^PASS" $(GATE_DIR)/reset_$(1).log
	@touch $$@
endef
$(foreach v,sr lr,$(eval $(call gate_reset,$(v))))

# PRBS31 AGAINST THE REFERENCE MODEL (Verilator)
# Verilator has no UDPs, so the cells are modelled from the functions of their Liberty
# views. The SR top-level testbench runs on the netlist at a fixed phase, as sr_prbs31 does
# on the RTL, and its reference model checks every cycle.
GATE_LIBS = $(foreach group,AO INVBUF OA SIMPLE SEQ,$(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib*))
GATE_BENCH := $(GATE_DIR)/top_sr$(GATE_LANES)

$(GATE_DIR)/cells.v:
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(GATE_DIR)/cells.log -p "read_liberty -ignore_miss_func $(GATE_LIBS); write_verilog -noattr $@"

$(GATE_DIR)/stg_pam4rx_sr_netlist.v: $(call gate_netlist,sr)
	@mkdir -p $(@D)
	sed 's/^module stg_pam4rx_sr(/module stg_pam4rx_sr_netlist(/' $< > $@

GATE_TB_SOURCES := rtl/pkg/stg_pkg.sv $(TB_PKG) $(REF_PKG) dv/top/stg_top_tb.sv \
	dv/gate/stg_pam4rx_sr_gate.sv dv/gate/stg_pam4rx_lr_stub.sv dv/gate/fakeregfile_128x64.v
GATE_TB_GENERATED := $(GATE_DIR)/stg_pam4rx_sr_netlist.v $(GATE_DIR)/cells.v

$(GATE_BENCH)/Vstg_top_tb.mk: $(filter-out -I%,$(GATE_TB_SOURCES)) $(GATE_TB_GENERATED) $(DV_FILES) \
	dv/tb/stg_main.cpp dv/tb/stg_main.mk dv/gate/gate.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Wno-MULTIDRIVEN -Wno-UNOPTFLAT -Idv/ref -Idv/top --top-module stg_top_tb \
		-GLANES=$(GATE_LANES) -GVARIANT=1 $(GATE_TB_SOURCES) $(GATE_TB_GENERATED) dv/tb/stg_main.cpp \
		-Mdir $(GATE_BENCH) -o Vstg_top_tb > $(GATE_BENCH).log 2>&1 || (tail -30 $(GATE_BENCH).log; false)
	@touch $@

$(GATE_BENCH)/Vstg_top_tb: $(GATE_BENCH)/Vstg_top_tb.mk
	+$(MAKE) -s -C $(GATE_BENCH) -f Vstg_top_tb.mk -f $(CURDIR)/dv/tb/stg_main.mk Vstg_top_tb $(call cxx_opt,-O1) \
		OBJCACHE=$(OBJCACHE) >> $(GATE_BENCH).log 2>&1 || (tail -30 $(GATE_BENCH).log; false)

$(GATE_DIR)/prbs31_sr.pass: $(GATE_BENCH)/Vstg_top_tb
	$< +TEST=sr_prbs31 +verilator+rand+reset+2 +verilator+seed+1 > $(GATE_DIR)/prbs31_sr.log 2>&1
	@tail -3 $(GATE_DIR)/prbs31_sr.log
	grep -q PASSED $(GATE_DIR)/prbs31_sr.log
	! grep -q FAILED $(GATE_DIR)/prbs31_sr.log
	@touch $@

# LR REPLAY AGAINST THE REFERENCE MODEL (Icarus)
# The LR netlist is too large for a Verilator bench in the memory we have, and Icarus does not
# take the classes of the top-level testbench. The RTL bench therefore runs the MLSE PRBS31
# test, which must pass with the model agreeing on every cycle, and records its first
# GATE_REPLAY_CYCLES cycles: every input change with its time, and per DSP cycle the model's
# expected outputs and the APB outputs. The replay drives the netlist with those inputs and
# compares every bit on every cycle.
GATE_REPLAY_TEST := lr_prbs31_mlse
# The MLSE is on from cycle 271 of the recording, so 1,400 cycles hold about 1,130 checked
# blocks with it on, where the replay asks for 1,000.
GATE_REPLAY_CYCLES ?= 1400
GATE_REPLAY := $(GATE_DIR)/replay_lr

$(GATE_REPLAY).exp: $(BUILD)/top_lr$(GATE_LANES)/Vstg_top_tb dv/gate/gate.mk
	@mkdir -p $(@D)
	$< +TEST=$(GATE_REPLAY_TEST) +verilator+rand+reset+2 +verilator+seed+1 \
		+verilator+coverage+file+$(GATE_REPLAY)_rtl.dat \
		+record=$(GATE_REPLAY) +record_cycles=$(GATE_REPLAY_CYCLES) > $(GATE_REPLAY)_rtl.log 2>&1 \
		|| (tail -5 $(GATE_REPLAY)_rtl.log; rm -f $@; false)
	@grep "reference model:" $(GATE_REPLAY)_rtl.log
	grep -q "reference model: [0-9]* cycles compared, 0 mismatches" $(GATE_REPLAY)_rtl.log
	grep -q "TEST $(GATE_REPLAY_TEST) PASSED" $(GATE_REPLAY)_rtl.log
	test "$$(wc -l < $@)" -eq $(GATE_REPLAY_CYCLES)

# The replay simulates the netlist as Yosys re-expresses it from the Liberty functions of its
# cells (dv/gate/flatten.tcl), with the kept units still modules and the RAM macro left to its
# behavioural model. With the platform's cell models the run is well under one cycle per
# second, and without their timing checks the compile still needs over 7.4 GB.
GATE_FLAT_LR := $(GATE_DIR)/stg_pam4rx_lr_flat.v

$(GATE_FLAT_LR): $(call gate_netlist,lr) dv/gate/flatten.tcl
	@mkdir -p $(@D)
	GATE_TOP=stg_pam4rx_lr GATE_NETLIST=$< GATE_OUT=$@ GATE_LIBS="$(GATE_LIBS)" \
		GATE_MACRO_LIB=$(GATE_LIB_DIR)/fakeregfile_128x64.lib GATE_OBSERVE="$(GATE_OBSERVE)" \
		/usr/bin/time -f "elapsed_s %e peak_kb %M" -o $(GATE_DIR)/flatten_lr.time \
		$(YOSYS) -q -l $(GATE_DIR)/flatten_lr.log -c dv/gate/flatten.tcl || (rm -f $@; false)

$(GATE_REPLAY).vvp: dv/gate/stg_gate_replay_tb.v dv/gate/fakeregfile_128x64.v $(GATE_FLAT_LR)
	@mkdir -p $(@D)
	/usr/bin/time -f "elapsed_s %e peak_kb %M" -o $(GATE_REPLAY).compile.time \
		$(IVERILOG) -g2012 -gno-specify -o $@ -s stg_gate_replay_tb $^ > $(GATE_REPLAY).compile.log 2>&1 \
		|| (cat $(GATE_REPLAY).compile.log; false)

$(GATE_REPLAY).pass: $(GATE_REPLAY).vvp $(GATE_REPLAY).exp
	rm -f $@
	/usr/bin/time -f "elapsed_s %e peak_kb %M" -o $(GATE_REPLAY).time \
		$(VVP) -n $< +replay=$(GATE_REPLAY) > $(GATE_REPLAY).log 2>&1
	@tail -3 $(GATE_REPLAY).log
	@cat $(GATE_REPLAY).time
	grep -q "^PASS" $(GATE_REPLAY).log
	@touch $@
