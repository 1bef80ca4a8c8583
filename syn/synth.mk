SYN_BUILD := $(BUILD)/synth
PNR_BUILD := $(BUILD)/pnr

# platform libraries: the slow corner for synthesis, the macros last
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS := $(ASAP7_LIBS)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIBS)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIBS)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
FAST_LIBS := $(subst _SS_,_FF_,$(SLOW_LIBS))
MACRO_NAMES := fakeregfile_32x46 fakeregfile_64x64
MACRO_LIBS := $(addprefix $(ASAP7_LIBS)/,$(addsuffix .lib,$(MACRO_NAMES)))
SYN_LIBS := $(SLOW_LIBS) $(MACRO_LIBS)
PNR_LEFS := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(MACRO_NAMES)))
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_DEFINES := VQ_RAM_MACROS
SYN_SDC := syn/vq_top.sdc syn/unplaced.sdc
# A unit alone carries the loads that the whole design puts on its outputs,
# and its netlist is linked into the whole design as written, with no
# buffers at its ports. The window bank is part of the participant directory
# and the sketch, whose logic loads its outputs, so it keeps the block's
# constraints.
unit_sdc = $(SYN_SDC) $(if $(filter vq_window_bank,$(1)),,syn/unit.sdc)
unit_ports = $(if $(filter vq_window_bank,$(1)),,linked)

# unit tops, each synthesized alone at full size once its source is there
SYN_UNIT_TOPS := vq_port vq_front vq_sequencer vq_order_table vq_book vq_window_bank vq_pdir \
  vq_sketch vq_heavy vq_pattern vq_alert vq_csr vq_throttle
unit_dir = $(patsubst %/,%,$(dir $(firstword $(wildcard rtl/*/$(1).sv))))
SYN_FOUND := $(foreach top,$(SYN_UNIT_TOPS),$(if $(call unit_dir,$(top)),$(top)))
SYN_TOP_READY := $(if $(filter-out $(SYN_FOUND),$(SYN_UNIT_TOPS)),,vq_top)

.PHONY: synth synth-units synth-top synth-vq_top pnr $(addprefix synth-,$(SYN_UNIT_TOPS))

synth: $(addprefix synth-,$(SYN_FOUND) $(SYN_TOP_READY))
	@$(call synth_table,$(SYN_FOUND) $(SYN_TOP_READY))
	@[ -n "$(SYN_TOP_READY)" ] || { echo "vq_top not synthesized, no source yet for: $(filter-out $(SYN_FOUND),$(SYN_UNIT_TOPS))"; exit 1; }

synth-units: $(addprefix synth-,$(SYN_FOUND))
	@$(call synth_table,$(SYN_FOUND))

# file list of one unit with a size package: the shared library and window
# bank, then the unit's own list
unit_filelist = printf '%s\n' rtl/pkg/$(2)/vq_cfg_pkg.sv rtl/pkg/vq_pkg.sv '-f rtl/lib/lib.f' \
  $(foreach list,$(sort $(wildcard rtl/window/window.f $(call unit_dir,$(1))/*.f)),'-f $(list)')

# one unit with the full-size package
define synth_unit
synth-$(1):
	@mkdir -p $(SYN_BUILD)
	@$(call unit_filelist,$(1),full) > $(SYN_BUILD)/$(1).f
	@echo "synthesis: $(1)"
	@$$(call synth_run,$(1),$(SYN_BUILD)/$(1).f,$(SYN_BUILD)/$(1),$(call unit_sdc,$(1)),$(SYN_DEFINES),$(SYN_DONT_USE),$(SYN_LIBS),$(JOBS),,,$(call unit_ports,$(1)))
endef
$(foreach top,$(SYN_FOUND),$(eval $(call synth_unit,$(top))))

# The whole design is built from the units' own netlists, because a flat run
# of vq_top at full size needs more than the machine's 24 GB. The top's own
# logic is synthesized with every unit top as a black box, and the top is
# then timed as written, with the units' netlists linked in.
SYN_TOP_GLUE := $(SYN_BUILD)/vq_top_glue
synth_whole = @echo "synthesis: vq_top from the unit netlists"; \
  $(call synth_run,vq_top,$(FULL_F),$(SYN_TOP_GLUE),$(SYN_SDC),$(SYN_DEFINES),$(SYN_DONT_USE),$(SYN_LIBS),$(JOBS),,$(SYN_UNIT_TOPS)) && \
  $(call time_run,vq_top,$(SYN_BUILD)/vq_top,$(SYN_SDC),$(SYN_LIBS),$(JOBS),$(SYN_TOP_GLUE)/vq_top.v \
    $(foreach top,$(filter-out vq_window_bank,$(SYN_UNIT_TOPS)),$(SYN_BUILD)/$(top)/$(top).v))

synth-top:
	$(synth_whole)

synth-vq_top: $(addprefix synth-,$(SYN_FOUND))
	$(synth_whole)

# results table of the tops given, from their summaries; a missing figure fails
synth_table = set -e; table=$(SYN_BUILD)/summary.txt; \
  printf '%-16s %9s %9s %11s %7s %9s %9s %9s\n' top cells registers area macros core mac0 mac1 > $$table; \
  for top in $(1); do \
    summary=$(SYN_BUILD)/$$top/summary.txt; \
    [ -f $$summary ] || { echo "no summary for $$top"; exit 1; }; \
    awk -v top=$$top '{ value[$$1] = $$2 } END { \
      if (!("cells" in value) || !("area" in value) || !("macros" in value) || !("slack_core" in value)) { \
        print "incomplete summary for " top > "/dev/stderr"; exit 1 } \
      mac0 = ("slack_mac0" in value) ? value["slack_mac0"] : (("slack_mac" in value) ? value["slack_mac"] : "-"); \
      mac1 = ("slack_mac1" in value) ? value["slack_mac1"] : "-"; \
      printf "%-16s %9s %9s %11s %7s %9s %9s %9s\n", top, value["cells"], value["registers"], \
        value["area"], value["macros"], value["slack_core"], mac0, mac1 }' $$summary >> $$table; \
  done; \
  cat $$table

# layout of the reduced build; PNR_TOP=<unit top> lays out one unit alone
PNR_TOP ?= vq_top
PNR_SYN := $(PNR_BUILD)/synth/$(PNR_TOP)
PNR_FLOW := $(PNR_BUILD)/flow
PNR_RESULTS := $(PNR_FLOW)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS := $(PNR_FLOW)/reports/asap7/$(PNR_TOP)/base
PNR_LOGS := $(PNR_FLOW)/logs/asap7/$(PNR_TOP)/base
PNR_VARIABLES := DESIGN_NAME=$(PNR_TOP) NUM_CORES=$(JOBS)
PNR_GATES := $(PNR_BUILD)/gates
PNR_GATE_TEST := smoke

# the merge stays a module so that the testbench finds its output in the netlist
PNR_KEEP := $(if $(filter vq_top,$(PNR_TOP)),vq_front)

# cell models for the netlist from unknown values, without delays
GATE_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
PNR_CLOCKS = $(sort $(shell sed -n 's/^ *input \([a-z0-9_]*clk_i\);/\1/p' $(PNR_SYN)/$(PNR_TOP).v))

.PHONY: pnr-synth pnr-layout pnr-check pnr-equiv pnr-gates pnr-reset

PNR_NETLIST := $(PNR_SYN)/$(PNR_TOP).v

# layout at both corners, the checks of the routed netlist, and for vq_top
# the synthesized netlist in simulation. make pnr synthesizes afresh and runs
# every check even after one fails; the other targets reuse the netlist, and
# the flow redoes only the stages that are out of date.
pnr: pnr-synth
	@$(MAKE) -k --no-print-directory pnr-check pnr-equiv $(if $(filter vq_top,$(PNR_TOP)),pnr-gates pnr-reset)

$(PNR_NETLIST):
	@$(MAKE) --no-print-directory pnr-synth

pnr-synth:
	@mkdir -p $(PNR_BUILD)/synth
	@$(if $(filter vq_top,$(PNR_TOP)),cp $(REDUCED_F) $(PNR_SYN).f,$(call unit_filelist,$(PNR_TOP),reduced) > $(PNR_SYN).f)
	@echo "synthesis, reduced build: $(PNR_TOP)"
	@$(call synth_run,$(PNR_TOP),$(PNR_SYN).f,$(PNR_SYN),$(SYN_SDC),$(SYN_DEFINES),$(SYN_DONT_USE),$(SYN_LIBS),$(JOBS),$(PNR_KEEP))

# The flow's make would redo every stage from its copy of the netlist, so
# that copy is marked old while it matches the netlist and constraints.
PNR_COPIES := $(addprefix $(PNR_FLOW)/results/asap7/$(PNR_TOP)/base/1_2_yosys.,v sdc)

pnr-layout: $(PNR_NETLIST)
	@mkdir -p $(PNR_FLOW)
	keep=; if cmp -s $(PNR_NETLIST) $(word 1,$(PNR_COPIES)) && cmp -s syn/vq_top.sdc $(word 2,$(PNR_COPIES)); then \
	  keep="$(addprefix -o ,$(PNR_COPIES:$(PNR_FLOW)/%=%))"; fi; \
	$(call pnr_run,$(PNR_FLOW),$(abspath syn/config.mk),$(PNR_NETLIST),$(PNR_VARIABLES) $$keep,finish)

pnr-check: pnr-layout
	@echo "routed design at both corners: $(PNR_TOP)"
	@$(call pnr_check,$(PNR_RESULTS),$(PNR_BUILD)/check/$(PNR_TOP),$(PNR_LEFS),$(SLOW_LIBS) $(MACRO_LIBS),$(FAST_LIBS) $(MACRO_LIBS))

# the routed netlist against the RTL, guided by the stages of synthesis
pnr-equiv: pnr-layout
	@echo "equivalence of the routed netlist: $(PNR_TOP)"
	@$(call equiv_run,$(PNR_TOP),$(PNR_SYN).f,$(SYN_DEFINES),$(PNR_RESULTS)/6_final.v,$(PNR_BUILD)/equiv/$(PNR_TOP),$(SYN_LIBS),$(PNR_CLOCKS),$(PNR_SYN)/stages)

# One top-level test on the synthesized netlist, with the testbench's own
# recipe. The netlist has no wires named merge_valid and merge_slot, which
# the testbench watches, so the copy under test gets both, driven from the
# ports of the kept front end.
pnr-gates: $(PNR_NETLIST)
	@mkdir -p $(PNR_GATES)
	@sed '/^module vq_top(/,/^endmodule/ s/^endmodule/  wire merge_valid;\n  vq_pkg::vq_slot_t merge_slot;\n  assign merge_valid = u_front.merge_valid_o;\n  assign merge_slot = u_front.merge_slot_o;\nendmodule/' \
	  $(PNR_NETLIST) > $(PNR_GATES)/vq_top.v
	@{ echo -nospecify; echo +define+VQ_NETLIST; echo -Irtl/lib; echo rtl/pkg/reduced/vq_cfg_pkg.sv; echo rtl/pkg/vq_pkg.sv; echo '-f rtl/lib/macros/macros.f'; \
	  printf '%s\n' $(GATE_MODELS) $(PNR_GATES)/vq_top.v; grep -v -e '^-f rtl/' -e 'vq_tb_reloc_watch' $(TB_REDUCED_F); } > $(PNR_GATES)/tb.f
	@echo "top-level test on the netlist: $(PNR_GATE_TEST)"
	@$(MAKE) --no-print-directory test-top-$(PNR_GATE_TEST) TB_REDUCED_F=$(PNR_GATES)/tb.f TOP_BUILD=$(PNR_GATES)

# the netlist from unknown values through reset
pnr-reset: $(PNR_NETLIST)
	@mkdir -p $(PNR_GATES)
	@{ echo -nospecify; echo '-f rtl/lib/macros/macros.f'; printf '%s\n' $(GATE_MODELS) $(PNR_SYN)/$(PNR_TOP).v; \
	  echo syn/vq_reset_check.sv; } > $(PNR_GATES)/reset.f
	@echo "netlist from unknown values through reset: $(PNR_TOP)"
	@$(call sim_run,$(PNR_GATES)/reset.f,vq_reset_check,1,) > $(PNR_GATES)/reset.log 2>&1 || \
	  { tail -n 20 $(PNR_GATES)/reset.log; exit 1; }
	@tail -n 1 $(PNR_GATES)/reset.log
