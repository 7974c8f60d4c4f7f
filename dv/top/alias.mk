# Frame-rate alias check on rotating heads

# Large build, 256-entry FH420 tables drawn per seed, so the longer repeat of a head can be as
# short as 83 chips. Coarse stages bypassed at 151 Hz, so every lock is a right lock and any
# move of the carrier word by a frame rate is wrong.
ALIAS_ROT := $(abspath $(BUILD))/top_alias_rotating_large
ALIAS_ROT_SEEDS := $(shell seq 311 316)
ALIAS_ROT_SHORT_SEEDS := $(shell seq 331 338)
ALIAS_ROT_SETTING := +coarse_bypass +agc=0 +eta=48 +adapt_shift=2 +window_bsw=16 +window_fsw=48 \
  +switch_margin=32 +switch_frames=2 +floor=12 +loss_count=3 +loss_reacq=3 +ki_shift=13 \
  +trk_apply=48 +avg_shift=2 +alias_heads=2 +ident_retries=4

# One seed read from the input as @, with its first table entry as a shell expression
alias_rot_seed = xargs -I@ sh -c '$(call top_run_large,top_alias_rotating_large,$(ALIAS_ROT)/seed@,\
  --head 420 --phases rotate --phase-count 256 --phase-first $(1) --frames 20 --seed @ --snr 22 \
  --cfo 151 --lead \$$$$((1000 + @ * 397 % 4200)) --timing 0.\$$$$((@ % 10)),+test=rotating \
  +seed=@ +frames=6 +max_frames=22 $(ALIAS_ROT_SETTING)) >$(ALIAS_ROT)/seed@.log 2>&1; true'

ALIAS_ROT_TABLE = $(ALIAS_ROT)/table@

$(eval $(call hfs_joined_test,top_alias_rotating_large,$(TOP_BUILD_LARGE),\
  $(TOP_EVAL) alias top_alias_rotating_large $(ALIAS_ROT) $(ALIAS_ROT_SEEDS) $(ALIAS_ROT_SHORT_SEEDS)))
$(eval $(call hfs_test_part,top_alias_rotating_large,$(ALIAS_ROT_SEEDS),\
  $(call alias_rot_seed,\$$$$((@ * 53 % 256)))))

# The short seeds start their table where the heads around the lock repeat the fewest chips, so
# the check sums its noisiest readings
$(eval $(call hfs_test_part,top_alias_rotating_large,$(ALIAS_ROT_SHORT_SEEDS),\
  $(call alias_rot_seed,\$$$$(mkdir -p $(ALIAS_ROT_TABLE) && $(MODEL_OUT)/hfs_gen \
    --out $(ALIAS_ROT_TABLE) --head 420 --phases rotate --phase-count 256 --frames 1 --seed @ \
    >/dev/null && $(PYTHON) $(CURDIR)/dv/top/alias_start.py $(ALIAS_ROT_TABLE)))))

$(BUILD)/results/top_alias_rotating_large.res: $(MODEL_TOOLS)
