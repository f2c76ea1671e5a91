# ============================================================================
# Makefile : lint, elaboration, tests and measurements
# ============================================================================

BUILDS    := large small
TOP       := zm_top
BUILD_DIR := build
PYTHON    ?= python3
JOBS      ?= $(shell env -u OMP_NUM_THREADS -u OMP_THREAD_LIMIT nproc)
FLOW_HOME ?= /opt/orfs/flow

export FLOW_HOME

# Each check holds one job slot, so numpy's BLAS runs one thread
export OPENBLAS_NUM_THREADS ?= 1
export OMP_NUM_THREADS      ?= 1

MAKEFLAGS += --no-print-directory

.PHONY: all ci lint elab elab-small elab-large test test-model test-rtl test-full test-rtl-full test-long mutants coverage clean

all: ci

# Every check runs beside the others on one jobserver of JOBS slots, and a
# failing check lets the others finish before the run fails
ci:
	$(MAKE) -k -j$(JOBS) lint elab test mutants formal

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt \
	  -f rtl/common/macros.f -f rtl/zm_$*.f -f rtl/zm_checkers.f
	slang --quiet --top $(TOP) -f rtl/common/macros.f -f rtl/zm_$*.f -f rtl/zm_checkers.f

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# One build after the other, to keep the peak memory of one Yosys process
elab:
	$(MAKE) elab-small
	$(MAKE) elab-large

# The small build is checked flat, so loops through module ports are found.
# The check pass does not finish on the large build flat, so the large build
# keeps its hierarchy and every module is checked on its own.
elab-small:
	mkdir -p $(BUILD_DIR)/elab
	ZM_FILELIST=rtl/zm_small.f yosys -q -l $(BUILD_DIR)/elab/small.log -c syn/elab.tcl

elab-large:
	mkdir -p $(BUILD_DIR)/elab
	ZM_FILELIST=rtl/zm_large.f ZM_ELAB_HIERARCHY=1 \
	  yosys -q -l $(BUILD_DIR)/elab/large.log -c syn/elab.tcl

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: test-model test-rtl

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

test-rtl:
	$(PYTHON) dv/scripts/run_tests.py -j $(JOBS)

# Every group, outside the per-landing run
test-full: test-model test-rtl-full

test-rtl-full:
	$(PYTHON) dv/scripts/run_tests.py --all -j $(JOBS)

# Long measurements alone
test-long:
	$(PYTHON) dv/scripts/run_tests.py --group long -j $(JOBS)

# ----------------------------------------------------------------------------
# Coverage of the make test simulations, built again in build/cov
# ----------------------------------------------------------------------------
# The report runs also after a failing test, and the target then fails
coverage:
	$(PYTHON) dv/scripts/run_tests.py --coverage -j $(JOBS); \
	status=$$?; $(PYTHON) dv/scripts/coverage.py && exit $$status

# ----------------------------------------------------------------------------
# Mutants (deliberate one-line faults, applied to copies only)
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/scripts/mutants.py run -j $(JOBS)

clean:
	rm -rf $(BUILD_DIR)

# ----------------------------------------------------------------------------
# Formal proofs (SymbiYosys, small sizes)
# ----------------------------------------------------------------------------
# Each proof is one task of a .sby file of dv/formal, named file.task, and
# passes only when sby reports PASS
FORMAL_DIR    := $(BUILD_DIR)/formal
FORMAL_PROOFS := fifo_flop.depth1 fifo_flop.depth3 fifo_flop.depth4 \
                 wrr_arb.fixed wrr_arb.free dma_rd.order \
                 sched_regions.owners sched_llr.stream

.PHONY: formal formal-packages

formal:
	$(MAKE) -k $(addprefix formal-,$(FORMAL_PROOFS))

# The reorder buffer proof reads the packages with two clients, two slots,
# two-beat bursts and 4-bit data, and the LLR stream proof reads zm_pkg with
# four jobs, 2-bit tags and one LLR a beat
formal-packages:
	mkdir -p $(FORMAL_DIR)/packages
	sed -e 's/AxiDataWidth  = 512;/AxiDataWidth  = 4;/' \
	    -e 's/AxiMaxReads   = 32;/AxiMaxReads   = 2;/' \
	    rtl/zm_pkg.sv > $(FORMAL_DIR)/packages/zm_pkg.sv
	sed -e 's/NumRdClients = 6;/NumRdClients = 2;/' \
	    -e 's/MaxBurstBeats = 16;/MaxBurstBeats = 2;/' \
	    rtl/dma_regs/zm_dma_pkg.sv > $(FORMAL_DIR)/packages/zm_dma_pkg.sv
	grep -q 'AxiDataWidth  = 4;' $(FORMAL_DIR)/packages/zm_pkg.sv
	grep -q 'AxiMaxReads   = 2;' $(FORMAL_DIR)/packages/zm_pkg.sv
	grep -q 'NumRdClients = 2;' $(FORMAL_DIR)/packages/zm_dma_pkg.sv
	grep -q 'MaxBurstBeats = 2;' $(FORMAL_DIR)/packages/zm_dma_pkg.sv
	sed -e 's/UlQueueDepth  = 96;/UlQueueDepth  = 4;/' \
	    -e 's/LlrPerBeat    = 64;/LlrPerBeat    = 1;/' \
	    -e 's/TagWidth      = 8;/TagWidth      = 2;/' \
	    rtl/zm_pkg.sv > $(FORMAL_DIR)/packages/zm_pkg_llr.sv
	grep -q 'UlQueueDepth  = 4;' $(FORMAL_DIR)/packages/zm_pkg_llr.sv
	grep -q 'LlrPerBeat    = 1;' $(FORMAL_DIR)/packages/zm_pkg_llr.sv
	grep -q 'TagWidth      = 2;' $(FORMAL_DIR)/packages/zm_pkg_llr.sv

formal-dma_rd.order formal-sched_llr.stream: formal-packages

formal-%:
	mkdir -p $(FORMAL_DIR)
	sby -f -d $(FORMAL_DIR)/$* $(wildcard dv/formal/*/$(basename $*).sby) $(patsubst .%,%,$(suffix $*)) \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; tail -n 1 $(FORMAL_DIR)/$*.log; \
	test $$status -eq 0 && grep -q '^PASS' $(FORMAL_DIR)/$*/status

# ----------------------------------------------------------------------------
# Synthesis of every unit (make synth), or of one (make synth UNIT=zm_inv)
# ----------------------------------------------------------------------------
BUILD ?= large

# Longest runs first, so that the last ones to start are short
SYNTH_UNITS := zm_inv zm_dft zm_dfe zm_dlw zm_mf zm_gram zm_sched zm_prec \
               zm_demap zm_ingest zm_sched_dl zm_dma_regs

# Units at a time, and the resident-memory guard of each flow run in kB.
# Two runs of 10 GB leave room for the rest of a 24 GB machine.
SYNTH_JOBS            ?= 2
SYNTH_MEMORY_LIMIT_KB ?= 10000000

.PHONY: synth $(addprefix synth-,$(SYNTH_UNITS))

ifdef UNIT
synth: synth-$(UNIT)
else
# Every unit runs, and the table of all of them is printed, before a failure
# of any one fails the target
synth:
	$(MAKE) -k -j$(SYNTH_JOBS) $(addprefix synth-,$(SYNTH_UNITS)); \
	status=$$?; \
	$(PYTHON) syn/summary.py --table --build $(BUILD) $(SYNTH_UNITS) || status=1; \
	exit $$status
endif

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	ZM_MEMORY_LIMIT_KB=$(SYNTH_MEMORY_LIMIT_KB) syn/synth.sh $* $(BUILD)

# ----------------------------------------------------------------------------
# Target measurements (large build, outside the per-landing run)
# ----------------------------------------------------------------------------
.PHONY: measure-throughput measure-sinr measure-iteration measure-precoder

MEASURE_RUNS := top_throughput_large top_capacity_large

# Slot tables of the simulation and figures of its post check, per run
measure-throughput:
	$(PYTHON) dv/scripts/run_tests.py --group long -j 2 -k '^top_(throughput|capacity)_large$$'; \
	status=$$?; \
	for run in $(MEASURE_RUNS); do \
	  echo "measure-throughput: $$run"; \
	  grep -h '^measure:' $(BUILD_DIR)/test/run/$$run/sim.log \
	    $(BUILD_DIR)/test/run/$$run/$$run.post.log || status=1; \
	done; \
	exit $$status

measure-sinr:
	$(PYTHON) dv/model/measure_sinr_top.py --build large --draws 100 --waveform ofdm
	$(PYTHON) dv/model/measure_sinr_top.py --build large --draws 100 --waveform dfts

# Uncoded BER per pass of the bit-true model against the IB-DFE (small build)
measure-iteration:
	$(PYTHON) dv/model/measure_iteration.py -j 2

measure-precoder:
	$(PYTHON) dv/model/measure_precoder.py
