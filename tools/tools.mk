# =============================================================================
# tools.mk : synthesis, layout, simulator and equivalence commands
# =============================================================================
GATESYN   ?= gatesyn
LAYPNR    ?= /usr/local/bin/laypnr
POPPY     ?= poppy
EQCHECK   ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow

comma := ,
space := $(subst ,, )

SYNTH_THREADS    ?= 2
SYNTH_MEMORY_KB  ?= 13000000
SYNTH_ONE_THREAD ?= pkd_em
PNR_CORES        ?= 4
PNR_MEMORY_KB    ?= 16000000
EQ_THREADS       ?= 2
EQ_WALL_S        ?= 3600
EQ_MAX_SIZE      ?= 536870912
EQ_RSS_GB        ?= 18

ASAP7_LIB  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_LIB)/fakeram7_64x256.lib

SDC         := syn/constraints.sdc
SYNTH_KEEP  ?= pkd_em_lane pkd_em_soft pkd_farrow_horner pkd_cmul pkd_demap_llr pkd_phase_slice \
               pkd_input_cond_pol
LAYOUT_CONF := $(CURDIR)/syn/config.mk
SYNTH_DIR   := $(BUILD)/synth
PNR_DIR     := $(abspath $(BUILD)/pnr)

# Layout blocks. Every unit and top-level block is laid out alone. The
# requirements let a block past 40,000 cells go at a reduced size or unit by
# unit:
# - LAYOUT_FULL: laid out at LANES = 16, the product size.
# - LAYOUT_REDUCED: pkd_mimo_eq (1.58 million cells) and pkd_em (2.59 million)
#   outgrow the memory of one layout run at LANES = 16, so their full-size
#   figure is that of synthesis, and they are laid out at LANES = 4.
# - The whole instance at LANES = 4 (1.93 million cells) is laid out unit by
#   unit: every unit and top-level block with a LANES parameter at LANES = 4
#   (pnr-pkd_rx_4). A block without one is the same design at both sizes. The
#   pkd_rx module itself adds only the s_axis_tready register and the wires.
UNITS          := pkd_ctrl pkd_input_cond pkd_timing_rec pkd_eq_adapt pkd_mimo_eq \
                  pkd_frame_sync pkd_freq_rec pkd_kalman pkd_sym_store pkd_em \
                  pkd_phase_out pkd_demap
LAYOUT_REDUCED := pkd_mimo_eq pkd_em
LAYOUT_FULL     = $(filter-out $(LAYOUT_REDUCED),$(UNITS) $(TOP_LEVEL_BLOCKS))
PNR_BLOCKS_16   = $(addsuffix _16,$(LAYOUT_FULL))
LANE_BLOCKS     = $(foreach block,$(UNITS) $(TOP_LEVEL_BLOCKS), \
                    $(if $(shell grep -l 'parameter *LANES' rtl/$(block).v),$(block)))
PNR_BLOCKS_4    = $(addsuffix _4,$(LANE_BLOCKS))
PNR_BLOCKS      = $(PNR_BLOCKS_16) $(PNR_BLOCKS_4)

# Synthesis blocks: the units and the top-level blocks of the Makefile
TOP_LEVEL_BLOCKS ?=
SYNTH_BLOCKS     := $(UNITS) $(TOP_LEVEL_BLOCKS)

.PHONY: tools-check elab synth synth-units pnr pnr-pkd_rx_4 equiv $(addprefix synth-,$(SYNTH_BLOCKS)) \
        $(addprefix pnr-,$(PNR_BLOCKS)) $(addprefix equiv-,$(PNR_BLOCKS))

# Block name to top, lanes ("-" where the top has no LANES) and reset ports
block_top    = $(patsubst %_$(lastword $(subst _, ,$1)),%,$1)
block_lanes  = $(if $(shell grep -l 'parameter *LANES' rtl/$(call block_top,$1).v),$(lastword $(subst _, ,$1)),-)
block_resets = $(shell grep -oE 'input +wire +(aresetn|presetn)\b' rtl/$(call block_top,$1).v | \
                 awk '{print $$NF}' | sort -u | paste -sd, -)

# =============================================================================
# Elaboration check
# =============================================================================
# Reads the whole design at both sizes and refuses latches, combinational
# loops, undriven and multiply driven nets.
elab:
	@for lanes in $(BUILDS); do \
	  echo "elaboration check, LANES=$$lanes"; \
	  $(GATESYN) lint --top pkd_rx --rules chip --no-latches \
	    -G LANES=$$lanes -I rtl -F $(RTL_LIST) || exit 1; \
	done

# =============================================================================
# Synthesis
# =============================================================================
# A second thread adds about 2 GB to the peak of pkd_em at LANES = 16, so the
# blocks of SYNTH_ONE_THREAD build with one. The netlist is the same at any
# thread count.
synth_threads = $(if $(filter $(call block_top,$1),$(SYNTH_ONE_THREAD)),1,$(SYNTH_THREADS))

# $(call run_synth,BLOCK,OUT_DIR,KEPT_MODULES)
define run_synth
	rm -rf $2 && mkdir -p $2
	ulimit -v $(SYNTH_MEMORY_KB); TMPDIR=/tmp $(GATESYN) tools/synth.tcl $(call block_top,$1) \
	  $(call block_lanes,$1) $(call block_resets,$1) \
	  $(or $(subst $(space),$(comma),$(strip $3)),-) $(RTL_LIST) $(SDC) $2 \
	  $(call synth_threads,$1) $(SYNTH_LIBS) > $2/synth.log 2>&1 \
	  || { tail -n 20 $2/synth.log; echo "FAIL: synthesis of $1"; exit 1; }
endef

# pkd_em alone takes more than half of the memory cap, so the release step
# synthesizes and times every unit alone at full size. synth-whole-LANES
# builds the whole instance in one run, for the netlist simulation at four
# lanes or on a machine that has the memory for sixteen.
synth:
	-$(MAKE) -k synth-units
	$(PYTHON) tools/check_results.py table $(SYNTH_DIR) $(SYNTH_BLOCKS) \
	  > $(SYNTH_DIR)/units.txt; \
	  status=$$?; cat $(SYNTH_DIR)/units.txt; exit $$status

synth-whole-%:
	$(call run_synth,pkd_rx_$*,$(SYNTH_DIR)/pkd_rx_$*,$(SYNTH_KEEP) $(UNITS))
	$(PYTHON) tools/check_results.py synth $(SYNTH_DIR)/pkd_rx_$* pkd_rx \
	  > $(SYNTH_DIR)/pkd_rx_$*/summary.txt; \
	  status=$$?; cat $(SYNTH_DIR)/pkd_rx_$*/summary.txt; exit $$status

# Every unit and top-level block alone at full size, with its ports on the
# budgets of the SDC
define synth_unit
synth-$1:
	$$(call run_synth,$1_16,$(SYNTH_DIR)/$1_16,$(SYNTH_KEEP))
	$(PYTHON) tools/check_results.py synth $(SYNTH_DIR)/$1_16 $1 \
	  > $(SYNTH_DIR)/$1_16/summary.txt; \
	  status=$$$$?; cat $(SYNTH_DIR)/$1_16/summary.txt; exit $$$$status
endef
$(foreach unit,$(SYNTH_BLOCKS),$(eval $(call synth_unit,$(unit))))

synth-units: $(addprefix synth-,$(SYNTH_BLOCKS))

# =============================================================================
# Place and route
# =============================================================================
# The stock flow takes the netlist and constraints as its own synthesis
# results. Make must not rebuild them, so both are named with -o. The
# databases of the stages before the final one are deleted once the block is
# judged, because they take about 13 GB for pkd_em at LANES = 4 and the whole
# set would not fit the build disk.
define pnr_block
pnr-$1:
	$$(call run_synth,$1,$(PNR_DIR)/$1/synth,$(SYNTH_KEEP) \
	  $$(if $$(filter pkd_rx,$$(call block_top,$1)),$(UNITS)))
	$(PYTHON) tools/check_results.py synth $(PNR_DIR)/$1/synth $$(call block_top,$1) \
	  > $(PNR_DIR)/$1/synth/summary.txt || true
	rm -rf $(PNR_DIR)/$1/flow
	mkdir -p $(PNR_DIR)/$1/flow/results/asap7/$1/base
	cp $(PNR_DIR)/$1/synth/$$(call block_top,$1).v \
	  $(PNR_DIR)/$1/flow/results/asap7/$1/base/1_2_yosys.v
	cp $(SDC) $(PNR_DIR)/$1/flow/results/asap7/$1/base/1_2_yosys.sdc
	cd $(PNR_DIR)/$1/flow && ulimit -v $(PNR_MEMORY_KB) && $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(LAYOUT_CONF) FLOW_HOME=$(FLOW_HOME) \
	  WORK_HOME=$(PNR_DIR)/$1/flow DESIGN_NAME=$$(call block_top,$1) \
	  DESIGN_NICKNAME=$1 PKD_LANES=$$(call block_lanes,$1) \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  -o $(PNR_DIR)/$1/flow/results/asap7/$1/base/1_2_yosys.v \
	  -o $(PNR_DIR)/$1/flow/results/asap7/$1/base/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/$1/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$1/flow.log; echo "FAIL: layout of $1"; exit 1; }
	$(PYTHON) tools/check_results.py layout $(PNR_DIR)/$1/flow $1 --cap-kb $(PNR_MEMORY_KB) \
	  > $(PNR_DIR)/$1/signoff.txt; \
	  status=$$$$?; cat $(PNR_DIR)/$1/signoff.txt; \
	  find $(PNR_DIR)/$1/flow/results/asap7/$1/base -maxdepth 1 \
	    \( -name '[1-5]_*.odb' -o -name '6_1_*.odb' -o -name '6_1_merged.gds' \) -delete; \
	  exit $$$$status
endef
$(foreach block,$(PNR_BLOCKS),$(eval $(call pnr_block,$(block))))

# The whole instance at LANES = 4, unit by unit
pnr-pkd_rx_4: $(addprefix pnr-,$(PNR_BLOCKS_4))

pnr: $(addprefix pnr-,$(PNR_BLOCKS_16)) pnr-pkd_rx_4

# =============================================================================
# Equivalence of routed netlists
# =============================================================================
# The checker refuses inputs in its working folder, so they sit one below.
EQ_LIB_LIST := $(subst $(space),$(comma)$(space),$(foreach lib,$(SYNTH_LIBS),'$(lib)'))

define eqcheck_block
equiv-$1:
	rm -rf $(PNR_DIR)/$1/eqcheck && mkdir -p $(PNR_DIR)/$1/eqcheck/in
	cp $(PNR_DIR)/$1/flow/results/asap7/$1/base/6_final.v \
	  $(PNR_DIR)/$1/eqcheck/in/net.v
	cp -r $(PNR_DIR)/$1/synth/stages $(PNR_DIR)/$1/eqcheck/in/stages
	$(GATESYN) ref --top $$(call block_top,$1) \
	  $$(if $$(filter -,$$(call block_lanes,$1)),,-G LANES=$$(call block_lanes,$1)) \
	  -D PKD_RAM_MACROS=1 -I rtl $$(addprefix --lib ,$(SYNTH_LIBS)) \
	  --findings $(PNR_DIR)/$1/eqcheck/in/ref.found \
	  -o $(PNR_DIR)/$1/eqcheck/in/ref.v -F $(RTL_LIST) \
	  > $(PNR_DIR)/$1/eqcheck/ref.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$1/eqcheck/ref.log; echo "FAIL: reference of $1"; exit 1; }
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$$(call block_top,$1)'" \
	  "verilog_design2_top: '$$(call block_top,$1)'" \
	  "liberty_files: [$(EQ_LIB_LIST)]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['in/stages']" \
	  "threads: $(EQ_THREADS)" \
	  "budget_wall_s: $(EQ_WALL_S)" \
	  "budget_rss_gb: $(EQ_RSS_GB)" \
	  "max_size: $(EQ_MAX_SIZE)" \
	  "report_json: report.json" \
	  > $(PNR_DIR)/$1/eqcheck/job.yaml
	cd $(PNR_DIR)/$1/eqcheck && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  status=$$$$?; echo "exit $$$$status" > status.txt; tail -n 5 eqcheck.log; \
	  if [ $$$$status -ne 0 ]; then echo "FAIL: eqcheck of $1 exited $$$$status"; exit 1; fi
	@echo "PASS: routed $1 equals its RTL"
endef
$(foreach block,$(PNR_BLOCKS),$(eval $(call eqcheck_block,$(block))))

equiv: $(addprefix equiv-,$(PNR_BLOCKS))

# =============================================================================
# Table of every block
# =============================================================================
# Synthesis, layout and equivalence figures of each block as they stand in the
# build folder. A block without its reports is listed as such and fails.
RESULT_BLOCKS ?= $(PNR_BLOCKS)

.PHONY: results
results:
	$(PYTHON) tools/check_results.py blocks $(BUILD) $(RESULT_BLOCKS)

# =============================================================================
# Netlist simulation
# =============================================================================
# Both runs take the whole-instance netlist with the platform's cell models,
# without timing, so every register starts at X.
GLS_DIR      := $(abspath $(BUILD)/gls)
GLS_LANES    ?= 4
GLS_NETLIST   = $(SYNTH_DIR)/pkd_rx_$(GLS_LANES)/pkd_rx.v
GLS_RESET_TB ?= dv/top/pkd_rx_reset_gls.sv
GLS_MODULE   ?= test_regs
GLS_TESTCASE ?= RegisterResetValues
CELL_MODELS  := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_SOURCES   = $(abspath $(GLS_NETLIST)) $(CELL_MODELS) $(abspath dv/sim_models/fakeram7_64x256.v)
GLS_PYTHON    = $(CURDIR)/dv:$(CURDIR)/dv/top:$(CURDIR)/dv/bench:$(CURDIR)/dv/model

.PHONY: gls gls-reset gls-test test-fourstate formal-sim

gls: gls-reset gls-test

gls-reset:
	@test -f $(GLS_NETLIST) || { echo "FAIL: $(GLS_NETLIST) is missing, run make synth-whole-$(GLS_LANES)"; exit 1; }
	@test -f $(GLS_RESET_TB) || { echo "FAIL: $(GLS_RESET_TB) is missing"; exit 1; }
	rm -rf $(GLS_DIR)/reset && mkdir -p $(GLS_DIR)/reset
	cd $(GLS_DIR)/reset && $(POPPY) sim $(GLS_SOURCES) $(abspath $(GLS_RESET_TB)) \
	  --top pkd_rx_reset_gls -G LANES=$(GLS_LANES) --timescale 1ns/1ps -nospecify --seed 1 \
	  > sim.log 2>&1; \
	  status=$$?; tail -n 5 sim.log; \
	  if [ $$status -ne 0 ] || ! grep -q "reset check done" sim.log; then \
	    echo "FAIL: netlist reset check"; exit 1; fi
	@echo "PASS: netlist leaves reset with every control output known"

gls-test:
	@test -f $(GLS_NETLIST) || { echo "FAIL: $(GLS_NETLIST) is missing, run make synth-whole-$(GLS_LANES)"; exit 1; }
	rm -rf $(GLS_DIR)/test && mkdir -p $(GLS_DIR)/test
	cd $(GLS_DIR)/test && \
	  COCOTB_TEST_MODULES=$(GLS_MODULE) COCOTB_TOPLEVEL=pkd_rx \
	  COCOTB_TEST_FILTER=$(GLS_TESTCASE) COCOTB_RESULTS_FILE=results.xml \
	  PYGPI_PYTHON_BIN=$$($(PYTHON) -c 'import sys; print(sys.executable)') \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(GLS_PYTHON) \
	  $(POPPY) sim $(GLS_SOURCES) --top pkd_rx --timescale 1ns/1ps -nospecify --seed 1 \
	    -vpi $$(cocotb-config --lib-name-path vpi icarus) > sim.log 2>&1; \
	  tail -n 15 sim.log
	$(PYTHON) -c 'import sys, xml.etree.ElementTree as et; \
	  cases = list(et.parse(sys.argv[1]).iter("testcase")); \
	  bad = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]; \
	  print(f"{len(cases)} tests, {len(bad)} failed {bad}"); \
	  sys.exit(0 if cases and not bad else 1)' $(GLS_DIR)/test/results.xml \
	  || { echo "FAIL: netlist top-level test"; exit 1; }
	@echo "PASS: netlist passes $(GLS_MODULE).$(GLS_TESTCASE)"

# =============================================================================
# Tool presence
# =============================================================================
tools-check:
	@for tool in $(GATESYN); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

# =============================================================================
# Benches on the four-state simulator
# =============================================================================
# A failed cocotb test still exits 0 here, so the verdict comes from the
# results file.
POPPY_BENCHES ?= kalman

test-fourstate:
	@for bench in $(POPPY_BENCHES); do \
	  rm -rf $(BUILD)/poppy/$$bench && mkdir -p $(BUILD)/poppy/$$bench; \
	  ( cd $(BUILD)/poppy/$$bench && \
	    COCOTB_TEST_MODULES=test_$$bench COCOTB_TOPLEVEL=pkd_$$bench \
	    COCOTB_RESULTS_FILE=results.xml \
	    PYGPI_PYTHON_BIN=$$($(PYTHON) -c 'import sys; print(sys.executable)') \
	    GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	    PYTHONPATH=$(CURDIR)/dv/bench/$$bench:$(CURDIR)/dv/model:$(CURDIR)/dv \
	    $(POPPY) sim -F $(CURDIR)/dv/bench/$$bench/$$bench.f --top pkd_$$bench \
	      --timescale 1ns/1ps --seed 1 -vpi $$(cocotb-config --lib-name-path vpi icarus) \
	      > sim.log 2>&1 ); \
	  $(PYTHON) dv/results_check.py $(BUILD)/poppy/$$bench/results.xml || exit 1; \
	done

# =============================================================================
# Proof harnesses on the four-state simulator
# =============================================================================
# A random run of every proof harness, which checks each proof property in
# its concurrent form.
formal-sim:
	rm -rf $(BUILD)/formal-sim && mkdir -p $(BUILD)/formal-sim
	cd $(BUILD)/formal-sim && $(POPPY) sim -F $(CURDIR)/dv/formal/pkd_formal_tb.f \
	  --top pkd_formal_tb --seed 1 > sim.log 2>&1 \
	  || { tail -n 20 sim.log; echo "FAIL: random run of the proof harnesses"; exit 1; }
	@grep -q "random run of the proof harnesses done" $(BUILD)/formal-sim/sim.log \
	  || { echo "FAIL: the random run of the proof harnesses did not finish"; exit 1; }
	@echo "PASS: proof properties hold over the random run"
