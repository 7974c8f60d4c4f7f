# PN removal tests
PNR_RTL := rtl/hfs_pkg.sv rtl/hfs_lfsr.sv rtl/hfs_chipgen.sv rtl/hfs_pnr.sv

$(eval $(call hfs_sim_test,pnr_fh420,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,-GTAPS=64 -GDEGREE=8,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh420,$(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,pnr_fh945,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,-GTAPS=64 -GDEGREE=9,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh945,$(BUILD)/model/hfs_check))

# Every tap of both heads nonzero and an echo past L - m: the longest job against the budget
$(eval $(call hfs_sim_test,pnr_fh420_full,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,-GTAPS=64 -GDEGREE=8 -GFULL=1,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh420_full,$(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,pnr_fh945_full,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,-GTAPS=64 -GDEGREE=9 -GFULL=1,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh945_full,$(BUILD)/model/hfs_check))

# An echo at G with a margin of 40: its spill ends in the last rows the store must hold
$(eval $(call hfs_sim_test,pnr_fh945_guard,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,\
  -GTAPS=64 -GDEGREE=9 -GFAR_DELAY=945 -GMARGIN=40,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh945_guard,$(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,pnr_fh945_guard_full,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,\
  -GTAPS=64 -GDEGREE=9 -GFULL=1 -GFAR_DELAY=945 -GMARGIN=40,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh945_guard_full,$(BUILD)/model/hfs_check))

# Every tap nonzero and an echo at G, at the margins accepted before the margin bound of 54
# (165 at FH420, and at FH945 76, the largest at which the long-echo scan still publishes the
# echo), and at the largest margin whose job still fits the share of each mode
$(eval $(call hfs_sim_test,pnr_fh420_worst,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,\
  -GTAPS=64 -GDEGREE=8 -GFULL=1 -GFAR_DELAY=420 -GMARGIN=165,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh420_worst,$(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,pnr_fh945_worst,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,\
  -GTAPS=64 -GDEGREE=9 -GFULL=1 -GFAR_DELAY=945 -GMARGIN=76,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh945_worst,$(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,pnr_fh420_margin63,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,\
  -GTAPS=64 -GDEGREE=8 -GFULL=1 -GFAR_DELAY=420 -GMARGIN=63,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh420_margin63,$(BUILD)/model/hfs_check))
$(eval $(call hfs_sim_test,pnr_fh945_margin54,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,\
  -GTAPS=64 -GDEGREE=9 -GFULL=1 -GFAR_DELAY=945 -GMARGIN=54,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh945_margin54,$(BUILD)/model/hfs_check))

# Taps twelve times too large and of the wrong sign: the subtraction overshoots, and the
# results clip at both rails of the output
$(eval $(call hfs_sim_test,pnr_fh420_clip,tb_pnr,$(PNR_RTL) dv/pnr/tb_pnr.sv,-GTAPS=64 -GDEGREE=8 -GTAP_GAIN=-12,,,\
  $(BUILD)/model/hfs_check pnr $(BUILD)/pnr_fh420_clip,$(BUILD)/model/hfs_check))
