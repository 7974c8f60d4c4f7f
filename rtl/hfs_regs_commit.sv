// Commit sequencer, phase-table banks and derived tables of hfs_regs.
//
// A commit request freezes the shadow set and the staging bank, checks the head
// mode, and for a mode commit walks the generator once through its period while
// filling a reverse map (state to step) in a single-port RAM. The copy into the
// active set happens at the next frame boundary while locked, or at once, after
// which the shift of every active entry is looked up in the reverse map, the
// slip map is filled from the successive differences and the longest ambiguous
// run is measured. Every step is a plain walk over an index, never a search.
module hfs_regs_commit
  import hfs_pkg::*;
#(
    parameter type tbl_rd_t   = hfs_tbl_rd_t,
    parameter type tbl_rsp_t  = hfs_tbl_rsp_t,
    parameter type slip_rd_t  = hfs_slip_rd_t,
    parameter type slip_rsp_t = hfs_slip_rsp_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Request and verdict
    input  logic                                      request,
    input  hfs_acq_cfg_t                              shadow,
    input  hfs_acq_cfg_t                              active,
    input  logic                                      locked,
    input  logic                                      frame_valid,
    output logic                                      busy,
    output logic                                      pending,
    output logic                                      apply,
    output logic                                      apply_mode,
    output logic                                      done,
    output logic                                      rejected_pulse,
    output hfs_regs_commit_status_t                   status,
    // Staging bank access from APB
    input  logic                                      stage_we,
    input  logic                    [PHASE_IDX_W-1:0] stage_index,
    input  logic                    [ PN_MAX_DEG-1:0] stage_wdata,
    input  logic                                      bank_rd_active,
    input  logic                    [PHASE_IDX_W-1:0] bank_rd_index,
    output logic                    [ PN_MAX_DEG-1:0] bank_rd_data,
    // Table read ports
    input  tbl_rd_t                                   tbl_acq_rd,
    output tbl_rsp_t                                  tbl_acq_rsp,
    input  tbl_rd_t                                   tbl_pnr_rd,
    output tbl_rsp_t                                  tbl_pnr_rsp,
    input  slip_rd_t                                  slip_rd,
    output slip_rsp_t                                 slip_rsp
);

  localparam int unsigned ENTRIES = 2 ** PHASE_IDX_W;
  localparam int unsigned STATES = 2 ** PN_MAX_DEG;
  localparam int unsigned STEP_W = PN_LEN_W + 1;
  localparam int unsigned ENTRY_W = PHASE_IDX_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_CHECK   = 3'd1,
    ST_WALK    = 3'd2,
    ST_PENDING = 3'd3,
    ST_ENTRIES = 3'd4,
    ST_WRAP    = 3'd5,
    ST_RUNS    = 3'd6,
    ST_DONE    = 3'd7
  } state_e;

  state_e                     state_q;
  logic                       mode_q;
  logic   [       STEP_W-1:0] walk_step_q;
  logic                       walk_bad_q;
  logic   [      ENTRY_W-1:0] entry_q;
  logic   [      ENTRY_W-1:0] run_index_q;
  logic   [     PN_LEN_W-1:0] first_shift_q;
  logic   [     PN_LEN_W-1:0] prev_shift_q;
  logic   [      ENTRY_W-1:0] run_cur_q;
  logic   [      ENTRY_W-1:0] run_best_q;
  logic   [      ENTRY_W-1:0] run_lead_q;
  logic                       lead_open_q;

  logic   [   PN_MAX_DEG-1:0] bank_q         [         2] [ENTRIES];
  logic                       active_bank_q;
  logic                       dirty_q;
  logic                       tables_valid_q;
  logic   [     PN_LEN_W-1:0] shift_q        [   ENTRIES];
  logic                       slip_hit_q     [PN_MAX_LEN];
  logic                       slip_amb_q     [PN_MAX_LEN];
  logic   [  PHASE_IDX_W-1:0] slip_index_q   [PN_MAX_LEN];
  logic                       rejected_q;
  logic                       err_length_q;
  logic                       err_poly_q;
  logic                       err_entry_q;
  logic                       err_count_q;
  logic   [PHASE_COUNT_W-1:0] amb_run_q;
  logic                       no_unique_q;

  // Shadow head mode
  logic                       deg9;
  logic   [     PN_LEN_W-1:0] length;
  logic   [      ENTRY_W-1:0] count;
  logic                       err_length;
  logic                       err_count;
  logic                       err_entry;
  logic                       mode_change;
  logic                       candidate_bank;

  assign deg9   = (shadow.mode.degree == PN_DEG_W'(9));
  assign length = deg9 ? PN_LEN_W'(511) : PN_LEN_W'(255);
  assign count  = ENTRY_W'(shadow.phase_count);

  // Static checks
  always_comb begin
    logic [HEAD_LEN_W+1:0] head_length;
    logic [     AMBLE_W:0] amble_sum;

    head_length = (HEAD_LEN_W + 2)'(shadow.mode.pre_len) + (HEAD_LEN_W + 2)'(length) +
        (HEAD_LEN_W + 2)'(shadow.mode.post_len);
    amble_sum = (AMBLE_W + 1)'(shadow.mode.pre_len) + (AMBLE_W + 1)'(shadow.mode.post_len);
    err_length = !(deg9 || shadow.mode.degree == PN_DEG_W'(8)) ||
        (shadow.mode.pre_len > AMBLE_W'(length)) || (shadow.mode.post_len > AMBLE_W'(length)) ||
        (head_length > (HEAD_LEN_W + 2)'(HEAD_MAX_LEN)) ||
        ((AMBLE_W + 1)'(shadow.margin) > amble_sum);
    err_count = !err_length &&
        ((shadow.phase_count == '0) || (shadow.phase_count > PHASE_COUNT_W'(ENTRIES)));
  end

  assign candidate_bank = dirty_q ? !active_bank_q : active_bank_q;

  always_comb begin
    logic bad;

    bad = (shadow.pn_base == '0) || (!deg9 && shadow.pn_base[PN_MAX_DEG-1]);
    for (int k = 0; k < ENTRIES; k++) begin
      if (ENTRY_W'(k) < count) begin
        bad = bad || (bank_q[candidate_bank][k] == '0) ||
            (!deg9 && bank_q[candidate_bank][k][PN_MAX_DEG-1]);
      end
    end
    err_entry = !err_length && bad;
  end

  assign mode_change = (shadow.mode != active.mode) || (shadow.pn_taps != active.pn_taps) ||
      (shadow.pn_base != active.pn_base) || (shadow.phase_count != active.phase_count) ||
      dirty_q || !tables_valid_q;

  // Generator walk
  logic [PN_MAX_DEG-1:0] walk_state;
  logic                  walk_load;
  logic                  walk_step;
  logic                  walk_last;
  logic                  walk_bad;
  logic                  walk_chip;

  assign walk_load = (state_q == ST_CHECK);
  assign walk_last = (walk_step_q == STEP_W'(length));
  assign walk_step = (state_q == ST_WALK) && !walk_last;

  hfs_lfsr u_lfsr (
      .clk       (clk),
      .rst_n     (rst_n),
      .degree    (shadow.mode.degree),
      .taps      (shadow.pn_taps),
      .load      (walk_load),
      .load_state(shadow.pn_base),
      .step      (walk_step),
      .chip      (walk_chip),
      .state     (walk_state)
  );

  always_comb begin
    if (walk_last) begin
      walk_bad = walk_bad_q || (walk_state != shadow.pn_base);
    end else begin
      walk_bad = walk_bad_q || (walk_state == '0) ||
          ((walk_step_q != '0) && (walk_state == shadow.pn_base));
    end
  end

  // Reverse map
  logic                  rev_en;
  logic                  rev_we;
  logic [PN_MAX_DEG-1:0] rev_addr;
  logic [PN_MAX_DEG-1:0] rev_rdata;
  logic [PN_MAX_DEG-1:0] entry_state;
  logic                  entry_issue;
  logic                  entry_arrive;
  logic [  PN_LEN_W-1:0] entry_shift;

  assign entry_state  = bank_q[active_bank_q][PHASE_IDX_W'(entry_q)];
  assign entry_issue  = (state_q == ST_ENTRIES) && (entry_q < ENTRY_W'(ENTRIES));
  assign entry_arrive = (state_q == ST_ENTRIES) && (entry_q != '0);
  assign rev_en       = walk_step || entry_issue;
  assign rev_we       = walk_step;
  assign rev_addr     = walk_step ? walk_state : entry_state;

  hfs_ram_sp #(
      .DEPTH(STATES),
      .WIDTH(PN_MAX_DEG)
  ) u_rev_map (
      .clk  (clk),
      .en   (rev_en),
      .we   (rev_we),
      .addr (rev_addr),
      .wdata(PN_MAX_DEG'(walk_step_q)),
      .rdata(rev_rdata)
  );

  logic [ENTRY_W-1:0] arrive_index;

  assign arrive_index = entry_q - ENTRY_W'(1);
  assign entry_shift  = (arrive_index < count) ? PN_LEN_W'(rev_rdata) : '0;

  // Slip insertion
  function automatic logic [PN_LEN_W-1:0] mod_diff(
      logic [PN_LEN_W-1:0] later, logic [PN_LEN_W-1:0] earlier, logic [PN_LEN_W-1:0] modulus);
    logic [PN_LEN_W:0] diff;

    diff = {1'b0, later} - {1'b0, earlier};
    if (diff[PN_LEN_W]) begin
      diff = diff + {1'b0, modulus};
    end
    return diff[PN_LEN_W-1:0];
  endfunction

  logic                   insert;
  logic [   PN_LEN_W-1:0] insert_diff;
  logic [PHASE_IDX_W-1:0] insert_index;

  always_comb begin
    insert       = 1'b0;
    insert_diff  = mod_diff(entry_shift, prev_shift_q, length);
    insert_index = PHASE_IDX_W'(arrive_index);
    if (state_q == ST_WRAP) begin
      insert       = 1'b1;
      insert_diff  = mod_diff(first_shift_q, prev_shift_q, length);
      insert_index = '0;
    end else if (entry_arrive && (arrive_index != '0) && (arrive_index < count)) begin
      insert = 1'b1;
    end
  end

  // Ambiguous runs
  logic [ ENTRY_W-1:0] run_next_index;
  logic [PN_LEN_W-1:0] run_next_shift;
  logic [PN_LEN_W-1:0] run_diff;
  logic                run_amb;
  logic                run_last;

  assign run_last       = (run_index_q == count - ENTRY_W'(1));
  assign run_next_index = run_last ? '0 : run_index_q + ENTRY_W'(1);
  assign run_next_shift = shift_q[PHASE_IDX_W'(run_next_index)];
  assign run_diff       = mod_diff(run_next_shift, prev_shift_q, length);
  assign run_amb        = slip_amb_q[run_diff];

  // Sequencer
  logic apply_now;

  assign apply_now = (state_q == ST_PENDING) && (!locked || frame_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      mode_q       <= 1'b0;
      walk_step_q  <= '0;
      walk_bad_q   <= 1'b0;
      entry_q      <= '0;
      run_index_q  <= '0;
      rejected_q   <= 1'b0;
      err_length_q <= 1'b0;
      err_poly_q   <= 1'b0;
      err_entry_q  <= 1'b0;
      err_count_q  <= 1'b0;
      amb_run_q    <= '0;
      no_unique_q  <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (request) begin
            state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          rejected_q   <= err_length || err_count || err_entry;
          err_length_q <= err_length;
          err_count_q  <= err_count;
          err_entry_q  <= err_entry;
          err_poly_q   <= 1'b0;
          mode_q       <= mode_change;
          walk_step_q  <= '0;
          walk_bad_q   <= 1'b0;
          if (err_length || err_count || err_entry) begin
            state_q <= ST_IDLE;
          end else if (mode_change) begin
            state_q <= ST_WALK;
          end else begin
            state_q <= ST_PENDING;
          end
        end

        ST_WALK: begin
          walk_step_q <= walk_step_q + STEP_W'(1);
          walk_bad_q  <= walk_bad;
          if (walk_last) begin
            rejected_q <= walk_bad;
            err_poly_q <= walk_bad;
            state_q    <= walk_bad ? ST_IDLE : ST_PENDING;
          end
        end

        ST_PENDING: begin
          entry_q <= '0;
          if (apply_now) begin
            state_q <= mode_q ? ST_ENTRIES : ST_IDLE;
          end
        end

        ST_ENTRIES: begin
          entry_q <= entry_q + ENTRY_W'(1);
          if (entry_q == ENTRY_W'(ENTRIES)) begin
            state_q <= ST_WRAP;
          end
        end

        ST_WRAP: begin
          run_index_q <= '0;
          state_q     <= ST_RUNS;
        end

        ST_RUNS: begin
          run_index_q <= run_next_index;
          if (run_last) begin
            state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (lead_open_q) begin
            amb_run_q   <= PHASE_COUNT_W'(count);
            no_unique_q <= 1'b1;
          end else begin
            amb_run_q <= PHASE_COUNT_W'(
                (run_cur_q + run_lead_q > run_best_q) ? run_cur_q + run_lead_q : run_best_q);
            no_unique_q <= 1'b0;
          end
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Run lengths and shift registers of the walk
  always_ff @(posedge clk) begin
    if (state_q == ST_ENTRIES && entry_arrive && arrive_index < count) begin
      prev_shift_q <= entry_shift;
      if (arrive_index == '0) begin
        first_shift_q <= entry_shift;
      end
    end else if (state_q == ST_WRAP) begin
      prev_shift_q <= first_shift_q;
      run_cur_q    <= '0;
      run_best_q   <= '0;
      run_lead_q   <= '0;
      lead_open_q  <= 1'b1;
    end else if (state_q == ST_RUNS) begin
      prev_shift_q <= run_next_shift;
      if (run_amb) begin
        run_cur_q <= run_cur_q + ENTRY_W'(1);
        if (run_cur_q + ENTRY_W'(1) > run_best_q) begin
          run_best_q <= run_cur_q + ENTRY_W'(1);
        end
        if (lead_open_q) begin
          run_lead_q <= run_lead_q + ENTRY_W'(1);
        end
      end else begin
        run_cur_q   <= '0;
        lead_open_q <= 1'b0;
      end
    end
  end

  // Banks and table state
  logic staging_bank;

  assign staging_bank = !active_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q         <= '{default: '0};
      active_bank_q  <= 1'b0;
      dirty_q        <= 1'b0;
      tables_valid_q <= 1'b0;
    end else begin
      if (stage_we) begin
        bank_q[staging_bank][stage_index] <= stage_wdata;
        dirty_q                           <= 1'b1;
      end

      // A swap makes the staged bank active, and the refill below copies it back
      if (apply_now) begin
        dirty_q <= 1'b0;
        if (dirty_q) begin
          active_bank_q <= !active_bank_q;
        end
        if (mode_q) begin
          tables_valid_q <= 1'b0;
        end
      end

      if (entry_issue) begin
        bank_q[staging_bank][PHASE_IDX_W'(entry_q)] <= entry_state;
      end

      if (state_q == ST_DONE) begin
        tables_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_arrive) begin
      shift_q[PHASE_IDX_W'(arrive_index)] <= entry_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_hit_q <= '{default: 1'b0};
      slip_amb_q <= '{default: 1'b0};
    end else if (apply_now && mode_q) begin
      slip_hit_q <= '{default: 1'b0};
      slip_amb_q <= '{default: 1'b0};
    end else if (insert) begin
      if (slip_hit_q[insert_diff]) begin
        slip_amb_q[insert_diff] <= 1'b1;
      end else begin
        slip_hit_q[insert_diff] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert && !slip_hit_q[insert_diff]) begin
      slip_index_q[insert_diff] <= insert_index;
    end
  end

  // Outputs
  assign busy = (state_q != ST_IDLE);
  assign pending = (state_q == ST_PENDING);
  assign apply = apply_now;
  assign apply_mode = apply_now && mode_q;
  assign rejected_pulse = ((state_q == ST_CHECK) && (err_length || err_count || err_entry)) ||
      ((state_q == ST_WALK) && walk_last && walk_bad);

  assign done = (apply_now && !mode_q) || (state_q == ST_DONE);

  always_comb begin
    status              = '0;
    status.rejected     = rejected_q;
    status.err_length   = err_length_q;
    status.err_poly     = err_poly_q;
    status.err_entry    = err_entry_q;
    status.err_count    = err_count_q;
    status.amb_run      = amb_run_q;
    status.no_unique    = no_unique_q;
    status.tables_valid = tables_valid_q;
    status.active_bank  = active_bank_q;
    status.dirty        = dirty_q;
  end

  assign bank_rd_data = bank_q[bank_rd_active?active_bank_q : staging_bank][bank_rd_index];

  always_comb begin
    tbl_acq_rsp       = '0;
    tbl_acq_rsp.state = bank_q[active_bank_q][tbl_acq_rd.index];
    tbl_acq_rsp.shift = shift_q[tbl_acq_rd.index];
    tbl_pnr_rsp       = '0;
    tbl_pnr_rsp.state = bank_q[active_bank_q][tbl_pnr_rd.index];
    tbl_pnr_rsp.shift = shift_q[tbl_pnr_rd.index];
  end

  logic [PN_LEN_W-1:0] active_length;

  assign active_length = (active.mode.degree == PN_DEG_W'(9)) ? PN_LEN_W'(511) : PN_LEN_W'(255);

  always_comb begin
    logic in_range;

    in_range           = tables_valid_q && (slip_rd.diff < active_length);
    slip_rsp           = '0;
    slip_rsp.hit       = in_range && slip_hit_q[slip_rd.diff];
    slip_rsp.ambiguous = in_range && slip_amb_q[slip_rd.diff];
    slip_rsp.index     = slip_rsp.hit ? slip_index_q[slip_rd.diff] : '0;
  end


`ifndef SYNTHESIS
  a_stage_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stage_we |-> !busy)
  else $error("staging write while a commit is busy");

  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> !busy)
  else $error("commit request while busy");

  a_apply_once :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> !apply)
  else $error("commit applied twice");

  a_refill_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_DONE) |->
      (bank_q[0] == bank_q[1]))
  else $error("staging bank differs from the active bank after the refill");

  a_clean_staging_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !dirty_q && !busy |->
      (bank_q[0] == bank_q[1]))
  else $error("clean staging bank differs from the active bank");

  a_valid_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tables_valid_q
  ) |-> $past(
      state_q == ST_DONE
  ))
  else $error("tables became valid outside DONE");
`endif

endmodule
