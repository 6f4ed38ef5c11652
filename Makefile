# tool commands are in tools/flow.mk; see tools/README.rst

BUILDS := prod l16 n256 m4 m64
SIM ?= both
TESTS ?=
UNIT ?=

.PHONY: all ci lint lint-unit test elab clean mutants synth coverage formal formal-full pnr

all: ci

ci: lint test elab coverage formal mutants

include tools/flow.mk

clean:
	rm -rf build/tests build/ccache
