module tb_bst;
  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // CONFIGURATION
  logic [PV_CFG_W-1:0] reg_cfg;
  int t_ccd_s, t_ccd_l, t_wtr_s, t_wtr_l, t_rtw, t_rtrs, cl, cwl;
  int applied_cl, applied_cwl;

  function automatic void timing_defaults();
    t_ccd_s = 4; t_ccd_l = 8; t_wtr_s = 4; t_wtr_l = 12; t_rtw = 4; t_rtrs = 2;
    cl = 22; cwl = 16;
  endfunction

  // Mostly small values, where the rules interact, and now and then a wide one
  function automatic int pick_time(int low, int high);
    if ($urandom_range(9, 0) == 0) return $urandom_range(255, 1);
    return $urandom_range(high, low);
  endfunction

  function automatic void timing_random();
    t_ccd_s = pick_time(1, 10);
    t_ccd_l = pick_time(1, 16);
    t_wtr_s = pick_time(1, 10);
    t_wtr_l = pick_time(1, 16);
    t_rtw = pick_time(1, 12);
    t_rtrs = pick_time(1, 8);
    cl = pick_time(1, 40);
    cwl = pick_time(1, 40);
  endfunction

  function automatic void show_timing();
    $display("timing tCCD %0d/%0d tWTR %0d/%0d tRTW %0d tRTRS %0d CL %0d CWL %0d", t_ccd_s,
             t_ccd_l, t_wtr_s, t_wtr_l, t_rtw, t_rtrs, cl, cwl);
  endfunction

  function automatic void pack_cfg();
    reg_cfg = '0;
    reg_cfg[PV_CFG_TRCD+:8] = 22;
    reg_cfg[PV_CFG_TRP+:8] = 22;
    reg_cfg[PV_CFG_TRAS+:8] = 52;
    reg_cfg[PV_CFG_TRC+:8] = 74;
    reg_cfg[PV_CFG_TRRD_S+:8] = 4;
    reg_cfg[PV_CFG_TRRD_L+:8] = 8;
    reg_cfg[PV_CFG_TFAW+:8] = 34;
    reg_cfg[PV_CFG_TRTP+:8] = 12;
    reg_cfg[PV_CFG_TWR+:8] = 24;
    reg_cfg[PV_CFG_TCCD_S+:8] = t_ccd_s;
    reg_cfg[PV_CFG_TCCD_L+:8] = t_ccd_l;
    reg_cfg[PV_CFG_TWTR_S+:8] = t_wtr_s;
    reg_cfg[PV_CFG_TWTR_L+:8] = t_wtr_l;
    reg_cfg[PV_CFG_TRTW+:8] = t_rtw;
    reg_cfg[PV_CFG_TRTRS+:8] = t_rtrs;
    reg_cfg[PV_CFG_TMRD+:8] = 8;
    reg_cfg[PV_CFG_CL+:8] = cl;
    reg_cfg[PV_CFG_CWL+:8] = cwl;
    reg_cfg[PV_CFG_RDLAT+:8] = cl + 16;
    reg_cfg[PV_CFG_WRLAT+:8] = cwl + 16;
    reg_cfg[PV_CFG_TXP+:8] = 10;
    reg_cfg[PV_CFG_TCKE+:8] = 8;
    reg_cfg[PV_CFG_TRFC+:12] = 560;
    reg_cfg[PV_CFG_TXS+:12] = 576;
    reg_cfg[PV_CFG_TREFI+:16] = 6240;
    reg_cfg[PV_CFG_TZQ+:12] = 128;
    reg_cfg[PV_CFG_TXPR+:12] = 576;
    reg_cfg[PV_CFG_PD_IDLE+:16] = 64;
    reg_cfg[PV_CFG_WM_HIGH+:6] = 32;
    reg_cfg[PV_CFG_WM_LOW+:6] = 8;
    reg_cfg[PV_CFG_AGE_CAP+:10] = 256;
  endfunction

  // DUT
  logic [PV_PHASES-1:0] sch_cmd_valid = '0;
  logic [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank = '0;
  logic [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr = '0;
  wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_ahead;
  wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_now;
  wire [PV_RANKS-1:0] bst_rank_quiet;

  pv_bst u_bst (.*);

  // CHECK BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  int total_cycles = 0;
  string test_name;
  int seed;
  int now_mismatches, ahead_early, ahead_late, quiet_early, quiet_stuck;
  int ahead_compared;
  int quiet_slack;
  int issued, issued_late, phase_count[PV_PHASES];

  function automatic void fail(string message);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic string class_name(int kind, int rank, int bank_group);
    return $sformatf("%s r%0d bg%0d", kind ? "WR" : "RD", rank, bank_group);
  endfunction

  function automatic string code_name(bit legal, int phase);
    return legal ? $sformatf("phase %0d", phase) : "not this cycle";
  endfunction

  // BURST MODEL
  typedef struct {
    int time_nck;
    bit write;
    int rank;
    int bank_group;
    int clocks;
    int bus_end;
    int horizon;
    bit [7:0] mask;
  } column_t;

  column_t history[$];
  int rank_last_end[PV_RANKS];
  int rank_last_cycle[PV_RANKS];

  function automatic int max2(int left, int right);
    return (left > right) ? left : right;
  endfunction

  function automatic int half_up(bit [7:0] mask);
    return ($countones(mask) + 1) / 2;
  endfunction

  // Earliest device time of a column command of one class after every recorded command
  function automatic int earliest(bit write, int rank, int bank_group);
    int limit = 0;
    int latency = write ? cwl : cl;
    foreach (history[i]) begin
      column_t prior = history[i];
      int gap = 0;
      bit same_group = (prior.bank_group == bank_group);

      if (prior.rank != rank) gap = max2(gap, t_rtrs);
      if (!prior.write && write) gap = max2(gap, t_rtw);
      limit = max2(limit, prior.bus_end + gap - latency);

      if (prior.rank == rank && prior.write == write)
        limit = max2(limit, prior.time_nck + (same_group ? t_ccd_l : t_ccd_s));
      if (prior.rank == rank && prior.write && !write)
        limit = max2(limit, prior.time_nck + cwl + prior.clocks + (same_group ? t_wtr_l : t_wtr_s));
    end
    return limit;
  endfunction

  // Phase of the earliest legal time in the cycle whose phase 0 is at base, 4 when none
  function automatic int phase_from(int limit, int base);
    int offset = limit - base;
    if (offset <= 0) return 0;
    if (offset >= PV_PHASES) return PV_PHASES;
    return offset;
  endfunction

  function automatic int now_base();
    return PV_PHASES * (cycle + 1);
  endfunction

  function automatic int model_now(bit write, int rank, int bank_group);
    return phase_from(earliest(write, rank, bank_group), now_base());
  endfunction

  function automatic void record(int phase, bit write, int rank, int bank_group, bit [7:0] mask);
    column_t entry;
    entry.time_nck = now_base() + phase;
    entry.write = write;
    entry.rank = rank;
    entry.bank_group = bank_group;
    entry.mask = mask;
    entry.clocks = half_up(mask);
    entry.bus_end = entry.time_nck + (write ? cwl : cl) + entry.clocks;
    entry.horizon = max2(entry.bus_end + max2(t_rtw, t_rtrs),
                         entry.time_nck + max2(t_ccd_s, t_ccd_l));
    entry.horizon = max2(entry.horizon,
                         entry.time_nck + cwl + entry.clocks + max2(t_wtr_s, t_wtr_l));
    history.push_back(entry);
    rank_last_end[rank] = max2(rank_last_end[rank], entry.bus_end);
    rank_last_cycle[rank] = cycle;
  endfunction

  function automatic void prune();
    column_t kept[$];
    foreach (history[i]) if (history[i].horizon > now_base()) kept.push_back(history[i]);
    history = kept;
  endfunction

  function automatic void show_history();
    foreach (history[i])
      $display("  %s at T %0d (cycle %0d phase %0d) mask %02h, bus %0d to %0d",
               class_name(history[i].write, history[i].rank, history[i].bank_group),
               history[i].time_nck, history[i].time_nck / PV_PHASES - 1,
               history[i].time_nck % PV_PHASES, history[i].mask,
               history[i].bus_end - history[i].clocks, history[i].bus_end);
  endfunction

  // OUTPUT CHECKS
  // The now code covers the bundle of this cycle and sees every earlier bundle. The ahead code
  // is the truth two cycles on without new bundles, exactly.
  function automatic void check_outputs();
    bit shown = 1'b0;

    for (int cls = 0; cls < PV_COL_CLASSES; cls++) begin
      bit write = cls[4];
      int rank = cls[3:2];
      int bank_group = cls[1:0];
      int limit = earliest(write, rank, bank_group);
      int expect_now = phase_from(limit, now_base());
      int expect_ahead = phase_from(limit, now_base() + 2 * PV_PHASES);
      logic [PV_CODE_W-1:0] code = bst_col_now[cls*PV_CODE_W+:PV_CODE_W];
      int seen_now = code[PV_CODE_OK] ? int'(code[PV_PHASE_W-1:0]) : PV_PHASES;
      int seen_ahead;

      if ($isunknown(code) || seen_now != expect_now) begin
        now_mismatches++;
        fail($sformatf("bst_col_now %s expected %s, seen %s (%b)",
                       class_name(write, rank, bank_group),
                       code_name(expect_now < PV_PHASES, expect_now),
                       code_name(seen_now < PV_PHASES, seen_now), code));
        if (!shown && now_mismatches <= 3) begin
          show_history();
          shown = 1'b1;
        end
      end

      code = bst_col_ahead[cls*PV_CODE_W+:PV_CODE_W];
      seen_ahead = code[PV_CODE_OK] ? int'(code[PV_PHASE_W-1:0]) : PV_PHASES;
      if ($isunknown(code) || seen_ahead != expect_ahead) begin
        if (seen_ahead < expect_ahead) ahead_early++;
        else ahead_late++;
        fail($sformatf("bst_col_ahead %s expected %s, seen %s (%b)",
                       class_name(write, rank, bank_group),
                       code_name(expect_ahead < PV_PHASES, expect_ahead),
                       code_name(seen_ahead < PV_PHASES, seen_ahead), code));
        if (!shown && ahead_early + ahead_late <= 3) begin
          show_history();
          shown = 1'b1;
        end
      end
    end

    for (int rank = 0; rank < PV_RANKS; rank++) begin
      bit busy = 1'b0;
      foreach (history[i])
        if (history[i].rank == rank && history[i].bus_end > now_base()) busy = 1'b1;
      if ($isunknown(bst_rank_quiet[rank])) fail($sformatf("bst_rank_quiet[%0d] unknown", rank));
      if (!bst_rank_quiet[rank] && !busy) quiet_slack++;
      if (bst_rank_quiet[rank] && busy) begin
        quiet_early++;
        fail($sformatf("bst_rank_quiet[%0d] high, a burst of the rank ends at %0d, after %0d",
                       rank, rank_last_end[rank], now_base()));
      end

      // A quiet flag that never rises would pass the check above, so it must rise once the
      // rank has been idle for a few cycles.
      if (!bst_rank_quiet[rank] && rank_last_end[rank] <= PV_PHASES * (cycle - 2)
          && cycle - rank_last_cycle[rank] > 4) begin
        quiet_stuck++;
        fail($sformatf("bst_rank_quiet[%0d] low, last burst of the rank ended at %0d", rank,
                       rank_last_end[rank]));
      end
    end
  endfunction

  // BUNDLE DRIVE
  // Phases without a column command carry other opcodes or, when not valid, stray words that
  // look like columns, because only valid RD and WR phases may count.
  localparam logic [3:0] OTHER_OPS[10] = '{PV_OP_ACT, PV_OP_PRE, PV_OP_PREA, PV_OP_REF, PV_OP_MRW,
                                           PV_OP_ZQC, PV_OP_PDE, PV_OP_PDX, PV_OP_SRE, PV_OP_SRX};

  function automatic logic [PV_DFI_ADDR_W-1:0] column_word(bit write, int bank_group,
                                                            bit [7:0] mask);
    logic [PV_DFI_ADDR_W-1:0] word = '0;
    word[PV_DA_OP_LSB+:PV_OP_W] = write ? PV_OP_WR : PV_OP_RD;
    word[PV_DA_BG_LSB+:PV_BG_W] = bank_group;
    word[PV_DA_BA_LSB+:PV_BA_W] = $urandom_range(3, 0);
    word[PV_DA_COL_LSB+:PV_COL_W] = $urandom_range(127, 0);
    word[PV_DA_CMASK_LSB+:PV_MASK_W] = mask;
    return word;
  endfunction

  task automatic drive_bundle(bit col_valid, int col_phase, bit write, int rank, int bank_group,
                              bit [7:0] mask);
    for (int phase = 0; phase < PV_PHASES; phase++) begin
      logic [PV_DFI_ADDR_W-1:0] word = $urandom;
      bit valid = 1'b0;
      int cmd_rank = $urandom_range(PV_RANKS - 1, 0);

      if (col_valid && phase == col_phase) begin
        valid = 1'b1;
        cmd_rank = rank;
        word = column_word(write, bank_group, mask);
      end else if ($urandom_range(2, 0) == 0) begin
        valid = 1'b1;
        word[PV_DA_OP_LSB+:PV_OP_W] = OTHER_OPS[$urandom_range(9, 0)];
      end else begin
        word[PV_DA_OP_LSB+:PV_OP_W] = $urandom_range(1, 0) ? PV_OP_RD : PV_OP_WR;
      end

      sch_cmd_valid[phase] = valid;
      sch_cmd_rank[phase*PV_RANK_W+:PV_RANK_W] = cmd_rank;
      sch_cmd_addr[phase*PV_DFI_ADDR_W+:PV_DFI_ADDR_W] = word;
    end
  endtask

  // One cycle: drive the bundle, record it, then check the outputs of the next cycle
  task automatic step(bit col_valid = 1'b0, int col_phase = 0, bit write = 1'b0, int rank = 0,
                      int bank_group = 0, bit [7:0] mask = 8'h01);
    if (col_valid && (col_phase < model_now(write, rank, bank_group) || col_phase >= PV_PHASES))
      fail($sformatf("bench issued %s at phase %0d before it is legal",
                     class_name(write, rank, bank_group), col_phase));
    drive_bundle(col_valid, col_phase, write, rank, bank_group, mask);
    @(posedge clk);
    if (col_valid) begin
      record(col_phase, write, rank, bank_group, mask);
      issued++;
      phase_count[col_phase]++;
    end
    cycle++;
    total_cycles++;
    prune();
    @(negedge clk);
    check_outputs();
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    pack_cfg();
    sch_cmd_valid = '0;
    history.delete();
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      rank_last_end[rank] = 0;
      rank_last_cycle[rank] = -100;
    end
    cycle = 0;
    applied_cl = cl;
    applied_cwl = cwl;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check_outputs();
  endtask

  task automatic drain();
    while (history.size() > 0) step();
    repeat (2) step();
  endtask

  // Latencies reach the device only through init, so new CL or CWL values get a reset. The
  // other timing values are changed after a drain, with nothing in flight.
  task automatic apply_timing();
    show_timing();
    if (cl != applied_cl || cwl != applied_cwl) begin
      reset_dut();
    end else begin
      pack_cfg();
      step();
    end
  endtask

  function automatic bit [7:0] random_mask(bit one_beat);
    bit [7:0] mask = '0;
    int beats = one_beat ? 1 : $urandom_range(8, 1);
    while ($countones(mask) < beats) mask[$urandom_range(7, 0)] = 1'b1;
    return mask;
  endfunction

  // STIMULUS
  // Each cycle a class is drawn from a focus set of ranks and bank groups that changes now and
  // then, and issued at its earliest phase, later in the cycle, or not at all.
  task automatic random_stream(int cycles, bit one_beat);
    int rank_span = PV_RANKS, group_span = PV_BGS;
    int rank_base = 0, group_base = 0;
    int issue_percent = 80;

    repeat (cycles) begin
      bit placed = 1'b0;

      if ($urandom_range(199, 0) == 0) begin
        rank_span = 1 << $urandom_range(2, 0);
        group_span = 1 << $urandom_range(2, 0);
        rank_base = $urandom_range(3, 0);
        group_base = $urandom_range(3, 0);
        issue_percent = $urandom_range(1, 0) ? 95 : $urandom_range(90, 20);
      end

      if ($urandom_range(299, 0) == 0) repeat ($urandom_range(30, 1)) step();

      if ($urandom_range(99, 0) < issue_percent) begin
        for (int attempt = 0; attempt < 4 && !placed; attempt++) begin
          bit write = $urandom_range(1, 0);
          int rank = (rank_base + $urandom_range(rank_span - 1, 0)) % PV_RANKS;
          int bank_group = (group_base + $urandom_range(group_span - 1, 0)) % PV_BGS;
          int phase = model_now(write, rank, bank_group);
          if (phase < PV_PHASES) begin
            if ($urandom_range(9, 0) == 0) begin
              phase = $urandom_range(PV_PHASES - 1, phase);
              issued_late++;
            end
            step(1'b1, phase, write, rank, bank_group, random_mask(one_beat));
            placed = 1'b1;
          end
        end
      end
      if (!placed) step();
    end
  endtask

  // A fixed sequence of classes, each issued at its earliest phase
  typedef struct {
    bit write;
    int rank;
    int bank_group;
  } pattern_t;

  task automatic run_pattern(pattern_t pattern[$], int rounds, bit [7:0] mask_a, bit [7:0] mask_b);
    int position = 0;
    int total = pattern.size() * rounds;
    int start = cycle;
    while (position < total) begin
      pattern_t next = pattern[position % pattern.size()];
      int phase = model_now(next.write, next.rank, next.bank_group);
      if (cycle - start > 2000 * rounds) begin
        fail("pattern stalled");
        return;
      end
      if (phase < PV_PHASES) begin
        step(1'b1, phase, next.write, next.rank, next.bank_group, position[0] ? mask_b : mask_a);
        position++;
      end else begin
        step();
      end
    end
  endtask

  // TESTS
  task automatic test_random_stream();
    timing_defaults();
    show_timing();
    reset_dut();
    random_stream(40000, 1'b0);
  endtask

  task automatic test_random_timing();
    timing_random();
    show_timing();
    reset_dut();
    random_stream(4000, 1'b0);
    repeat (15) begin
      int keep_cl = cl, keep_cwl = cwl;
      drain();
      timing_random();
      if ($urandom_range(1, 0)) begin
        cl = keep_cl;
        cwl = keep_cwl;
      end
      apply_timing();
      random_stream(4000, $urandom_range(3, 0) == 0);
    end
  endtask

  task automatic test_turnaround_and_rank_switch();
    pattern_t rd_wr_same[$] = '{'{0, 0, 0}, '{1, 0, 0}};
    pattern_t rd_wr_other_group[$] = '{'{0, 0, 0}, '{1, 0, 1}};
    pattern_t rd_wr_two_reads[$] = '{'{0, 1, 2}, '{0, 1, 3}, '{1, 1, 2}};
    pattern_t read_ranks[$] = '{'{0, 0, 0}, '{0, 1, 0}, '{0, 2, 1}, '{0, 3, 1}};
    pattern_t write_ranks[$] = '{'{1, 0, 0}, '{1, 1, 0}, '{1, 0, 1}, '{1, 3, 3}};
    pattern_t mixed_ranks[$] = '{'{1, 0, 0}, '{0, 1, 0}, '{1, 2, 0}, '{0, 3, 0}};
    pattern_t wtr_across[$] = '{'{1, 0, 0}, '{0, 1, 0}, '{0, 0, 0}, '{1, 0, 2}, '{0, 0, 1}};

    // Timing sets
    // The spec only asks for values of 1 or more, so the last set has tCCD_S above tCCD_L.
    for (int set = 0; set < 6; set++) begin
      if (set > 0) drain();
      timing_defaults();
      case (set)
        1: begin t_rtw = 14; t_rtrs = 1; end
        2: begin t_rtrs = 9; t_rtw = 1; t_ccd_s = 1; t_ccd_l = 2; end
        3: begin cl = 10; cwl = 30; t_wtr_s = 1; t_wtr_l = 2; end
        4: begin cl = 36; cwl = 6; t_rtw = 7; t_rtrs = 3; end
        5: begin t_ccd_s = 9; t_ccd_l = 3; t_wtr_s = 11; t_wtr_l = 5; end
        default: ;
      endcase
      if (set == 0) begin
        show_timing();
        reset_dut();
      end else begin
        apply_timing();
      end

      run_pattern(rd_wr_same, 30, 8'hFF, 8'h01);
      run_pattern(rd_wr_other_group, 30, 8'h0F, 8'h80);
      run_pattern(rd_wr_two_reads, 20, 8'hFF, 8'hFF);
      run_pattern(read_ranks, 20, 8'h03, 8'hFE);
      run_pattern(write_ranks, 20, 8'hFF, 8'h10);
      run_pattern(mixed_ranks, 20, 8'h07, 8'hFF);
      run_pattern(wtr_across, 20, 8'hFF, 8'h01);
      repeat (12) step();
    end
  endtask

  task automatic test_one_beat_bursts();
    timing_defaults();
    show_timing();
    reset_dut();
    random_stream(15000, 1'b1);
    repeat (4) begin
      drain();
      timing_random();
      apply_timing();
      random_stream(4000, 1'b1);
    end
  endtask

  // Each ahead code is kept and compared with the now code two cycles later, when neither
  // cycle in between issued a column command. Gaps are common so the pairs are many.
  logic [PV_COL_CLASSES*PV_CODE_W-1:0] ahead_kept[2];
  bit quiet_kept[2];

  task automatic ahead_step(bit col_valid, int col_phase, bit write, int rank, int bank_group,
                            bit [7:0] mask);
    logic [PV_COL_CLASSES*PV_CODE_W-1:0] ahead_then = ahead_kept[0];
    bit compare = quiet_kept[0] && quiet_kept[1];
    ahead_kept[0] = ahead_kept[1];
    quiet_kept[0] = quiet_kept[1];
    ahead_kept[1] = bst_col_ahead;
    quiet_kept[1] = !col_valid;
    if (compare) begin
      ahead_compared++;
      for (int cls = 0; cls < PV_COL_CLASSES; cls++)
        if (ahead_then[cls*PV_CODE_W+:PV_CODE_W] !== bst_col_now[cls*PV_CODE_W+:PV_CODE_W])
          fail($sformatf("bst_col_ahead %s was %b two cycles ago, bst_col_now is %b",
                         class_name(cls[4], cls[3:2], cls[1:0]),
                         ahead_then[cls*PV_CODE_W+:PV_CODE_W],
                         bst_col_now[cls*PV_CODE_W+:PV_CODE_W]));
    end
    step(col_valid, col_phase, write, rank, bank_group, mask);
  endtask

  task automatic test_ahead_exact();
    repeat (12) begin
      timing_random();
      show_timing();
      reset_dut();
      quiet_kept = '{1'b0, 1'b0};
      repeat (3000) begin
        bit write = $urandom_range(1, 0);
        int rank = $urandom_range(1, 0);
        int bank_group = $urandom_range(3, 0);
        int phase = model_now(write, rank, bank_group);
        if (phase < PV_PHASES && $urandom_range(2, 0) == 0) begin
          if ($urandom_range(3, 0) == 0) phase = $urandom_range(PV_PHASES - 1, phase);
          ahead_step(1'b1, phase, write, rank, bank_group, random_mask(1'b0));
        end else begin
          ahead_step(1'b0, 0, 1'b0, 0, 0, 8'h01);
        end
      end
      drain();
    end
    if (ahead_compared < 10000) fail($sformatf("only %0d ahead codes compared", ahead_compared));
  endtask

  // MAIN
  initial begin
    automatic int max_cycles = 200000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_stream";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    timing_defaults();
    pack_cfg();
    $display("tb_bst test %s seed %0d", test_name, seed);
    fork
      begin
        case (test_name)
          "random_stream": test_random_stream();
          "random_timing": test_random_timing();
          "turnaround_and_rank_switch": test_turnaround_and_rank_switch();
          "one_beat_bursts": test_one_beat_bursts();
          "ahead_exact": test_ahead_exact();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        repeat (max_cycles) @(negedge clk);
        fail("watchdog expired");
      end
    join_any
    $display("%0d column commands, %0d later than earliest, by phase %0d %0d %0d %0d", issued,
             issued_late, phase_count[0], phase_count[1], phase_count[2], phase_count[3]);
    $display("now mismatches %0d, ahead earlier %0d, ahead later %0d", now_mismatches,
             ahead_early, ahead_late);
    $display("ahead codes compared with the now code two cycles later %0d", ahead_compared);
    $display("quiet early %0d, quiet stuck %0d", quiet_early, quiet_stuck);
    $display("rank cycles with quiet low and nothing pending %0d", quiet_slack);
    $display("%0d cycles, %0d errors", total_cycles, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
