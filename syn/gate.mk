# Gate-level simulation of the netlist written by make synth, outside CI

# SETTINGS
GATE_VARIANT ?= trim_only
GATE_DIR ?= $(BUILD)/gate/$(GATE_VARIANT)
GATE_JOBS ?= 3
GATE_TEST ?= passthrough
GATE_SEED ?= 1

GATE_DESIGN := bdl_top_$(GATE_VARIANT)
GATE_NETLIST ?= $(SYN_DIR)/$(GATE_DESIGN)/results/asap7/$(GATE_DESIGN)/base/1_2_yosys.v
GATE_TRIM_ONLY := $(if $(filter trim_only,$(GATE_VARIANT)),1,0)
GATE_TIME ?= /usr/bin/time -f "%e s, %M KB peak"

# CELL MODELS
# Icarus reads the PDK models with their UDP flops. Verilator cannot read
# UDPs, so yosys replaces every cell by its Liberty function instead. The
# units keep their hierarchy and the RAM macros stay instances.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY := $(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GATE_RAM_LIBERTY := $(GATE_LIB_DIR)/fakeram7_256x256.lib
GATE_RAM_MODEL := rtl/sim/fakeram7_256x256.sv

GATE_RESET_TB := dv/gate/bdl_gate_reset_tb.sv
GATE_RESET_VVP := $(GATE_DIR)/reset.vvp
GATE_FUNCTIONAL := $(GATE_DIR)/netlist_functional.v
GATE_VERILATOR := $(GATE_DIR)/verilator/Vbdl_top

# The bench flags of dv.mk without checkers and without coverage, whose
# writer needs the DPI scope of the cover module. Verilation and the C++ build
# run one after the other, to keep the peak memory of the two apart, and the
# generated code is grouped into files of about 2 MB.
GATE_VFLAGS = $(subst -j $(TB_JOBS) --build-jobs $(TB_JOBS),-j $(GATE_JOBS),\
	$(filter-out --build $(TB_COVERAGE_VFLAGS),$(TB_VFLAGS))) --output-groups $(GATE_GROUPS)
GATE_TB_SRC = $(filter-out dv/coverage/coverage_write.cpp,$(TB_SRC))
GATE_GROUPS ?= 100
GATE_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1

.PHONY: gate-reset gate-test gate

gate: gate-reset gate-test

$(GATE_NETLIST):
	@echo "no netlist at $@, run make synth SYN_DIR=$(SYN_DIR) first"
	@false

# ICARUS
$(GATE_RESET_VVP): $(GATE_NETLIST) $(GATE_RESET_TB) $(GATE_RAM_MODEL) syn/gate.mk
	@mkdir -p $(GATE_DIR)
	@rm -f $@
	$(GATE_TIME) iverilog -g2012 -gno-specify -s bdl_gate_reset_tb \
		-Pbdl_gate_reset_tb.TRIM_ONLY=$(GATE_TRIM_ONLY) -o $@ \
		$(GATE_RESET_TB) $(GATE_CELL_MODELS) $(GATE_RAM_MODEL) $(GATE_NETLIST) \
		2>&1 | grep -v -e "ifnone with an edge-sensitive path" -e "timescale" || true
	@test -s $@

gate-reset: $(GATE_RESET_VVP)
	$(GATE_TIME) vvp -n $(GATE_RESET_VVP) | tee $(GATE_DIR)/reset.log
	@grep -q "^PASS" $(GATE_DIR)/reset.log

# VERILATOR
$(GATE_FUNCTIONAL): $(GATE_NETLIST) $(GATE_LIBERTY) syn/gate.mk
	@mkdir -p $(GATE_DIR)
	$(GATE_TIME) yosys -q -l $(GATE_DIR)/functional.log -p \
		"read_liberty -ignore_miss_func $(GATE_LIBERTY); read_liberty -lib $(GATE_RAM_LIBERTY); \
		read_verilog $(GATE_NETLIST); hierarchy -check -top bdl_top; flatten; opt_clean -purge; \
		write_verilog -noattr $@"

$(GATE_VERILATOR): $(GATE_FUNCTIONAL) $(GATE_RAM_MODEL) $(GATE_TB_SRC) $(TB_HDR) \
		$(DV_MODEL_SRC) $(DV_MODEL_HDR) dv/dv.mk syn/gate.mk
	@mkdir -p $(GATE_DIR)/verilator
	$(GATE_TIME) $(VERILATOR) $(GATE_VFLAGS) --Mdir $(GATE_DIR)/verilator \
		-CFLAGS "$(TB_CFLAGS) -DTB_TRIM_ONLY=$(GATE_TRIM_ONLY)" \
		$(GATE_RAM_MODEL) $(GATE_FUNCTIONAL) \
		$(abspath $(GATE_TB_SRC) $(DV_MODEL_SRC)) > $(GATE_DIR)/verilator.log 2>&1 \
		|| { tail -n 30 $(GATE_DIR)/verilator.log; false; }
	@tail -n 1 $(GATE_DIR)/verilator.log
	$(GATE_TIME) $(MAKE) --no-print-directory -C $(GATE_DIR)/verilator -f Vbdl_top.mk \
		-j $(GATE_JOBS) $(GATE_OPT) > $(GATE_DIR)/compile.log 2>&1 \
		|| { tail -n 30 $(GATE_DIR)/compile.log; false; }
	@tail -n 1 $(GATE_DIR)/compile.log

gate-test: $(GATE_VERILATOR)
	@mkdir -p $(GATE_DIR)/out
	$(GATE_TIME) $(GATE_VERILATOR) +test=$(GATE_TEST) +seed=$(GATE_SEED) \
		+out=$(GATE_DIR)/out +verilator+rand+reset+2 | tee $(GATE_DIR)/test.log
	@grep -q "^PASS" $(GATE_DIR)/test.log
