# Berehynia-LL build, lint and test

SHELL    := /bin/bash
BUILD    ?= build
TEST     ?=
SEED     ?= 1
FLIT_ERR ?= 0
BYTE_ERR ?= 0
PROOF    ?=
DEPTH    ?=
REORDER_DEPTH ?=
MACROS   ?=
COVER_ONLY ?=
REGRESS_LIST ?= dv/tests/regress.list
export REGRESS_LIST
UNIT     ?=
JOBS     ?= $(shell nproc)

RTL_F    := rtl/bry.f
TB_F     := dv/tb/bry_tb.f
SVA_F    := dv/sva/bry_sva.f
VENV     := $(BUILD)/venv
PYTHON   := $(VENV)/bin/python3
# DEPTH, REORDER_DEPTH and MACROS name the simulator's folder suffix and its Verilator arguments
TB_SETTINGS := $(if $(DEPTH),DEPTH=$(DEPTH)) $(if $(REORDER_DEPTH),REORDER_DEPTH=$(REORDER_DEPTH)) \
             $(if $(MACROS),MACROS=$(MACROS))
TB_CONFIG := $(shell bash dv/list_fields.sh --suffix $(TB_SETTINGS) || echo error)
$(if $(filter error,$(TB_CONFIG)),$(error DEPTH and REORDER_DEPTH take a whole number, MACROS only 1))
TB_ARGS  := $(shell bash dv/list_fields.sh --args $(TB_SETTINGS))
TB_DIR   := $(BUILD)/tb$(TB_CONFIG)
TB_BIN   := $(TB_DIR)/Vbry_tb_top
RTL_SRC  := $(shell sed -e 's/\#.*//' $(RTL_F) 2>/dev/null)
TB_SRC   := $(wildcard dv/tb/*.sv dv/tests/*.svh dv/sva/*.sv)
# Simulation models of the fakeram7 and fakeregfile tiles. MACROS=1 builds the RAM wrappers on
# the tiles that synthesis and layout use, with these models.
MACRO_SRC := $(wildcard dv/macro/*.sv)
COV_VLT  := dv/coverage.vlt

# Compile every Verilator build through ccache when it is installed. The cache is kept in the
# build folder and keyed on paths relative to the repository, so the copies that the mutant
# runner builds share it. It is held to 4 GB so that CI fits on a small disk.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := true
export CCACHE_MAXSIZE ?= 4G
endif

# Lint flags. UNUSEDPARAM: package constants are shared by every unit, and
# each unit uses only some of them.
LINT     := verilator --lint-only -Wall -Wno-UNUSEDPARAM rtl/bry_lint.vlt
# The simulator's evaluation code is compiled at -O1 and its set-up code, which holds the
# coverage tables in one large function, without optimisation, to keep the build short.
# The C++ is grouped into eight files whatever JOBS is. With fewer groups, the group that
# holds the test program took most of a two-job build.
VFLAGS   := --binary --timing --assert -Wno-fatal -x-initial unique -x-assign unique \
            --build-jobs $(JOBS) --output-groups 8 -O2 -MAKEFLAGS OPT_FAST=-O1
# The regression simulator counts line, branch and cover points, so make coverage only merges
# the data that make test leaves.
COV_FLAGS := --coverage-line --coverage-user $(COV_VLT)

.PHONY: all lint elab parts sim sims list-sims test coverage model formal mutants synth gls pnr venv clean

all: lint elab test

venv: $(VENV)/.done

$(VENV)/.done:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet reedsolo galois
	touch $@

lint:
	@echo "lint: verilator simulation build"
	$(LINT) -f $(RTL_F) --top-module bry_top
	@echo "lint: verilator synthesis build"
	@# UNUSEDSIGNAL: with SYNTHESIS defined, signals read only by assertions are
	@# unused; the simulation build above checks unused signals.
	$(LINT) -Wno-UNUSEDSIGNAL -DSYNTHESIS -DBRY_ASAP7_MACROS -f $(RTL_F) $(MACRO_SRC) --top-module bry_top
	@echo "lint: slang simulation build"
	slang -q -f $(RTL_F) --top bry_top
	@echo "lint: slang synthesis build"
	slang -q -DSYNTHESIS -DBRY_ASAP7_MACROS -f $(RTL_F) syn/bry_macros_bb.sv --top bry_top
	@echo "lint: layout pin counts of syn/config.mk against the wrappers"
	python3 syn/check_pins.py
	@echo "lint: verible format"
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@bad=0; for f in $$(sed -e 's/#.*//' $(RTL_F)); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint: $$f is not in verible format"; bad=1; }; \
	done; exit $$bad
	@echo "lint: pass"

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab.log syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"
	$(MAKE) --no-print-directory parts BUILD=$(BUILD)

parts:
	@mkdir -p $(BUILD)/parts
	python3 syn/check_parts.py --work $(BUILD)/parts

$(TB_BIN): $(RTL_SRC) $(TB_SRC) $(RTL_F) $(TB_F) $(SVA_F) $(COV_VLT) $(if $(MACROS),$(MACRO_SRC))
	@mkdir -p $(TB_DIR)
	verilator $(VFLAGS) $(TB_ARGS) $(COV_FLAGS) -f $(RTL_F) -f $(SVA_F) -f $(TB_F) \
	  --top-module bry_tb_top -Mdir $(TB_DIR) \
	  -o Vbry_tb_top > $(TB_DIR)/build.log 2>&1 || (tail -40 $(TB_DIR)/build.log; exit 1)

sim: $(TB_BIN)

# Build the simulator of every other configuration that the regression list names
LIST_CONFIGS := $(shell bash dv/list_fields.sh --configs $(REGRESS_LIST))

list-sims:
	@pids=; \
	for config in $(LIST_CONFIGS); do \
	  depth=; reorder=; macros=; \
	  for field in $${config//,/ }; do \
	    case $$field in DEPTH=*) depth=$${field#*=} ;; REORDER_DEPTH=*) reorder=$${field#*=} ;; \
	      MACROS=*) macros=$${field#*=} ;; esac; \
	  done; \
	  echo "test: simulator with DEPTH=$$depth REORDER_DEPTH=$$reorder MACROS=$$macros"; \
	  $(MAKE) --no-print-directory sim BUILD=$(BUILD) JOBS=$(JOBS) DEPTH=$$depth REORDER_DEPTH=$$reorder \
	    MACROS=$$macros & \
	  pids="$$pids $$!"; \
	done; \
	status=0; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status

# Build every regression simulator side by side, each with JOBS compile jobs
sims:
	$(MAKE) --no-print-directory -j 2 $(TB_BIN) list-sims

# DEPTH overrides the replay and reorder depths of both instances, REORDER_DEPTH the reorder
# depth alone and MACROS=1 builds the RAM tiles, each in a simulator and log folder of its own
test: venv $(TB_BIN) $(if $(TEST),,list-sims)
	PYTHON=$(PYTHON) BUILD=$(if $(DEPTH)$(REORDER_DEPTH)$(MACROS),$(TB_DIR),$(BUILD)) BUILD_ROOT=$(BUILD) \
	  REGRESS_JOBS=$${REGRESS_JOBS:-$(JOBS)} bash dv/regress.sh "$(TEST)" $(SEED) $(FLIT_ERR) $(BYTE_ERR)

# COVER_ONLY merges the named tests alone, as a partial result
coverage:
	COVER_ONLY="$(COVER_ONLY)" bash dv/coverage.sh $(BUILD)

model:
	bash model/run.sh $(abspath $(BUILD))/model

formal:
	bash formal/run.sh "$(PROOF)" $(BUILD)/formal

mutants: venv
	PYTHON=$(PYTHON) BUILD=$(BUILD) bash dv/mutants/run.sh

synth:
	bash syn/run.sh synth $(BUILD)/syn

gls:
	bash dv/gls/run.sh $(BUILD)/gls $(BUILD)/syn/results/asap7/bry_top/bry/1_2_yosys.v

pnr:
	bash syn/run.sh pnr $(BUILD)/pnr "$(UNIT)"

clean:
	rm -rf $(BUILD)
