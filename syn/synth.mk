# Full design through the stock flow's synthesis, timed before placement (outside CI): make synth
# The lane is synthesized once and linked into the top level as its liberty timing model.
# Macros named in the simulation-only model list, black boxes everywhere else
MACRO_NAMES := $(filter-out ldg_%,$(basename $(notdir $(shell cat rtl/macros.f))))

SYNTH_DIR = $(abspath $(BUILD_DIR))/synth
SYNTH_LANE_PARTS := u_tags u_tables u_stores u_rx_queue u_vector_delay u_dot u_update u_resid \
  u_post u_result
SYNTH_TOP_UNITS := u_reset_sync u_job_engine u_ingress u_chan_buf u_dispatch \
  $(foreach lane,0 1 2 3 4 5 6 7,gen_lanes[$(lane)].u_lane) u_reorder u_out

.PHONY: synth synth-report
# The top level (lanes black-boxed) is synthesized while the lane runs, then timed with its model.
# The lane's corners run one after the other beside the top-level synthesis, to keep the peak low.
synth:
	@mkdir -p $(SYNTH_DIR)
	SYNTH_ONLY=1 syn/run.sh ldg_top $(SYNTH_DIR)/top ldg_lane > $(SYNTH_DIR)/top.log 2>&1 & \
	top=$$!; \
	lane=0; CORNERS_SERIAL=1 UNITS="$(SYNTH_LANE_PARTS)" MODEL=$(SYNTH_DIR)/lane/ldg_lane \
	  syn/run.sh ldg_lane $(SYNTH_DIR)/lane || lane=$$?; \
	wait $$top || { tail -20 $(SYNTH_DIR)/top.log; exit 1; }; \
	exit $$lane
	UNITS="$(SYNTH_TOP_UNITS)" MODELS=$(SYNTH_DIR)/lane/ldg_lane \
	  syn/run.sh ldg_top $(SYNTH_DIR)/top ldg_lane
	$(MAKE) --no-print-directory synth-report

# The summary is written whole or not at all, and the target fails unless the clock passes
synth-report:
	rm -f $(SYNTH_DIR)/summary.md
	$(PYTHON) syn/report.py --liberty-dir $(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  --out $(SYNTH_DIR)/summary.md $(foreach unit,lane/ldg_lane top/ldg_top,\
	  $(SYNTH_DIR)/$(unit).WC.timing $(SYNTH_DIR)/$(unit).BC.timing) \
	  $(SYNTH_DIR)/lane/ldg_lane.fanout $(SYNTH_DIR)/top/ldg_top.fanout
