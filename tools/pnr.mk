# PLACE AND ROUTE
# The stock OpenROAD-flow-scripts flow runs on laypnr, which takes OpenROAD's
# commands. The flow's make gets the netlist and SDC already copied into its
# results folder and is told that they are up to date (-o), so that it
# synthesizes nothing of its own.
PNR_EXE := laypnr
PNR_THREADS ?= 4

# Top $(5) of build $(1) in work folder $(2) from netlist $(3); $(4) is the results folder
define place_and_route
	@if [ -z "$(FLOW_HOME)" ]; then echo "FLOW_HOME is not set, so the flow cannot be found"; exit 1; fi
	@command -v $(PNR_EXE) > /dev/null || { echo "error: $(PNR_EXE) is not installed"; exit 1; }
	@mkdir -p $(4)
	cp $(3) $(4)/1_2_yosys.v
	cp $(PNR_SDC) $(4)/1_2_yosys.sdc
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(2)) PNR_BUILD=$(1) PNR_TOP=$(5) \
		SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$$(command -v $(PNR_EXE)) \
		NUM_CORES=$(PNR_THREADS) \
		-o $(abspath $(4))/1_2_yosys.v -o $(abspath $(4))/1_2_yosys.sdc \
		finish > $(2)/layout.log 2>&1 \
		|| { tail -n 30 $(2)/layout.log; echo "layout of $(1) failed, see $(2)/layout.log"; exit 1; }
endef

# EQUIVALENCE
# gatesyn writes the RTL of top $(5) of build $(1) as the reference, with the macros as
# boxes that are compared at their pins, and eqcheck proves routed netlist $(3)
# against it, guided by the stages of synthesis in $(4). eqcheck runs in work
# folder $(2), which must be no symbolic link, with its inputs in in/ below it.
# Where the reference holds x (an index past an end, an undriven net or a
# case without a default), any value of the netlist passes there
# (golden_x: dont_care), and the pass line says so. Only exit status 0
# passes: 2 is no answer.
EQ_BUDGET_S ?= 5400
EQ_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS = $(EQ_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(EQ_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(EQ_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(EQ_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(EQ_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(foreach m,fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46,$(EQ_LIB_DIR)/$(m).lib)

define check_equivalence
	@command -v eqcheck > /dev/null || { echo "error: eqcheck is not installed"; exit 1; }
	@[ -d $(4) ] || { echo "the stages of synthesis ($(4)) are missing"; exit 1; }
	rm -rf $(2)
	mkdir -p $(2)/in
	gatesyn ref --top $(5) $(addprefix --lib ,$(EQ_LIBS)) -D $(ASAP7_DEFINE) -f $(FILELIST_$(1)) \
		-o $(2)/in/ref.v --findings $(2)/in/ref.findings > $(2)/ref.log 2>&1 \
		|| { tail -n 20 $(2)/ref.log; echo "the reference of $(5) ($(1)) could not be written"; exit 1; }
	cp $(3) $(2)/in/netlist.v
	cp -r $(4) $(2)/in/stages
	@golden_x=free; grep -qE '^(x|undriven|full_case|parallel_case) ' $(2)/in/ref.findings && golden_x=dont_care; \
	{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(5)'"; \
	   echo "verilog_design2_top: '$(5)'"; \
	   echo "liberty_files: [$(EQ_LIB_LIST)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: $$golden_x"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_THREADS)"; \
	   echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	   echo "report_json: report.json"; } > $(2)/job.yaml
	cd $$(realpath $(2)) && eqcheck --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	tail -n 3 eqcheck.log; \
	case $$rc in 0) echo "equivalence of $(5) ($(1)): proved";; \
		2) echo "equivalence of $(5) ($(1)): no answer, see $(2)/eqcheck.log"; exit 1;; \
		*) echo "equivalence of $(5) ($(1)): failed (exit $$rc), see $(2)/eqcheck.log"; exit 1;; esac
endef
comma := ,
empty :=
space := $(empty) $(empty)
EQ_LIB_LIST = $(subst $(space),$(comma)$(space),$(foreach l,$(EQ_LIBS),'$(l)'))

# GATE-LEVEL SIMULATION
# A netlist runs from X with the platform's cell models, without their timing.
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_FLAGS := -nospecify
