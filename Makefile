# Irbid-LDPC build and test entry points
PYTHON_BASE ?= python3
VENV ?= build/venv
PY := $(VENV)/bin/python
BUILDS := small large
JOBS ?= 2

.PHONY: all venv check test model unit core lint elab codes mutants clean $(TEST_GROUPS)

all: check

# What CI runs
check: lint elab test mutants

$(VENV)/.stamp: dv/requirements.txt
	$(PYTHON_BASE) -m venv $(VENV)
	$(PY) -m pip install --quiet -r dv/requirements.txt
	touch $@

venv: $(VENV)/.stamp

# Self-checking tests. The groups are independent, so CI runs them in parallel (make -j).
TEST_GROUPS := model unit-small unit-large core-small core-large

test: $(TEST_GROUPS)

model: venv
	$(PY) -m pytest -q dv/model/tests

unit: unit-small unit-large

unit-%: venv
	$(PY) -m pytest -q dv/tests/unit -k "[$*]"

core: core-small core-large

# Also measures T_row, L_row and the cycles per iteration into build/measure/
core-%: venv
	$(PY) -m pytest -q dv/tests/core -k "$*-"

# Regenerate the committed code tables and print their iteration costs
codes: venv
	$(PY) dv/codes/irb_codegen.py
	$(PY) dv/codes/irb_codegen.py --report

# Deliberate one-line RTL faults, each on its own copy of the tree, for the units in dv/mutants/eligible.txt
mutants: venv
	$(PY) dv/mutants/run.py --eligible

lint:
	syn/lint.sh $(BUILDS)

elab:
	syn/elab.sh $(BUILDS)

clean:
	rm -rf build
