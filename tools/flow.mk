FILES_prod := rtl/bcr.f
FILES_l16 := rtl/bcr_l16.f
FILES_n256 := rtl/bcr_n256.f
FILES_m4 := rtl/bcr_m4.f
FILES_m64 := rtl/bcr_m64.f
MODELS_F := dv/models/models.f

# macro models: the bcr_ ones are helpers, the rest are the platform's macros
MODELS := $(shell sed -e 's://.*::' $(MODELS_F))
MACROS := $(filter-out bcr_%,$(basename $(notdir $(MODELS))))
LINT_BUILD ?= prod
RTL_LISTED := $(shell sed -e 's://.*::' $(FILES_prod))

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

# a source under rtl/ that the production list leaves out fails the lint
check_listed = missing="$(filter-out $(RTL_LISTED),$(wildcard rtl/*.sv))"; \
	if [ -n "$$missing" ]; then echo "not in $(FILES_prod): $$missing"; status=1; fi;

.PHONY: $(addprefix lint-,$(BUILDS))

# every build is linted before the target fails
lint:
	@status=0; $(check_listed) $(foreach build,$(BUILDS),$(call lint_build,$(build),bcr_top)) exit $$status

$(addprefix lint-,$(BUILDS)): lint-%:
	@status=0; $(check_listed) $(call lint_build,$*,bcr_top) exit $$status

lint-unit:
	@test -n "$(UNIT)" || { echo "usage: make lint-unit UNIT=bcr_name [LINT_BUILD=prod]"; exit 2; }
	@status=0; $(call lint_build,$(LINT_BUILD),$(UNIT)) exit $$status

# the Verilator builds always carry line, branch and user coverage for make coverage
COVERAGE ?= 1

test:
	python3 tools/run_tests.py --sim $(SIM) --build $(TEST_BUILD) $(if $(filter 1,$(COVERAGE)),--coverage) $(TESTS)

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

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(SYNTH_OUT)
	SYNTH_TOP='$(SYNTH_TOP)' SYNTH_FILES='$(SYNTH_FILES)' SYNTH_SDC='$(SYNTH_SDC)' \
	SYNTH_RESET='$(SYNTH_RESET)' SYNTH_OUT='$(SYNTH_OUT)' SYNTH_UNITS='$(SYNTH_UNITS)' \
	SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_MARGIN='$(SYNTH_MARGIN)' \
	gatesyn tools/synth.tcl 2> $(SYNTH_OUT)/synth.log || { tail -n 20 $(SYNTH_OUT)/synth.log; exit 1; }

# unit by unit layout
include tools/pnr.mk
