# Equalizer tests
EQ_RTL := rtl/hfs_pkg.sv rtl/hfs_eq_seed_rom.sv rtl/hfs_eq_recip.sv rtl/hfs_eq_mer.sv rtl/hfs_eq.sv

EQ_TB := $(EQ_RTL) dv/eq/tb_eq.sv $(HFS_DPI)
EQ_TESTS := eq_small eq_large eq_scale eq_scale_large eq_corners eq_corners_large eq_clean \
  eq_clean_large

$(eval $(call hfs_sim_test,eq_small,tb_eq,$(EQ_TB),-GANTENNAS=1,,,,))
$(eval $(call hfs_sim_test,eq_large,tb_eq,$(EQ_TB),-GANTENNAS=2,,,,))

# Output shifts of 16 and more, on one and two antennas
$(eval $(call hfs_sim_test,eq_scale,tb_eq,$(EQ_TB),-GANTENNAS=1,+scale,,,))
$(eval $(call hfs_sim_test,eq_scale_large,tb_eq,$(EQ_TB),-GANTENNAS=2,+scale,,,))

# Corner jobs: noise outputs on cross 32QAM, a denominator exponent below -32, zero numerators
# at large output shifts and, on two antennas, exponents more than 63 apart
$(eval $(call hfs_sim_test,eq_corners,tb_eq,$(EQ_TB),-GANTENNAS=1,+corners,,,))
$(eval $(call hfs_sim_test,eq_corners_large,tb_eq,$(EQ_TB),-GANTENNAS=2,+corners,,,))

# A noise-free frame whose outputs all sit on the grid: no error, so the MER reads its top value
$(eval $(call hfs_sim_test,eq_clean,tb_eq,$(EQ_TB),-GANTENNAS=1,+clean,,,))
$(eval $(call hfs_sim_test,eq_clean_large,tb_eq,$(EQ_TB),-GANTENNAS=2,+clean,,,))

$(eval $(call hfs_sim_test,eq_recip,tb_eq_recip,rtl/hfs_eq_seed_rom.sv rtl/hfs_eq_recip.sv \
  dv/eq/tb_eq_recip.sv,,,,,))

EQ_MODELS := $(sort $(foreach test,$(EQ_TESTS),$(BUILD)/sim/$(SIM_MODEL_$(test))))
HFS_DPI_MODELS += $(EQ_MODELS)
