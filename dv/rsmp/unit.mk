# Resampler tests: Farrow, NCOs, derotation and matched filter, every half sample checked
# against the model over DPI as it leaves the unit
RSMP_SOURCES := rtl/hfs_pkg.sv rtl/hfs_cordic.sv rtl/hfs_rsmp_nco.sv rtl/hfs_rsmp_farrow.sv \
  rtl/hfs_rsmp_mf.sv rtl/hfs_rsmp_aa.sv rtl/hfs_rsmp.sv dv/rsmp/hfs_rsmp_tb.sv $(HFS_DPI)

# Two antennas, random input, bunched FIFO timing, SCO and carrier updates, a break, a late update
$(eval $(call hfs_sim_test,rsmp_random,hfs_rsmp_tb,$(RSMP_SOURCES),-GANTENNAS=2,+scenario=random,,,))

# One antenna, tone through a one-tap filter: update placement, phase continuity, chain SNR
$(eval $(call hfs_sim_test,rsmp_tone,hfs_rsmp_tb,$(RSMP_SOURCES),-GANTENNAS=1,+scenario=tone,,,))

# Two antennas, core reset in mid-stream and an update in the first cycle after it
$(eval $(call hfs_sim_test,rsmp_reset,hfs_rsmp_tb,$(RSMP_SOURCES),-GANTENNAS=2,+scenario=reset,,,))

# The reset run with a filter length past 129, which acts as 129 taps
$(eval $(call hfs_sim_test,rsmp_taps255,hfs_rsmp_tb,$(RSMP_SOURCES),-GANTENNAS=2,\
  +scenario=reset +fir_taps=255,,,))

HFS_DPI_MODELS += $(sort $(foreach test,rsmp_random rsmp_tone,$(BUILD)/sim/$(SIM_MODEL_$(test))))
