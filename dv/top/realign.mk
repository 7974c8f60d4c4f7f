# Timing realignment on a path that becomes the reference after a fade

# Both paths lie in the tracking window (FSW 120), one head past the switch margin moves the
# reference, and the channel average is off. The reference path steps down in the preambles of
# heads 7 and 8, so the heads after the second step find the path at +100 alone, 25 dB above
# the noise.
REALIGN_SETTING := +avg_shift=0 +window_fsw=120 +switch_frames=1 \
  $(filter-out +avg_shift=% +window_fsw=% +switch_frames=%,$(LOCK_SETTING))

# Wrong decisions allowed per delivered frame: E + 6 sqrt(E) + 6 of the frame check of the lock
# tests at the double model's 24.3 dB after the fade (E = 2.27). Both double models make at most
# 5 on any frame of this stimulus where the channel holds still.
REALIGN_WRONG := 17

$(eval $(call hfs_cmd_test,top_realign_fade,$(TOP_BUILD),\
  $(call decisions_run,top_realign_fade,small,411,--head 420 --taps 0x1D --phases const \
    --snr 35 --frames 24 $(call channel_profile,realign_fade),+until=20 +max_frames=24 \
    $(REALIGN_SETTING),switch,$(CHANNEL_REF)) && \
  $(TOP_EVAL) channel $(BUILD)/top_realign_fade decisions $(REALIGN_WRONG) 411))

$(BUILD)/results/top_realign_fade.res: $(MODEL_TOOLS)
