# Gate-level reset check: unit netlists in Icarus against the RTL run of their tests (make gate)
#
# The source lists of the unit tests are read when a recipe runs, because their
# files are included after this one.

GATE_DIR := $(BUILD)/gate
IVERILOG ?= iverilog
VVP ?= vvp
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v syn/asap7_fakeram_models.sv
GATE_VL_FLAGS := $(VL_SIM_FLAGS) --build --trace --trace-depth 3 -j 2
GATE_TESTS :=

gate_netlist = $(abspath $(BUILD))/synth$(if $(filter small,$(1)),-small)/$(2)/results/asap7/$(2)/base/1_2_yosys.v

# Gate test: name, unit, build (small or large), testbench sources, Verilator flags, run
# arguments, prepare command, instance of the unit in the trace, clocks, resets, replayed
# time in ps, prerequisites. The unit's netlist is taken from make synth-<unit> and built if missing. The
# test's RTL run writes a trace up to the replayed time, and the netlist is then driven
# with the trace's inputs from power-on, all unknown, and its outputs are compared with
# the RTL's before every rising clock edge once the resets have been released.
define hfs_gate_test
GATE_TESTS += gate-$(1)
.PHONY: gate-$(1)
gate-$(1): $(12)
	@rm -rf $(GATE_DIR)/$(1)
	@mkdir -p $(GATE_DIR)/$(1)
	@test -f $(call gate_netlist,$(3),$(2)) || \
	  $(MAKE) --no-print-directory HFS_BUILD=$(3) synth-$(2) || \
	  { echo "gate-$(1): FAIL, no netlist of $(2)"; exit 1; }
	@$(VERILATOR) $(GATE_VL_FLAGS) $(5) -Mdir $(GATE_DIR)/$(1)/obj -o sim $(4) \
	  dv/gate/hfs_gate_dump.sv >$(GATE_DIR)/$(1)/rtl_build.log 2>&1 || \
	  { echo "gate-$(1): FAIL, RTL model does not build"; exit 1; }
	@$(or $(7),true) >$(GATE_DIR)/$(1)/prepare.log 2>&1 || \
	  { echo "gate-$(1): FAIL, prepare step"; exit 1; }
	@cd $(GATE_DIR)/$(1) && ./obj/sim $(VL_SIM_RUN) $(6) +gate_stop_ps=$(11) >rtl.log 2>&1 || \
	  { echo "gate-$(1): FAIL, RTL run"; exit 1; }
	@$(PYTHON) dv/gate/replay.py --vcd $(GATE_DIR)/$(1)/trace.vcd --scope $(8) \
	  --netlist $(call gate_netlist,$(3),$(2)) --module $(2) $(addprefix --clock ,$(9)) \
	  $(addprefix --reset ,$(10)) --stop $(11) --out $(GATE_DIR)/$(1) \
	  >$(GATE_DIR)/$(1)/replay.log 2>&1 || \
	  { echo "gate-$(1): FAIL, replay: $$$$(tail -n 1 $(GATE_DIR)/$(1)/replay.log)"; exit 1; }
	@rm -f $(GATE_DIR)/$(1)/trace.vcd
	@$(IVERILOG) -g2012 -s tb_gate -o $(GATE_DIR)/$(1)/gate $(GATE_DIR)/$(1)/tb_gate.v \
	  $(call gate_netlist,$(3),$(2)) $(GATE_CELLS) >$(GATE_DIR)/$(1)/gate_build.log 2>&1 || \
	  { echo "gate-$(1): FAIL, netlist does not build in Icarus"; exit 1; }
	@cd $(GATE_DIR)/$(1) && $(VVP) -n gate >gate.log 2>&1; \
	  result=$$$$(grep -E '^(PASS|FAIL)' gate.log | tail -n 1); \
	  echo "gate-$(1): $$$${result:-FAIL, no result in gate.log}"; \
	  case "$$$$result" in PASS*) ;; *) exit 1 ;; esac
endef

FE_GATE_SOURCES := rtl/hfs_pkg.sv rtl/hfs_sync.sv rtl/hfs_rst_sync.sv rtl/hfs_hs_sync.sv \
  rtl/hfs_async_fifo.sv rtl/hfs_fe_dc.sv rtl/hfs_fe_agc.sv rtl/hfs_fe_iq.sv rtl/hfs_fe.sv \
  dv/fe/tb_hfs_fe.sv $(HFS_DPI)

# Front end, every loop on with configuration changes, first 40 us
$(eval $(call hfs_gate_test,fe,hfs_fe,large,$(FE_GATE_SOURCES),,+scenario=bittrue,,\
  tb_hfs_fe.dut,clk core_clk,rst_n core_rst_n,40000000,$$(HFS_DPI)))

# Equalizer, two antennas, the first 30,000 cycles of the unit test
$(eval $(call hfs_gate_test,eq,hfs_eq,large,$$(EQ_TB),-GANTENNAS=2,,,\
  tb_eq.dut,clk,rst_n,60000000,$$(HFS_DPI)))

# Scheduler, two antennas, random job timing and backpressure, first 10,000 cycles
$(eval $(call hfs_gate_test,sched,hfs_sched,large,$$(SCHED_SOURCES),,\
  +test=own +frames=8 +seed=11,,sched_tb.dut,clk,rst_n,100000000))

# Tracking loops on generated frames for two antennas, the first 100,000 cycles
$(eval $(call hfs_gate_test,trk,hfs_trk,large,$$(SYNC_SOURCES),+define+SYNC_TWO_ANTENNAS,\
  +mode=acquire +frames=12,$$(call sync_gen,gate/trk,--frames 13 --seed 31 --snr 20 \
  --cfo 20000 --sco 50 --antennas 2),\
  tb_sync.u_trk,clk,rst_n,200000000,$(BUILD)/model/hfs_gen $$(HFS_DPI)))

# PN removal of FH420 heads with a pre-echo, the first 30,000 cycles
$(eval $(call hfs_gate_test,pnr,hfs_pnr,large,$$(PNR_RTL) dv/pnr/tb_pnr.sv,-GTAPS=64 -GDEGREE=8,,,\
  tb_pnr.dut,clk,rst_n,60000000))

# Resampler, two antennas with bunched FIFO timing, the first 10,000 cycles. Its testbench
# period of 2,604 counts in the 1 ns unit of the trace, so the stretch is 26 ms long.
$(eval $(call hfs_gate_test,rsmp,hfs_rsmp,large,$$(RSMP_SOURCES),-GANTENNAS=2,+scenario=reset,,\
  hfs_rsmp_tb.u_dut,clk,rst_n,26040000000,$$(HFS_DPI)))

# Correlator on the generated frames of the tracking check, the first 25,000 cycles, which
# hold its first responses
$(eval $(call hfs_gate_test,corr,hfs_corr,large,$$(SYNC_SOURCES),+define+SYNC_TWO_ANTENNAS,\
  +mode=acquire +frames=12,$$(call sync_gen,gate/corr,--frames 13 --seed 31 --snr 20 \
  --cfo 20000 --sco 50 --antennas 2),\
  tb_sync.u_corr,clk,rst_n,50000000,$(BUILD)/model/hfs_gen $$(HFS_DPI)))

# Acquisition on the generated frames of the tracking check with the coarse stages bypassed,
# the first 25,000 cycles, which hold the start of the code search and its first responses
$(eval $(call hfs_gate_test,acq,hfs_acq,large,$$(SYNC_SOURCES),+define+SYNC_TWO_ANTENNAS,\
  +mode=dpll +frames=12,$$(call sync_gen,gate/acq,--frames 13 --seed 31 --snr 20 \
  --cfo 20000 --sco 50 --antennas 2),\
  tb_sync.u_acq,clk,rst_n,50000000,$(BUILD)/model/hfs_gen $$(HFS_DPI)))

# Channel estimate, two antennas and 64 taps as in the large build, the first 8,000 cycles,
# which hold four estimates of both antennas
$(eval $(call hfs_gate_test,chest,hfs_chest,large,$$(CHEST_RTL) dv/chest/tb_chest.sv,\
  -GANTENNAS=2 -GTAPS=64 -GDEGREE=8,,,tb_chest.dut,clk,rst_n,16000000))

# FFT, the first of the back-to-back transforms and its response, the first 25,000 cycles
$(eval $(call hfs_gate_test,fft,hfs_fft,large,$$(FFT_TB),,+scenario=job +bittrue,,\
  tb_hfs_fft.dut,clk,rst_n,250000000,$$(HFS_DPI)))

# Register block, reader tables against consumers that hold their index, the first 20,000
# cycles
$(eval $(call hfs_gate_test,regs,hfs_regs,large,$$(REGS_SOURCES),,+test=table_enables,,\
  hfs_regs_tb.dut,clk,rst_n,40000000))

.PHONY: gate
gate:
	@status=0; \
	for test in $(GATE_TESTS); do \
	  $(MAKE) --no-print-directory $$test || status=1; \
	done; \
	exit $$status
