# lambarene-d2d build and test entry points
SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
TOP       := lbn_d2d
BUILDS    := lbn_d2d lbn_d2d_no_lane_repair lbn_d2d_no_firewall lbn_d2d_no_ido lbn_d2d_no_ro lbn_d2d_minimal
MAKEFLAGS += --no-print-directory

.PHONY: all lint elab test perf model mutants formal coverage synth pnr gls gls-cells gls-smoke clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

# verilator -Wall and slang on one shipped build; waivers sit in the rtl with their reasons
lint-%:
	@mkdir -p $(BUILD)/lint
	@if $(VERILATOR) --lint-only -Wall -Irtl -f rtl/$*.f --top-module $(TOP) >$(BUILD)/lint/$*.verilator.log 2>&1; \
	then echo "lint verilator $*: clean"; else echo "lint verilator $*: FAILED"; head -40 $(BUILD)/lint/$*.verilator.log; exit 1; fi
	@if $(SLANG) -q -f rtl/$*.f --top $(TOP) >$(BUILD)/lint/$*.slang.log 2>&1; \
	then echo "lint slang $*: clean"; else echo "lint slang $*: FAILED"; head -40 $(BUILD)/lint/$*.slang.log; exit 1; fi

# yosys elaboration; the log and the latch count must both be present and clean
elab-%:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/$*.log $(BUILD)/elab/$*.latch.txt
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -f rtl/$*.f --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  tee -o $(BUILD)/elab/$*.latch.txt select -count t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert" >/dev/null 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "Found and reported 0 problems" $(BUILD)/elab/$*.log && grep -q "^0 objects" $(BUILD)/elab/$*.latch.txt; \
	then echo "elab $*: no latch, loop, undriven or multiply driven net"; \
	else echo "elab $*: FAILED (rc $$rc)"; grep -iE "warning|error|latch|loop|driver" $(BUILD)/elab/$*.log | head -30; cat $(BUILD)/elab/$*.latch.txt 2>/dev/null; exit 1; fi

test:
	@./dv/run_tests.sh

perf:
	@./dv/run_tests.sh --perf

model:
	@./model/run.sh

mutants:
	@./dv/mutants/run.sh

formal:
	@./dv/formal/run.sh

# unit testbenches only, outside ci; COVER_TOP=1 adds the top-level tests
coverage:
	@./dv/coverage/run.sh

# openroad flow on asap7, outside ci
FLOW_HOME  ?= /opt/orfs/flow
UNIT       ?= lbn_d2d
ORFS        = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT)
ORFS_REPORT = run RUN_SCRIPT=$(CURDIR)/syn/report_timing.tcl RUN_LOG_NAME_STEM=lbn_timing

synth:
	@mkdir -p $(BUILD)/syn
	@$(ORFS) WORK_HOME=$(abspath $(BUILD))/syn synth >$(BUILD)/syn/$(UNIT).log 2>&1 || { tail -30 $(BUILD)/syn/$(UNIT).log; exit 1; }
	@$(ORFS) WORK_HOME=$(abspath $(BUILD))/syn $(ORFS_REPORT) >>$(BUILD)/syn/$(UNIT).log 2>&1 || { tail -30 $(BUILD)/syn/$(UNIT).log; exit 1; }
	@cat $(BUILD)/syn/reports/asap7/$(UNIT)/base/lbn_timing_1_synth.rpt

pnr:
	@if [ "$(UNIT)" = lbn_d2d ]; then echo "make pnr: give UNIT=<module>, the full-size top is synthesized only"; exit 1; fi
	@mkdir -p $(BUILD)/pnr
	@$(ORFS) WORK_HOME=$(abspath $(BUILD))/pnr finish >$(BUILD)/pnr/$(UNIT).log 2>&1 || { tail -30 $(BUILD)/pnr/$(UNIT).log; exit 1; }
	@$(ORFS) WORK_HOME=$(abspath $(BUILD))/pnr LBN_STAGE=6_final $(ORFS_REPORT) >>$(BUILD)/pnr/$(UNIT).log 2>&1 || { tail -30 $(BUILD)/pnr/$(UNIT).log; exit 1; }
	@python3 syn/pnr_report.py $(BUILD)/pnr $(UNIT)

# reset check of the synthesized netlist of make synth or make pnr, outside ci
GLS_NETLIST ?= $(firstword $(wildcard $(BUILD)/syn/results/asap7/$(UNIT)/base/1_2_yosys.v \
                 $(BUILD)/pnr/results/asap7/$(UNIT)/base/1_2_yosys.v) \
                 $(BUILD)/syn/results/asap7/$(UNIT)/base/1_2_yosys.v)

gls:
	@python3 syn/gls_reset.py $(GLS_NETLIST) $(UNIT) $(FLOW_HOME)/platforms/asap7/verilog/stdcell \
	  $(BUILD)/gls/$(UNIT)

# functional cell models for verilator, rewritten from the liberty files and
# checked against the platform models on every cell and on the unit netlist
gls-cells:
	@mkdir -p $(BUILD)/gls
	@python3 dv/gls/asap7_cells.py $(FLOW_HOME)/platforms/asap7/lib/NLDM $(BUILD)/gls/asap7_cells.v
	@cmp -s $(BUILD)/gls/asap7_cells.v dv/gls/asap7_cells.v || { echo "dv/gls/asap7_cells.v is not what the generator writes"; exit 1; }
	@python3 dv/gls/cell_check.py every lbn_every_cell $(FLOW_HOME)/platforms/asap7/verilog/stdcell \
	  dv/gls/asap7_cells.v $(BUILD)/gls/cells_every --cycles 20000 --verilator --expand
	@if [ "$(UNIT)" != lbn_d2d ]; then python3 dv/gls/cell_check.py $(GLS_NETLIST) $(UNIT) \
	  $(FLOW_HOME)/platforms/asap7/verilog/stdcell dv/gls/asap7_cells.v $(BUILD)/gls/cells_$(UNIT) \
	  --cycles 5000 --verilator --expand; fi

# top-level smoke test on the full top's netlist in verilator
gls-smoke:
	@./dv/gls/smoke.sh $(GLS_NETLIST) $(BUILD)/gls/smoke

clean:
	rm -rf $(BUILD)
