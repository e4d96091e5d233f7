# Hronov-EME build, checks and implementation

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

# Drop the built-in suffix rules. Their Fortran link rule would otherwise remake a lane
# wrapper in build/units from a file list named after it.
.SUFFIXES:

include tools/tools.mk

NPROC  := $(shell nproc)
JOBS   ?= $(NPROC)
SIM    ?= primary
VENV   := build/venv

# Use the project's virtual environment when it exists (make venv)
ifneq ($(wildcard $(VENV)/bin/python3),)
export PATH := $(CURDIR)/$(VENV)/bin:$(PATH)
endif
PYTHON ?= python3
export TMPDIR ?= /tmp

# Shipped builds as top:filelist
BUILDS      := hem_top:rtl/hem_top.f
MACRO_LIST  := rtl/hem_macros.f
MACRO_CELLS := fakeram_256x128 fakeram7_2048x39
MACRO_MODELS = $(shell sed -e 's#//.*##' $(MACRO_LIST))

# Lint commands
VERILATOR_LINT := verilator --lint-only -Wall --default-language 1364-2005 rtl/lint/verilator.vlt +incdir+rtl/include
SLANG_LINT     := slang -f rtl/lint/slang.args +incdir+rtl/include

# Synthesis inputs
ASAP7_DIR    = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB    = $(ASAP7_DIR)/lib/NLDM
SYN_TOP     ?= hem_top
SYN_FILES   ?= rtl/hem_top.f
SYN_SDC     ?= syn/hem_top.sdc
SYN_OUT     ?= build/synth
SYN_LIBS     = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
               $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
               $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(ASAP7_LIB)/fakeram_256x128.lib \
               $(ASAP7_LIB)/fakeram7_2048x39.lib
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Layout inputs
PNR_CONFIG  ?= $(CURDIR)/syn/config.mk
PNR_NETLIST ?= $(CURDIR)/$(SYN_OUT)/$(SYN_TOP).v
PNR_WORK    ?= $(CURDIR)/build/pnr
PNR_DESIGN  ?= $(SYN_TOP)

# Plusargs of a listed test
listed_plusargs = $(shell $(PYTHON) dv/run_tests.py --only $(1) --list | awk '{ for (i = 4; i <= NF; i++) printf "%s ", $$i }')

# Netlist simulation inputs
NETLIST        ?= $(SYN_OUT)/$(SYN_TOP).v
NETLIST_RVT     = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v))
NETLIST_CELLS   = $(NETLIST_RVT) $(ASAP7_DIR)/verilog/stdcell/empty.v
NETLIST_FRAME  ?= +seed=11 +flow=frame +kind=static +sensors=1 +n=32 +bus=fast
NETLIST_CAL_FRAME ?= $(call listed_plusargs,top_cal_cold_corrected)
NETLIST_KF_FRAME  ?= $(call listed_plusargs,top_kf_short_stream)
NETLIST_SEEDS  ?= 1 2 3
NETLIST_TWO_STATE_SEEDS ?= 1
NETLIST_OUT    ?= build/netlist
NETLIST_WALL   ?= 7200

# Elaboration inputs
ELAB_TOP   ?= hem_top
ELAB_FILES ?= rtl/hem_top.f

COVERAGE_MIN ?= 90

.PHONY: venv relabel-sweep kf-accuracy cal-accuracy cal-accuracy-short ground-accuracy ground-accuracy-short mutant-proofs model-test robustness accuracy help lint lint-unit filelist-check test test-long elab elab-unit coverage formal mutants synth synth-unit netlist-sim pnr pnr-unit pnr-flow equiv equiv-unit equiv-rtl equiv-rtl-unit equiv-release clean

help:
	@echo "CI runs: make lint elab mutants mutant-proofs test coverage formal"
	@echo "Targets: lint lint-unit UNIT=m test test-long relabel-sweep elab elab-unit UNIT=m coverage formal mutants mutant-proofs robustness accuracy kf-accuracy cal-accuracy cal-accuracy-short ground-accuracy ground-accuracy-short synth synth-unit UNIT=m netlist-sim pnr pnr-unit UNIT=m equiv equiv-unit UNIT=m equiv-rtl [UNIT=m] [BASE=rev] [EQUIV_RESET=rst_n=0] equiv-release clean filelist-check"

# Virtual environment with the Python packages of the model and the tests. It sees
# the interpreter's own packages too, and pip writes only into build/venv.
venv:
	@[ -x $(VENV)/bin/python3 ] || python3 -m venv --system-site-packages $(VENV)
	@$(VENV)/bin/python3 -m pip install --quiet --disable-pip-version-check numpy scipy
	@$(VENV)/bin/python3 -c "import numpy, scipy; print('venv: numpy', numpy.__version__, 'scipy', scipy.__version__)"

# Compare file lists with the files on disk
filelist-check:
	@status=0; \
	check_list() { \
	    local list="$$1"; shift; \
	    local listed; listed=$$(sed -e 's#//.*##' "$$list" | tr -s ' \t' '\n' | grep -E '\.s?v$$' | sort -u || true); \
	    for file in "$$@"; do \
	        [ -e "$$file" ] || continue; \
	        grep -qxF "$$file" <<< "$$listed" || { echo "filelist-check: $$file is not listed in $$list"; status=1; }; \
	    done; \
	    for file in $$listed; do \
	        [ -f "$$file" ] || { echo "filelist-check: $$file is listed in $$list but missing"; status=1; }; \
	    done; \
	}; \
	check_list rtl/hem_top.f rtl/*.v; \
	check_list $(MACRO_LIST) rtl/macros/*.v; \
	check_list dv/checkers/checkers.f dv/checkers/*.sv; \
	if [ $$status -eq 0 ]; then echo "filelist-check: file lists match the tree"; fi; \
	exit $$status

# Lint every shipped build with both linters
lint: filelist-check
	@for build in $(BUILDS); do \
	    top=$${build%%:*}; list=$${build#*:}; \
	    echo "lint: verilator $$top ($$list)"; \
	    $(VERILATOR_LINT) -f $$list -f $(MACRO_LIST) --top-module $$top || exit 1; \
	    echo "lint: slang $$top ($$list)"; \
	    $(SLANG_LINT) -f $$list -f $(MACRO_LIST) --top $$top || exit 1; \
	done
	@echo "lint: C register header"
	@mkdir -p build
	@printf '#include "hem_regs.h"\nint main(void) { return HEM_REG_STATUS != 0x008; }\n' > build/header_check.c
	@cc -std=c99 -Wall -Wextra -pedantic -Werror -Isw -o build/header_check build/header_check.c
	@./build/header_check
	@echo "lint: passed"

# Lint one module, finding its submodules in rtl/
lint-unit:
	@[ -n "$(UNIT)" ] || { echo "lint-unit: set UNIT=hem_name"; exit 1; }
	@[ -f rtl/$(UNIT).v ] || { echo "lint-unit: rtl/$(UNIT).v is missing"; exit 1; }
	@echo "lint-unit: verilator $(UNIT)"
	@$(VERILATOR_LINT) -y rtl -y rtl/macros rtl/$(UNIT).v --top-module $(UNIT)
	@echo "lint-unit: slang $(UNIT)"
	@$(SLANG_LINT) -y rtl -y rtl/macros --libext .v rtl/$(UNIT).v --top $(UNIT)
	@echo "lint-unit: $(UNIT) passed"

# Run the model self-tests beside the short calibration and ground drives, because the self-tests take one core
test:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target model-test cal-accuracy-short ground-accuracy-short
	$(PYTHON) dv/run_tests.py --group ci --sim $(SIM) -j $(JOBS)

# Self-checks of the reference model, independent of the RTL
model-test:
	$(PYTHON) dv/model/selftest.py
	$(PYTHON) dv/model/fusion_selftest.py
	$(PYTHON) dv/model/monitor_float.py
	$(PYTHON) dv/model/monitor_sweep.py
	$(PYTHON) dv/model/kf_selftest.py
	$(PYTHON) dv/model/cal_selftest.py
	$(PYTHON) dv/model/ground_selftest.py
	$(PYTHON) rtl/include/gen_kf_program.py --check 20 --seed 1
	@mkdir -p build
	$(PYTHON) rtl/include/gen_kf_program.py --out build/hem_kf_program.vh
	cmp build/hem_kf_program.vh rtl/include/hem_kf_program.vh
	$(PYTHON) rtl/include/gen_cal_program.py --check 20 --seed 1
	$(PYTHON) rtl/include/gen_cal_program.py --out build/hem_cal_program.vh
	cmp build/hem_cal_program.vh rtl/include/hem_cal_program.vh
	$(PYTHON) rtl/include/gen_ground_program.py --check 40 --seed 1
	$(PYTHON) rtl/include/gen_ground_program.py --out build/hem_ground_program.vh
	cmp build/hem_ground_program.vh rtl/include/hem_ground_program.vh

# Twist filter figures over generated drives: records against the float64 filter, RMS against truth
kf-accuracy:
	$(PYTHON) dv/model/kf_accuracy.py

# Mount calibration convergence over generated drives through the frame model, with the float64 step beside it
cal-accuracy:
	$(PYTHON) dv/model/cal_accuracy.py

cal-accuracy-short:
	$(PYTHON) dv/model/cal_accuracy.py --short

# Ground plane figures over generated road drives: road plane against the truth, planes against float64,
# GROUND bits, and mount errors corrected by the ground rows
ground-accuracy:
	$(PYTHON) dv/model/ground_accuracy.py

ground-accuracy-short:
	$(PYTHON) dv/model/ground_accuracy.py --short --jobs 1

# Ego-speed and label figures of the RTL and the model over generated scenes, 50 frames per simulation
robustness:
	$(PYTHON) dv/model/robustness.py --count 500 --batch 50 --jobs 2 --out build/robustness

# Fixed-point error of the RTL against float64 least squares over generated scenes, then as many in 3-D
accuracy:
	$(PYTHON) dv/model/accuracy.py --count 500 --count-3d 500 --min-samples 500 --jobs $(JOBS) --out build/accuracy

test-long:
	$(PYTHON) dv/run_tests.py --group long --sim $(SIM) -j $(JOBS)

# Truck and narrow-curve scenes of the relabel passes and the yaw-rate hold through the model, failures counted by class
relabel-sweep:
	$(PYTHON) dv/tests/relabel_sweep.py --jobs 2

# Synthesis lint of the whole design, macros as black boxes
elab:
	@echo "elab: $(ELAB_TOP) from $(ELAB_FILES)"
	$(ELAB_RUN)
	@echo "elab: passed"

# Synthesis lint of one module and its submodules
elab-unit:
	@[ -n "$(UNIT)" ] || { echo "elab-unit: set UNIT=hem_name"; exit 1; }
	@mkdir -p build/elab
	@printf '+incdir+rtl/include\n-y rtl\n+libext+.v\nrtl/%s.v\n' "$(UNIT)" > build/elab/$(UNIT).f
	@$(MAKE) --no-print-directory elab ELAB_TOP=$(UNIT) ELAB_FILES=build/elab/$(UNIT).f

# Line and branch coverage and the plan's cover points over the ci tests
COVERAGE_DIR   ?= build/coverage
COVERAGE_TESTS  = $(or $(HEM_TEST_DIR),build/tests)
# Restrict a diagnostic run to some tests and cover modules (names separated by spaces)
COVERAGE_ONLY  ?=
COVER_MODULES  ?=
# The filter's generated program table (rtl/include/hem_kf_program.vh) is taken out of the
# merged line data: its 32,760 line points for 2,698 instructions outweigh the rest of the RTL,
# and a fetch counts lines of instructions that are then discarded. Its instructions are
# measured instead by kf_program_report.py, from the issue counts that a bound checker writes
# in every test with the filter engine. A coverage_off line in exclusions.vlt did not remove
# the points of this included file. The calibration program (hem_cal_program.vh) is taken out
# and measured by cal_program_report.py in the same way. The ground job table (hem_ground_program.vh)
# is taken out too, and its instructions are not measured by a report.
coverage:
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@status=0; tests=$(COVERAGE_TESTS); \
	only=$$(for name in $(COVERAGE_ONLY); do printf -- '--only %s ' $$name; done); \
	echo "coverage: ci tests in Verilator, test folder $$tests"; \
	HEM_TEST_DIR=$$tests $(PYTHON) dv/run_tests.py --group ci $$only --sim verilator --coverage -j $(JOBS) \
	    || { echo "coverage: a test failed or did not run"; status=1; }; \
	names=$$(HEM_TEST_DIR=$$tests $(PYTHON) dv/run_tests.py --group ci $$only --sim verilator --coverage --list | awk '{print $$2}') || names=""; \
	[ -n "$$names" ] || { echo "coverage: no ci test listed"; exit 1; }; \
	known=$$(sed -e 's/#.*//' dv/tests/known_failures.txt 2>/dev/null | awk 'NF {print $$1}') || known=""; \
	data=(); \
	for name in $$names; do \
	    if [ -s $$tests/$$name/coverage.dat ]; then data+=($$tests/$$name/coverage.dat); \
	    elif grep -qxF "$$name" <<< "$$known"; then echo "coverage: no data from $$name, a known failure"; \
	    else echo "coverage: no data from $$name"; status=1; fi; \
	done; \
	[ $${#data[@]} -gt 0 ] || { echo "coverage: no coverage data"; exit 1; }; \
	echo "coverage: merging $${#data[@]} data files"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat "$${data[@]}" || exit 1; \
	grep -v -F -e "rtl/include/hem_kf_program.vh" -e "rtl/include/hem_cal_program.vh" -e "rtl/include/hem_ground_program.vh" $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/kept.dat || exit 1; \
	mv $(COVERAGE_DIR)/kept.dat $(COVERAGE_DIR)/merged.dat; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat > /dev/null || exit 1; \
	for kind in line branch; do \
	    verilator_coverage --filter-type $$kind $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/$$kind.txt || exit 1; \
	    figure=$$(awk -v kind=$$kind '$$1 == kind { gsub(/[()%]/, ""); split($$4, part, "/"); \
	        if (part[2] > 0) printf "%.1f %s %s", 100 * part[1] / part[2], part[1], part[2] }' $(COVERAGE_DIR)/$$kind.txt); \
	    if [ -z "$$figure" ]; then echo "coverage: no $$kind points in the report"; status=1; continue; fi; \
	    read -r percent hit total <<< "$$figure"; \
	    echo "coverage: $$kind $$percent% ($$hit of $$total), threshold $(COVERAGE_MIN)%" | tee -a $(COVERAGE_DIR)/summary.txt; \
	    awk -v p=$$percent -v t=$(COVERAGE_MIN) 'BEGIN { exit !(p >= t) }' || status=1; \
	done; \
	modules=$$(for name in $(COVER_MODULES); do printf -- '--module %s ' $$name; done); \
	$(PYTHON) dv/coverage/cover_report.py $(COVERAGE_DIR)/merged.dat --sources rtl/hem_top.f $$modules \
	    --by-test "$${data[@]}" --out $(COVERAGE_DIR)/cover_points.txt --files-out $(COVERAGE_DIR)/files.txt || status=1; \
	$(PYTHON) dv/coverage/kf_program_report.py $$tests --names $$names --out $(COVERAGE_DIR) || status=1; \
	$(PYTHON) dv/coverage/cal_program_report.py $$tests --names $$names --out $(COVERAGE_DIR) || status=1; \
	echo "coverage: annotated sources in $(COVERAGE_DIR)/annotated"; \
	if [ $$status -eq 0 ]; then echo "coverage: passed"; else echo "coverage: FAILED"; fi; \
	exit $$status

# Proofs, each job under a wall-clock limit, JOBS at a time
FORMAL_DIR     ?= build/formal
FORMAL_TIMEOUT ?= 900
formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@jobs=$$(ls dv/formal/*.sby 2>/dev/null || true); \
	[ -n "$$jobs" ] || { echo "formal: no dv/formal/*.sby"; exit 1; }; \
	echo "formal: $$(echo $$jobs | wc -w) jobs, $(JOBS) at a time"; \
	printf '%s\n' $$jobs | xargs -P $(JOBS) -I{} bash -c ' \
	    job={}; name=$$(basename $$job .sby); log=$(FORMAL_DIR)/$$name.log; start=$$(date +%s); \
	    timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$name $$job > $$log 2>&1; code=$$?; \
	    took=$$(( $$(date +%s) - start )); \
	    mode=$$(awk "/^mode /{print \$$2}" $$job); depth=$$(awk "/^depth /{print \$$2}" $$job); \
	    case "$$mode:$$(grep -c "^abc pdr" $$job)" in \
	        bmc:0) reach="bounded, depth $$depth";; prove:1) reach="unbounded, abc pdr";; \
	        prove:0) reach="unbounded, k-induction of length $$depth";; *) reach="";; esac; \
	    [ -n "$$reach" ] || { echo "formal: $$name has no known mode and engine"; exit 1; }; \
	    if [ $$code -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then echo "formal: $$name proved, $$reach ($$took s)"; \
	    elif [ $$code -eq 124 ]; then echo "formal: $$name TIMED OUT after $(FORMAL_TIMEOUT) s (see $$log)"; exit 1; \
	    else echo "formal: $$name NOT proved, $$(grep -o "DONE ([A-Z]*, rc=[0-9]*)" $$log | tail -1) (see $$log)"; exit 1; fi' \
	    && echo "formal: passed" || { echo "formal: FAILED"; exit 1; }

# Planted faults in copies of the tree
mutants:
	$(PYTHON) dv/mutants/run.py --all -j $(JOBS)

# Equivalence proofs of the mutants listed in dv/mutants/proved.txt, eqy or sby jobs, each once.
# At most four run at a time, because the largest takes about 7 GB.
PROOF_JOBS ?= $(if $(filter 1 2 3,$(JOBS)),$(JOBS),4)
mutant-proofs:
	@mkdir -p build
	@jobs=$$(grep -v '^#' dv/mutants/proved.txt | awk '{for (i = 2; i <= NF; i++) print $$i}' | sort -u); \
	[ -n "$$jobs" ] || { echo "mutant-proofs: no job in dv/mutants/proved.txt"; exit 1; }; \
	echo "mutant-proofs: $$(echo $$jobs | wc -w) jobs, $(PROOF_JOBS) at a time"; \
	printf '%s\n' $$jobs | xargs -P $(PROOF_JOBS) -I{} bash -c ' \
	    job={}; name=$$(basename $$job); name=$${name%.*}; log=build/mutant-proofs-$$name.log; start=$$(date +%s); \
	    code=0; case $$job in \
	        *.eqy) timeout $(FORMAL_TIMEOUT) eqy -f -d build/mutant-proofs/$$name $$job > $$log 2>&1 ;; \
	        *.sby) timeout $(FORMAL_TIMEOUT) sby -f -d build/mutant-proofs/$$name $$job > $$log 2>&1 ;; \
	        *) echo "mutant-proofs: $$job is neither an eqy nor an sby job" > $$log; false ;; \
	    esac || code=$$?; took=$$(( $$(date +%s) - start )); \
	    if [ $$code -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then echo "mutant-proofs: $$job proved ($$took s)"; \
	    else echo "mutant-proofs: $$job NOT proved (exit $$code, $$took s, see $$log)"; exit 1; fi' \
	    && echo "mutant-proofs: passed" || { echo "mutant-proofs: FAILED"; exit 1; }

# Full-size synthesis at the slow corner
synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYN_LIBS); do [ -f $$lib ] || { echo "synth: $$lib is missing"; exit 1; }; done
	@mkdir -p $(SYN_OUT)
	$(SYNTH_RUN) 2>&1 | tee $(SYN_OUT)/$(SYN_TOP).log
	@grep -q '^== setup' $(SYN_OUT)/$(SYN_TOP).log || { echo "synth: no timing report in the log"; exit 1; }
	@[ -s $(SYN_OUT)/$(SYN_TOP).v ] || { echo "synth: no netlist"; exit 1; }
	@echo "synth: netlist $(SYN_OUT)/$(SYN_TOP).v, reports in $(SYN_OUT)/$(SYN_TOP).log"

# Reset, one frame, two calibration frames and two filter frames of the synthesized netlist, zero delay, from
# unknown and random start states
netlist-sim:
	@[ -n "$(FLOW_HOME)" ] || { echo "netlist-sim: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(NETLIST_RVT)" ] || { echo "netlist-sim: no RVT cell model in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	@[ -s $(NETLIST) ] || { echo "netlist-sim: $(NETLIST) is missing, run make synth first"; exit 1; }
	@[ -n "$(strip $(NETLIST_FRAME))" ] || { echo "netlist-sim: NETLIST_FRAME is empty"; exit 1; }
	@[ -n "$(strip $(NETLIST_CAL_FRAME))" ] || { echo "netlist-sim: NETLIST_CAL_FRAME is empty"; exit 1; }
	@[ -n "$(strip $(NETLIST_KF_FRAME))" ] || { echo "netlist-sim: NETLIST_KF_FRAME is empty"; exit 1; }
	$(PYTHON) dv/run_netlist.py --netlist $(NETLIST) --cells $(NETLIST_CELLS) --sim $(SIM_RUN) \
	    --frame "$(strip $(NETLIST_FRAME))" --cal-frame "$(strip $(NETLIST_CAL_FRAME))" \
	    --kf-frame "$(strip $(NETLIST_KF_FRAME))" --random-seeds $(NETLIST_SEEDS) \
	    --two-state-seeds $(NETLIST_TWO_STATE_SEEDS) --out $(NETLIST_OUT) --wall $(NETLIST_WALL)

# File list of one unit: the include folder and every source it reaches, in the order of rtl/hem_top.f.
# Its layout depends on those sources and on the include files they reach, not on every include file.
# Comments and include lines are left out of the search, so that hem_kf.vh does not pull in hem_kf.
UNIT_DIR ?= build/units
$(UNIT_DIR)/%.f: rtl/hem_top.f $(wildcard rtl/*.v)
	@[ -f rtl/$*.v ] || { echo "unit list: rtl/$*.v is missing"; exit 1; }
	@mkdir -p $(@D)
	@need=" $* "; todo="$*"; \
	while [ -n "$$todo" ]; do \
	    next=""; \
	    for module in $$todo; do \
	        for sub in $$(sed -e 's#//.*##' -e '/`include/d' rtl/$$module.v | grep -oE '\bhem_[a-z0-9_]+\b' | sort -u); do \
	            [ -f rtl/$$sub.v ] || continue; \
	            case "$$need" in *" $$sub "*) ;; *) need="$$need$$sub "; next="$$next $$sub" ;; esac; \
	        done; \
	    done; \
	    todo="$$next"; \
	done; \
	{ echo "+incdir+rtl/include"; \
	  for file in $$(sed -e 's#//.*##' rtl/hem_top.f | grep -E '\.v$$'); do \
	      case "$$need" in *" $$(basename $$file .v) "*) echo "$$file" ;; esac; \
	  done; } > $@.new
	@sources=$$(grep -v '^+' $@.new | tr '\n' ' '); includes=" "; todo="$$sources"; \
	while [ -n "$$todo" ]; do \
	    next=""; \
	    for name in $$(sed -n 's/^[[:space:]]*`include[[:space:]]*"\([^"]*\)".*/\1/p' $$todo | sort -u); do \
	        case "$$includes" in *" rtl/include/$$name "*) ;; *) includes="$$includes""rtl/include/$$name "; next="$$next rtl/include/$$name" ;; esac; \
	    done; \
	    todo="$$next"; \
	done; \
	echo "$(PNR_WORK)/$*.done $(UNIT_DIR)/$*.synth: $$sources$$includes" > $(UNIT_DIR)/$*.d
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; echo "unit list: $@"; fi

# Reduced builds, each a module with one parameter changed, as name:module:parameter=value.
# A wrapper named after the build sets the parameter, and its list is the module's list and
# the wrapper.
PNR_REDUCED ?= hem_scorer_lanes2:hem_scorer:LANES=2 hem_refiner_lanes2:hem_refiner:LANES=2
REDUCED_NAMES = $(foreach build,$(PNR_REDUCED),$(word 1,$(subst :, ,$(build))))

define reduced_list
$$(UNIT_DIR)/$(1).f: $$(UNIT_DIR)/$(2).f rtl/$(2).v syn/lane_wrapper.py
	@$$(PYTHON) syn/lane_wrapper.py --source rtl/$(2).v --module $(2) --name $(1) --parameter $(3) \
	    --out $$(UNIT_DIR)/$(1).v
	@{ cat $$(UNIT_DIR)/$(2).f; echo $$(UNIT_DIR)/$(1).v; } > $$@.new
	@echo "$$(PNR_WORK)/$(1).done $$(UNIT_DIR)/$(1).synth: $$(UNIT_DIR)/$(1).v $$$$(cut -d: -f2- $$(UNIT_DIR)/$(2).d)" \
	    > $$(UNIT_DIR)/$(1).d
	@if cmp -s $$@.new $$@; then rm $$@.new; else mv $$@.new $$@; echo "unit list: $$@"; fi
endef
$(foreach build,$(PNR_REDUCED),$(eval $(call reduced_list,$(word 1,$(subst :, ,$(build))),$(word 2,$(subst :, ,$(build))),$(word 3,$(subst :, ,$(build))))))

# The lists are written with the file lists, never made on their own. Keep the file
# lists that a synthesis-only build makes on its way, so their dates stay meaningful.
$(UNIT_DIR)/%.d: ;
.PRECIOUS: $(UNIT_DIR)/%.f
-include $(wildcard $(UNIT_DIR)/*.d)

# Synthesis of one unit
synth-unit: $(UNIT_DIR)/$(UNIT).f
	@[ -n "$(UNIT)" ] || { echo "synth-unit: set UNIT=hem_name"; exit 1; }
	@$(MAKE) --no-print-directory synth SYN_TOP=$(UNIT) SYN_FILES=$(UNIT_DIR)/$(UNIT).f SYN_OUT=$(UNIT_DIR)/$(UNIT)

# Layout unit by unit. The scorer and refiner are far past the size of one
# layout, so their repeated submodules are laid out in their place, and the
# rest of each at two lanes (see the README's Layout section).
SYN_UNITS  := hem_regs hem_frame_ctrl hem_dma hem_ingest hem_dcu hem_store hem_sampler \
              hem_solver hem_scorer hem_hypctl hem_refiner hem_fusion hem_labeler hem_kf hem_cal \
              hem_ground
PNR_UNITS  ?= hem_regs hem_frame_ctrl hem_dma hem_ingest hem_dcu hem_store hem_sampler \
              hem_solver hem_hypctl hem_fusion hem_labeler hem_kf hem_cal hem_ground
PNR_PARTS  ?= hem_residual hem_refiner_lane hem_refiner_solve $(REDUCED_NAMES)
PNR_LAYOUTS = $(PNR_UNITS) $(PNR_PARTS)
PNR_TABLE  ?= build/layout.md

# Layout of one unit from its own synthesis
pnr-unit:
	@[ -n "$(UNIT)" ] || { echo "pnr-unit: set UNIT=hem_name"; exit 1; }
	@[ -n "$(PNR_EXE)" ] || { echo "pnr-unit: the router is not on PATH"; exit 1; }
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "pnr-unit: the layout flow is missing under FLOW_HOME"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/$(UNIT).done
	@echo "pnr-unit: synthesis of $(UNIT), log in $(UNIT_DIR)/$(UNIT)/$(UNIT).log"
	@$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) > /dev/null
	@commit=$$(git rev-parse --short HEAD 2>/dev/null || echo unknown); \
	[ -z "$$(git status --porcelain -- rtl syn tools Makefile 2>&1)" ] || commit="$$commit with changes"; \
	echo "$$commit" > $(PNR_WORK)/$(UNIT).commit
	@echo "pnr-unit: layout of $(UNIT), log in $(PNR_WORK)/$(UNIT).log"
	@$(MAKE) --no-print-directory pnr-flow PNR_DESIGN=$(UNIT) PNR_NETLIST=$(CURDIR)/$(UNIT_DIR)/$(UNIT)/$(UNIT).v \
	    > $(PNR_WORK)/$(UNIT).log 2>&1 || { tail -20 $(PNR_WORK)/$(UNIT).log; echo "pnr-unit: $(UNIT) FAILED"; exit 1; }
	@touch $(PNR_WORK)/$(UNIT).done
	@echo "pnr-unit: $(UNIT) done"

pnr-flow:
	@mkdir -p $(PNR_WORK)
	$(PNR_RUN)

# Redo a layout or synthesis only when its sources, constraints, layout scripts
# or synthesis change. A change of the settings in syn/config.mk can be for one unit alone,
# so it is taken up by make pnr-unit UNIT=name, or by removing build/pnr.
SYN_SCRIPTS := $(TOOLS_DIR)tools.mk $(wildcard $(TOOLS_DIR)*.tcl)
$(PNR_WORK)/%.done: $(UNIT_DIR)/%.f $(SYN_SDC) $(SYN_SCRIPTS) syn/reset_release.tcl syn/hold_repair.tcl syn/layout_report.tcl
	@$(MAKE) --no-print-directory pnr-unit UNIT=$*

$(UNIT_DIR)/%.synth: $(UNIT_DIR)/%.f $(SYN_SDC) $(SYN_SCRIPTS)
	@echo "synth-unit: $*, log in $(UNIT_DIR)/$*/$*.log"
	@$(MAKE) --no-print-directory synth-unit UNIT=$* > /dev/null
	@touch $@

# Every layout, the synthesis of the units not laid out whole, and the table
pnr: $(patsubst %,$(PNR_WORK)/%.done,$(PNR_LAYOUTS)) $(patsubst %,$(UNIT_DIR)/%.synth,$(filter-out $(PNR_LAYOUTS),$(SYN_UNITS)))
	$(PYTHON) syn/layout_table.py --work $(PNR_WORK) --synth $(UNIT_DIR) \
	    --units $(SYN_UNITS) --layouts $(PNR_LAYOUTS) --out $(PNR_TABLE)

# Equivalence of every routed netlist with its RTL, one at a time
EQUIV_DIR     ?= build/equiv
EQUIV_WALL    ?= 1800
EQUIV_THREADS ?= 2

# Run one proof target per unit (1), keeping each output and the verdicts in folder 2.
# A line that starts with the target's name and the unit goes into the summary too.
define equiv_units
@mkdir -p $(2)
@status=0; : > $(2)/summary.txt; \
	for unit in $(1); do \
	    $(MAKE) --no-print-directory $@-unit UNIT=$$unit 2>&1 | tee $(2)/$$unit.out || status=1; \
	    grep -E "^$@: $$unit at " $(2)/$$unit.out >> $(2)/summary.txt || true; \
	    verdict=$$(grep -E "^equiv: $$unit: .*, exit [0-9]+" $(2)/$$unit.out | tail -1); \
	    echo "$${verdict:-equiv: $$unit: no verdict}" >> $(2)/summary.txt; \
	done; \
	echo "$@: results"; cat $(2)/summary.txt; \
	if [ $$status -eq 0 ]; then echo "$@: passed"; else echo "$@: FAILED"; fi; \
	exit $$status
endef

equiv:
	$(call equiv_units,$(PNR_LAYOUTS),$(EQUIV_DIR))

equiv-unit:
	@[ -n "$(UNIT)" ] || { echo "equiv-unit: set UNIT=hem_name"; exit 1; }
	@$(EQUIV_RUN)

# Equivalence of the working RTL with a synthesis of another revision (BASE), unit by unit.
# The revision is unpacked under build/base and synthesized there by its own Makefile,
# and its netlist is proved against a reference written from the working RTL.
BASE            ?= 6477bbe
BASE_COMMIT      = $(shell git rev-parse --short --verify --quiet '$(BASE)^{commit}')
BASE_TREE        = build/base/$(BASE_COMMIT)
BASE_UNITS       = $(BASE_TREE)/build/units
BASE_THREADS    ?= 3
EQUIV_RTL_DIR    = build/equiv-rtl/$(BASE_COMMIT)
EQUIV_RTL_UNITS ?= $(or $(UNIT),hem_kf hem_cal hem_regs hem_fusion)
# A reset as NAME=LEVEL (rst_n=0) proves only the states after it, for a unit whose proof
# from every power-up state does not close
EQUIV_RESET     ?=
equiv-rtl:
	@[ -n "$(BASE_COMMIT)" ] || { echo "equiv-rtl: $(BASE) is not a commit"; exit 1; }
	@echo "equiv-rtl: $(EQUIV_RTL_UNITS) against $(BASE_COMMIT)"
	$(call equiv_units,$(EQUIV_RTL_UNITS),$(EQUIV_RTL_DIR))

equiv-rtl-unit: $(UNIT_DIR)/$(UNIT).f
	@[ -n "$(BASE_COMMIT)" ] || { echo "equiv-rtl: $(BASE) is not a commit"; exit 1; }
	@if [ ! -f $(BASE_TREE)/Makefile ]; then \
	    echo "equiv-rtl: unpacking $(BASE_COMMIT) into $(BASE_TREE)"; \
	    rm -rf $(BASE_TREE).new && mkdir -p $(BASE_TREE).new; \
	    git archive $(BASE_COMMIT) | tar -x -C $(BASE_TREE).new; \
	    mv $(BASE_TREE).new $(BASE_TREE); \
	fi
	@echo "equiv-rtl: synthesis of $(UNIT) at $(BASE_COMMIT), log in $(BASE_UNITS)/$(UNIT)/$(UNIT).log"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(BASE_TREE) build/units/$(UNIT).synth SYNTH_THREADS=$(BASE_THREADS) > /dev/null \
	    || { echo "equiv-rtl: synthesis of $(UNIT) at $(BASE_COMMIT) FAILED"; exit 1; }; \
	echo "equiv-rtl: $(UNIT) at $(BASE_COMMIT): $$($(SYNTH_FIGURES) $(BASE_UNITS)/$(UNIT)/$(UNIT).log), synthesis $$(( $$(date +%s) - start )) s in this run"
	@$(EQUIV_RTL_RUN)

# RTL against RTL of release 1.2 with eqy, for the units whose netlist proof did not close.
# The jobs in dv/equiv read the release from build/equiv-release/base and pair renamed registers
# by rule, with the unchanged arithmetic units as black boxes. One job at a time.
EQUIV_RELEASE_BASE = 6477bbe
EQUIV_RELEASE_DIR  = build/equiv-release
EQUIV_RELEASE_JOBS ?= $(sort $(wildcard dv/equiv/*.eqy))
# Address space of each proof process in KiB, so a partition that outgrows it fails alone
EQUIV_RELEASE_MEM  ?= 8000000
equiv-release:
	@[ -n "$(EQUIV_RELEASE_JOBS)" ] || { echo "equiv-release: no job in dv/equiv"; exit 1; }
	@mkdir -p $(EQUIV_RELEASE_DIR)
	@if [ ! -f $(EQUIV_RELEASE_DIR)/base/rtl/hem_top.f ]; then \
	    echo "equiv-release: unpacking $(EQUIV_RELEASE_BASE) into $(EQUIV_RELEASE_DIR)/base"; \
	    rm -rf $(EQUIV_RELEASE_DIR)/base && mkdir -p $(EQUIV_RELEASE_DIR)/base; \
	    git archive $(EQUIV_RELEASE_BASE) rtl | tar -x -C $(EQUIV_RELEASE_DIR)/base; \
	fi
	@status=0; : > $(EQUIV_RELEASE_DIR)/summary.txt; \
	for job in $(EQUIV_RELEASE_JOBS); do \
	    name=$$(basename $$job .eqy); log=$(EQUIV_RELEASE_DIR)/$$name.log; start=$$(date +%s); \
	    echo "equiv-release: $$name running, log in $$log"; \
	    code=0; (ulimit -v $(EQUIV_RELEASE_MEM); timeout $(EQUIV_WALL) eqy -f -j $(EQUIV_THREADS) -d $(EQUIV_RELEASE_DIR)/$$name $$job > $$log 2>&1) || code=$$?; \
	    took=$$(( $$(date +%s) - start )); \
	    if [ $$code -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then line="equiv-release: $$name proved equivalent ($$took s)"; \
	    else line="equiv-release: $$name NOT proved (exit $$code, $$took s)"; status=1; fi; \
	    echo "$$line"; echo "$$line" >> $(EQUIV_RELEASE_DIR)/summary.txt; \
	done; \
	if [ $$status -eq 0 ]; then echo "equiv-release: passed"; else echo "equiv-release: FAILED"; fi; \
	exit $$status

clean:
	rm -rf build
