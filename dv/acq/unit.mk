# Acquisition controller: rotating heads, false lock and mode commits
comma := ,
ACQ_SOURCES := rtl/hfs_pkg.sv rtl/hfs_lfsr.sv rtl/hfs_ram_sp.sv rtl/hfs_ram_1r1w.sv \
  rtl/hfs_cordic.sv rtl/hfs_corr_lanes.sv rtl/hfs_corr.sv rtl/hfs_acq_metric.sv \
  rtl/hfs_acq_peak.sv rtl/hfs_acq_ident.sv rtl/hfs_acq_echo_rank.sv rtl/hfs_acq_echo.sv \
  rtl/hfs_acq.sv rtl/hfs_acq_alias.sv rtl/hfs_acq_issue.sv rtl/hfs_acq_lock.sv \
  rtl/hfs_acq_search.sv rtl/hfs_trk_pkg.sv rtl/hfs_trk_intake.sv rtl/hfs_trk_carrier.sv \
  rtl/hfs_trk_timing.sv rtl/hfs_trk_engine.sv rtl/hfs_trk.sv dv/acq/tb_acq.sv
ACQ_TOOLS := $(BUILD)/model/hfs_gen $(BUILD)/model/hfs_check
ACQ_GEN_COMMON := --rate sym --lead 1234 --taps 29 --snr 20 --sco 50

# Generator run for test $(1) with options $(2)
acq_gen = mkdir -p $(BUILD)/$(1)/gen && $(BUILD)/model/hfs_gen --out $(BUILD)/$(1)/gen \
  $(ACQ_GEN_COMMON) $(2)

acq_checks = $(BUILD)/model/hfs_check corr $(BUILD)/$(1) && $(BUILD)/model/hfs_check acq $(BUILD)/$(1)

$(eval $(call hfs_sim_test,acq_rotate,tb_acq,$(ACQ_SOURCES),,\
  +mode=rotate +frames=20 +alias_heads=2 +alias_exit=4,\
  $(call acq_gen,acq_rotate,--frames 21 --seed 51 --cfo 200000 --phases rotate --phase-count 8),\
  $(call acq_checks,acq_rotate),$(ACQ_TOOLS)))

$(eval $(call hfs_sim_test,acq_ambiguous,tb_acq,$(ACQ_SOURCES),,\
  +mode=ambiguous +frames=20 +ident_retries=4 +search_timeout=8 +alias_heads=2,\
  $(call acq_gen,acq_ambiguous,--frames 21 --seed 52 --cfo 100000 \
    --phase-file dv/tests/cases/acq_phases_fh420_amb4.txt),\
  $(call acq_checks,acq_ambiguous),$(ACQ_TOOLS)))

$(eval $(call hfs_sim_test,acq_ident_fail,tb_acq,$(ACQ_SOURCES),,\
  +mode=ident_fail +frames=24 +ident_retries=1 +search_timeout=8 +alias_heads=2,\
  $(call acq_gen,acq_ident_fail,--frames 25 --seed 53 --cfo 100000 \
    --phase-file dv/tests/cases/acq_phases_fh420_amb8.txt),\
  $(call acq_checks,acq_ident_fail),$(ACQ_TOOLS)))

# At 0 dB with the alias resolution off the first lock sits a multiple of 1,800 Hz off, and
# only the MER rule brings the acquisition back to the coarse stages. Seed 44 is one whose
# second coarse estimate lands inside the fine range, so the relock is on the right frequency.
$(eval $(call hfs_sim_test,acq_false_lock,tb_acq,$(ACQ_SOURCES),,\
  +mode=false_lock +frames=40 +alias_heads=0 +mer_frames=3,\
  $(call acq_gen,acq_false_lock,--frames 41 --seed 44 --snr 0 --cfo 200000 --phases const),\
  $(call acq_checks,acq_false_lock),$(ACQ_TOOLS)))

# The same stimulus with the alias exit rule on and the MER rule off: the alias windows of
# every locked head see the offset, and four heads in a row drop the lock.
$(eval $(call hfs_sim_test,acq_alias_exit,tb_acq,$(ACQ_SOURCES),,\
  +mode=alias_exit +frames=40 +alias_heads=0 +alias_exit=4,\
  $(call acq_gen,acq_alias_exit,--frames 41 --seed 44 --snr 0 --cfo 200000 --phases const),\
  $(call acq_checks,acq_alias_exit),$(ACQ_TOOLS)))

# Two locks one frame rate off in a row: the carrier is held at the alias until each lock,
# and each lock must be left by the alias rule and relocked from code search. The limit of
# three keeps both exits below the re-acquisition limit.
$(eval $(call hfs_sim_test,acq_alias_twice,tb_acq,$(ACQ_SOURCES),,\
  +mode=alias_twice +frames=40 +alias_heads=0 +alias_exit=4 +reacq_limit=3,\
  $(call acq_gen,acq_alias_twice,--frames 41 --seed 57 --cfo 20000 --phases const),\
  $(call acq_checks,acq_alias_twice),$(ACQ_TOOLS)))

# The same two alias locks with a limit of two: the second exit counts as the second loss
# and sends the acquisition back to the coarse stages.
$(eval $(call hfs_sim_test,acq_alias_limit,tb_acq,$(ACQ_SOURCES),,\
  +mode=alias_limit +frames=40 +alias_heads=0 +alias_exit=4 +reacq_limit=2,\
  $(call acq_gen,acq_alias_limit,--frames 41 --seed 57 --cfo 20000 --phases const),\
  $(call acq_checks,acq_alias_limit),$(ACQ_TOOLS)))

$(eval $(call hfs_sim_test,acq_mode_commit,tb_acq,$(ACQ_SOURCES),,\
  +mode=mode_commit +frames=20 +commit_at=50000 +alias_heads=2,\
  $(call acq_gen,acq_mode_commit,--frames 21 --seed 54 --cfo 50000 --phases rotate --phase-count 8),\
  $(call acq_checks,acq_mode_commit),$(ACQ_TOOLS)))

# Every head of this table measures the alias with a long repeat on one side of its base
# window, where the late side alone would repeat as few as 40 chips.
$(eval $(call hfs_sim_test,acq_alias_sides,tb_acq,$(ACQ_SOURCES),,\
  +mode=alias +frames=26 +ident_retries=6 +search_timeout=8 +alias_heads=4 +alias_exit=4,\
  $(call acq_gen,acq_alias_sides,--frames 27 --seed 43 --cfo 200000 \
    --phase-file dv/tests/cases/phases_fh420_ambiguous.txt),\
  $(call acq_checks,acq_alias_sides),$(ACQ_TOOLS)))

# Every head of this table repeats 83 to 85 chips on its longer side, so a single reading
# is worth about a twelfth of one with b = 0. At seed 61 the first two heads sum past half the
# frame rate on the right lock, so the check must run on until its heads are sure.
$(eval $(call hfs_sim_test,acq_alias_repeat,tb_acq,$(ACQ_SOURCES),,\
  +mode=alias +frames=30 +ident_retries=6 +search_timeout=8 +alias_heads=2 +alias_exit=4,\
  $(call acq_gen,acq_alias_repeat,--frames 31 --seed 61 --snr 22 --cfo 200000 \
    --phase-file dv/tests/cases/acq_phases_fh420_repeat83.txt),\
  $(call acq_checks,acq_alias_repeat),$(ACQ_TOOLS)))

# Eight heads at -60 dB with the loss count and search timeout of the top-level channel tests:
# the lock is lost in the fade and must come back within 12 frames of its end.
$(eval $(call hfs_sim_test,acq_fade_eight,tb_acq,$(ACQ_SOURCES),,\
  +mode=fade +frames=34 +fade_end=18 +alias_heads=2 +loss_count=4,\
  $(call acq_gen,acq_fade_eight,--frames 35 --seed 56 --cfo 200000 --phases const \
    --schedule all=10:0/10.02:-60/17.98:-60/18:0),\
  $(call acq_checks,acq_fade_eight),$(ACQ_TOOLS)))

# Sixteen heads at -60 dB after lock: code search keeps the held carrier word through the
# fade, and the relock starts from it.
$(eval $(call hfs_sim_test,acq_deep_fade,tb_acq,$(ACQ_SOURCES),,\
  +mode=fade +frames=40 +fade_end=26 +alias_heads=2,\
  $(call acq_gen,acq_deep_fade,--frames 41 --seed 55 --cfo 200000 --phases const \
    --schedule all=10:0/10.02:-60/25.98:-60/26:0),\
  $(call acq_checks,acq_deep_fade),$(ACQ_TOOLS)))

# The fade of acq_fade_eight with a re-acquisition limit of one: the first loss already
# sends the unit back to coarse stage 1 instead of code search.
$(eval $(call hfs_sim_test,acq_fade_reacq,tb_acq,$(ACQ_SOURCES),,\
  +mode=fade_reacq +frames=34 +fade_end=18 +alias_heads=2 +loss_count=4 +reacq_limit=1,\
  $(call acq_gen,acq_fade_reacq,--frames 35 --seed 56 --cfo 200000 --phases const \
    --schedule all=10:0/10.02:-60/17.98:-60/18:0),\
  $(call acq_checks,acq_fade_reacq),$(ACQ_TOOLS)))

# The same seed faded for one head only, the one that the first confirmation waits for
$(eval $(call hfs_sim_test,acq_confirm_fade,tb_acq,$(ACQ_SOURCES),,\
  +mode=confirm_fade +frames=20 +alias_heads=2 +loss_count=4,\
  $(call acq_gen,acq_confirm_fade,--frames 21 --seed 56 --cfo 200000 --phases const \
    --schedule all=3.97:0/3.98:-60/4.12:-60/4.13:0),\
  $(call acq_checks,acq_confirm_fade),$(ACQ_TOOLS)))

# Each coarse estimate summed over two windows
$(eval $(call hfs_sim_test,acq_coarse_avg,tb_acq,$(ACQ_SOURCES),,\
  +mode=coarse_avg +frames=20 +alias_heads=2 +coarse_avg=2,\
  $(call acq_gen,acq_coarse_avg,--frames 21 --seed 56 --cfo 200000 --phases const),\
  $(call acq_checks,acq_coarse_avg),$(ACQ_TOOLS)))

# A mode commit in coarse stage 1, which restarts the stage and leaves the state alone
$(eval $(call hfs_sim_test,acq_commit_coarse,tb_acq,$(ACQ_SOURCES),,\
  +mode=commit_coarse +frames=20 +commit_at=2000 +alias_heads=2,\
  $(call acq_gen,acq_commit_coarse,--frames 21 --seed 54 --cfo 50000 --phases rotate --phase-count 8),\
  $(call acq_checks,acq_commit_coarse),$(ACQ_TOOLS)))

# Every shift is between 1 and 44, so the base-sequence peak of an identified head lies more
# than half a head after the head start, and identification takes the peak one L earlier
$(eval $(call hfs_sim_test,acq_rotate_near,tb_acq,$(ACQ_SOURCES),,\
  +mode=rotate +frames=20 +alias_heads=2 +alias_exit=4,\
  $(call acq_gen,acq_rotate_near,--frames 21 --seed 51 --cfo 200000 \
    --phase-file dv/tests/cases/acq_phases_fh420_near4.txt),\
  $(call acq_checks,acq_rotate_near),$(ACQ_TOOLS)))

# The carrier held one frame rate off with the coarse stages bypassed, the alias rule off and
# the MER rule on: the first drop must go to code search, and the second, with the bypass
# cleared, to coarse stage 1.
$(eval $(call hfs_sim_test,acq_mer_bypass,tb_acq,$(ACQ_SOURCES),,\
  +mode=mer_bypass +frames=40 +alias_heads=0 +mer_frames=3,\
  $(call acq_gen,acq_mer_bypass,--frames 41 --seed 57 --cfo 20000 --phases const),\
  $(call acq_checks,acq_mer_bypass),$(ACQ_TOOLS)))

# The carrier NCO held at the stimulus offset in coarse stage 1: each coarse measurement is
# answered as skipped and the stage runs again, until the hold is released after the third.
$(eval $(call hfs_sim_test,acq_coarse_hold,tb_acq,$(ACQ_SOURCES),,\
  +mode=coarse_hold +frames=24 +alias_heads=2,\
  $(call acq_gen,acq_coarse_hold,--frames 25 --seed 56 --cfo 200000 --phases const),\
  $(call acq_checks,acq_coarse_hold),$(ACQ_TOOLS)))

# A lock one frame rate off kept with both false-lock rules off for 40 MER reports below the
# floor, then the MER rule turned on with mer_frames = 3: the lock must drop within a few
# frame events, because every report of the lock was below the floor. acq_mer_saturate does
# the same after 260 reports, past the 255 at which the count of low reports stops.
$(eval $(call hfs_sim_test,acq_mer_rule_on,tb_acq,$(ACQ_SOURCES),,\
  +mode=mer_saturate +mer_rule_after=40 +frames=65 +alias_heads=0,\
  $(call acq_gen,acq_mer_rule_on,--frames 66 --seed 57 --cfo 20000 --phases const),\
  $(call acq_checks,acq_mer_rule_on),$(ACQ_TOOLS)))

$(eval $(call hfs_sim_test,acq_mer_saturate,tb_acq,$(ACQ_SOURCES),,\
  +mode=mer_saturate +frames=285 +alias_heads=0,\
  $(call acq_gen,acq_mer_saturate,--frames 286 --seed 57 --cfo 20000 --phases const),\
  $(call acq_checks,acq_mer_saturate),$(ACQ_TOOLS)))

# Rotating heads faded out for most of a frame during code search: the search windows in the
# fade close without a peak and break the pairing, and the search pairs again after it
$(eval $(call hfs_sim_test,acq_rotate_fade,tb_acq,$(ACQ_SOURCES),,\
  +mode=rotate +frames=20 +alias_heads=2 +alias_exit=4,\
  $(call acq_gen,acq_rotate_fade,--frames 21 --seed 51 --cfo 200000 --phases rotate --phase-count 8 \
    --schedule all=2.5:0/2.52:-60/3.4:-60/3.42:0),\
  $(call acq_checks,acq_rotate_fade),$(ACQ_TOOLS)))

# Heads of 20 + 255 + 20 chips: one table entry leaves both alias sides under 32 chips, so the
# alias check skips that head and measures the others
$(eval $(call hfs_sim_test,acq_alias_short,tb_acq,$(ACQ_SOURCES),,\
  +mode=rotate +frames=20 +alias_heads=4 +alias_exit=4,\
  $(call acq_gen,acq_alias_short,--frames 21 --seed 58 --cfo 50000 --pre 20 --post 20 \
    --phase-file dv/tests/cases/acq_phases_pre20_short4.txt),\
  $(call acq_checks,acq_alias_short),$(ACQ_TOOLS)))

# The two alias locks of acq_alias_twice with the carrier held one frame rate below the offset:
# each exit moves the word up by the frame rate
$(eval $(call hfs_sim_test,acq_alias_below,tb_acq,$(ACQ_SOURCES),,\
  +mode=alias_below +frames=40 +alias_heads=0 +alias_exit=4 +reacq_limit=3,\
  $(call acq_gen,acq_alias_below,--frames 41 --seed 57 --cfo 20000 --phases const),\
  $(call acq_checks,acq_alias_below),$(ACQ_TOOLS)))

# Paths at 0 and +100 (-10 dB) inside a forward window of 120, the first stepping to -15 dB and
# one frame later to -30 dB. The head after the second step is a miss, and the next one moves
# the reference to the later path without a timing reading. The sample clock is nominal, so
# every step after the fade is measurement noise of a settled loop.
$(eval $(call hfs_sim_test,acq_switch_fade,tb_acq,$(ACQ_SOURCES),,\
  +mode=switch_fade +frames=24 +fade_at=12 +margin=20 +bsw=16 +fsw=120 +switch_margin=32 \
  +switch_frames=1,\
  $(call acq_gen,acq_switch_fade,--frames 25 --seed 58 --cfo 200000 --phases const --snr 35 \
    --sco 0 \
    --paths 0:0:0$(comma)100:-10:63 --schedule 0=12:0/12.02:-15/13:-15/13.02:-30),\
  $(call acq_checks,acq_switch_fade),$(ACQ_TOOLS)))

# The same fade with the later path a quarter symbol off the sampling of the first. The head
# after the switch aligns the sampling on it in one step of S(0.25) = 0.262 symbol (tracking
# section, Detector response), and the steps after it hold the settled noise.
$(eval $(call hfs_sim_test,acq_switch_offset,tb_acq,$(ACQ_SOURCES),,\
  +mode=switch_fade +frames=24 +fade_at=12 +margin=20 +bsw=16 +fsw=120 +switch_margin=32 \
  +switch_frames=1 +align_step=0.262,\
  $(call acq_gen,acq_switch_offset,--frames 25 --seed 59 --cfo 200000 --phases const --snr 35 \
    --sco 0 \
    --paths 0:0:0$(comma)100.25:-10:63 --schedule 0=12:0/12.02:-15/13:-15/13.02:-30),\
  $(call acq_checks,acq_switch_offset),$(ACQ_TOOLS)))

# A pre-echo at -6 dB 16 symbols ahead of the main path, with both search windows 16 lags long.
# The boundary sits on the pre-echo and the reference on the last lag of the window, which has
# no late half value, so the locked reports carry no timing reading.
$(eval $(call hfs_sim_test,acq_ref_edge,tb_acq,$(ACQ_SOURCES),,\
  +mode=ref_edge +frames=20 +fade_at=7 +bsw=16 +fsw=16,\
  $(call acq_gen,acq_ref_edge,--frames 21 --seed 60 --cfo 200000 --phases const --snr 30 \
    --sco 0 --paths 0:-6:0$(comma)16:0:40),\
  $(call acq_checks,acq_ref_edge),$(ACQ_TOOLS)))

# FH945 rotating heads with the loop settings of the top level. The identified head's
# base-sequence peak lies 393 symbols into the head and 140 lags into its search window, so
# that window closes 565 symbols after the TRACK window of the predicted head has begun.
$(eval $(call hfs_sim_test,acq_rotate_late,tb_acq,$(ACQ_SOURCES),,\
  +mode=rotate_late +frames=14 +alias_heads=2 +bsw=20 +fsw=60 +apply_offset=32,\
  mkdir -p $(BUILD)/acq_rotate_late/gen && $(BUILD)/model/hfs_gen --out $(BUILD)/acq_rotate_late/gen \
    --rate sym --head 945 --phase-file dv/tests/cases/phases_fh945_200.txt --phase-first 31 \
    --frames 15 --seed 227 --snr 20 --cfo 200000 --sco 50 --lead 1054 --timing 0.7,\
  $(call acq_checks,acq_rotate_late),$(ACQ_TOOLS)))
