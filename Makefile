# tool commands are in tools/flow.mk; see tools/README.rst

BUILDS := prod l16 n256 m4 m64
EQ_BUILDS := eq eq_l16 eq_k3 eq_k15 eq_t256 eq_m4
TR_BUILDS := tr tr_l16 tr_w32 tr_d32
SIM ?= both
TESTS ?=
TEST_BUILD ?= build/tests
UNIT ?=

# layout, unit by unit, from the 16-lane build where a unit is listed here
PNR_UNITS := bcr_regs bcr_sync bcr_egress bcr_ingress bcr_solve bcr_nco bcr_pow4 bcr_cpe bcr_xcorr
PNR_L16_UNITS :=

.PHONY: all ci lint lint-unit test test-long test-verilator elab clean mutants synth coverage formal formal-full pnr header model

all: ci

ci: lint header model test elab coverage formal mutants

# the C register headers against the register maps of the specifications
header:
	python3 dv/regs/check_header.py
	python3 dv/regs/check_eq_header.py
	mkdir -p build/model
	python3 dv/regs/gen_tr_header.py --out build/model/bcr_tr_regs.h
	cmp build/model/bcr_tr_regs.h include/bcr_tr_regs.h
	printf '#include "bcr_tr_regs.h"\nint main(void) { return (int)(BCR_TR_PATTERN(1) & 0u); }\n' > build/model/tr_header.c
	cc -std=c99 -Wall -Werror -Iinclude build/model/tr_header.c -o build/model/tr_header

# the reference models of both blocks against their checks, and the generated
# sine table against its generator
model:
	python3 dv/model/selfcheck.py
	python3 dv/eq/model/selfcheck.py
	python3 dv/eq/model/selfcheck_float.py
	python3 dv/tr/model/selfcheck.py
	mkdir -p build/model
	python3 rtl/gen/bcr_sincos_gen.py --out build/model/bcr_sincos_pkg.sv
	cmp build/model/bcr_sincos_pkg.sv rtl/bcr_sincos_pkg.sv

include tools/flow.mk

clean:
	rm -rf build/tests build/ccache $(TEST_BUILD)
