# Front-end tests with the tuner and ADC model. With +bittrue every ADC cycle is compared with the
# reference model over DPI while the test runs.
FE_RTL := rtl/hfs_pkg.sv rtl/hfs_sync.sv rtl/hfs_rst_sync.sv rtl/hfs_hs_sync.sv rtl/hfs_async_fifo.sv \
  rtl/hfs_fe_dc.sv rtl/hfs_fe_agc.sv rtl/hfs_fe_iq.sv rtl/hfs_fe.sv
FE_TB := $(FE_RTL) dv/fe/tb_hfs_fe.sv $(HFS_DPI)

# DC step of (200, -150) removed with dc_shift 8
$(eval $(call hfs_sim_test,fe_dc,tb_hfs_fe,$(FE_TB),,+scenario=dc +bittrue,,,))

# AGC pull-in from +20 dB, then an ADC reset and pull-in from -20 dB
$(eval $(call hfs_sim_test,fe_agc,tb_hfs_fe,$(FE_TB),,+scenario=agc +bittrue,,,))

# Image rejection before and after the LMS loop, 3 % and 3 degrees of imbalance
$(eval $(call hfs_sim_test,fe_iq,tb_hfs_fe,$(FE_TB),,+scenario=iq +bittrue,,,))

# Real BPSK heads in 10 % of the samples, first with the loop free, then with the heads held
$(eval $(call hfs_sim_test,fe_iq_hold,tb_hfs_fe,$(FE_TB),,+scenario=iq_hold +bittrue,,,))

# Block power of constant inputs up to both rails at -2048, DC removal off
$(eval $(call hfs_sim_test,fe_power,tb_hfs_fe,$(FE_TB),,+scenario=power +bittrue,,,))

# ADC reset alone and core reset alone in mid-traffic, and a core stall
$(eval $(call hfs_sim_test,fe_reset,tb_hfs_fe,$(FE_TB),,+scenario=reset +bittrue,,,))

# All loops on with configuration changes
$(eval $(call hfs_sim_test,fe_bittrue,tb_hfs_fe,$(FE_TB),,+scenario=bittrue +bittrue,,,))

# The reset scenario with synchronizer bits resolving a cycle late at random
$(eval $(call hfs_sim_test,fe_reset_jitter,tb_hfs_fe,$(FE_TB),+define+HFS_SYNC_JITTER,\
  +scenario=reset +bittrue,,,))

FE_MODELS := $(sort $(foreach test,fe_bittrue fe_reset_jitter,$(BUILD)/sim/$(SIM_MODEL_$(test))))
HFS_DPI_MODELS += $(FE_MODELS)
