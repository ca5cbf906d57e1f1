# Irbid-LDPC build and test entry points
PYTHON_BASE ?= python3
VENV ?= build/venv
PY := $(VENV)/bin/python
BUILDS := small large
JOBS ?= 2

.PHONY: all venv check test model unit lint elab codes clean

all: check

# What CI runs
check: lint elab test

$(VENV)/.stamp: dv/requirements.txt
	$(PYTHON_BASE) -m venv $(VENV)
	$(PY) -m pip install --quiet -r dv/requirements.txt
	touch $@

venv: $(VENV)/.stamp

# Self-checking tests: model, then RTL units
test: model unit

model: venv
	$(PY) -m pytest -q dv/model/tests

unit: venv
	$(PY) -m pytest -q dv/tests/unit

# Regenerate the committed code tables and print their iteration costs
codes: venv
	$(PY) dv/codes/irb_codegen.py
	$(PY) dv/codes/irb_codegen.py --report

lint:
	syn/lint.sh $(BUILDS)

elab:
	syn/elab.sh $(BUILDS)

clean:
	rm -rf build
