# layout of every unit of the vector unit by the stock flow; jv_fma runs as one
# of its sixteen identical lanes, and jv_sched and jv_rename at the reduced size
# of PNR_REDUCED_DEFINES
.PHONY: pnr pnr-report

PNR_UNITS   ?= jv_issue jv_rename jv_sched jv_vrf jv_fma_lane jv_cvt jv_vmem jv_csr
PNR_BUILD   := $(abspath $(BUILD))/pnr
PNR_CORES   ?= 4
PNR_REDUCED_DEFINES ?= -D JV_CTX_N=2 -D JV_PREG_N=96 -D JV_LANE_N=4

pnr_utilization = $(if $(pnr_die_$(1)),,$(or $(pnr_utilization_$(1)),50))
pnr_density     = $(or $(pnr_density_$(1)),0.60)

# jv_vrf has its macros placed by syn/pnr/jv_vrf_place.tcl, which also puts
# every port at the end of its channel, one pin per M5 track
pnr_die_jv_vrf       := 0 0 147.42 149.04
pnr_core_jv_vrf      := 2.16 2.16 145.26 146.88
pnr_placement_jv_vrf := $(abspath syn/pnr/jv_vrf_place.tcl)
pnr_pin_args_jv_vrf  := -min_distance 1 -min_distance_in_tracks
pnr_macros_jv_vrf      := fakeregfile_64x64
pnr_macros_jv_vmem     := fakeregfile_64x64
pnr_macros_jv_rename   := fakeregfile_64x64
pnr_macros_jv_sched    := fakeregfile_64x64
pnr_defines_jv_sched   = $(PNR_REDUCED_DEFINES)
pnr_defines_jv_rename  = $(PNR_REDUCED_DEFINES)

# jv_sched is spread out because at 50% and 0.60 its detailed route stalled on
# pin-access violations in M2 and M3, while M4 to M7 were 15% used or less
pnr_utilization_jv_sched := 40
pnr_density_jv_sched     := 0.45

pnr:
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	bash syn/pnr/report.sh $(PNR_UNITS) || status=1; \
	exit $$status

# rtl.txt names the commit that the netlist was synthesized from
pnr-%:
	mkdir -p $(PNR_BUILD)/$*
	{ echo "commit $$(git rev-parse HEAD)"; echo "rtl tree $$(git rev-parse HEAD:rtl)"; \
	  git diff --quiet HEAD -- rtl && echo "rtl clean" || echo "rtl modified"; \
	  echo "defines $(pnr_defines_$*)"; } > $(PNR_BUILD)/$*/rtl.next
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(PNR_BUILD)/$* NUM_CORES=$(PNR_CORES) JV_ROOT=$(CURDIR) JV_UNIT=$* \
	  JV_MACROS="$(pnr_macros_$*)" JV_DEFINES="$(pnr_defines_$*)" \
	  JV_UTILIZATION=$(call pnr_utilization,$*) JV_DENSITY=$(call pnr_density,$*) \
	  JV_DIE_AREA="$(pnr_die_$*)" JV_CORE_AREA="$(pnr_core_$*)" \
	  JV_MACRO_PLACEMENT="$(pnr_placement_$*)" JV_PIN_ARGS="$(pnr_pin_args_$*)" \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	cd $(PNR_BUILD)/$* && if [ results/asap7/$*/base/1_2_yosys.v -nt rtl.txt ]; then \
	  mv rtl.next rtl.txt; else rm rtl.next; fi

pnr-report:
	bash syn/pnr/report.sh $(PNR_UNITS)
