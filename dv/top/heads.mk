# Top-level tests of rotating heads, FH945, head-mode commits and the MER loss rule

HEADS_CASES := $(CURDIR)/dv/tests/cases
HEADS_OFFSETS := --snr 20 --cfo 200000 --sco 50

# Twenty seeds per mode, each with its own head position, sampling phase and first table index.
# In make test every seed is a job of its own. The long run on request puts its seeds in one
# pool of HEADS_JOBS processes (every core unless told otherwise), and HEADS_LAUNCH goes in
# front of each of its seeds, for example setsid -w, which gives every seed a scheduler group
# of its own where the kernel shares the processor by session. HEADS_RESUME=1 takes up a cut
# run: a seed whose log holds its verdict and is newer than the model is not run again, and
# every seed is still evaluated.
HEADS_JOBS ?= $(NPROC)
HEADS_LAUNCH ?=
HEADS_RESUME ?= 0

HEADS_SEEDS_420 := $(shell seq 201 220)
HEADS_SEEDS_945 := $(shell seq 221 240)
HEADS_ROT := $(abspath $(BUILD))/top_rotating

# One seed from an input line 'fh<mode> <seed>', with the table size and frame limit of its mode,
# and the double model of its stimulus for the decision limit of every delivered frame
heads_seed = sh -c 'if [ \$$$$0 = fh420 ]; then set -- \$$$$1 420 225 14; \
    else set -- \$$$$1 945 200 16; fi; seed=\$$$$1; \
    run=$(abspath $(BUILD))/$(1)/fh\$$$$2/seed\$$$$seed; log=\$$$$run.log; \
    if [ $(HEADS_RESUME) = 1 ] && [ \$$$$log -nt $(abspath $(TOP_SIM_small)) ] && \
      grep -q ^RESULT: \$$$$log && [ -s \$$$$run/ref.txt ]; then exit 0; fi; \
    $(call top_run,$(1),\$$$$run,--head \$$$$2 \
      --phase-file $(HEADS_CASES)/phases_fh\$$$$2_\$$$$3.txt --phase-first \$$$$((seed * 53 % \$$$$3)) \
      --frames 14 --seed \$$$$seed $(HEADS_OFFSETS) --lead \$$$$((1000 + seed * 397 % 4200)) \
      --timing 0.\$$$$((seed % 10)),+test=rotating +seed=\$$$$seed +frames=1 +max_frames=\$$$$4) \
      >\$$$$log 2>&1; $(abspath $(MODEL_OUT))/hfs_ref \$$$$run/gen $(CHANNEL_REF) \
      >\$$$$run/ref.txt 2>\$$$$run/ref.log; true'

# Both modes of the long run in one pool: test, FH420 seeds, FH945 seeds. The longer FH945 runs
# go first, so the pool does not end on one of them.
heads_rotating = { printf 'fh945 %s\n' $(3); printf 'fh420 %s\n' $(2); } | \
  xargs -P $(HEADS_JOBS) -L 1 $(HEADS_LAUNCH) $(call heads_seed,$(1))

# The jobs of make test are named fh<mode>_<seed>
$(eval $(call hfs_joined_test,top_rotating,$(TOP_BUILD),\
  $(TOP_EVAL) rotating top_rotating_fh420 $(HEADS_ROT)/fh420 $(HEADS_SEEDS_420); \
  $(TOP_EVAL) rotating top_rotating_fh945 $(HEADS_ROT)/fh945 $(HEADS_SEEDS_945)))
$(eval $(call hfs_test_part,top_rotating,$(addprefix fh945_,$(HEADS_SEEDS_945)) \
  $(addprefix fh420_,$(HEADS_SEEDS_420)),tr _ ' ' | xargs -L 1 $(call heads_seed,top_rotating)))

# Forty fresh seeds per mode, run on request and not by make test
HEADS_LONG_420 := $(shell seq 401 440)
HEADS_LONG_945 := $(shell seq 441 480)
HEADS_ROT_LONG := $(abspath $(BUILD))/top_rotating_long
$(eval $(call hfs_cmd_test,top_rotating_long,$(TOP_BUILD),\
  mkdir -p $(HEADS_ROT_LONG)/fh420 $(HEADS_ROT_LONG)/fh945 && \
  $(call heads_rotating,top_rotating_long,$(HEADS_LONG_420),$(HEADS_LONG_945)) && \
  $(TOP_EVAL) rotating top_rotating_long_fh420 $(HEADS_ROT_LONG)/fh420 $(HEADS_LONG_420); \
  $(TOP_EVAL) rotating top_rotating_long_fh945 $(HEADS_ROT_LONG)/fh945 $(HEADS_LONG_945)))

TESTS := $(filter-out top_rotating_long,$(TESTS))
$(BUILD)/results/top_rotating_long.res: $(MODEL_TOOLS) | $(TOP_SIM_small) $(TOP_EVAL)

# A seed takes about 80 processor seconds, so 80 seeds on three jobs outlast the hour that a
# test step gets by default, and a cut run would evaluate no seed at all
HEADS_LONG_TIMEOUT ?= 10800
$(BUILD)/results/top_rotating_long.res: export HFS_TIMEOUT := $(HEADS_LONG_TIMEOUT)

# MER and residual CFO at FH945, the two runs side by side
HEADS_945 := $(abspath $(BUILD))/top_fh945
$(eval $(call hfs_cmd_test,top_fh945,$(TOP_BUILD),\
  ( ( $(call top_run,top_fh945,$(HEADS_945)/mer,--head 945 --phases const --frames 22 --seed 31 \
      --snr 25,+test=mer +seed=31 +frames=8 +max_frames=25) ) >$(HEADS_945)/mer.log 2>&1 & \
    ( $(call top_run,top_fh945,$(HEADS_945)/cfo,--head 945 --phases const --frames 30 --seed 32 \
      $(HEADS_OFFSETS),+test=cfo +seed=32 +frames=15 +max_frames=34) ) >$(HEADS_945)/cfo.log 2>&1; \
    wait ); cat $(HEADS_945)/mer.log $(HEADS_945)/cfo.log; \
  $(MODEL_OUT)/hfs_ref $(HEADS_945)/mer/gen --margin 20 --taps 32 --threshold 8 --avg-shift 0 \
    --first-frame 1 >$(HEADS_945)/mer/ref.txt && \
  $(TOP_EVAL) mer $(HEADS_945)/mer 8; $(TOP_EVAL) cfo $(HEADS_945)/cfo 16))

# One entry off the base state, the wrap of a full table, and a table with ambiguous slips
$(eval $(call hfs_cmd_test,top_table_one,$(TOP_BUILD),\
  $(call top_run,top_table_one,$(BUILD)/top_table_one,--head 420 \
    --phase-file $(HEADS_CASES)/phases_fh420_one.txt --frames 14 --seed 41 $(HEADS_OFFSETS),\
    +test=rotating +seed=41 +frames=3 +max_frames=14) && \
  cd $(CURDIR) && $(TOP_EVAL) heads top_table_one $(BUILD)/top_table_one gen))

$(eval $(call hfs_cmd_test,top_table_wrap,$(TOP_BUILD),\
  $(call top_run,top_table_wrap,$(BUILD)/top_table_wrap,--head 945 \
    --phase-file $(HEADS_CASES)/phases_fh945_256.txt --phase-first 244 --frames 16 --seed 42 \
    $(HEADS_OFFSETS),+test=rotating +seed=42 +frames=3 +wraps=1 +max_frames=18) && \
  cd $(CURDIR) && $(TOP_EVAL) heads top_table_wrap $(BUILD)/top_table_wrap gen))

$(eval $(call hfs_cmd_test,top_table_ambiguous,$(TOP_BUILD),\
  $(call top_run,top_table_ambiguous,$(BUILD)/top_table_ambiguous,--head 420 \
    --phase-file $(HEADS_CASES)/phases_fh420_ambiguous.txt --frames 18 --seed 43 $(HEADS_OFFSETS),\
    +test=rotating +seed=43 +frames=2 +max_frames=18) && \
  cd $(CURDIR) && $(TOP_EVAL) heads top_table_ambiguous $(BUILD)/top_table_ambiguous gen))

# FH420 constant, FH945 rotating, FH420 constant again, then a new FH420 table, sent back to back.
# Every locked frame is sampled within a tenth of a symbol, and the frames of each segment after
# its commit are held against the double model of that segment.
HEADS_MODE := $(abspath $(BUILD))/top_mode_change
HEADS_MODE_GEN := $(MODEL_OUT)/hfs_gen $(TOP_GEN_FLAGS) --antennas 1 --snr 25 --cfo 10000 --sco 20
HEADS_MODE_SEGMENTS := 1 2 3

# MER of one segment's frames after its relock: segment number
heads_mode_mer = frames=-1; mkdir -p $(HEADS_MODE)/mer_seg$(1) && \
  ln -sfn ../seg$(1) $(HEADS_MODE)/mer_seg$(1)/gen && \
  cp $(HEADS_MODE)/top_carriers_seg$(1).txt $(HEADS_MODE)/mer_seg$(1)/top_carriers.txt && \
  $(MODEL_OUT)/hfs_ref $(HEADS_MODE)/seg$(1) --margin 20 --taps $(TOP_TAPS_small) --threshold 8 \
    --avg-shift 0 --first-frame 1 >$(HEADS_MODE)/mer_seg$(1)/ref.txt && \
  frames=\$$$$(awk '\$$$$2 == 3779' $(HEADS_MODE)/mer_seg$(1)/top_carriers.txt | wc -l); \
  echo segment $(1): \$$$$frames whole frames after the relock; \
  if [ \$$$$frames -ge 3 ]; then $(TOP_EVAL) mer $(HEADS_MODE)/mer_seg$(1) \$$$$frames; \
    [ \$$$$? -le 1 ] || echo 'RESULT:' 'FAIL top_eval stopped on segment $(1)'; \
  elif [ \$$$$frames -ge 0 ]; then echo 'RESULT:' 'FAIL segment $(1) has fewer than 3 frames'; \
  else echo 'RESULT:' 'FAIL MER of segment $(1) not measured'; fi

$(eval $(call hfs_cmd_test,top_mode_change,$(TOP_BUILD),\
  rm -rf $(HEADS_MODE)/seg* $(HEADS_MODE)/mer_seg* $(HEADS_MODE)/eq $(HEADS_MODE)/rsmp \
    $(HEADS_MODE)/fft $(HEADS_MODE)/top_*.txt && \
  mkdir -p $(HEADS_MODE)/seg0 $(HEADS_MODE)/seg1 $(HEADS_MODE)/seg2 $(HEADS_MODE)/seg3 \
    $(HEADS_MODE)/eq $(HEADS_MODE)/rsmp $(HEADS_MODE)/fft && \
  $(HEADS_MODE_GEN) --out $(HEADS_MODE)/seg0 --head 420 --phases const --frames 16 --seed 61 && \
  $(HEADS_MODE_GEN) --out $(HEADS_MODE)/seg1 --lead 0 --head 945 \
    --phase-file $(HEADS_CASES)/phases_fh945_200.txt --phase-first 190 --frames 16 --seed 62 && \
  $(HEADS_MODE_GEN) --out $(HEADS_MODE)/seg2 --lead 0 --head 420 --phases const --frames 16 \
    --seed 63 && \
  $(HEADS_MODE_GEN) --out $(HEADS_MODE)/seg3 --lead 0 --head 420 \
    --phase-file $(HEADS_CASES)/phases_fh420_16.txt --frames 16 --seed 64 && \
  dv/bin/join_stimulus $(HEADS_MODE) seg0 seg1 seg2 seg3 && \
  $(PYTHON) dv/top/reset_values.py sw/regmap.yaml $(HEADS_MODE)/reset_values.txt \
    $(HEADS_MODE)/field_limits.txt && \
  cd $(HEADS_MODE) && $(abspath $(TOP_SIM)) $(VL_SIM_RUN) +gen=gen +test=mode_change +seed=61 \
    +max_frames=68 +timing_bound=0.1 && \
  cd $(CURDIR) && $(TOP_EVAL) heads top_mode_change $(HEADS_MODE) seg0 seg1 seg2 seg3; \
  status=\$$$$?; cd $(CURDIR); \
  $(foreach segment,$(HEADS_MODE_SEGMENTS),$(call heads_mode_mer,$(segment));) exit \$$$$status))

# Carrier NCO held one frame rate off with the alias check off, then released while locked
$(eval $(call hfs_cmd_test,top_false_lock,$(TOP_BUILD),\
  $(call top_run,top_false_lock,$(BUILD)/top_false_lock,--head 420 --phases const --frames 26 \
    --seed 51 --snr 20 --cfo 20000,+test=false_lock +seed=51 +cfo_hz=20000 +max_frames=26) && \
  cd $(CURDIR) && $(TOP_EVAL) relock top_false_lock $(BUILD)/top_false_lock gen))

# The same start twice in a row, each lock left by the alias rule, then the right lock. The
# re-acquisition limit of 3 keeps both relocks in code search.
$(eval $(call hfs_cmd_test,top_alias_twice,$(TOP_BUILD),\
  $(call top_run,top_alias_twice,$(BUILD)/top_alias_twice,--head 420 --phases const --frames 44 \
    --seed 52 --snr 20 --cfo 20000,+test=alias_twice +seed=52 +cfo_hz=20000 +alias_rounds=2 \
    +reacq_limit=3 +max_frames=44) && \
  cd $(CURDIR) && $(TOP_EVAL) relock top_alias_twice $(BUILD)/top_alias_twice gen))

# Three alias locks in a row with a re-acquisition limit of 3: the first two exits relock by
# code search and the third goes back to coarse stage 1
$(eval $(call hfs_cmd_test,top_alias_limit,$(TOP_BUILD),\
  $(call top_run,top_alias_limit,$(BUILD)/top_alias_limit,--head 420 --phases const --frames 56 \
    --seed 53 --snr 20 --cfo 20000,+test=alias_limit +seed=53 +cfo_hz=20000 +alias_rounds=3 \
    +reacq_limit=3 +max_frames=56) && \
  cd $(CURDIR) && $(TOP_EVAL) relock top_alias_limit $(BUILD)/top_alias_limit gen))

# A lock one frame rate off, left by the alias rule while the drift reports carry the carrier
# loop, so that the exit's move and a drift update reach the carrier NCO together. The head
# shift of 155 gives b = 100, so every alias reading takes the early side.
$(eval $(call hfs_cmd_test,top_alias_drift,$(TOP_BUILD),\
  $(call top_run,top_alias_drift,$(BUILD)/top_alias_drift,--head 420 --phases const --shift 155 \
    --frames 34 --seed 54 --snr 20 --cfo 20000,+test=alias_drift +seed=54 +cfo_hz=20000 \
    +max_frames=34 +cnco_log) && \
  cd $(CURDIR) && $(TOP_EVAL) relock top_alias_drift $(BUILD)/top_alias_drift gen))

HEADS_TESTS := top_rotating top_fh945 top_table_one top_table_wrap top_table_ambiguous \
  top_mode_change top_false_lock top_alias_twice top_alias_limit top_alias_drift
$(addprefix $(BUILD)/results/,$(addsuffix .res,$(HEADS_TESTS))): $(MODEL_TOOLS)
