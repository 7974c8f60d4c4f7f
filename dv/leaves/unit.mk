# Shared leaf tests
LEAVES_SYNC := rtl/hfs_sync.sv rtl/hfs_rst_sync.sv

# LFSR and head-chip generator vectors, checked by the reference model
$(eval $(call hfs_sim_test,leaves_lfsr,tb_hfs_lfsr,rtl/hfs_pkg.sv rtl/hfs_lfsr.sv \
  rtl/hfs_chipgen.sv dv/leaves/tb_hfs_lfsr.sv,,,,\
  $(BUILD)/model/hfs_check lfsr $(BUILD)/leaves_lfsr,$(BUILD)/model/hfs_check))

# CORDIC accuracy against real arithmetic, and its vectors checked by the reference model
$(eval $(call hfs_sim_test,leaves_cordic,tb_hfs_cordic,rtl/hfs_cordic.sv dv/leaves/tb_hfs_cordic.sv,,,,\
  $(BUILD)/model/hfs_check cordic $(BUILD)/leaves_cordic,$(BUILD)/model/hfs_check))

# Async FIFO: scoreboard at the real and at random clock ratios, resets of each side alone
$(eval $(call hfs_sim_test,leaves_fifo,tb_hfs_async_fifo,$(LEAVES_SYNC) rtl/hfs_async_fifo.sv \
  dv/leaves/tb_hfs_async_fifo.sv,,,,,))

# The same with synchronizer bits resolving a cycle late at random, as after metastability
$(eval $(call hfs_sim_test,leaves_fifo_jitter,tb_hfs_async_fifo,$(LEAVES_SYNC) rtl/hfs_async_fifo.sv \
  dv/leaves/tb_hfs_async_fifo.sv,+define+HFS_SYNC_JITTER,,,,))

# RAM wrappers against a reference array, as arrays and as tiled ASAP7 macros
LEAVES_RAM := rtl/hfs_ram_sp.sv rtl/hfs_ram_1r1w.sv dv/leaves/tb_hfs_ram.sv
LEAVES_MACROS := +define+HFS_ASAP7_MACROS syn/asap7_fakeram_models.sv
$(eval $(call hfs_sim_test,leaves_ram,tb_hfs_ram,$(LEAVES_RAM),-GDEPTH=4352 -GWIDTH=32,,,,))
$(eval $(call hfs_sim_test,leaves_ram_macro_store,tb_hfs_ram,$(LEAVES_MACROS) $(LEAVES_RAM),\
  -GDEPTH=4352 -GWIDTH=32,,,,))
$(eval $(call hfs_sim_test,leaves_ram_macro_wide,tb_hfs_ram,$(LEAVES_MACROS) $(LEAVES_RAM),\
  -GDEPTH=1000 -GWIDTH=47,,,,))

# The shape of the reader tables, one fakeram7 tile on the single port
$(eval $(call hfs_sim_test,leaves_ram_macro_table,tb_hfs_ram,$(LEAVES_MACROS) $(LEAVES_RAM),\
  -GDEPTH=256 -GWIDTH=18,,,,))

# Handshake synchronizer: whole words in order, resets of either side, random clock ratios
$(eval $(call hfs_sim_test,leaves_hs_sync,tb_hfs_hs_sync,$(LEAVES_SYNC) rtl/hfs_hs_sync.sv \
  dv/leaves/tb_hfs_hs_sync.sv,+define+HFS_SYNC_JITTER,,,,))

# Clock gate: whole pulses, enable changes in the high phase ignored
$(eval $(call hfs_sim_test,leaves_clkgate,tb_hfs_clkgate,rtl/hfs_clkgate.sv \
  dv/leaves/tb_hfs_clkgate.sv,,,,,))

# The smallest FIFO, full most of the time, with late-resolving synchronizer bits
$(eval $(call hfs_sim_test,leaves_fifo_depth4,tb_hfs_async_fifo,$(LEAVES_SYNC) rtl/hfs_async_fifo.sv \
  dv/leaves/tb_hfs_async_fifo.sv,-GDEPTH=4 +define+HFS_SYNC_JITTER,,,,))
