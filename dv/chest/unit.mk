# Channel estimation tests
CHEST_RTL := rtl/hfs_pkg.sv rtl/hfs_chest_pkg.sv \
  rtl/hfs_ram_sp.sv rtl/hfs_lfsr.sv rtl/hfs_chipgen.sv \
  rtl/hfs_chest_topn.sv rtl/hfs_chest_floor.sv rtl/hfs_chest_phasor.sv rtl/hfs_chest_scale.sv \
  rtl/hfs_chest_gain.sv rtl/hfs_chest_gain_rom.sv rtl/hfs_chest_sweep.sv rtl/hfs_chest_align.sv \
  rtl/hfs_chest_average.sv rtl/hfs_chest_select.sv rtl/hfs_chest_emit.sv \
  rtl/hfs_chest_resid.sv rtl/hfs_chest_far.sv rtl/hfs_chest_fit.sv rtl/hfs_chest_pulse_rom.sv \
  rtl/hfs_chest_send.sv rtl/hfs_chest_slots.sv rtl/hfs_chest_walk.sv \
  rtl/hfs_chest_zech.sv rtl/hfs_chest_cancel.sv rtl/hfs_chest_lane.sv rtl/hfs_chest_drift.sv \
  rtl/hfs_chest.sv

$(eval $(call hfs_sim_test,chest_small,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  -GANTENNAS=1 -GTAPS=32 -GDEGREE=8,,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_small,\
  $(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,chest_large,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  -GANTENNAS=2 -GTAPS=64 -GDEGREE=8,,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_large,\
  $(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,chest_fh945,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  -GANTENNAS=2 -GTAPS=64 -GDEGREE=9 -GPASSES=6,,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_fh945,\
  $(BUILD)/model/hfs_check))

# Ambles that leave 58, 24 and 12 off-window lags, so the floor spans 32, 16 and 8 of them
CHEST_FLOOR_FLAGS := -GANTENNAS=1 -GTAPS=32 -GDEGREE=8
$(foreach amble,98 115 121,$(eval $(call hfs_sim_test,chest_amble$(amble),tb_chest,\
  $(CHEST_RTL) dv/chest/tb_chest.sv,$(CHEST_FLOOR_FLAGS),+long_amble=$(amble),,\
  $(BUILD)/model/hfs_check chest $(BUILD)/chest_amble$(amble),$(BUILD)/model/hfs_check)))

# Five boundary moves one way before a pass, late and then early
$(eval $(call hfs_sim_test,chest_move_clip,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+move_clip,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_move_clip,\
  $(BUILD)/model/hfs_check))

# Noise-only heads before a loss of lock, then a new lock on the same channel
$(eval $(call hfs_sim_test,chest_relock,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+relock,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_relock,\
  $(BUILD)/model/hfs_check))

# One clean path at 25 dB with averaging, threshold factor 128
$(eval $(call hfs_sim_test,chest_clean_floor,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+clean_floor,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_clean_floor,\
  $(BUILD)/model/hfs_check))

# The far echo 0.3 symbol past its lag, after three measurements: the fitted pulse must come
# within 16 dB of the echo's whole pulse, where the centre lag and its neighbours reach about 11 dB
$(eval $(call hfs_sim_test,chest_far_pulse,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+far_pulse_db=16,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_far_pulse,\
  $(BUILD)/model/hfs_check))

# The same echo: every head that sends its pulse must send it at the table fraction nearest 0.3
$(eval $(call hfs_sim_test,chest_far_fraction,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+far_fraction,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_far_fraction,\
  $(BUILD)/model/hfs_check))

# A -6 dB echo at 300 whose first head chips end the CIR window: the far tap's share comes off
# the retained lags, so the mean error of the main tap must stay 40 dB below the path
$(eval $(call hfs_sim_test,chest_window_share,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+window_share,,$(BUILD)/model/hfs_check chest $(BUILD)/chest_window_share,\
  $(BUILD)/model/hfs_check))

# Zech tables of the far-tap correction on both degrees, a second generator of each, taps that
# give no m-sequence, chip state 0, setups that cut a build short and a reset
$(eval $(call hfs_sim_test,chest_zech,tb_chest_zech,rtl/hfs_pkg.sv rtl/hfs_ram_sp.sv \
  rtl/hfs_lfsr.sv rtl/hfs_chest_zech.sv dv/chest/tb_chest_zech.sv,,,,,))

# A far echo at 300.5: the fitted pulse must go out on all 23 lags and come within 20.5 dB of the
# whole pulse, which 13 lags cannot reach (19.0 dB at most)
$(eval $(call hfs_sim_test,chest_far_tails,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+far_tails +far_at=300 +far_offset=0.5 +far_pulse_db=20.5,,\
  $(BUILD)/model/hfs_check chest $(BUILD)/chest_far_tails,$(BUILD)/model/hfs_check))

# A far echo at 234.5 published at 235 = L - m: the far slot must send the lags of its pulse
# from 224 to 234, below L - m, in place of their circular taps
$(eval $(call hfs_sim_test,chest_far_border,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  $(CHEST_FLOOR_FLAGS),+far_border +far_at=235 +far_offset=-0.5,,\
  $(BUILD)/model/hfs_check chest $(BUILD)/chest_far_border,$(BUILD)/model/hfs_check))

# Two fractional far echoes 15 lags apart on a 64-tap build: their sent lags overlap, and the
# lower slot sends the shared lags alone
$(eval $(call hfs_sim_test,chest_far_overlap,tb_chest,$(CHEST_RTL) dv/chest/tb_chest.sv,\
  -GANTENNAS=2 -GTAPS=64 -GDEGREE=8,+far_other_at=15 +far_other_offset=0.3,,\
  $(BUILD)/model/hfs_check chest $(BUILD)/chest_far_overlap,$(BUILD)/model/hfs_check))
