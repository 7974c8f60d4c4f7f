# Equalizer tests
EQ_RTL := rtl/hfs_pkg.sv rtl/hfs_eq_seed_rom.sv rtl/hfs_eq_recip.sv rtl/hfs_eq_mer.sv rtl/hfs_eq.sv

# Reference model for the DPI calls of the unit testbenches. The model is C99 with complex
# types, which the C++ compile of a Verilator model cannot take, so we compile it with the
# model compiler and pass the archive to the link.
HFS_DPI := $(abspath $(BUILD))/model/dpi/libhfs_dpi.a
HFS_DPI_SOURCES = $(wildcard dv/model/hfs_dpi_*.c) $(MODEL_LIB)
HFS_DPI_MODELS :=

EQ_TB := $(EQ_RTL) dv/eq/tb_eq.sv $(HFS_DPI)
EQ_TESTS := eq_small eq_large eq_scale eq_scale_large eq_corners eq_corners_large

$(eval $(call hfs_sim_test,eq_small,tb_eq,$(EQ_TB),-GANTENNAS=1,,,,))
$(eval $(call hfs_sim_test,eq_large,tb_eq,$(EQ_TB),-GANTENNAS=2,,,,))

# Output shifts of 16 and more, on one and two antennas
$(eval $(call hfs_sim_test,eq_scale,tb_eq,$(EQ_TB),-GANTENNAS=1,+scale,,,))
$(eval $(call hfs_sim_test,eq_scale_large,tb_eq,$(EQ_TB),-GANTENNAS=2,+scale,,,))

# Corner jobs: noise outputs on cross 32QAM, a denominator exponent below -32, zero numerators
# at large output shifts and, on two antennas, exponents more than 63 apart
$(eval $(call hfs_sim_test,eq_corners,tb_eq,$(EQ_TB),-GANTENNAS=1,+corners,,,))
$(eval $(call hfs_sim_test,eq_corners_large,tb_eq,$(EQ_TB),-GANTENNAS=2,+corners,,,))

$(eval $(call hfs_sim_test,eq_recip,tb_eq_recip,rtl/hfs_eq_seed_rom.sv rtl/hfs_eq_recip.sv \
  dv/eq/tb_eq_recip.sv,,,,,))

EQ_MODELS := $(sort $(foreach test,$(EQ_TESTS),$(BUILD)/sim/$(SIM_MODEL_$(test))))
HFS_DPI_MODELS += $(EQ_MODELS)
$(addsuffix /status,$(EQ_MODELS)): $(HFS_DPI)

# A Verilator model does not link again when only a library has changed, so a new archive
# removes the linked models that use it.
$(HFS_DPI): $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(@D)
	cd $(@D) && $(MODEL_CC) $(MODEL_CFLAGS) -I$(abspath dv/model) \
	  -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd \
	  -c $(abspath $(HFS_DPI_SOURCES))
	rm -f $@ $(addsuffix /obj/sim,$(HFS_DPI_MODELS))
	ar rcs $@ $(patsubst %.c,$(@D)/%.o,$(notdir $(HFS_DPI_SOURCES)))
