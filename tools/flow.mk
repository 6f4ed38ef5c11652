FILES_prod := rtl/bcr.f
FILES_l16 := rtl/bcr_l16.f
FILES_n256 := rtl/bcr_n256.f
FILES_m4 := rtl/bcr_m4.f
FILES_m64 := rtl/bcr_m64.f
FILES_eq := rtl/bcr_eq.f
FILES_eq_l16 := rtl/bcr_eq_l16.f
FILES_eq_k3 := rtl/bcr_eq_k3.f
FILES_eq_k15 := rtl/bcr_eq_k15.f
FILES_eq_t256 := rtl/bcr_eq_t256.f
FILES_eq_m4 := rtl/bcr_eq_m4.f
FILES_tr := rtl/bcr_tr.f
FILES_tr_l16 := rtl/bcr_tr_l16.f
FILES_tr_w32 := rtl/bcr_tr_w32.f
FILES_tr_d32 := rtl/bcr_tr_d32.f
MODELS_F := dv/models/models.f

# macro models: the bcr_ ones are helpers, the rest are the platform's macros
MODELS := $(shell sed -e 's://.*::' $(MODELS_F))
MACROS := $(filter-out bcr_%,$(basename $(notdir $(MODELS))))
LINT_BUILD ?= prod
RTL_LISTED := $(shell sed -e 's://.*::' $(FILES_prod) rtl/bcr_eq*.f rtl/bcr_tr*.f | grep -o 'rtl/[^ ]*\.sv')

VERILATOR_LINT := verilator --lint-only -Wall lint/verilator.vlt
SLANG_LINT := slang -Wextra -Werror -f lint/slang.f
GATESYN_ELAB := gatesyn lint --rules chip --no-latches \
	$(addprefix --ours ,$(MODELS)) $(addprefix --blackbox ,$(MACROS))

define lint_build
echo "== lint $(1): verilator"; \
$(VERILATOR_LINT) -f $(FILES_$(1)) -f $(MODELS_F) --top-module $(2) || status=1; \
echo "== lint $(1): slang"; \
$(SLANG_LINT) -q -f $(FILES_$(1)) -f $(MODELS_F) --top $(2) || status=1;
endef

# a source under rtl/ that neither block's lists name fails the lint
check_listed = missing="$(filter-out $(RTL_LISTED),$(wildcard rtl/*.sv))"; \
	if [ -n "$$missing" ]; then echo "not in the file lists: $$missing"; status=1; fi;

.PHONY: $(addprefix lint-,$(BUILDS) $(EQ_BUILDS) $(TR_BUILDS))

# every build of both blocks is linted before the target fails, as many builds at a time as the
# process may use cores (nproc follows the CPU affinity), the largest first, each build's output
# in one piece
LINT_JOBS ?= $(shell nproc)

lint:
	@$(MAKE) --no-print-directory -k -j $(LINT_JOBS) --output-sync=target LINT_LISTED=done \
	lint-listed $(addprefix lint-,$(EQ_BUILDS) $(TR_BUILDS) $(BUILDS))

.PHONY: lint-listed
lint-listed:
	@status=0; $(check_listed) exit $$status

# a build linted alone also checks the file lists
$(addprefix lint-,$(BUILDS)): lint-%:
	@status=0; $(if $(LINT_LISTED),,$(check_listed)) $(call lint_build,$*,bcr_top) exit $$status

$(addprefix lint-,$(EQ_BUILDS)): lint-%:
	@status=0; $(if $(LINT_LISTED),,$(check_listed)) $(call lint_build,$*,bcr_eq_top) exit $$status

$(addprefix lint-,$(TR_BUILDS)): lint-%:
	@status=0; $(if $(LINT_LISTED),,$(check_listed)) $(call lint_build,$*,bcr_tr_top) exit $$status

lint-unit:
	@test -n "$(UNIT)" || { echo "usage: make lint-unit UNIT=bcr_name [LINT_BUILD=prod]"; exit 2; }
	@status=0; $(call lint_build,$(LINT_BUILD),$(UNIT)) exit $$status

# the Verilator builds always carry line, branch and user coverage for make coverage
COVERAGE ?= 1

# the equalizer's top-level builds take several minutes each on a loaded machine
BUILD_TIMEOUT ?= 2400

# the accuracy tests run some 40,000 cycles of the production build and took up to 271 s on a
# loaded machine
TEST_TIMEOUT ?= 900

# Bursa-TR is measured for coverage in its 16-lane build, so CI leaves the Verilator runs of its
# other builds, the production ones included, to make test-verilator
TR_VERILATOR_LATER := tr/top tr/top_w32 tr/top_d32 tr/unit/*/d32 tr/unit/ingress/[!l]* \
	tr/unit/egress/[!l]* tr/unit/regs/[!l]* tr/unit/interp/[!l]* tr/unit/timing/[!l]* \
	tr/targets/latency tr/targets/level tr/targets/endtoend_short tr/targets/w32 tr/targets/d32

# the test folders whose Verilator runs make test (and so CI) leaves to make test-verilator, for
# the time their builds take on a small machine: the chain and every build of a unit or top level
# other than the production one. make test runs their tests in the team simulator.
VERILATOR_LATER := chain chain3 top_* eq/top_* unit/*/l16 unit/*/m4 unit/*/m64 unit/*/n256 \
	eq/unit/*/k3 eq/unit/*/k15 eq/unit/*/l16 eq/unit/*/m4 $(TR_VERILATOR_LATER)


test:
	python3 tools/run_tests.py --sim $(SIM) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) --build $(TEST_BUILD) $(if $(filter 1,$(COVERAGE)),--coverage) $(if $(TESTS),,$(foreach later,$(VERILATOR_LATER),--skip 'verilator:$(later)')) $(TESTS)

# outside CI: the tests of the long.txt files beside the tests.txt files (the 200-burst accuracy
# points and sweeps of both blocks) in both simulators, and the Verilator runs that make test leaves
# out; each in a build folder of its own, without coverage
TEST_LONG_BUILD ?= build/tests-long
TEST_VERILATOR_BUILD ?= build/tests-verilator
TEST_LONG_TIMEOUT ?= 1800

test-long:
	python3 tools/run_tests.py --long --sim $(SIM) --timeout $(TEST_LONG_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) --build $(TEST_LONG_BUILD) $(TESTS)

test-verilator:
	python3 tools/run_tests.py --sim verilator --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) --build $(TEST_VERILATOR_BUILD) $(or $(TESTS),$(foreach later,$(VERILATOR_LATER),'$(later)'))

# outside CI: the Bursa-TR detection, timing accuracy and end-to-end targets, in seeded parts of
# the production build in the team simulator, which dv/tr/targets/trsum.py adds into the figures;
# the sum fails on a missing part even where the runner already has
TR_TARGETS_BUILD ?= build/tr-targets
TR_TARGETS_TIMEOUT ?= 3600

.PHONY: tr-targets

tr-targets:
	python3 tools/run_tests.py --long --sim poppy --timeout $(TR_TARGETS_TIMEOUT) --build $(TR_TARGETS_BUILD) tr/targets; \
	status=$$?; python3 dv/tr/targets/trsum.py $(TR_TARGETS_BUILD)/poppy/tr/targets && exit $$status

# outside CI: the production build of the three blocks in a chain, in the team simulator, which
# builds and runs in one command, so the time limit covers both
CHAIN_PROD_BUILD ?= build/chain-prod
CHAIN_PROD_TIMEOUT ?= 5400

.PHONY: chain-prod

chain-prod:
	python3 tools/run_tests.py --long --sim poppy --timeout $(CHAIN_PROD_TIMEOUT) --build $(CHAIN_PROD_BUILD) chain3_prod

# coverage of rtl/ and the cover points from the coverage.dat of every Verilator test
coverage:
	python3 dv/coverage/report.py --data $(TEST_BUILD)/verilator --min 90

# proofs, the CI set and the full depths
formal:
	formal/run.sh ci

formal-full:
	formal/run.sh full

elab:
	$(GATESYN_ELAB) --top bcr_top -f $(FILES_prod)
	$(GATESYN_ELAB) --top bcr_eq_top -f $(FILES_eq)
	$(GATESYN_ELAB) --top bcr_tr_top -f $(FILES_tr)

# mutants
MUTANT_SIM := poppy
MUTANT_ELAB := poppy elab --top tb -f
MUTANT_ASSERT := \[ProcAssertFail\]
MUTANT_ARGS ?=

mutants:
	python3 dv/mutants/run.py --sim $(MUTANT_SIM) --elab "$(MUTANT_ELAB)" \
		--assert-pattern '$(MUTANT_ASSERT)' $(MUTANT_ARGS)

# synthesis of the production build, settings in syn/synth.mk
include syn/synth.mk

SYNTH_THREADS ?= 4

SYNTH_ENV = SYNTH_TOP='$(SYNTH_TOP)' SYNTH_FILES='$(SYNTH_FILES)' SYNTH_SDC='$(SYNTH_SDC)' \
	SYNTH_RESET='$(SYNTH_RESET)' SYNTH_UNITS='$(SYNTH_UNITS)' \
	SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_MARGIN='$(SYNTH_MARGIN)' \
	SYNTH_EFFORT='$(SYNTH_EFFORT)'

# the equalizer's settings over those of Bursa-CR
SYNTH_EQ_ENV = $(SYNTH_ENV) SYNTH_TOP='$(SYNTH_EQ_TOP)' SYNTH_FILES='$(SYNTH_EQ_FILES)' \
	SYNTH_SDC='$(SYNTH_EQ_SDC)' SYNTH_UNITS='$(SYNTH_EQ_UNITS)' SYNTH_BUILT_ONCE='$(SYNTH_EQ_BUILT_ONCE)' \
	SYNTH_KEEPS='$(SYNTH_EQ_KEEPS)' SYNTH_EFFORT='$(SYNTH_EQ_EFFORT)'

SYNTH_TR_ENV = $(SYNTH_ENV) SYNTH_TOP='$(SYNTH_TR_TOP)' SYNTH_FILES='$(SYNTH_TR_FILES)' \
	SYNTH_SDC='$(SYNTH_TR_SDC)' SYNTH_UNITS='$(SYNTH_TR_UNITS)' SYNTH_BUILT_ONCE='$(SYNTH_TR_BUILT_ONCE)' \
	SYNTH_KEEPS='$(SYNTH_TR_KEEPS)' SYNTH_EFFORT='$(SYNTH_TR_EFFORT)'

.PHONY: synth-cr synth-eq synth-tr

# the three blocks, each into its own folder
synth: synth-cr synth-eq synth-tr

synth-cr:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(SYNTH_OUT)
	$(SYNTH_ENV) SYNTH_OUT='$(SYNTH_OUT)' \
	gatesyn tools/synth.tcl 2> $(SYNTH_OUT)/synth.log || { tail -n 20 $(SYNTH_OUT)/synth.log; exit 1; }

synth-eq:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(SYNTH_EQ_OUT)
	@start=$$(date +%s); \
	$(SYNTH_EQ_ENV) SYNTH_OUT='$(SYNTH_EQ_OUT)' \
	gatesyn tools/synth.tcl 2> $(SYNTH_EQ_OUT)/synth.log || { tail -n 20 $(SYNTH_EQ_OUT)/synth.log; exit 1; }; \
	echo "synth-eq: $$(( $$(date +%s) - start )) s"

synth-tr:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(SYNTH_TR_OUT)
	@start=$$(date +%s); \
	$(SYNTH_TR_ENV) SYNTH_OUT='$(SYNTH_TR_OUT)' \
	gatesyn tools/synth.tcl 2> $(SYNTH_TR_OUT)/synth.log || { tail -n 20 $(SYNTH_TR_OUT)/synth.log; exit 1; }; \
	echo "synth-tr: $$(( $$(date +%s) - start )) s"

# gate-level simulation, settings in dv/gate/gate.mk: the build synthesized with the settings
# above, its modules renamed, and one top-level test run on it from X with +x_checks
include dv/gate/gate.mk

.PHONY: gate gate-sim

gate:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 2; }
	@rm -rf $(GATE_OUT) && mkdir -p $(GATE_OUT)/synth
	@start=$$(date +%s); \
	$(SYNTH_ENV) SYNTH_OUT='$(GATE_OUT)/synth' SYNTH_DEFINES='$(GATE_DEFINES)' SYNTH_TIMING=report \
	gatesyn tools/synth.tcl > $(GATE_OUT)/synth/synth.out 2> $(GATE_OUT)/synth/synth.log \
	|| { tail -n 20 $(GATE_OUT)/synth/synth.out $(GATE_OUT)/synth/synth.log; exit 1; }; \
	echo "gate: synthesis took $$(( $$(date +%s) - start )) s"
	python3 dv/gate/rename.py --suffix $(GATE_SUFFIX) $(GATE_OUT)/synth/bcr_top.v $(GATE_NETLIST)
	@$(MAKE) --no-print-directory gate-sim

# the simulation alone, of GATE_NETLIST
gate-sim:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 2; }
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make gate"; exit 2; }
	@test $(words $(filter-out %/empty.v,$(GATE_CELL_MODELS))) -gt 0 \
	|| { echo "gate: no cell models in $(ASAP7_MODEL_DIR)"; exit 2; }
	@for model in $(GATE_CELL_MODELS); do test -f $$model || { echo "gate: no $$model"; exit 2; }; done
	@rm -rf $(GATE_RUN) && mkdir -p $(GATE_RUN)
	@line=$$(awk -F'|' '{ name = $$1; gsub(/ /, "", name) } name == "$(GATE_TEST)" { print $$3 }' $(GATE_TESTS)); \
	test -n "$$line" || { echo "gate: no test $(GATE_TEST) in $(GATE_TESTS)"; exit 2; }; \
	BUILD=$(GATE_RUN) sh -c "$$line" > $(GATE_RUN)/vectors.log 2>&1 \
	|| { cat $(GATE_RUN)/vectors.log; echo "gate: the vectors of $(GATE_TEST) were not written"; exit 1; }
	@start=$$(date +%s); \
	poppy sim -nospecify --timescale 1ns/1ps $(addprefix +define+,$(GATE_DEFINES)) -f dv/gate/sim.f $(GATE_CELL_MODELS) $(GATE_NETLIST) \
		--top tb --seed 1 --cache $(GATE_RUN)/cache \
		+name=gate_$(GATE_TEST) +build=$(GATE_RUN) +x_checks +skip_latency $(GATE_ARGS) > $(GATE_RUN)/test.log 2>&1; \
	status=$$?; \
	echo "gate: simulation took $$(( $$(date +%s) - start )) s, log $(GATE_RUN)/test.log"; \
	grep -E '^(PASS|FAIL|ERROR) ' $(GATE_RUN)/test.log | head -n 20; \
	test $$status -eq 0 && grep -q '^PASS gate_$(GATE_TEST) ' $(GATE_RUN)/test.log

# the same for Bursa-EQ: the build of make synth-eq, renamed, and one of its top-level tests from X
.PHONY: gate-eq gate-eq-sim

gate-eq:
	@test -n "$(FLOW_HOME)" || { echo "gate-eq: FLOW_HOME is not set"; exit 2; }
	@rm -rf $(GATE_EQ_OUT) && mkdir -p $(GATE_EQ_OUT)/synth
	@start=$$(date +%s); \
	$(SYNTH_EQ_ENV) SYNTH_OUT='$(GATE_EQ_OUT)/synth' SYNTH_DEFINES='$(GATE_EQ_DEFINES)' SYNTH_TIMING=report \
	gatesyn tools/synth.tcl > $(GATE_EQ_OUT)/synth/synth.out 2> $(GATE_EQ_OUT)/synth/synth.log \
	|| { tail -n 20 $(GATE_EQ_OUT)/synth/synth.out $(GATE_EQ_OUT)/synth/synth.log; exit 1; }; \
	echo "gate-eq: synthesis took $$(( $$(date +%s) - start )) s"
	python3 dv/gate/rename.py --suffix $(GATE_SUFFIX) $(GATE_EQ_OUT)/synth/bcr_eq_top.v $(GATE_EQ_NETLIST)
	@$(MAKE) --no-print-directory gate-eq-sim

# the simulation alone, of GATE_EQ_NETLIST
gate-eq-sim:
	@test -n "$(FLOW_HOME)" || { echo "gate-eq: FLOW_HOME is not set"; exit 2; }
	@test -f $(GATE_EQ_NETLIST) || { echo "gate-eq: no netlist $(GATE_EQ_NETLIST), run make gate-eq"; exit 2; }
	@test $(words $(filter-out %/empty.v,$(GATE_CELL_MODELS))) -gt 0 \
	|| { echo "gate-eq: no cell models in $(ASAP7_MODEL_DIR)"; exit 2; }
	@for model in $(GATE_CELL_MODELS); do test -f $$model || { echo "gate-eq: no $$model"; exit 2; }; done
	@rm -rf $(GATE_EQ_RUN) && mkdir -p $(GATE_EQ_RUN)
	@line=$$(awk -F'|' '{ name = $$1; gsub(/ /, "", name) } name == "$(GATE_EQ_TEST)" { print $$3 }' $(GATE_EQ_TESTS)); \
	test -n "$$line" || { echo "gate-eq: no test $(GATE_EQ_TEST) in $(GATE_EQ_TESTS)"; exit 2; }; \
	BUILD=$(GATE_EQ_RUN) sh -c "$$line" > $(GATE_EQ_RUN)/vectors.log 2>&1 \
	|| { cat $(GATE_EQ_RUN)/vectors.log; echo "gate-eq: the vectors of $(GATE_EQ_TEST) were not written"; exit 1; }
	@start=$$(date +%s); \
	poppy sim -nospecify --timescale 1ns/1ps $(addprefix +define+,$(GATE_EQ_DEFINES)) -f dv/gate/sim_eq.f $(GATE_CELL_MODELS) $(GATE_EQ_NETLIST) \
		--top tb --seed 1 --cache $(GATE_EQ_RUN)/cache \
		+name=gate_eq_$(GATE_EQ_TEST) +build=$(GATE_EQ_RUN) +x_checks $(GATE_ARGS) > $(GATE_EQ_RUN)/test.log 2>&1; \
	status=$$?; \
	echo "gate-eq: simulation took $$(( $$(date +%s) - start )) s, log $(GATE_EQ_RUN)/test.log"; \
	grep -E '^(PASS|FAIL|ERROR|gate:) ' $(GATE_EQ_RUN)/test.log | head -n 20; \
	test $$status -eq 0 && grep -q '^PASS gate_eq_$(GATE_EQ_TEST) ' $(GATE_EQ_RUN)/test.log \
	&& grep -q '^gate: control outputs known in [1-9][0-9]* cycles after reset, unknown in 0$$' $(GATE_EQ_RUN)/test.log

# unit by unit layout
include tools/pnr.mk
