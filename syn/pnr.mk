# Routed blocks on ASAP7 and their gate-level checks (outside CI): make pnr, make pnr-gates
# The lane part PNR_LANE_TOP runs at PNR_ANTENNAS antennas, the channel buffer at 32 bundles.
PNR_DIR = $(abspath $(BUILD_DIR))/pnr
PNR_ANTENNAS ?= 4
PNR_LANE_TOP ?= ldg_lane_update
PNR_CORES ?= 3
PNR_STDCELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

pnr_nick = $(if $(filter lane,$(1)),$(PNR_LANE_TOP)_$(PNR_ANTENNAS),ldg_chan_buf_32)
pnr_work = $(PNR_DIR)/$(call pnr_nick,$(1))
pnr_results = $(call pnr_work,$(1))/results/asap7/$(call pnr_nick,$(1))/base
pnr_flow = MAKEFLAGS= TMPDIR=/tmp NUM_CORES=$(PNR_CORES) $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_UNIT=$(1) PNR_ANTENNAS=$(PNR_ANTENNAS) \
  PNR_LANE_TOP=$(PNR_LANE_TOP) WORK_HOME=$(call pnr_work,$(1))

.PHONY: pnr pnr-lane pnr-chan-buf pnr-synth-lane pnr-synth-chan-buf pnr-gates
pnr: pnr-lane pnr-chan-buf

# Flow to the final report, then the pass check on its reports
pnr-lane pnr-synth-lane: unit = lane
pnr-chan-buf pnr-synth-chan-buf: unit = chan_buf

pnr-lane pnr-chan-buf:
	@mkdir -p $(PNR_DIR)
	@echo "pnr $(call pnr_nick,$(unit)), log in $(PNR_DIR)/$(call pnr_nick,$(unit)).log"
	@$(call pnr_flow,$(unit)) > $(PNR_DIR)/$(call pnr_nick,$(unit)).log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$(call pnr_nick,$(unit)).log; exit 1; }
	$(PYTHON) syn/pnr/check.py $(call pnr_work,$(unit))/reports/asap7/$(call pnr_nick,$(unit))/base WC BC

pnr-synth-lane pnr-synth-chan-buf:
	@mkdir -p $(PNR_DIR)
	@echo "synthesis of $(call pnr_nick,$(unit))"
	@$(call pnr_flow,$(unit)) synth > $(PNR_DIR)/$(call pnr_nick,$(unit)).synth.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$(call pnr_nick,$(unit)).synth.log; exit 1; }

# Gate-level checks on the synthesized netlists: the channel-buffer testbench at LDG_CFG_PNR in
# Verilator, and each netlist out of reset from X in Icarus
GATES_DIR = $(PNR_DIR)/gates
GATES_CHAN_BUF = $(call pnr_results,chan_buf)/1_2_yosys.v
GATES_LANE = $(call pnr_results,lane)/1_2_yosys.v
# The netlist's C++ is compiled without optimization, which keeps its build short
GATES_SIM_FLAGS := --binary --timing -O1 --build-jobs 2 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'
CHAN_BUF_IDLE := abort_i=0 abort_lanes_idle_i=1 col_valid_i=0 fill_req_valid_i=0 \
  table_wr_valid_i=0 written_ready_i=0 close_valid_i=0
CHAN_BUF_CONTROL := col_ready_o fill_req_ready_o fill_o:top table_wr_ready_o written_valid_o \
  ready_valid_o zero_columns_o abort_idle_o
LANE_IDLE_ldg_lane_update := kind_i=0
LANE_CONTROL_ldg_lane_update := valid_o

pnr-gates: pnr-synth-chan-buf pnr-synth-lane
	@test -n "$(LANE_CONTROL_$(PNR_LANE_TOP))" || \
	  { echo "no control output list for $(PNR_LANE_TOP) in syn/pnr.mk"; exit 1; }
	@mkdir -p $(GATES_DIR)
	@sed 's/^module ldg_chan_buf(/module ldg_chan_buf_netlist(/' $(GATES_CHAN_BUF) \
	  > $(GATES_DIR)/chan_buf.v
	@grep -q '^module ldg_chan_buf_netlist(' $(GATES_DIR)/chan_buf.v
	@sed 's/Cfg = LDG_CFG_DEFAULT;/Cfg = LDG_CFG_PNR;/' dv/chan_buf/tb_ldg_chan_buf.sv \
	  > $(GATES_DIR)/tb_ldg_chan_buf.sv
	@grep -q 'Cfg = LDG_CFG_PNR;' $(GATES_DIR)/tb_ldg_chan_buf.sv
	@echo "build chan_buf gates"
	@$(VERILATOR) $(GATES_SIM_FLAGS) --top tb_ldg_chan_buf rtl/ldg_pkg.sv dv/gates/ldg_chan_buf.sv \
	  $(GATES_DIR)/chan_buf.v $(PNR_STDCELLS) -f rtl/macros.f $(GATES_DIR)/tb_ldg_chan_buf.sv \
	  --Mdir $(GATES_DIR)/obj -o sim > $(GATES_DIR)/build.log 2>&1 || \
	  { tail -20 $(GATES_DIR)/build.log; exit 1; }
	@echo "run chan_buf gates"
	@timeout $(SIM_TIMEOUT) $(GATES_DIR)/obj/sim +verilator+rand+reset+2 2>&1 | tee $(GATES_DIR)/sim.log
	@grep -qx PASS $(GATES_DIR)/sim.log
	@echo "chan_buf netlist from X"
	@$(PYTHON) dv/gates/reset_tb.py $(GATES_DIR)/chan_buf.v ldg_chan_buf_netlist \
	  --idle $(CHAN_BUF_IDLE) --check $(CHAN_BUF_CONTROL) > $(GATES_DIR)/tb_reset_chan_buf.v
	@iverilog -g2012 -DSYNTHESIS -o $(GATES_DIR)/reset_chan_buf.vvp -s tb_reset \
	  $(GATES_DIR)/tb_reset_chan_buf.v $(GATES_DIR)/chan_buf.v $(PNR_STDCELLS) \
	  rtl/macros/ldg_macro_1p_model.sv rtl/macros/fakeram7_256x256.sv \
	  > $(GATES_DIR)/reset_chan_buf.build.log 2>&1 || { tail -20 $(GATES_DIR)/reset_chan_buf.build.log; exit 1; }
	@vvp -n $(GATES_DIR)/reset_chan_buf.vvp | tee $(GATES_DIR)/reset_chan_buf.log
	@grep -qx PASS $(GATES_DIR)/reset_chan_buf.log
	@echo "$(PNR_LANE_TOP) netlist from X"
	@$(PYTHON) dv/gates/reset_tb.py $(GATES_LANE) $(PNR_LANE_TOP) --idle $(LANE_IDLE_$(PNR_LANE_TOP)) \
	  --check $(LANE_CONTROL_$(PNR_LANE_TOP)) > $(GATES_DIR)/tb_reset_lane.v
	@iverilog -g2012 -DSYNTHESIS -o $(GATES_DIR)/reset_lane.vvp -s tb_reset \
	  $(GATES_DIR)/tb_reset_lane.v $(GATES_LANE) $(PNR_STDCELLS) \
	  > $(GATES_DIR)/reset_lane.build.log 2>&1 || { tail -20 $(GATES_DIR)/reset_lane.build.log; exit 1; }
	@vvp -n $(GATES_DIR)/reset_lane.vvp | tee $(GATES_DIR)/reset_lane.log
	@grep -qx PASS $(GATES_DIR)/reset_lane.log
