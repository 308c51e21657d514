# Verilator builds of the testbenches: name, top module, parameters, sources
define vbuild
$(BUILD)/$(1)/V$(2): $(RTL_FILES) $(DV_FILES) $(wildcard dv/unit/*/*.svh dv/top/*.svh dv/unit/*/*.c dv/unit/*/*.f) dv/builds.mk
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VFLAGS) --top-module $(2) $(3) $(4) -Mdir $(BUILD)/$(1) -o V$(2) > $(BUILD)/$(1).log 2>&1 || (tail -30 $(BUILD)/$(1).log; false)
endef

TB_PKG := dv/tb/stg_tb_pkg.sv dv/tb/stg_apb_if.sv
REF_PKG := -Idv/ref dv/ref/stg_ref_pkg.sv
IF_BLK := rtl/pkg/stg_pkg.sv rtl/if/stg_blk_if.sv rtl/if/stg_set_if.sv

# ENVIRONMENT AND REFERENCE MODEL
$(eval $(call vbuild,env,stg_env_smoke_tb,,$(TB_PKG) dv/unit/env/stg_env_smoke_tb.sv))
$(eval $(call vbuild,ref,stg_ref_selftest,,rtl/pkg/stg_pkg.sv $(REF_PKG) dv/ref/stg_ref_selftest.sv))
ENV_BINARIES := $(BUILD)/env/Vstg_env_smoke_tb $(BUILD)/ref/Vstg_ref_selftest

# CONTROL PLANE
$(eval $(call vbuild,ctl_lr,stg_ctl_tb,-GSHORT_REACH=0,-f dv/unit/ctl/ctl.f))
$(eval $(call vbuild,ctl_sr,stg_ctl_tb,-GSHORT_REACH=1,-f dv/unit/ctl/ctl.f))
$(eval $(call vbuild,regs_header,stg_regs_header_tb,-Isw,rtl/pkg/stg_pkg.sv dv/unit/ctl/stg_ctl_tb_pkg.sv dv/unit/regs_header/stg_regs_header_tb.sv dv/unit/regs_header/stg_regs_header.c -CFLAGS -I$(CURDIR)/sw))
CTL_BINARIES := $(BUILD)/ctl_lr/Vstg_ctl_tb $(BUILD)/ctl_sr/Vstg_ctl_tb $(BUILD)/regs_header/Vstg_regs_header_tb

# FFE
FFE_SOURCES := $(IF_BLK) rtl/ffe/stg_ffe.sv rtl/ffe/stg_ffe_window.sv rtl/ffe/stg_ffe_lane.sv rtl/sva/stg_ffe_chk.sv $(REF_PKG) dv/unit/ffe/stg_ffe_tb.sv
$(eval $(call vbuild,ffe_lr16,stg_ffe_tb,-GLANES=16 -GVARIANT=1\'b0,$(FFE_SOURCES)))
$(eval $(call vbuild,ffe_sr16,stg_ffe_tb,-GLANES=16 -GVARIANT=1\'b1,$(FFE_SOURCES)))
$(eval $(call vbuild,ffe_lr32,stg_ffe_tb,-GLANES=32 -GVARIANT=1\'b0,$(FFE_SOURCES)))
$(eval $(call vbuild,ffe_sr32,stg_ffe_tb,-GLANES=32 -GVARIANT=1\'b1,$(FFE_SOURCES)))
FFE_BINARIES := $(foreach b,ffe_lr16 ffe_sr16 ffe_lr32 ffe_sr32,$(BUILD)/$(b)/Vstg_ffe_tb)

# MLSE
MLSE_SOURCES := $(IF_BLK) $(wildcard rtl/mlse/*.sv) rtl/sva/stg_mlse_chk.sv $(REF_PKG) dv/unit/mlse/stg_mlse_tb.sv
$(eval $(call vbuild,mlse16,stg_mlse_tb,-GLANES=16,$(MLSE_SOURCES)))
$(eval $(call vbuild,mlse32,stg_mlse_tb,-GLANES=32,$(MLSE_SOURCES)))
MLSE_BINARIES := $(BUILD)/mlse16/Vstg_mlse_tb $(BUILD)/mlse32/Vstg_mlse_tb

# MONITORS
MON_SOURCES := $(IF_BLK) rtl/if/stg_dec_if.sv rtl/common/stg_ram_1r1w.sv $(wildcard rtl/mon/*.sv) \
	rtl/sva/stg_snr_chk.sv rtl/sva/stg_hist_chk.sv rtl/sva/stg_prbs_chk.sv dv/unit/mon/stg_monitor_tb.sv
$(eval $(call vbuild,mon32,stg_monitor_tb,-GLANES=32,$(MON_SOURCES)))
$(eval $(call vbuild,mon160,stg_monitor_tb,-GLANES=160,$(MON_SOURCES)))
MON_BINARIES := $(BUILD)/mon32/Vstg_monitor_tb $(BUILD)/mon160/Vstg_monitor_tb

# TOP LEVEL
TOP_SOURCES := $(TB_PKG) $(REF_PKG) dv/top/stg_top_tb.sv
TOP_LR := -f rtl/stg_pam4rx_lr.f rtl/top/stg_pam4rx_sr.sv -f rtl/sva_lr.f
TOP_SR := -f rtl/stg_pam4rx_sr.f rtl/top/stg_pam4rx_lr.sv -f rtl/sva_sr.f
$(eval $(call vbuild,top_sr32,stg_top_tb,-GLANES=32 -GVARIANT=1 -Idv/top,$(TOP_SR) $(TOP_SOURCES)))
$(eval $(call vbuild,top_sr160,stg_top_tb,-GLANES=160 -GVARIANT=1 -Idv/top,$(TOP_SR) $(TOP_SOURCES)))
$(eval $(call vbuild,top_lr16,stg_top_tb,-GLANES=16 -GVARIANT=0 -Idv/top,$(TOP_LR) $(TOP_SOURCES)))
$(eval $(call vbuild,top_lr32,stg_top_tb,-GLANES=32 -GVARIANT=0 -Idv/top,$(TOP_LR) $(TOP_SOURCES)))
$(eval $(call vbuild,top_lr160,stg_top_tb,-GLANES=160 -GVARIANT=0 -Idv/top,$(TOP_LR) $(TOP_SOURCES)))
$(eval $(call vbuild,ser_lr160,stg_ser_tb,-GLANES=160,$(TOP_LR) $(TB_PKG) dv/top/stg_ser_tb.sv))
TOP_BINARIES := $(foreach b,top_sr32 top_sr160 top_lr16 top_lr32 top_lr160,$(BUILD)/$(b)/Vstg_top_tb) \
	$(BUILD)/ser_lr160/Vstg_ser_tb

# Mutant runs build one bench per unit to keep each run short
ifdef MUTANT_QUICK
CTL_BINARIES := $(BUILD)/ctl_lr/Vstg_ctl_tb
FFE_BINARIES := $(BUILD)/ffe_lr16/Vstg_ffe_tb $(BUILD)/ffe_sr16/Vstg_ffe_tb
MLSE_BINARIES := $(BUILD)/mlse16/Vstg_mlse_tb
TOP_BINARIES := $(BUILD)/top_sr32/Vstg_top_tb $(BUILD)/top_lr32/Vstg_top_tb
endif

ALL_BINARIES := $(ENV_BINARIES) $(CTL_BINARIES) $(MLSE_BINARIES) $(FFE_BINARIES) $(MON_BINARIES) $(TOP_BINARIES)

build-test-ctl: $(CTL_BINARIES)
build-test-mlse: $(MLSE_BINARIES)
build-test-ffe: $(FFE_BINARIES)
build-test-mon: $(MON_BINARIES)
build-test-top: $(TOP_BINARIES)
