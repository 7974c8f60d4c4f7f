# Formal proofs with SymbiYosys, and the Verilator runs of their SVA twins
SBY ?= sby

# Proof name and sby task; each runs into $(BUILD)/formal/<name>
FORMAL_PROOFS := fifo_order:prove fifo_flush:prove fifo_mark:prove sched_own:prove sched_wait:prove regs_entry:prove
FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))

# sby exits 0 only on PASS, so a failed, undecided or broken proof fails the target
define hfs_formal_proof
.PHONY: formal-$(1)
formal-$(1):
	@mkdir -p $(BUILD)/formal
	@TMPDIR=/tmp $(SBY) -f -d $(BUILD)/formal/$(1) dv/formal/$(1).sby $(2) \
	  >$(BUILD)/formal/$(1).log 2>&1; status=$$$$?; \
	  grep -h 'DONE' $(BUILD)/formal/$(1).log | sed 's/^/$(1): /'; exit $$$$status
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call hfs_formal_proof,$(firstword $(subst :, ,$(proof))),$(lastword $(subst :, ,$(proof))))))

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_NAMES))

# The proofs that finish well under two minutes also run inside make test
FORMAL_QUICK := fifo_order:prove fifo_flush:prove sched_own:prove sched_wait:prove regs_entry:prove

# The other proofs, which the CI runs beside make test so that none of them runs twice
FORMAL_LONG := $(filter-out $(FORMAL_QUICK),$(FORMAL_PROOFS))

.PHONY: formal-long
formal-long: $(addprefix formal-,$(foreach proof,$(FORMAL_LONG),$(firstword $(subst :, ,$(proof)))))

$(foreach proof,$(FORMAL_QUICK),$(eval $(call hfs_cmd_test,formal_$(firstword $(subst :, ,$(proof))),,\
  TMPDIR=/tmp $(SBY) -f -d $(BUILD)/formal_$(firstword $(subst :, ,$(proof)))/sby \
  dv/formal/$(firstword $(subst :, ,$(proof))).sby $(lastword $(subst :, ,$(proof))) && echo 'RESULT: PASS')))

# SVA twins of the proved properties, bound into the unit testbenches
FORMAL_SCHED_RTL := rtl/hfs_pkg.sv rtl/hfs_ram_sp.sv rtl/hfs_ram_1r1w.sv rtl/hfs_sched_bufs.sv \
  rtl/hfs_sched_taps.sv rtl/hfs_sched_load.sv rtl/hfs_sched_out.sv rtl/hfs_sched.sv
FORMAL_FIFO_RTL := rtl/hfs_sync.sv rtl/hfs_rst_sync.sv rtl/hfs_async_fifo.sv
FORMAL_REGS_RTL := rtl/hfs_pkg.sv rtl/hfs_lfsr.sv rtl/hfs_ram_sp.sv rtl/hfs_ram_1r1w.sv \
  rtl/hfs_regs_commit.sv rtl/hfs_regs_snap.sv rtl/hfs_regs.sv

$(eval $(call hfs_sim_test,formal_sva_sched,sched_tb,$(FORMAL_SCHED_RTL) dv/sched/sched_tb.sv \
  dv/formal/hfs_sched_sva.sv,-Idv/formal,+test=own +frames=8 +seed=11,,,))
$(eval $(call hfs_sim_test,formal_sva_sched_stall,sched_tb,$(FORMAL_SCHED_RTL) dv/sched/sched_tb.sv \
  dv/formal/hfs_sched_sva.sv,-Idv/formal,+test=stall +stall=160 +frames=10 +seed=14,,,))
$(eval $(call hfs_sim_test,formal_sva_fifo,tb_hfs_async_fifo,$(FORMAL_FIFO_RTL) \
  dv/leaves/tb_hfs_async_fifo.sv dv/formal/hfs_async_fifo_sva.sv,,,,,))
$(eval $(call hfs_sim_test,formal_sva_regs,hfs_regs_tb,$(FORMAL_REGS_RTL) dv/regs/hfs_regs_tb.sv \
  dv/formal/fv_regs_entry_rule.sv dv/formal/hfs_regs_commit_sva.sv,,+test=tables,,\
  $(BUILD)/model/hfs_check regs $(BUILD)/formal_sva_regs,$(BUILD)/model/hfs_check))
