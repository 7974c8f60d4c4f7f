# Reference model, stimulus generator and checkers
MODEL_DIR := dv/model
MODEL_OUT := $(BUILD)/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -Wall -Wextra -D_POSIX_C_SOURCE=200809L
MODEL_LIB := $(addprefix $(MODEL_DIR)/,hfs_pn.c hfs_fft.c hfs_util.c hfs_bittrue.c)
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h)

MODEL_CHECKERS := $(sort $(wildcard $(MODEL_DIR)/check_*.c))

$(MODEL_OUT)/hfs_check: $(MODEL_DIR)/hfs_check.c $(MODEL_CHECKERS) $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_OUT)/hfs_gen: $(MODEL_DIR)/hfs_gen.c $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_OUT)/hfs_selftest: $(MODEL_DIR)/hfs_selftest.c $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_OUT)/hfs_ref: $(MODEL_DIR)/hfs_ref.c $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

MODEL_TOOLS := $(MODEL_OUT)/hfs_check $(MODEL_OUT)/hfs_gen $(MODEL_OUT)/hfs_selftest $(MODEL_OUT)/hfs_ref
MODEL_SELFTEST_DIR := $(BUILD)/model_selftest
MODEL_GEN := $(MODEL_OUT)/hfs_gen --frames 3 --seed 5

# Checker on clean closed-form vectors must pass, and fail on a one-LSB corruption: checker,
# expected complaint, and the fixture when it is not named after the checker
model_fixture = mkdir -p $(MODEL_SELFTEST_DIR)/$(or $(3),$(1)) $(MODEL_SELFTEST_DIR)/$(or $(3),$(1))_bad && \
  $(MODEL_OUT)/hfs_selftest $(or $(3),$(1))-fixture $(MODEL_SELFTEST_DIR)/$(or $(3),$(1)) 0 && \
  $(MODEL_OUT)/hfs_check $(1) $(MODEL_SELFTEST_DIR)/$(or $(3),$(1)) && \
  $(MODEL_OUT)/hfs_selftest $(or $(3),$(1))-fixture $(MODEL_SELFTEST_DIR)/$(or $(3),$(1))_bad 1 && \
  ! $(MODEL_OUT)/hfs_check $(1) $(MODEL_SELFTEST_DIR)/$(or $(3),$(1))_bad \
    >$(MODEL_SELFTEST_DIR)/$(or $(3),$(1))_bad/check.log && \
  grep -q '$(2)' $(MODEL_SELFTEST_DIR)/$(or $(3),$(1))_bad/check.log && \
  echo 'corrupted $(or $(3),$(1)) vector caught'

# Closed forms, generator round trips, and the checkers on closed-form vectors
$(eval $(call hfs_cmd_test,model_selftest,ls $(MODEL_TOOLS),\
  mkdir -p $(MODEL_SELFTEST_DIR)/sym $(MODEL_SELFTEST_DIR)/adc $(MODEL_SELFTEST_DIR)/offset \
    $(MODEL_SELFTEST_DIR)/awgn $(MODEL_SELFTEST_DIR)/metric && \
  $(MODEL_OUT)/hfs_selftest $(MODEL_SELFTEST_DIR) && \
  $(MODEL_GEN) --out $(MODEL_SELFTEST_DIR)/sym --rate sym --rms 8192 && \
  $(MODEL_OUT)/hfs_selftest gen $(MODEL_SELFTEST_DIR)/sym 50 && \
  $(MODEL_GEN) --out $(MODEL_SELFTEST_DIR)/adc --head 945 --phases rotate --phase-count 8 && \
  $(MODEL_OUT)/hfs_selftest gen $(MODEL_SELFTEST_DIR)/adc 45 && \
  $(MODEL_GEN) --out $(MODEL_SELFTEST_DIR)/offset --cfo 150000 --sco 50 --timing 0.37 --paths 2.5:0:40 && \
  $(MODEL_OUT)/hfs_selftest gen $(MODEL_SELFTEST_DIR)/offset 45 && \
  $(MODEL_GEN) --out $(MODEL_SELFTEST_DIR)/awgn --snr 25 --frames 4 --antennas 2 && \
  $(MODEL_OUT)/hfs_selftest gen $(MODEL_SELFTEST_DIR)/awgn 24.6 25.4 && \
  $(MODEL_GEN) --out $(MODEL_SELFTEST_DIR)/metric --rate sym --cfo 10000 --frames 4 && \
  $(MODEL_OUT)/hfs_selftest metric $(MODEL_SELFTEST_DIR)/metric && \
  $(call model_fixture,corr,mismatch at 90 im1) && \
  $(call model_fixture,chest,mismatch at 4 im) && \
  $(call model_fixture,chest,mismatch at 11 im,chest-far) && \
  $(call model_fixture,chest,mismatch at 56 im,chest-pulse) && \
  $(call model_fixture,pnr,mismatch at 3805 re)))

# Double-precision chain: clean three-path and pre-echo cases, AWGN at 25 dB, the output-stream comparison on
# streams above and below the double MER, two antennas at 25 and 15 dB whose combination must
# beat the better antenna alone, and clean echoes at 300 (FH420) and 800 (FH945) that need the
# long-echo path. A clean echo at 300.2 (FH420) spreads over the far block, so it must reach 22 dB
# there only with the fitted pulse (the centre lag and its neighbours read 17.6 dB).
MODEL_CHAIN_DIR := $(BUILD)/model_chain
MODEL_THREE_PATHS := 0:0:0,7:-6:120,23:-12:-60
MODEL_PRE_ECHO := -15:-3:45,0:0:0,40:-9:100
MODEL_ECHO_CHAIN = $(MODEL_OUT)/hfs_gen --out $(MODEL_CHAIN_DIR)/$(1) --frames 30 --seed $(2) \
  --head $(3) --paths 0:0:0,$(4):-6:45 && echo 0 >$(MODEL_CHAIN_DIR)/$(1)/lock.txt && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/$(1) --first-frame 20 --scan 1 \
    --lock-file $(MODEL_CHAIN_DIR)/$(1)/lock.txt --mer-min $(or $(5),25) && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/$(1) --first-frame 20 --mer-max 10
$(eval $(call hfs_cmd_test,model_chain,ls $(MODEL_TOOLS),\
  mkdir -p $(MODEL_CHAIN_DIR)/clean $(MODEL_CHAIN_DIR)/pre $(MODEL_CHAIN_DIR)/awgn \
    $(MODEL_CHAIN_DIR)/mrc $(MODEL_CHAIN_DIR)/echo420 $(MODEL_CHAIN_DIR)/echo945 \
    $(MODEL_CHAIN_DIR)/echo420_frac && \
  $(call MODEL_ECHO_CHAIN,echo420,11,420,300) && $(call MODEL_ECHO_CHAIN,echo945,12,945,800) && \
  $(call MODEL_ECHO_CHAIN,echo420_frac,13,420,300.2,22) && \
  $(MODEL_OUT)/hfs_gen --out $(MODEL_CHAIN_DIR)/clean --frames 5 --seed 4 --cfo 200000 --sco 50 \
    --timing 0.3 --paths $(MODEL_THREE_PATHS) && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/clean --mer-min 55 && \
  $(MODEL_OUT)/hfs_gen --out $(MODEL_CHAIN_DIR)/pre --frames 5 --seed 9 --cfo 100000 --sco -30 \
    --timing 0.6 --paths $(MODEL_PRE_ECHO) && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/pre --mer-min 55 && \
  $(MODEL_OUT)/hfs_gen --out $(MODEL_CHAIN_DIR)/awgn --frames 10 --seed 3 --snr 25 && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/awgn --mer-min 24.0 --mer-max 25.2 && \
  $(MODEL_OUT)/hfs_selftest axis-fixture $(MODEL_CHAIN_DIR)/awgn $(MODEL_CHAIN_DIR)/axis_good.txt 40 && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/awgn --rtl $(MODEL_CHAIN_DIR)/axis_good.txt --loss-max 0.25 && \
  $(MODEL_OUT)/hfs_selftest axis-fixture $(MODEL_CHAIN_DIR)/awgn $(MODEL_CHAIN_DIR)/axis_bad.txt 24 && \
  ! $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/awgn --rtl $(MODEL_CHAIN_DIR)/axis_bad.txt \
    --loss-max 0.25 >$(MODEL_CHAIN_DIR)/axis_bad.log && \
  grep -q 'loss' $(MODEL_CHAIN_DIR)/axis_bad.log && echo 'output stream 0.8 dB below the double chain caught' && \
  $(MODEL_OUT)/hfs_gen --out $(MODEL_CHAIN_DIR)/mrc --frames 10 --seed 8 --snr 25 --snr1 15 \
    --antennas 2 --paths $(MODEL_THREE_PATHS) && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/mrc --antenna 0 --mer-out $(MODEL_CHAIN_DIR)/mrc/better.txt && \
  $(MODEL_OUT)/hfs_ref $(MODEL_CHAIN_DIR)/mrc --mer-min-file $(MODEL_CHAIN_DIR)/mrc/better.txt))

$(eval $(call hfs_cmd_test,model_fft_numpy,ls $(MODEL_OUT)/hfs_selftest,\
  $(PYTHON) $(MODEL_DIR)/check_fft_numpy.py $(MODEL_OUT)/hfs_selftest $(BUILD)/model_fft_numpy))

# The tools are built by this make, never by a second one running beside other tests
$(BUILD)/results/model_selftest.res $(BUILD)/results/model_chain.res: $(MODEL_TOOLS)
$(BUILD)/results/model_fft_numpy.res: $(MODEL_OUT)/hfs_selftest
