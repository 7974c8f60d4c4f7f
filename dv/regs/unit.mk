# Register block tests: map, commits, interrupts and the generator walk
REGS_SOURCES := rtl/hfs_pkg.sv rtl/hfs_lfsr.sv rtl/hfs_ram_sp.sv rtl/hfs_ram_1r1w.sv rtl/hfs_regs_commit.sv \
  rtl/hfs_regs_snap.sv rtl/hfs_regs.sv dv/regs/hfs_regs_tb.sv
REGS_TABLE = mkdir -p $(BUILD)/$(1) && $(PYTHON) sw/gen_regs.py --table $(BUILD)/$(1)/regmap.txt && \
  $(PYTHON) sw/gen_regs.py --cfg-table $(BUILD)/$(1)/cfgmap.txt && \
  $(PYTHON) sw/gen_regs.py --limits $(BUILD)/$(1)/limits.txt

# Reset value and access type of every register from the description, field bounds, unmapped
# addresses, PSLVERR while frozen, PREADY in reset and the first access after a mid-commit reset
$(eval $(call hfs_sim_test,regs_map,hfs_regs_tb,$(REGS_SOURCES),,+test=map,\
  $(call REGS_TABLE,regs_map)))

# Commits at once and at a boundary, a table commit followed by a plain one, and the pending
# commit with its freeze
$(eval $(call hfs_sim_test,regs_commit,hfs_regs_tb,$(REGS_SOURCES),,+test=commit))

# Interrupt flags, W1C against a new event, counters, move log, CIR snapshot, status words
$(eval $(call hfs_sim_test,regs_irq,hfs_regs_tb,$(REGS_SOURCES),,+test=irq))

# Generator walk with primitive and non-primitive polynomials, static rules, derived tables;
# the vectors are compared by the reference model's checker
$(eval $(call hfs_sim_test,regs_tables,hfs_regs_tb,$(REGS_SOURCES),,+test=tables,,\
  $(BUILD)/model/hfs_check regs $(BUILD)/regs_tables,$(BUILD)/model/hfs_check))

# The interrupt scenario on the small build: one antenna and 32 snapshot taps
$(eval $(call hfs_sim_test,regs_small,hfs_regs_tb,$(REGS_SOURCES),-GSMALL=1,+test=irq))

# Every register read back at its reset value after core resets that follow traffic, a
# finished mode commit and a commit cut off in its walk
$(eval $(call hfs_sim_test,regs_reset,hfs_regs_tb,$(REGS_SOURCES),,+test=reset,\
  $(call REGS_TABLE,regs_reset)))

# APB reads of the active page during a mode commit: none lengthen the walk, ten in ENTRIES
# and ten in RUNS each lengthen BUSY by ten cycles, and the tables and slip map still come out
# right
$(eval $(call hfs_sim_test,regs_table_reads,hfs_regs_tb,$(REGS_SOURCES),,+test=table_reads))

# Reader tables against consumers that hold an index and take an answer only on request:
# every read falls in a request cycle, the reads equal the requests whose answer differs from
# the word held, and every answer matches the table in force across a second mode commit
$(eval $(call hfs_sim_test,regs_table_enables,hfs_regs_tb,$(REGS_SOURCES),,+test=table_enables))
