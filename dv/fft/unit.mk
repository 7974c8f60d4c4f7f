# hfs_fft tests
FFT_RTL := rtl/hfs_pkg.sv rtl/hfs_fft_pkg.sv rtl/hfs_fft_twiddle_rom.sv rtl/hfs_fft_twiddle.sv \
  rtl/hfs_fft_cmul.sv rtl/hfs_fft_kernel3.sv rtl/hfs_fft_kernel4.sv rtl/hfs_fft_kernel5.sv \
  rtl/hfs_fft_kernel7.sv rtl/hfs_fft_scale.sv rtl/hfs_fft_bound.sv rtl/hfs_fft.sv
FFT_TB := $(FFT_RTL) dv/fft/tb_fft_ram.sv dv/fft/tb_hfs_fft.sv $(HFS_DPI)

# Random, impulse and tone transforms against numpy.fft, with the cycle count
$(eval $(call hfs_sim_test,fft_sqnr,tb_hfs_fft,$(FFT_TB),,+scenario=sqnr,,\
  $(PYTHON) dv/fft/check_fft.py $(BUILD)/fft_sqnr test-fft_sqnr 27))

# Back-to-back requests, requests held while busy, resets in mid-transform, every transform
# also bit-exact against the reference model in the run
$(eval $(call hfs_sim_test,fft_job,tb_hfs_fft,$(FFT_TB),,+scenario=job +bittrue,,\
  $(PYTHON) dv/fft/check_fft.py $(BUILD)/fft_job test-fft_job 14))

# Bit-true comparison of the same transforms against the reference model in the run
$(eval $(call hfs_sim_test,fft_bittrue,tb_hfs_fft,$(FFT_TB),,+scenario=sqnr +bittrue,,,))

# numpy.fft checks the reference model's bit-true transform
$(eval $(call hfs_cmd_test,fft_model_numpy,$(MAKE) --no-print-directory $(BUILD)/model/hfs_selftest,\
  $(PYTHON) dv/fft/check_model_numpy.py $(BUILD)/model/hfs_selftest $(BUILD)/fft_model_numpy))

FFT_MODELS := $(BUILD)/sim/$(SIM_MODEL_fft_sqnr)
HFS_DPI_MODELS += $(FFT_MODELS)
