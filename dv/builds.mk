# Verilator builds of the testbenches, one per configuration.

# BUILD RULE
# $(call vbuild,name,top module,parameters,sources[,C++ optimisation])
# Verilation and the C++ compile are separate rules so that the compile joins the jobserver
# of the calling make and every bench shares the same job slots. Both steps leave their wall
# and CPU seconds in the times folder for the bench table of the test plan. The precompiled
# headers (about 100 MB each, two a bench) and the objects are removed after the link, so
# that a full build fits on a small disk.
define vbuild
$(BUILD)/$(1)/V$(2).mk: $(RTL_FILES) $(DV_FILES) $(wildcard dv/ref/*.svh dv/unit/*/*.c dv/unit/*/*.f) dv/tb/stg_main.cpp dv/tb/stg_main.mk dv/coverage.vlt dv/builds.mk
	@mkdir -p $(BUILD)/$(1) $(BUILD)/times
	$(TIMED) -o $(BUILD)/times/$(1).verilate $(VERILATOR) $(VFLAGS) $(COVERAGE_FLAGS) -Idv/ref --top-module $(2) $(3) $(4) dv/tb/stg_main.cpp -Mdir $(BUILD)/$(1) -o V$(2) > $(BUILD)/$(1).log 2>&1 || (tail -30 $(BUILD)/$(1).log; false)
	@touch $$@

$(BUILD)/$(1)/V$(2): $(BUILD)/$(1)/V$(2).mk
	@mkdir -p $(BUILD)/times
	+$(TIMED) -o $(BUILD)/times/$(1).compile $(MAKE) -s -C $(BUILD)/$(1) -f V$(2).mk -f $(CURDIR)/dv/tb/stg_main.mk V$(2) $(call cxx_opt,$(if $(5),$(5),$(CXX_OPT))) OBJCACHE=$(OBJCACHE) >> $(BUILD)/$(1).log 2>&1 || (tail -30 $(BUILD)/$(1).log; false)
	@rm -f $(BUILD)/$(1)/*.gch $(BUILD)/$(1)/*.o $(BUILD)/$(1)/*.a

BENCHES += $(BUILD)/$(1)/V$(2)
endef

TIMED = /usr/bin/time -f '%e %U %S'

# COMPILER CACHE
# The mutant copies of a bench share this cache with the bench's own build, so that only the
# files that a mutant changes compile again. Identical runtime files of the benches also hit.
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(shell command -v ccache)
endif
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_MAXSIZE ?= 20G
export CCACHE_NOHASHDIR := 1

# Line, branch and cover-point counts of every run, read by make coverage
COVERAGE ?= 1
COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage.vlt)

# C++ optimisation of the model code. The run-once initial code always builds at -O0.
# Benches whose tests take seconds build all their code at -O0, because the compile costs far
# more than the runs: the 32-lane LR FFE bench compiles in 54 s of CPU at -O0 against 205 s at
# -O1, and its six tests then take 3.8 s. The 16-lane LR top level compiles in 258 s at -O0
# against 368 s at -O1, and its two tests then take 75 s against 8 s.
cxx_opt = OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=-O1
CXX_OPT ?= -O1

TB_PKG := dv/tb/stg_tb_pkg.sv dv/tb/stg_apb_if.sv
REG_WORDS_PKG := dv/tb/stg_reg_words_pkg.sv
REF_PKG := -Idv/ref $(REG_WORDS_PKG) dv/ref/stg_ref_pkg.sv
IF_BLK := rtl/pkg/stg_pkg.sv rtl/if/stg_blk_if.sv rtl/if/stg_set_if.sv

# ENVIRONMENT AND REFERENCE MODEL
$(eval $(call vbuild,env,stg_env_smoke_tb,,$(TB_PKG) dv/unit/env/stg_env_smoke_tb.sv,-O0))
$(eval $(call vbuild,ref,stg_ref_selftest,,rtl/pkg/stg_pkg.sv $(REF_PKG) dv/ref/stg_ref_selftest.sv,-O0))

# CONTROL PLANE
$(eval $(call vbuild,ctl_lr,stg_ctl_tb,-GSHORT_REACH=0,-f dv/unit/ctl/ctl.f,-O0))
$(eval $(call vbuild,ctl_sr,stg_ctl_tb,-GSHORT_REACH=1,-f dv/unit/ctl/ctl.f,-O0))
$(eval $(call vbuild,regs_header,stg_regs_header_tb,-Isw,rtl/pkg/stg_pkg.sv $(REG_WORDS_PKG) dv/unit/ctl/stg_ctl_tb_pkg.sv dv/unit/regs_header/stg_regs_header_tb.sv dv/unit/regs_header/stg_regs_header.c -CFLAGS -I$(CURDIR)/sw,-O0))

# INPUT TRIM
TRIM_SOURCES := $(IF_BLK) $(wildcard rtl/trim/*.sv) rtl/sva/stg_trim_chk.sv dv/unit/trim/stg_trim_tb.sv
$(eval $(call vbuild,trim16,stg_trim_tb,-GLANES=16,$(TRIM_SOURCES)))
$(eval $(call vbuild,trim160,stg_trim_tb,-GLANES=160,$(TRIM_SOURCES)))

# FFE
FFE_SOURCES := $(IF_BLK) rtl/ffe/stg_ffe.sv rtl/ffe/stg_ffe_window.sv rtl/ffe/stg_ffe_lane.sv rtl/sva/stg_ffe_chk.sv $(REF_PKG) dv/unit/ffe/stg_ffe_tb.sv
# SR has one block of lookahead at 16 and at 32 lanes, so its FFE is tested at 16 only
$(eval $(call vbuild,ffe_lr16,stg_ffe_tb,-GLANES=16 -GVARIANT=1\'b0,$(FFE_SOURCES),-O0))
$(eval $(call vbuild,ffe_sr16,stg_ffe_tb,-GLANES=16 -GVARIANT=1\'b1,$(FFE_SOURCES),-O0))
$(eval $(call vbuild,ffe_lr32,stg_ffe_tb,-GLANES=32 -GVARIANT=1\'b0,$(FFE_SOURCES),-O0))

# MLSE
MLSE_SOURCES := $(IF_BLK) rtl/mlse/stg_mlse_pkg.sv $(filter-out %_pkg.sv,$(wildcard rtl/mlse/*.sv)) rtl/sva/stg_mlse_chk.sv $(REF_PKG) dv/unit/mlse/stg_mlse_tb.sv
MLSE_SOURCES += rtl/sva/stg_mlse_cov.sv
$(eval $(call vbuild,mlse16,stg_mlse_tb,-GLANES=16,$(MLSE_SOURCES),-O0))
$(eval $(call vbuild,mlse32,stg_mlse_tb,-GLANES=32,$(MLSE_SOURCES),-O0))

# CLOCK RECOVERY AND AGC
CDR_SOURCES := rtl/pkg/stg_pkg.sv $(wildcard rtl/if/*.sv) $(wildcard rtl/trim/*.sv) rtl/ffe/stg_ffe.sv \
	rtl/ffe/stg_ffe_window.sv rtl/ffe/stg_ffe_lane.sv $(wildcard rtl/slicer/*.sv) $(wildcard rtl/cdr/*.sv) \
	rtl/sva/stg_trim_chk.sv rtl/sva/stg_ffe_chk.sv rtl/sva/stg_slicer_chk.sv rtl/sva/stg_cdr_chk.sv \
	$(TB_PKG) dv/unit/cdr/stg_cdr_tb.sv
CDR_SOURCES += rtl/sva/stg_cdr_cov.sv
$(eval $(call vbuild,cdr_lr32,stg_cdr_tb,-GLANES=32 -GVARIANT=1\'b0,$(CDR_SOURCES)))
$(eval $(call vbuild,cdr_sr32,stg_cdr_tb,-GLANES=32 -GVARIANT=1\'b1,$(CDR_SOURCES)))
$(eval $(call vbuild,cdr_lr160,stg_cdr_tb,-GLANES=160 -GVARIANT=1\'b0,$(CDR_SOURCES)))
$(eval $(call vbuild,cdr_sr160,stg_cdr_tb,-GLANES=160 -GVARIANT=1\'b1,$(CDR_SOURCES)))

# ADAPTATION
ADAPT_SOURCES := $(IF_BLK) rtl/if/stg_dec_if.sv rtl/if/stg_upd_if.sv $(wildcard rtl/adapt/*.sv) rtl/sva/stg_adapt_chk.sv dv/unit/adapt/stg_adapt_tb.sv
ADAPT_SOURCES += rtl/sva/stg_adapt_cov.sv
# The decision before the first observation lane is the last lane of the block before at
# 16 lanes and a lane of the same block at 32 and 160, so the benches cover both.
$(eval $(call vbuild,adapt_lr16,stg_adapt_tb,-GLANES=16 -GVARIANT=1\'b0,$(ADAPT_SOURCES),-O0))
$(eval $(call vbuild,adapt_lr32,stg_adapt_tb,-GLANES=32 -GVARIANT=1\'b0,$(ADAPT_SOURCES),-O0))
$(eval $(call vbuild,adapt_sr32,stg_adapt_tb,-GLANES=32 -GVARIANT=1\'b1,$(ADAPT_SOURCES),-O0))
$(eval $(call vbuild,adapt_lr160,stg_adapt_tb,-GLANES=160 -GVARIANT=1\'b0,$(ADAPT_SOURCES),-O0))
$(eval $(call vbuild,adapt_sr160,stg_adapt_tb,-GLANES=160 -GVARIANT=1\'b1,$(ADAPT_SOURCES),-O0))
$(eval $(call vbuild,adapt_conv_sr32,stg_adapt_conv_tb,-GLANES=32 -GVARIANT=1,-f rtl/stg_pam4rx_sr.f rtl/top/stg_pam4rx_lr.sv -f rtl/sva_sr.f $(TB_PKG) dv/unit/adapt/stg_adapt_conv_tb.sv))
$(eval $(call vbuild,adapt_conv_lr32,stg_adapt_conv_tb,-GLANES=32 -GVARIANT=0,-f rtl/stg_pam4rx_lr.f rtl/top/stg_pam4rx_sr.sv -f rtl/sva_lr.f $(TB_PKG) dv/unit/adapt/stg_adapt_conv_tb.sv))

# MONITORS
MON_SOURCES := $(IF_BLK) rtl/if/stg_dec_if.sv rtl/common/stg_ram_1r1w.sv $(wildcard rtl/mon/*.sv) \
	rtl/sva/stg_snr_chk.sv rtl/sva/stg_hist_chk.sv rtl/sva/stg_prbs_chk.sv dv/unit/mon/stg_monitor_tb.sv
MON_SOURCES += rtl/sva/stg_hist_cov.sv rtl/sva/stg_prbs_cov.sv
$(eval $(call vbuild,mon32,stg_monitor_tb,-GLANES=32,$(MON_SOURCES)))
$(eval $(call vbuild,mon160,stg_monitor_tb,-GLANES=160,$(MON_SOURCES),-O0))

# TOP LEVEL
TOP_SOURCES := $(TB_PKG) $(REF_PKG) dv/top/stg_top_tb.sv
TOP_LR := -f rtl/stg_pam4rx_lr.f rtl/top/stg_pam4rx_sr.sv -f rtl/sva_lr.f
TOP_SR := -f rtl/stg_pam4rx_sr.f rtl/top/stg_pam4rx_lr.sv -f rtl/sva_sr.f
$(eval $(call vbuild,top_sr32,stg_top_tb,-GLANES=32 -GVARIANT=1 -Idv/top,$(TOP_SR) $(TOP_SOURCES)))
$(eval $(call vbuild,top_sr160,stg_top_tb,-GLANES=160 -GVARIANT=1 -Idv/top,$(TOP_SR) $(TOP_SOURCES)))
$(eval $(call vbuild,top_lr16,stg_top_tb,-GLANES=16 -GVARIANT=0 -Idv/top,$(TOP_LR) $(TOP_SOURCES),-O0))
$(eval $(call vbuild,top_sr16,stg_top_tb,-GLANES=16 -GVARIANT=1 -Idv/top,$(TOP_SR) $(TOP_SOURCES),-O0))
$(eval $(call vbuild,top_lr32,stg_top_tb,-GLANES=32 -GVARIANT=0 -Idv/top,$(TOP_LR) $(TOP_SOURCES)))
$(eval $(call vbuild,top_lr160,stg_top_tb,-GLANES=160 -GVARIANT=0 -Idv/top,$(TOP_LR) $(TOP_SOURCES)))
