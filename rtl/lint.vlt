`verilator_config
// Lint waivers, each with its reason

// Package constants serve many units and no build uses every one
lint_off -rule UNUSEDPARAM -file "*rtl/hfs_pkg.sv"

// Shared leaves and front end
// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_hs_sync.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_async_fifo.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_lfsr.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_chipgen.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_fe*.sv"
// The head-chip generator needs only the chip, not the full LFSR state
lint_off -rule PINCONNECTEMPTY -file "*rtl/hfs_chipgen.sv" -match "*state*"
// Configuration and status are offered every cycle, and the front end needs no FIFO write state
lint_off -rule PINCONNECTEMPTY -file "*rtl/hfs_fe.sv"
// The PDK macro models share one file
lint_off -rule DECLFILENAME -file "*syn/asap7_fakeram_models.sv"

// hfs_rsmp: concurrent assertions sample rst_n in disable iff beside the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_rsmp*.sv"
// hfs_rsmp: derotation needs only the rotated vector, never the residual angle
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_rsmp.sv" -match "*cordic_angle*"

// hfs_sched: package structs pass whole, and the scheduler reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_sched.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_sched.sv" -match "*'eq_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_sched.sv" -match "*'ev3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_sched.sv" -match "*'proc_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_sched_taps.sv" -match "*'tap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_sched_taps.sv" -match "*'cir_done'*"
// hfs_sched: disable iff in the assertions reads the asynchronous reset as a signal
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_sched*.sv" -match "*'rst_n'*"

// hfs_regs: APB protection attributes carry no meaning for this block
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_regs.sv" -match "*'pprot'*"
// hfs_regs: the sequencer reads only the head-mode fields of the acquisition set
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_regs_commit.sv" -match "*'shadow'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_regs_commit.sv" -match "*'active'*"
// hfs_regs: the walk reads the generator state, not its chip output
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_regs_commit.sv" -match "*'walk_chip'*"
// hfs_regs: snapshot taps are stored in arrival order, so the beat index is unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_regs_snap.sv" -match "*'tap'*"
// hfs_regs: rst_n also disables the concurrent assertions
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_regs*.sv" -match "*'rst_n'*"
// hfs_regs: a frame event is used only for its boundary, index and move
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_regs.sv" -match "*'frame'*"

// hfs_fft: concurrent assertions sample rst_n in disable iff beside the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_fft*.sv"

// hfs_chest, hfs_pnr, hfs_eq: disable iff in the assertions reads the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_chest*.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_pnr*.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_eq*.sv" -match "*'rst_n'*"
// hfs_eq: the MER reference comes from the decided points, so const_power is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_eq.sv" -match "*'cfg'*"
// hfs_chest: frame events and correlator beats pass whole, and only some fields are read
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_chest.sv" -match "*'frame_event'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_chest.sv" -match "*'corr_rsp'*"
// hfs_pnr: the frame snapshot passes whole, and PN removal reads only the generator taps
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_pnr.sv" -match "*'cfg'*"
// hfs_pnr: chips come from the entry state, so the shift of the phase table is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_pnr.sv" -match "*'tbl_rsp'*"
// hfs_top: unit outputs that no consumer or register takes in this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'half_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'tnco_rate'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'cnco_freq'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*_overrun'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'trk_deadline_error'*"
// hfs_top: only a mode commit reaches hfs_acq, other commits need no action there
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'cfg_commit'*"
// hfs_top: hfs_chest does not take the far delays of the long-echo scan yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'acq_echo_far'*"
// hfs_top: the scheduler reads the output enable live, and drives only its own event bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'frame_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_top.sv" -match "*'sched_events'*"
// hfs_top: the last flop of a reset synchronizer drives asynchronous resets by design
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_rst_sync.sv" -match "*chain*"

// hfs_corr, hfs_acq, hfs_trk: disable iff in the assertions reads the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_corr*.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_acq*.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/hfs_trk*.sv" -match "*'rst_n'*"
// hfs_corr, hfs_acq, hfs_trk: configuration, symbol and job structs pass whole, each unit reads its fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_corr.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_corr.sv" -match "*'sym_meta'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_corr.sv" -match "*'act'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_acq.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_acq_issue.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_acq_lock.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_acq_search.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_acq_peak.sv" -match "*'beat'*"
// hfs_acq_echo: the scan needs the path test and the lag of a beat, not the other metric outputs
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_acq_echo.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_acq_echo.sv" -match "*'power_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_trk_engine.sv" -match "*'sym_meta'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_trk_engine.sv" -match "*'coarse_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_trk_engine.sv" -match "*'peak_q'*"
// hfs_corr: the reference generators are read for their chip, not their state
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_corr.sv" -match "*'gen_a_state'*"
// hfs_corr: the last tag stage no longer needs the coarse flag, which only selects the product
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_corr.sv" -match "*'tag5'*"
// hfs_trk_engine: vectoring uses the angle only, and the tag carries nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_trk_engine.sv" -match "*'cordic_x'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_trk_engine.sv" -match "*'cordic_y'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hfs_trk_engine.sv" -match "*'cordic_tag'*"
