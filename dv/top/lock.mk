# Lock start, loss and relock of the small build with the tuner gain fixed and the channel average on

# Registers that differ from the testbench defaults. The coarse stages are bypassed, so code
# search starts on the carrier offset of the stimulus.
LOCK_SETTING := +agc=0 +coarse_bypass +eta=48 +adapt_shift=2 +window_bsw=16 +window_fsw=48 \
  +switch_margin=32 +switch_frames=2 +floor=12 +loss_count=3 +loss_reacq=3 +ki_shift=13 \
  +trk_apply=48 +avg_shift=2 +thr_factor=128
LOCK_FH420 := --head 420 --taps 0x1D --phases const --snr 25
LOCK_FH945 := --head 945 --taps 0x11 --phases const --snr 25

# The ADC clock at 30.40068 MHz against a transmitter symbol clock 44 ppm slow is 66.372 ppm more
# input samples per symbol than nominal. The sampling phase of 0.27 symbol makes the first
# alignment step clip at half a symbol.
$(eval $(call hfs_cmd_test,top_prelock_sco44,$(TOP_BUILD),\
  $(call channel_seeds,top_prelock_sco44,321,$(LOCK_FH420) --frames 22 --cfo -263 --sco 66.372 \
    --timing 0.27,\
    +frames=12 +max_frames=22 $(LOCK_SETTING),$(CHANNEL_REF),mer_long) && \
  $(TOP_EVAL) channel $(BUILD)/top_prelock_sco44 prelock 8 321))

# FH945 with the first alignment step clipped the other way
$(eval $(call hfs_cmd_test,top_prelock_fh945_sco14,$(TOP_BUILD),\
  $(call channel_seeds,top_prelock_fh945_sco14,322,$(LOCK_FH945) --frames 22 --sco -14 \
    --timing 0.5,\
    +frames=12 +max_frames=25 $(LOCK_SETTING),$(CHANNEL_REF),mer_long) && \
  $(TOP_EVAL) channel $(BUILD)/top_prelock_fh945_sco14 prelock 8 322))

# The FH420 clock error at sampling phase 0, where the first alignment step does not clip
$(eval $(call hfs_cmd_test,top_prelock_sco44_t00,$(TOP_BUILD),\
  $(call channel_seeds,top_prelock_sco44_t00,323,$(LOCK_FH420) --frames 22 --cfo -263 \
    --sco 66.372 --timing 0,\
    +frames=12 +max_frames=22 $(LOCK_SETTING),$(CHANNEL_REF),mer_long) && \
  $(TOP_EVAL) channel $(BUILD)/top_prelock_sco44_t00 prelock 8 323))

# Seed 331 switches the signal off for five frames. In seed 332 the path at 0 fades for good,
# and code search relocks on the later path 100 symbols on, outside the tracking window.
LOCK_RELOCK_SEEDS := 331 332
$(eval $(call hfs_joined_test,top_relock_scale,$(TOP_BUILD),\
  $(TOP_EVAL) channel $(BUILD)/top_relock_scale relock 6 $(LOCK_RELOCK_SEEDS)))
$(call channel_parts,top_relock_scale,331,$(LOCK_FH420) --frames 30 --cfo 100 \
  --schedule all=10:0/10.02:-100/15:-100/15.02:0,+until=9 +return=15.02 +frames=6 \
  +max_frames=30 $(LOCK_SETTING),$(CHANNEL_REF),fade_all)
$(call channel_parts,top_relock_scale,332,$(LOCK_FH420) --frames 30 --cfo 100 \
  --paths 0:0:0$(comma)100:-3:70 --schedule 0=10:0/10.02:-100,+until=9 +return=10.02 \
  +frames=6 +max_frames=30 $(LOCK_SETTING),$(CHANNEL_REF),fade_all)

# One path with the channel average on, the long-echo scan off and on. The path phase of 196
# degrees puts the tap of seed 341 in the first quadrant, so the m-sequence bias on the
# off-window lags is negative in both parts.
LOCK_FLOOR := $(LOCK_FH420) --frames 26 --paths 0:0:196
$(eval $(call hfs_cmd_test,top_floor_clean,$(TOP_BUILD),\
  $(call channel_seeds,top_floor_clean,341,$(LOCK_FLOOR),\
    +frames=18 +max_frames=26 $(LOCK_SETTING),$(CHANNEL_REF),floor_clean) && \
  $(TOP_EVAL) channel $(BUILD)/top_floor_clean frames 8 341))

$(eval $(call hfs_cmd_test,top_floor_clean_scan,$(TOP_BUILD),\
  $(call channel_seeds,top_floor_clean_scan,341,$(LOCK_FLOOR),\
    +frames=18 +max_frames=26 +scan_enable=1 $(LOCK_SETTING),$(CHANNEL_REF),floor_clean) && \
  $(TOP_EVAL) channel $(BUILD)/top_floor_clean_scan frames 8 341))

LOCK_TESTS := top_prelock_sco44 top_prelock_fh945_sco14 top_prelock_sco44_t00 \
  top_relock_scale top_floor_clean \
  top_floor_clean_scan
$(addprefix $(BUILD)/results/,$(addsuffix .res,$(LOCK_TESTS))): $(MODEL_TOOLS)
