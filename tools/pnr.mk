# unit by unit layout, settings in pnr/config.mk and pnr/bcr_unit.sdc

PNR_CORES ?= 4
PNR_EQ_WALL ?= 3600
BUILD ?=
PNR_BUILD = $(or $(BUILD),$(if $(filter $(UNIT),$(PNR_L16_UNITS)),l16),prod)

PNR_FILES = $(FILES_$(PNR_BUILD))
PNR_DIR = $(CURDIR)/build/pnr/$(PNR_BUILD)/$(UNIT)
PNR_SYNTH = $(PNR_DIR)/synth
PNR_FLOW = $(PNR_DIR)/flow
PNR_EQ = $(PNR_DIR)/eq
PNR_RESULTS = $(PNR_FLOW)/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_FLOW)/reports/asap7/$(UNIT)/base
PNR_LOGS = $(PNR_FLOW)/logs/asap7/$(UNIT)/base

PNR_FLOW_VARS = DESIGN_CONFIG=$(CURDIR)/pnr/config.mk UNIT=$(UNIT) \
	WORK_HOME=$(PNR_FLOW) NUM_CORES=$(PNR_CORES) \
	UNIT_NETLIST=$(PNR_SYNTH)/$(UNIT).v UNIT_SDC=$(CURDIR)/pnr/bcr_unit.sdc \
	UNIT_REPORT_TCL=$(CURDIR)/pnr/corner_report.tcl \
	OPENROAD_EXE=$$(command -v laypnr)

.PHONY: pnr pnr-unit pnr-synth pnr-layout pnr-check pnr-eq

# every unit runs before the target fails
pnr:
ifeq ($(UNIT),)
	@status=0; for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; exit $$status
else
	@$(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT)
endif

pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr [UNIT=bcr_name] [BUILD=prod|l16]"; exit 2; }
	@test -n "$(PNR_FILES)" || { echo "pnr: no file list for build $(PNR_BUILD)"; exit 2; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory pnr-synth && \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/seconds; \
	if [ $$status = 0 ]; then $(MAKE) --no-print-directory pnr-eq || status=1; fi; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	exit $$status

pnr-synth:
	@mkdir -p $(PNR_SYNTH)
	UNIT='$(UNIT)' UNIT_FILES='$(PNR_FILES)' UNIT_SDC='pnr/bcr_unit.sdc' \
	UNIT_RESET='i_rst_n' UNIT_OUT='$(PNR_SYNTH)' \
	SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(PNR_CORES)' SYNTH_MARGIN='$(SYNTH_MARGIN)' \
	gatesyn tools/synth_unit.tcl > $(PNR_SYNTH)/synth.log 2>&1 || { tail -n 20 $(PNR_SYNTH)/synth.log; exit 1; }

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
PNR_EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
PNR_DONT_CARE_KINDS = x undriven full_case parallel_case

pnr-eq:
	rm -rf $(PNR_EQ)
	mkdir -p $(PNR_EQ)/in/libs
	cp $(PNR_SYNTH)/ref.v $(PNR_SYNTH)/ref.v.boxes $(PNR_EQ)/in/
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/net.v
	cp -r $(PNR_SYNTH)/stages $(PNR_EQ)/in/stages
	cp $(PNR_EQ_LIBS) $(PNR_EQ)/in/libs/
	@golden_x=free; \
	for kind in $(PNR_DONT_CARE_KINDS); do \
		if grep -q "^$$kind " $(PNR_SYNTH)/findings.txt; then golden_x=dont_care; fi; \
	done; \
	libs=$$(cd $(PNR_EQ) && ls in/libs/* | sed -e "s/.*/'&'/" | paste -sd, -); \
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
		echo "budget_wall_s: $(PNR_EQ_WALL)"; \
		echo "threads: $(PNR_CORES)"; \
		echo "report_json: 'report.json'"; \
		echo "log_file: 'eq.log'"; \
	} > $(PNR_EQ)/job.yaml
	cd $(PNR_EQ) && { eqcheck --config job.yaml > eq.out 2>&1; echo $$? > exit_code; }
	@tail -n 5 $(PNR_EQ)/eq.out
	@test "$$(cat $(PNR_EQ)/exit_code)" = 0

pnr-check:
	@status=0; python3 pnr/check_reports.py --header $(UNIT) $(PNR_DIR) > $(PNR_DIR)/result.txt || status=1; \
	cat $(PNR_DIR)/result.txt; exit $$status
