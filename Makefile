# Irbid-LDPC build and test entry points
PYTHON_BASE ?= python3
VENV ?= build/venv
PY := $(VENV)/bin/python
BUILDS := small large
# Parallel work inside one target (mutant copies), from the machine's core count
JOBS ?= $(shell nproc 2>/dev/null || echo 2)

.PHONY: all venv check test known regress top-regress accuracy accuracy-qam mutants-all mutants-known model unit core top lint elab codes mutants mutants-ci \
	equiv formal formal-known coverage coverage-clean coverage-ci $(addprefix coverage-ci-,$(BUILDS)) synth pnr gls gls-top gls-top-small clean \
	$(TEST_GROUPS)

all: check

# Each formal proof is a make job of its own (formal-<proof>), so that make -j spreads them over the cores
FORMAL_PROOFS := $(shell dv/formal/run.sh --list 2>/dev/null)
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))

# What CI runs. The test groups of CI run once, on coverage models, and each build's coverage report
# follows its groups. make -j starts the prerequisites in this order, longest first by the wall times of
# a two-core run, so that the cores stay busy to the end. The aggregate targets after CHECK_ORDER only
# collect the groups listed in it and the short proofs.
CI_GROUPS := top-large top-small core-small unit-large unit-small

# Each coverage group runs as shards, pytest processes that each take every N-th test of the group
# (dv/tests/conftest.py), so that the long groups spread over the cores. The counts keep a shard near
# ten minutes or less on a loaded machine, from the last run's per-shard times (README, Measured results).
SHARDS_top-large := 12
SHARDS_top-small := 6
SHARDS_core-small := 3
SHARDS_unit-large := 3
SHARDS_unit-small := 2
SHARDS_core-large := 4
NUMBERS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
shards = $(foreach k,$(wordlist 1,$(SHARDS_$(1)),$(NUMBERS)),coverage-$(1)-$(k)-of-$(SHARDS_$(1)))

# The shards of the groups dealt out in turn, so that the first jobs build every group's model at once and
# the later ones find them built
CI_SHARDS := $(foreach k,$(NUMBERS),$(foreach g,$(CI_GROUPS),$(word $(k),$(call shards,$(g)))))

CHECK_ORDER := $(CI_SHARDS) \
	mutants-ci elab-large model $(EQUIV_TARGETS) $(filter formal-stream formal-stream_owner formal-sched_record,$(FORMAL_TARGETS)) \
	$(filter formal-pick_bulk_other formal-pick_urg_other formal-sched_cover formal-fetch,$(FORMAL_TARGETS)) \
	lint-large elab-small lint-small coverage-ci-small coverage-ci-large

check: $(CHECK_ORDER) coverage-ci mutants-ci equiv formal lint elab

$(VENV)/.stamp: dv/requirements.txt
	$(PYTHON_BASE) -m venv $(VENV)
	$(PY) -m pip install --quiet -r dv/requirements.txt
	touch $@

venv: $(VENV)/.stamp

# Self-checking tests. The groups are independent, so CI runs them in parallel (make -j), longest first.
# The large decoder-core group alone takes about 40 minutes of one core, most of it the build, so it
# runs with make regress and not in CI, where two cores must finish well within the hour.
TEST_GROUPS := top-large top-small core-small unit-large unit-small model

# Each group prints its wall time and its processes' user and system time when it ends, passed or not
# (times runs in the shell itself, because in a subshell it would see none of the processes).
TIMED = @began=$$(date +%s); mkdir -p build; \
	trap 'times >build/.times-$@; echo "$@: $$(( $$(date +%s) - began )) s, user and system $$(tail -n 1 build/.times-$@)"' EXIT;

test: $(TEST_GROUPS)

model: venv
	$(TIMED) $(PY) -m pytest -q dv/model/tests

# Tests that fail today, each listed in the README's known issues; make test leaves them out.
# The folders hold test modules of the same name, so each runs in its own pytest run (exit 5: none marked).
known: venv
	status=0; for dir in unit core top; do \
	  $(PY) -m pytest -q -m known_issue dv/tests/$$dir; code=$$?; \
	  [ $$code -eq 0 ] || [ $$code -eq 5 ] || status=1; \
	done; exit $$status

# The groups that CI leaves out for time: the large decoder-core group, and the large-build top-level
# tests of logic that is the same in both builds (top_bench.REGRESS_ONLY), which CI runs on the small build
regress: core-large top-regress

top-regress: venv
	$(TIMED) $(PY) -m pytest -q -m "regress and not known_issue" dv/tests/top

unit: unit-small unit-large

unit-%: venv
	$(TIMED) $(PY) -m pytest -q dv/tests/unit -k "[$*]"

core: core-small core-large

# Also measures T_row, L_row and the cycles per iteration into build/measure/
core-%: venv
	$(TIMED) $(PY) -m pytest -q dv/tests/core -k "$*-"

top: top-small top-large

# Also measures the output latency after the stop into build/measure/
top-%: venv
	$(TIMED) $(PY) -m pytest -q dv/tests/top -k "$*-"

# Decoding accuracy against the floating-point QSPA, outside CI (about 40 minutes on two processes)
accuracy: venv
	$(PY) dv/accuracy/run.py $(ACCURACY_ARGS)

# The model against the QSPA on 64-QAM (C64[142,71]) and 16-QAM (C256[106,53]), measured without a target
accuracy-qam: venv
	$(PY) dv/accuracy/run.py --qam $(ACCURACY_ARGS)

# Regenerate the committed code tables and print their iteration costs
codes: venv
	$(PY) dv/codes/irb_codegen.py
	$(PY) dv/codes/irb_codegen.py --report

# Deliberate one-line RTL faults, each on its own copy of the tree, for the units in dv/mutants/eligible.txt.
# CI runs the rows caught by unit tests; the rows caught by decoder-core and top-level tests each build
# the whole core or top, which two cores cannot fit in CI's time, so they run with make mutants-all.
# The unit groups have just passed every row's test on this tree, so the runner skips its own baselines.
# In CI (mutants-ci) those are the coverage runs of the unit groups. The copies build plain models,
# because IRB_COVERAGE is set only for the coverage groups' own pytest.
MUTANTS_UNIT = $(PY) dv/mutants/run.py --eligible --scope unit --no-baselines --jobs $(JOBS)

mutants: unit-small unit-large
	$(TIMED) $(MUTANTS_UNIT)

mutants-ci: coverage-unit-small coverage-unit-large
	$(TIMED) $(MUTANTS_UNIT)

mutants-all: venv
	$(PY) dv/mutants/run.py --eligible --jobs $(JOBS)

# The known survivors of dv/mutants/known.txt, outside CI. It fails while they survive, and passes
# with a message when the list is empty.
mutants-known: venv
	$(PY) dv/mutants/run.py --known --jobs $(JOBS)

# Equivalence proofs of the mutant rows that survive because no output can tell them apart
# Each row is a make job of its own (equiv-<row>), so that make -j spreads them over the cores
EQUIV_ROWS := $(shell python3 dv/mutants/equiv/prove.py --list 2>/dev/null)
EQUIV_TARGETS := $(addprefix equiv-,$(EQUIV_ROWS))
.PHONY: $(EQUIV_TARGETS)

equiv: $(EQUIV_TARGETS)
	@[ -n "$(EQUIV_ROWS)" ] || { echo "equiv: dv/mutants/equiv/prove.py --list names no row" >&2; exit 1; }

$(EQUIV_TARGETS): equiv-%: venv
	$(TIMED) $(PY) dv/mutants/equiv/prove.py --ids $*

# SymbiYosys proofs of the descriptor fetch, doorbells, job window, pending-load rule (at dispatch and at the
# input stream), completion ring and the scheduler's interlock and T_row spacing. formal-known runs the proofs
# listed in dv/formal/known.txt.
.PHONY: $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)
	@[ -n "$(FORMAL_PROOFS)" ] || { echo "formal: dv/formal/run.sh --list names no proof" >&2; exit 1; }
	@dv/formal/run.sh --list >/dev/null

$(FORMAL_TARGETS): formal-%:
	$(TIMED) dv/formal/run.sh $*

formal-known:
	$(TIMED) dv/formal/run.sh --known

# Line, branch and cover-point coverage. The tests run on coverage models under build/coverage/sim,
# and dv/coverage/report.py merges each build's data into build/coverage/<build>/summary.txt and
# annotated/, failing below 90 % of lines or branch arms, on a cover point not hit or on missing data.
# make coverage runs the unit, decoder-core and top-level tests of both builds, longest group first,
# and writes both reports before it fails on either. CI runs its own groups (CI_GROUPS) this way and
# reports each build once its groups are done (coverage-ci-<build>), so the large build's report
# there has no decoder-core runs.
COVERAGE_GROUPS := core-large top-large top-small core-small unit-large unit-small

# The reports read only the data written since this make started, so no clean step has to run before
# the groups (a prerequisite with a recipe would hold them back behind the short jobs under make -j)
COVERAGE_SINCE := $(shell date +%s)
REPORT = $(PY) dv/coverage/report.py --since $(COVERAGE_SINCE)

coverage: $(addprefix coverage-,$(COVERAGE_GROUPS))
	status=0; \
	$(REPORT) --build small --expect unit core top --shards $(call shard_counts,small,$(COVERAGE_GROUPS)) || status=1; \
	$(REPORT) --build large --expect unit core top --shards $(call shard_counts,large,$(COVERAGE_GROUPS)) || status=1; \
	exit $$status

coverage-ci: $(addprefix coverage-ci-,$(BUILDS))

# The report checks that every shard of each group ran, with the test count of the whole group, and that
# every test of every shard left coverage data
shard_counts = $(foreach g,$(filter %-$(1),$(2)),$(g)=$(SHARDS_$(g)))

coverage-ci-small: $(addprefix coverage-,$(filter %-small,$(CI_GROUPS)))
	$(TIMED) $(REPORT) --build small --expect $(patsubst %-small,%,$(filter %-small,$(CI_GROUPS))) \
	  --shards $(call shard_counts,small,$(CI_GROUPS))

coverage-ci-large: $(addprefix coverage-,$(filter %-large,$(CI_GROUPS)))
	$(TIMED) $(REPORT) --build large --expect $(patsubst %-large,%,$(filter %-large,$(CI_GROUPS))) \
	  --shards $(call shard_counts,large,$(CI_GROUPS))

coverage-clean:
	rm -rf build/coverage/data build/coverage/shards

# A group's tests, by the group's name (unit-small, core-large, top-small)
group_tests = $(if $(filter unit-%,$(1)),dv/tests/unit -k "[$(patsubst unit-%,%,$(1))]",dv/tests/$(firstword $(subst -, ,$(1))) -k "$(lastword $(subst -, ,$(1)))-")

# A group is the sum of its shards, and each shard is one pytest process: $(1) group, $(2) shard, $(3) count
define shard_rule
.PHONY: coverage-$(1)-$(2)-of-$(3)
coverage-$(1)-$(2)-of-$(3): venv
	$$(TIMED) IRB_COVERAGE=1 $$(PY) -m pytest -q $(call group_tests,$(1)) --shard $(2)/$(3) --shard-name $(1)
endef

$(foreach g,$(COVERAGE_GROUPS),$(eval coverage-$(g): $(call shards,$(g))))
$(foreach g,$(COVERAGE_GROUPS),$(foreach k,$(wordlist 1,$(SHARDS_$(g)),$(NUMBERS)),\
	$(eval $(call shard_rule,$(g),$(k),$(SHARDS_$(g))))))

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(TIMED) syn/lint.sh $*

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(TIMED) syn/elab.sh $*

# ASAP7 at 450 MHz through the OpenROAD flow: synthesis and timing before placement of the runs in
# syn/synth_runs.txt, each held to the floor of its sign-off, and layout unit by unit (the decoder is
# far past what this flow lays out in an hour). Each layout is timed at both corners on its extracted
# parasitics (syn/corners.tcl), the flow stops on an unrouted net, and syn/check_flow.py fails on
# negative slack, DRC or a missing or unparsed report.

# Each run of make synth is a make job of its own (synth-<build>-<top>), and a level waits for the runs
# of its black boxes when both are selected. A failed run does not stop the others, and make synth
# fails at the end if any run failed. A job is a flow run on two cores, and SYNTH_JOBS defaults to one
# job per two cores and per 5 GB of free memory.
SYNTH_TOPS ?=
SYNTH_JOBS ?= $(shell echo $$(( $$(nproc) / 2 )) $$(awk '/^MemAvailable/ { print int($$2 / 5242880) }' /proc/meminfo) | \
	awk '{ n = $$1 < $$2 ? $$1 : $$2; print n < 1 ? 1 : n }')
SYNTH_LINES := $(shell awk '$$1 !~ /^\#/ && NF >= 4 { print $$1 "-" $$2 }' syn/synth_runs.txt)
SYNTH_RUNS := $(foreach line,$(SYNTH_LINES),$(if $(filter $(firstword $(subst -, ,$(line))),$(BUILDS)),\
	$(if $(strip $(SYNTH_TOPS)),$(if $(filter $(lastword $(subst -, ,$(line))),$(SYNTH_TOPS)),synth-$(line)),synth-$(line))))
synth_boxes = $(shell awk -v build=$(1) -v top=$(2) '$$1 == build && $$2 == top { \
	for (i = 5; i <= NF; i++) if ($$i !~ /=/) print $$i }' syn/synth_runs.txt)
$(foreach run,$(SYNTH_RUNS),$(eval $(run): $(filter $(SYNTH_RUNS),$(addprefix synth-$(word 2,$(subst -, ,$(run)))-,\
	$(call synth_boxes,$(word 2,$(subst -, ,$(run))),$(word 3,$(subst -, ,$(run))))))))
SYNTH_FAILED := build/flow/failed_runs

synth:
	@mkdir -p build/flow
	@rm -f $(SYNTH_FAILED)
	@[ -n "$(strip $(SYNTH_RUNS))" ] || { echo "synth: syn/synth_runs.txt has no run of '$(SYNTH_TOPS)' in '$(BUILDS)'" >&2; exit 1; }
	@echo "synth: $(words $(SYNTH_RUNS)) runs, $(SYNTH_JOBS) at a time"
	@$(MAKE) --no-print-directory -Otarget -j$(SYNTH_JOBS) SYNTH_RECORD=$(CURDIR)/$(SYNTH_FAILED) $(SYNTH_RUNS) || \
	  echo "make of the runs" >>$(SYNTH_FAILED)
	@if [ -s $(SYNTH_FAILED) ]; then echo "synth: failed: $$(tr '\n' ' ' <$(SYNTH_FAILED))" >&2; exit 1; fi

# One run; inside make synth a failure is recorded, so that the levels above still run and report
$(addprefix synth-,$(SYNTH_LINES)): synth-%:
	@began=$$(date +%s); \
	SYNTH_TOPS=$(lastword $(subst -, ,$*)) syn/synth.sh $(firstword $(subst -, ,$*)); status=$$?; \
	echo "synth-$*: $$(( $$(date +%s) - began )) s"; \
	[ $$status -eq 0 ] || { [ -n "$(SYNTH_RECORD)" ] && echo "$*" >>"$(SYNTH_RECORD)"; }

# make pnr lays out every entry of syn/pnr_units.txt (build and unit) with syn/pnr.sh, flattened and in a
# folder of its own (build/pnr/<unit>_<build>), apart from the hierarchical runs of make synth in
# build/flow. PNR_UNITS selects entries (unit for the large build, unit:build for another). Layouts run
# PNR_JOBS at a time, one per 12 GB of free memory by default, because a detailed route of 40,000 cells
# peaks near 13 GB, and share the cores. A unit of PNR_WHOLE runs alone on every core.
# The hold repair after the clock tree and after global routing aims at 20 ps of hold slack, because
# the detailed route's wires to the macros' clock pins still move the fast corner's hold by several ps.
PNR_ENTRIES := $(shell awk '$$1 !~ /^\#/ && NF >= 2 { print $$2 ($$1 == "large" ? "" : ":" $$1) }' syn/pnr_units.txt)
PNR_UNITS ?= $(PNR_ENTRIES)
PNR_JOBS ?= $(shell awk '/^MemAvailable/ { n = int($$2 / 12582912); print n < 1 ? 1 : n }' /proc/meminfo)
PNR_CORES ?= $(shell n=$$(( $$(nproc) / $(PNR_JOBS) )); echo $$(( n < 1 ? 1 : n )))
PNR_WHOLE ?= irb_dma:large irb_harq:reduced irb_sched:reduced
PNR_FAILED := build/pnr/failed_units
pnr_name = $(subst :,-,$(1))

pnr:
	@mkdir -p build/pnr
	@rm -f $(PNR_FAILED)
	@[ -n "$(strip $(PNR_UNITS))" ] || { echo "pnr: no unit selected" >&2; exit 1; }
	@for entry in $(PNR_UNITS); do \
	  echo " $(PNR_ENTRIES) " | grep -q " $$entry " || { echo "pnr: $$entry is not in syn/pnr_units.txt" >&2; exit 1; }; \
	done
	@echo "pnr: $(words $(PNR_UNITS)) layouts, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@$(MAKE) --no-print-directory -Otarget -j$(PNR_JOBS) PNR_RECORD=$(CURDIR)/$(PNR_FAILED) \
	  $(addprefix pnr-,$(call pnr_name,$(PNR_UNITS))) || echo "make of the layouts" >>$(PNR_FAILED)
	@if [ -s $(PNR_FAILED) ]; then echo "pnr: failed: $$(tr '\n' ' ' <$(PNR_FAILED))" >&2; exit 1; fi

# One layout, pnr-<unit> for the large build or pnr-<unit>-<build>
pnr-%:
	@entry=$*; unit=$${entry%%-*}; build=large; case $$entry in *-*) build=$${entry#*-};; esac; \
	PNR_CORES=$(PNR_CORES) PNR_WHOLE="$(PNR_WHOLE)" syn/pnr.sh $$unit $$build || \
	  { [ -n "$(PNR_RECORD)" ] && echo "$$unit:$$build" >>"$(PNR_RECORD)"; }

# Gate-level simulation in Icarus of the large build's unit netlists, outside CI (dv/gls/run.py).
# Each netlist is first brought up to date through the flow of make pnr and in its folders (build/pnr),
# which synthesizes again only when a source has changed. The whole top's netlist is not simulated,
# because its synthesis does not finish on this machine.
GLS_UNITS ?= irb_ecn irb_out irb_chan irb_vnu_front irb_vnu_back irb_prep irb_enc
GLS_JOBS ?= 2

gls: venv
	$(TIMED) $(PY) dv/gls/run.py --synth --jobs $(GLS_JOBS) $(GLS_UNITS)

# The large build's irb_top in Verilator with unit netlists in place of their RTL, outside CI
# (dv/gls/top.py, netlists and tests listed in dv/gls/gls_units.py, or the netlists of GLS_TOP_UNITS).
# It synthesizes what it needs through the flow first, like make gls.
GLS_TOP_UNITS ?=

gls-top: venv
	$(TIMED) $(PY) dv/gls/top.py --synth $(if $(strip $(GLS_TOP_UNITS)),--units $(GLS_TOP_UNITS))

# The small build's whole irb_top at gate level in Icarus, outside CI (dv/gls/top_small.py). Every unit
# and every level above the units of syn/synth_runs.txt is synthesized on its own at the parameters of
# its instances (dv/gls/top_synth.py, one run at a time, each stopped past 8 GB), and the netlists are
# read together for a reset from X and one decode test. Those are make synth's runs of the small build,
# in its folders, so either target reuses the other's netlists.
gls-top-small: venv
	$(TIMED) $(PY) dv/gls/top_small.py --synth

clean:
	rm -rf build
