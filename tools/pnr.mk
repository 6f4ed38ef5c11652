# unit by unit layout of the three blocks, settings in pnr/units.mk, pnr/config.mk and
# the unit constraints in pnr/

include pnr/units.mk

PNR_CORES ?= 4
PNR_EQUIV_WALL ?= 3600
PNR_EQUIV_RSS ?= 16
PNR_OUT ?= build/pnr
BUILD ?=

# the block of a unit, its builds and its constraints
PNR_BLOCK = $(if $(filter bcr_eq_%,$(UNIT)),eq,$(if $(filter bcr_tr_%,$(UNIT)),tr,cr))
PNR_BUILDS_cr = $(BUILDS)
PNR_BUILDS_eq = $(EQ_BUILDS)
PNR_BUILDS_tr = $(TR_BUILDS)
PNR_DEFAULT_BUILD_cr = $(if $(filter $(UNIT),$(PNR_L16_UNITS)),l16,prod)
PNR_DEFAULT_BUILD_eq = $(if $(filter $(UNIT),$(PNR_EQ_L16_UNITS)),eq_l16,eq)
PNR_DEFAULT_BUILD_tr = $(if $(filter $(UNIT),$(PNR_TR_L16_UNITS)),tr_l16,tr)
PNR_SDC_cr = bcr_unit.sdc
PNR_SDC_eq = bcr_eq_unit.sdc
PNR_SDC_tr = bcr_tr_unit.sdc
PNR_BLOCK_BUILDS = $(PNR_BUILDS_$(PNR_BLOCK))
PNR_DEFAULT_BUILD = $(PNR_DEFAULT_BUILD_$(PNR_BLOCK))
PNR_BUILD = $(strip $(or $(filter $(BUILD),$(PNR_BLOCK_BUILDS)),$(PNR_DEFAULT_BUILD)))
PNR_SDC_NAME = $(PNR_SDC_$(PNR_BLOCK))
PNR_BOXES = $(PNR_BOXES_$(UNIT))
PNR_PARAMS = $(PNR_PARAMS_$(UNIT))

PNR_FILES = $(FILES_$(PNR_BUILD))
PNR_DIR = $(abspath $(PNR_OUT))/$(PNR_BUILD)/$(UNIT)
PNR_SYNTH = $(PNR_DIR)/synth
PNR_FLOW = $(PNR_DIR)/flow
PNR_EQUIV = $(PNR_DIR)/eq
PNR_CUT = $(PNR_DIR)/cut
# the netlist that layout reads: the synthesized one, or its cut where
# sub-modules are laid out apart
PNR_NETLIST = $(if $(PNR_BOXES),$(PNR_CUT)/$(UNIT).v,$(PNR_SYNTH)/$(UNIT).v)
PNR_RESULTS = $(PNR_FLOW)/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_FLOW)/reports/asap7/$(UNIT)/base
PNR_LOGS = $(PNR_FLOW)/logs/asap7/$(UNIT)/base

PNR_FLOW_VARS = DESIGN_CONFIG=$(CURDIR)/pnr/config.mk UNIT=$(UNIT) \
	WORK_HOME=$(PNR_FLOW) NUM_CORES=$(PNR_CORES) \
	UNIT_NETLIST=$(PNR_NETLIST) UNIT_SDC=$(CURDIR)/pnr/$(PNR_SDC_NAME) \
	UNIT_REPORT_TCL=$(CURDIR)/pnr/corner_report.tcl \
	OPENROAD_EXE=$$(command -v laypnr)

.PHONY: pnr pnr-cr pnr-eq pnr-tr pnr-unit pnr-synth pnr-cut pnr-layout pnr-check pnr-equiv

# every unit runs before the target fails
pnr:
ifeq ($(UNIT),)
	@status=0; for unit in $(PNR_CR_UNITS) $(PNR_EQ_UNITS) $(PNR_TR_UNITS); do \
		$(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; exit $$status
else
	@$(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT)
endif

pnr-cr pnr-eq pnr-tr: pnr-%:
	@status=0; for unit in $(PNR_$(shell echo $* | tr a-z A-Z)_UNITS); do \
		$(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; exit $$status

pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr [UNIT=bcr_name] [BUILD=name]"; exit 2; }
	@test -n "$(PNR_FILES)" || { echo "pnr: no file list for build $(PNR_BUILD)"; exit 2; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory pnr-synth && \
	{ test -z "$(PNR_BOXES)" || $(MAKE) --no-print-directory pnr-cut; } && \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/seconds; \
	if [ $$status = 0 ]; then $(MAKE) --no-print-directory pnr-equiv || status=1; fi; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	exit $$status

pnr-synth:
	@mkdir -p $(PNR_SYNTH)
	UNIT='$(UNIT)' UNIT_FILES='$(PNR_FILES)' UNIT_SDC='pnr/$(PNR_SDC_NAME)' \
	UNIT_BOXES='$(PNR_BOXES)' UNIT_PARAMS='$(PNR_PARAMS)' \
	UNIT_RESET='i_rst_n' UNIT_OUT='$(PNR_SYNTH)' \
	SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(PNR_CORES)' SYNTH_MARGIN='$(SYNTH_MARGIN)' \
	gatesyn tools/synth_unit.tcl > $(PNR_SYNTH)/synth.log 2>&1 || { tail -n 20 $(PNR_SYNTH)/synth.log; exit 1; }

pnr-cut:
	rm -rf $(PNR_CUT)
	python3 pnr/cut_boxes.py --top $(UNIT) --netlist $(PNR_SYNTH)/$(UNIT).v \
		--boxes $(PNR_SYNTH)/ref.v.boxes --modules $(PNR_BOXES) \
		--buffer '$(PNR_FEED_BUFFER)' --out $(PNR_CUT)

# The first call only copies the netlist in. -o then keeps the flow from
# redoing its synthesis step, which it would otherwise do on every call.
pnr-layout:
	rm -rf $(PNR_FLOW)
	$(MAKE) -f $(FLOW_HOME)/Makefile $(PNR_FLOW_VARS) synth \
		> $(PNR_DIR)/layout.log 2>&1 || { tail -n 30 $(PNR_DIR)/layout.log; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile $(PNR_FLOW_VARS) \
		-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
		>> $(PNR_DIR)/layout.log 2>&1 || { tail -n 30 $(PNR_DIR)/layout.log; exit 1; }

# The checker refuses links and inputs in its working folder, so every input
# is copied one folder below it.
PNR_EQUIV_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
PNR_DONT_CARE_KINDS = x undriven full_case parallel_case

pnr-equiv:
	rm -rf $(PNR_EQUIV)
	mkdir -p $(PNR_EQUIV)/in/libs
	cp $(PNR_SYNTH)/ref.v $(PNR_SYNTH)/ref.v.boxes $(PNR_EQUIV)/in/
ifeq ($(PNR_BOXES),)
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQUIV)/in/net.v
else
	python3 pnr/cut_boxes.py --join --cut $(PNR_CUT) --top $(UNIT) \
		--netlist $(PNR_RESULTS)/6_final.v --out $(PNR_EQUIV)/in/net.v
endif
	cp -r $(PNR_SYNTH)/stages $(PNR_EQUIV)/in/stages
	cp $(PNR_EQUIV_LIBS) $(PNR_EQUIV)/in/libs/
	@golden_x=free; \
	for kind in $(PNR_DONT_CARE_KINDS); do \
		if grep -q "^$$kind " $(PNR_SYNTH)/findings.txt; then golden_x=dont_care; fi; \
	done; \
	libs=$$(cd $(PNR_EQUIV) && ls in/libs/* | sed -e "s/.*/'&'/" | paste -sd, -); \
	{ \
		echo "input_paths:"; \
		echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
		echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
		echo "verilog_design1_top: '$(UNIT)'"; \
		echo "verilog_design2_top: '$(UNIT)'"; \
		echo "liberty_files: [$$libs]"; \
		echo "mode: replace"; \
		echo "golden_x: $$golden_x"; \
		echo "coarse_cells: true"; \
		echo "clock: ['i_clk']"; \
		echo "hints: ['in/stages']"; \
		echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
		echo "budget_rss_gb: $(PNR_EQUIV_RSS)"; \
		echo "threads: $(PNR_CORES)"; \
		echo "report_json: 'report.json'"; \
		echo "log_file: 'eq.log'"; \
	} > $(PNR_EQUIV)/job.yaml
	cd $(PNR_EQUIV) && { eqcheck --config job.yaml; echo $$? > exit_code; } 2>&1 | tee eq.out
	@test "$$(cat $(PNR_EQUIV)/exit_code)" = 0

pnr-check:
	@status=0; python3 pnr/check_reports.py --header $(UNIT) $(PNR_DIR) > $(PNR_DIR)/result.txt || status=1; \
	cat $(PNR_DIR)/result.txt; exit $$status
