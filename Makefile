# Crestone-LMAC build and test

BUILD_DIR ?= build
BUILDS    := large small
SMALL_large := 0
SMALL_small := 1
JOBS      ?= $(shell nproc)
PYTHON    ?= python3

export TMPDIR ?= /tmp
# One compiler cache for every build of the tree, mutant copies included
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

.PHONY: all lint test elab model synth pnr gates soak unit top pytest mutants clean

all: lint test elab

# Verilator -Wall and slang on each shipped build, the two builds side by side.
# Each tool's messages print together when it ends, and any failing step fails lint.
lint:
	@$(MAKE) --no-print-directory -j2 --output-sync=line $(addprefix lint-,$(BUILDS))
	@echo "lint: clean"

.PHONY: $(addprefix lint-,$(BUILDS))
$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall rtl/lint.vlt -F rtl/clm_lmac.f --top-module clm_lmac \
	  -GSMALL_BUILD=$(SMALL_$*)
	@echo "lint: slang $*"
	@slang -q -F rtl/clm_lmac.f --top clm_lmac -G SMALL_BUILD=$(SMALL_$*)
	@echo "lint: $* clean"

# Unit, model and top-level tests; COVERAGE=1 instruments the unit benches
# and both top builds
COVERAGE ?= 0
test:
	@mkdir -p $(BUILD_DIR)
	@COVERAGE=$(COVERAGE) SUITE=ci dv/scripts/run_tests.sh $(BUILD_DIR) $(JOBS)

# Every top-level test in each build it names, outside CI
.PHONY: test-full
test-full:
	@mkdir -p $(BUILD_DIR)
	@COVERAGE=$(COVERAGE) SUITE=full dv/scripts/run_tests.sh $(BUILD_DIR) $(JOBS)

# One test by name, for example make test-one T=clm_fifo
test-one:
	@dv/scripts/run_one.sh $(BUILD_DIR) $(T)

# Merge and check the data of the last make test COVERAGE=1
.PHONY: coverage
coverage:
	@$(PYTHON) dv/coverage/report.py $(BUILD_DIR)

# Yosys reads each build and checks for latches, loops and drivers
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys $$b"; \
	  SMALL=$$( [ $$b = small ] && echo 1 || echo 0 ) yosys -q -l $(BUILD_DIR)/elab/$$b.log -c syn/elab.tcl || exit 1; \
	done
	@echo "elab: clean"

# SymbiYosys proofs at window 8 and two sessions
.PHONY: formal
formal:
	@dv/formal/run.sh $(BUILD_DIR)/formal 2

# Two-block soak at the requirements' 5,000 MSDUs, outside CI
soak:
	@mkdir -p $(BUILD_DIR)
	@LOOP_MSDUS=2500 dv/scripts/run_one.sh $(BUILD_DIR) loop_soak

# Murphi models of the block-ack exchange and the reorder pipeline
model:
	@model/run.sh $(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR)

# Synthesis and timing of the full-size design on ASAP7
synth:
	@syn/synth.sh $(BUILD_DIR)/synth large

# Layout of the units, each from one config and SDC, outside CI
PNR_UNITS ?= clm_resp clm_airtime clm_regs clm_chan_access
pnr:
	@for u in $(PNR_UNITS); do syn/pnr.sh $(BUILD_DIR)/pnr/$$u $$u small || exit 1; done
	@$(PYTHON) syn/pnr_report.py $(addprefix $(BUILD_DIR)/pnr/,$(PNR_UNITS))

# Small build's netlist from unknown state in Icarus, outside CI
gates:
	@dv/gates/run.sh $(BUILD_DIR)/gates

# Planted one-line faults of the units whose own tests pass
MUTANT_UNITS := lib airtime chan_access tx_ba rx_reorder dma tx_agg resp rx_deagg regs stage crypto
mutants:
	@$(PYTHON) dv/mutants/run.py $(BUILD_DIR)/mutants $(JOBS) $(MUTANT_UNITS)
