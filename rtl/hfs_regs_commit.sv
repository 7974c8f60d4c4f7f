// Commit sequencer, phase-table banks and derived tables of hfs_regs.
//
// A commit request freezes the shadow set and the staging bank, checks the head
// mode, and for a mode commit walks the generator once through its period while
// filling a reverse map (state to step). After the copy into the active set the
// active entries stream out of the bank RAM through the reverse map into the
// reader tables, the slip map is filled from the successive differences and the
// longest ambiguous run is measured. An APB read of a table page takes the bank
// RAM's read port in its setup cycle, and the sequencer then waits one cycle.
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
    // Bank access from APB, fetched in the setup cycle
    input  logic                                      bank_rd_request,
    input  logic                                      bank_rd_active,
    input  logic                    [PHASE_IDX_W-1:0] bank_index,
    output logic                    [ PN_MAX_DEG-1:0] bank_rd_data,
    input  logic                                      stage_we,
    input  logic                    [ PN_MAX_DEG-1:0] stage_wdata,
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
  localparam int unsigned DIFFS = 2 ** PN_LEN_W;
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

  // One bank word holds entry k of both banks and, once built, its shift
  typedef struct packed {
    logic [PN_LEN_W-1:0]        shift;
    logic [1:0][PN_MAX_DEG-1:0] state;
  } bank_word_t;

  typedef struct packed {
    logic [PN_MAX_DEG-1:0] state;
    logic [PN_LEN_W-1:0]   shift;
  } reader_word_t;

  state_e                     state_q;
  logic                       mode_q;
  logic   [       STEP_W-1:0] walk_step_q;
  logic                       walk_bad_q;
  logic   [      ENTRY_W-1:0] issue_q;
  logic   [      ENTRY_W-1:0] run_index_q;
  logic   [     PN_LEN_W-1:0] first_shift_q;
  logic   [     PN_LEN_W-1:0] prev_shift_q;
  logic   [      ENTRY_W-1:0] run_cur_q;
  logic   [      ENTRY_W-1:0] run_best_q;
  logic   [      ENTRY_W-1:0] run_lead_q;
  logic                       lead_open_q;

  logic                       active_bank_q;
  logic                       dirty_q;
  logic                       tables_valid_q;
  logic                       filled_q;
  logic                       nonzero_q      [         2] [ENTRIES];
  logic                       high_q         [         2] [ENTRIES];
  logic                       slip_hit_q     [PN_MAX_LEN];
  logic                       slip_amb_q     [PN_MAX_LEN];
  logic                       rejected_q;
  logic                       err_length_q;
  logic                       err_poly_q;
  logic                       err_entry_q;
  logic                       err_count_q;
  logic   [PHASE_COUNT_W-1:0] amb_run_q;
  logic                       no_unique_q;

  // The walk, the refill and the run search take the period and the entry
  // count latched in CHECK, which keeps the shadow port off the slip-map write
  // path. The shadow set is frozen while a commit is busy, so they match it.
  logic   [     PN_LEN_W-1:0] length_q;
  logic   [      ENTRY_W-1:0] count_q;

  // Shadow head mode
  logic                       deg9;
  logic   [     PN_LEN_W-1:0] length;
  logic   [      ENTRY_W-1:0] count;
  logic                       err_length;
  logic                       err_count;
  logic                       err_entry;
  logic                       mode_change;
  logic                       candidate_bank;
  logic                       staging_bank;

  assign deg9         = (shadow.mode.degree == PN_DEG_W'(9));
  assign length       = deg9 ? PN_LEN_W'(511) : PN_LEN_W'(255);
  assign count        = ENTRY_W'(shadow.phase_count);
  assign staging_bank = !active_bank_q;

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

  assign candidate_bank = dirty_q ? staging_bank : active_bank_q;

  // The entry rule reads two flags per entry, kept beside the bank RAM, so the
  // check still takes one cycle.
  always_comb begin
    logic bad;

    bad = (shadow.pn_base == '0) || (!deg9 && shadow.pn_base[PN_MAX_DEG-1]);
    for (int k = 0; k < ENTRIES; k++) begin
      if (ENTRY_W'(k) < count) begin
        bad = bad || !nonzero_q[candidate_bank][k] || (!deg9 && high_q[candidate_bank][k]);
      end
    end
    err_entry = !err_length && bad;
  end

  assign mode_change = (shadow.mode != active.mode) || (shadow.pn_taps != active.pn_taps) ||
      (shadow.pn_base != active.pn_base) || (shadow.phase_count != active.phase_count) ||
      dirty_q || !tables_valid_q;

  // Sequencer
  logic apply_now;

  assign apply_now = (state_q == ST_PENDING) && (!locked || frame_valid);

  // Generator walk
  logic [PN_MAX_DEG-1:0] walk_state;
  logic                  walk_load;
  logic                  walk_step;
  logic                  walk_last;
  logic                  walk_bad;
  logic                  walk_chip;

  assign walk_load = (state_q == ST_CHECK);
  assign walk_last = (walk_step_q == STEP_W'(length_q));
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

  // Bank RAM read port, shared by APB and the sequencer
  bank_word_t                   bank_rdata;
  bank_word_t                   bank_wdata;
  logic                         bank_wen;
  logic       [PHASE_IDX_W-1:0] bank_waddr;
  logic                         seq_read;
  logic       [PHASE_IDX_W-1:0] seq_read_index;
  logic                         seq_fire;
  logic                         read_valid_q;
  logic       [PHASE_IDX_W-1:0] read_index_q;
  logic       [PHASE_IDX_W-1:0] run_next;

  assign run_next = (issue_q + ENTRY_W'(1) == count_q) ? '0 : PHASE_IDX_W'(issue_q + ENTRY_W'(1));

  always_comb begin
    seq_read       = 1'b0;
    seq_read_index = PHASE_IDX_W'(issue_q);
    unique case (state_q)
      ST_PENDING: seq_read = mode_q && apply_now;
      ST_ENTRIES: seq_read = (issue_q < ENTRY_W'(ENTRIES));
      ST_WRAP, ST_RUNS: begin
        seq_read       = (issue_q < count_q);
        seq_read_index = run_next;
      end
      default:    seq_read = 1'b0;
    endcase
  end

  assign seq_fire = seq_read && !bank_rd_request;

  hfs_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(bank_word_t))
  ) u_banks (
      .clk  (clk),
      .wen  (bank_wen),
      .waddr(bank_waddr),
      .wdata(bank_wdata),
      .ren  (bank_rd_request || seq_read),
      .raddr(bank_rd_request ? bank_index : seq_read_index),
      .rdata(bank_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= seq_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_fire) begin
      read_index_q <= seq_read_index;
    end
  end

  // Entry lookup in the reverse map
  logic                   entry_arrive;
  logic [ PN_MAX_DEG-1:0] entry_state;
  logic                   rev_en;
  logic                   rev_we;
  logic [ PN_MAX_DEG-1:0] rev_addr;
  logic [ PN_MAX_DEG-1:0] rev_rdata;
  logic                   lookup_valid_q;
  logic [PHASE_IDX_W-1:0] lookup_index_q;
  logic [ PN_MAX_DEG-1:0] lookup_state_q;
  logic                   lookup_counted;
  logic [   PN_LEN_W-1:0] entry_shift;
  logic                   entries_last;

  assign entry_arrive = read_valid_q && (state_q == ST_ENTRIES);
  assign entry_state = nonzero_q[active_bank_q][read_index_q] ?
      bank_rdata.state[active_bank_q] : '0;
  assign rev_en = walk_step || entry_arrive;
  assign rev_we = walk_step;
  assign rev_addr = walk_step ? walk_state : entry_state;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= entry_arrive;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_arrive) begin
      lookup_index_q <= read_index_q;
      lookup_state_q <= entry_state;
    end
  end

  assign lookup_counted = (ENTRY_W'(lookup_index_q) < count_q);
  assign entry_shift    = lookup_counted ? PN_LEN_W'(rev_rdata) : '0;
  assign entries_last   = lookup_valid_q && (lookup_index_q == PHASE_IDX_W'(ENTRIES - 1));

  // Bank writes: the refill during ENTRIES, or a staging write from APB while
  // idle, which keeps the other half and the shift of the word it read in setup
  always_comb begin
    bank_wen   = lookup_valid_q || stage_we;
    bank_waddr = lookup_valid_q ? lookup_index_q : bank_index;
    bank_wdata = bank_rdata;
    if (lookup_valid_q) begin
      bank_wdata.shift    = entry_shift;
      bank_wdata.state[0] = lookup_state_q;
      bank_wdata.state[1] = lookup_state_q;
    end else begin
      bank_wdata.state[staging_bank] = stage_wdata;
    end
  end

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
  logic                   insert_first;
  logic [   PN_LEN_W-1:0] insert_diff;
  logic [PHASE_IDX_W-1:0] insert_index;

  always_comb begin
    insert       = 1'b0;
    insert_diff  = mod_diff(entry_shift, prev_shift_q, length_q);
    insert_index = lookup_index_q;
    if (state_q == ST_WRAP) begin
      insert       = 1'b1;
      insert_diff  = mod_diff(first_shift_q, prev_shift_q, length_q);
      insert_index = '0;
    end else if (lookup_valid_q && (lookup_index_q != '0) && lookup_counted) begin
      insert = 1'b1;
    end
  end

  assign insert_first = insert && !slip_hit_q[insert_diff];

  // Ambiguous runs, one visit per arriving shift
  logic                run_arrive;
  logic [PN_LEN_W-1:0] run_diff;
  logic                run_amb;
  logic                run_last;

  assign run_arrive = read_valid_q && (state_q == ST_RUNS);
  assign run_diff   = mod_diff(bank_rdata.shift, prev_shift_q, length_q);
  assign run_amb    = slip_amb_q[run_diff];
  assign run_last   = run_arrive && (run_index_q == count_q - ENTRY_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      mode_q       <= 1'b0;
      walk_step_q  <= '0;
      walk_bad_q   <= 1'b0;
      issue_q      <= '0;
      run_index_q  <= '0;
      rejected_q   <= 1'b0;
      err_length_q <= 1'b0;
      err_poly_q   <= 1'b0;
      err_entry_q  <= 1'b0;
      err_count_q  <= 1'b0;
      amb_run_q    <= '0;
      no_unique_q  <= 1'b0;
      length_q     <= PN_LEN_W'(255);
      count_q      <= '0;
    end else begin
      if (seq_fire) begin
        issue_q <= issue_q + ENTRY_W'(1);
      end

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
          length_q     <= length;
          count_q      <= count;
          mode_q       <= mode_change;
          walk_step_q  <= '0;
          walk_bad_q   <= 1'b0;
          issue_q      <= '0;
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
          if (apply_now) begin
            state_q <= mode_q ? ST_ENTRIES : ST_IDLE;
          end
        end

        ST_ENTRIES: begin
          if (entries_last) begin
            issue_q     <= '0;
            run_index_q <= '0;
            state_q     <= ST_WRAP;
          end
        end

        ST_WRAP: state_q <= ST_RUNS;

        ST_RUNS: begin
          if (run_arrive) begin
            run_index_q <= run_index_q + ENTRY_W'(1);
          end
          if (run_last) begin
            state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (lead_open_q) begin
            amb_run_q   <= PHASE_COUNT_W'(count_q);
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

  // Shifts and run lengths
  always_ff @(posedge clk) begin
    if (lookup_valid_q && lookup_counted) begin
      prev_shift_q <= entry_shift;
      if (lookup_index_q == '0) begin
        first_shift_q <= entry_shift;
      end
    end else if (state_q == ST_WRAP) begin
      prev_shift_q <= first_shift_q;
      run_cur_q    <= '0;
      run_best_q   <= '0;
      run_lead_q   <= '0;
      lead_open_q  <= 1'b1;
    end else if (run_arrive) begin
      prev_shift_q <= bank_rdata.shift;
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

  // Bank flags and table state. The bank RAM is not reset, so a cleared nonzero
  // flag makes its entry read as 0 until the entry is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonzero_q      <= '{default: 1'b0};
      high_q         <= '{default: 1'b0};
      active_bank_q  <= 1'b0;
      dirty_q        <= 1'b0;
      tables_valid_q <= 1'b0;
      filled_q       <= 1'b0;
    end else begin
      if (stage_we) begin
        nonzero_q[staging_bank][bank_index] <= (stage_wdata != '0);
        high_q[staging_bank][bank_index]    <= stage_wdata[PN_MAX_DEG-1];
        dirty_q                             <= 1'b1;
      end

      // A swap makes the staged bank active, and the refill copies it back
      if (apply_now) begin
        dirty_q <= 1'b0;
        if (dirty_q) begin
          active_bank_q <= !active_bank_q;
        end
        if (mode_q) begin
          tables_valid_q <= 1'b0;
        end
      end

      if (lookup_valid_q) begin
        for (int b = 0; b < 2; b++) begin
          nonzero_q[b][lookup_index_q] <= (lookup_state_q != '0);
          high_q[b][lookup_index_q]    <= lookup_state_q[PN_MAX_DEG-1];
        end
      end

      if (state_q == ST_DONE) begin
        tables_valid_q <= 1'b1;
        filled_q       <= 1'b1;
      end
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

  // Reader tables, one RAM per reader. The refill takes the port while it writes,
  // and the tables are not valid then.
  reader_word_t                   reader_wdata;
  reader_word_t                   acq_word;
  reader_word_t                   pnr_word;
  logic                           filled_rsp_q;
  logic                           acq_read;
  logic                           pnr_read;
  logic                           acq_stale_q;
  logic                           pnr_stale_q;
  logic         [PHASE_IDX_W-1:0] acq_index_q;
  logic         [PHASE_IDX_W-1:0] pnr_index_q;

  assign reader_wdata = '{state: lookup_state_q, shift: entry_shift};

  // A reader RAM holds its last word while its enable is low, so we read only
  // when the answer would differ from that word: a new index, or the first
  // request after the refill stopped writing. Answers are masked until the
  // first fill, and nothing is read before it.
  assign acq_read = filled_q && !lookup_valid_q &&
      (acq_stale_q || (tbl_acq_rd.index != acq_index_q));
  assign pnr_read = filled_q && !lookup_valid_q &&
      (pnr_stale_q || (tbl_pnr_rd.index != pnr_index_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_stale_q <= 1'b1;
      pnr_stale_q <= 1'b1;
      acq_index_q <= '0;
      pnr_index_q <= '0;
    end else begin
      if (lookup_valid_q) begin
        acq_stale_q <= 1'b1;
        pnr_stale_q <= 1'b1;
      end
      if (acq_read) begin
        acq_stale_q <= 1'b0;
        acq_index_q <= tbl_acq_rd.index;
      end
      if (pnr_read) begin
        pnr_stale_q <= 1'b0;
        pnr_index_q <= tbl_pnr_rd.index;
      end
    end
  end

  hfs_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(reader_word_t))
  ) u_acq_table (
      .clk  (clk),
      .en   (lookup_valid_q || acq_read),
      .we   (lookup_valid_q),
      .addr (lookup_valid_q ? lookup_index_q : tbl_acq_rd.index),
      .wdata(reader_wdata),
      .rdata(acq_word)
  );

  hfs_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(reader_word_t))
  ) u_pnr_table (
      .clk  (clk),
      .en   (lookup_valid_q || pnr_read),
      .we   (lookup_valid_q),
      .addr (lookup_valid_q ? lookup_index_q : tbl_pnr_rd.index),
      .wdata(reader_wdata),
      .rdata(pnr_word)
  );

  // Slip indices, written on the first hit of a difference. The index word is
  // read only for a difference that hits, because a miss answers 0.
  logic [PHASE_IDX_W-1:0] slip_index_rdata;
  logic                   slip_hit_rsp_q;
  logic                   slip_amb_rsp_q;
  logic [   PN_LEN_W-1:0] active_length;
  logic                   slip_answered;
  logic                   slip_read;
  logic                   slip_stale_q;
  logic [   PN_LEN_W-1:0] slip_diff_q;

  assign active_length = (active.mode.degree == PN_DEG_W'(9)) ? PN_LEN_W'(511) : PN_LEN_W'(255);
  assign slip_answered = tables_valid_q && (slip_rd.diff < active_length) &&
      slip_hit_q[slip_rd.diff];
  assign slip_read = slip_answered && (slip_stale_q || (slip_rd.diff != slip_diff_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_stale_q <= 1'b1;
      slip_diff_q  <= '0;
    end else begin
      if (insert_first) begin
        slip_stale_q <= 1'b1;
      end
      if (slip_read) begin
        slip_stale_q <= 1'b0;
        slip_diff_q  <= slip_rd.diff;
      end
    end
  end

  hfs_ram_sp #(
      .DEPTH(DIFFS),
      .WIDTH(PHASE_IDX_W)
  ) u_slip_index (
      .clk  (clk),
      .en   (insert_first || slip_read),
      .we   (insert_first),
      .addr (insert_first ? insert_diff : slip_rd.diff),
      .wdata(insert_index),
      .rdata(slip_index_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_rsp_q   <= 1'b0;
      slip_hit_rsp_q <= 1'b0;
      slip_amb_rsp_q <= 1'b0;
    end else begin
      filled_rsp_q <= filled_q;
      slip_hit_rsp_q <= slip_answered;
      slip_amb_rsp_q <= tables_valid_q && (slip_rd.diff < active_length) &&
          slip_amb_q[slip_rd.diff];
    end
  end

  always_comb begin
    tbl_acq_rsp = '0;
    tbl_pnr_rsp = '0;
    if (filled_rsp_q) begin
      tbl_acq_rsp.state = acq_word.state;
      tbl_acq_rsp.shift = acq_word.shift;
      tbl_pnr_rsp.state = pnr_word.state;
      tbl_pnr_rsp.shift = pnr_word.shift;
    end
    slip_rsp           = '0;
    slip_rsp.hit       = slip_hit_rsp_q;
    slip_rsp.ambiguous = slip_amb_rsp_q;
    slip_rsp.index     = slip_hit_rsp_q ? slip_index_rdata : '0;
  end

  // APB bank read, from the word fetched in the setup cycle
  logic read_bank;

  assign read_bank = bank_rd_active ? active_bank_q : staging_bank;
  assign bank_rd_data = nonzero_q[read_bank][bank_index] ? bank_rdata.state[read_bank] : '0;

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
      (nonzero_q[0] == nonzero_q[1]) && (high_q[0] == high_q[1]))
  else $error("staging bank differs from the active bank after the refill");

  a_clean_staging_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !dirty_q && !busy |->
      (nonzero_q[0] == nonzero_q[1]) && (high_q[0] == high_q[1]))
  else $error("clean staging bank differs from the active bank");

  a_valid_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tables_valid_q
  ) |-> $past(
      state_q == ST_DONE
  ))
  else $error("tables became valid outside DONE");

  a_lookup_in_entries :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_q |-> (state_q == ST_ENTRIES))
  else $error("reverse-map lookup outside ENTRIES");

  a_slip_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) slip_read |-> tables_valid_q && !insert_first)
  else $error("slip index read while the slip map is rebuilt");

  a_latched_mode :
  assert property (@(posedge clk) disable iff (!rst_n) busy && (state_q != ST_CHECK) |->
      (length_q == length) && (count_q == count))
  else $error("shadow head mode changed after CHECK");

  a_bank_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup_valid_q && stage_we))
  else $error("refill and staging write in one cycle");
`endif

endmodule
