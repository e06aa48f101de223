  // LATCH AND PAIR TESTS
  // These tests check the bundle against the device model, so the pick model is off in them.

  // WATCHED BANK LOG
  // Every command to the watched bank, with the PRE's mask, the sectors the device model has
  // open after an ACT, and the column command's mask. Pairs of any bank are logged apart.
  typedef struct packed {
    int       cycle;
    int       phase;
    bit [3:0] opcode;
    bit [7:0] mask;
    bit       write_mode;
  } bank_cmd_t;

  typedef struct packed {
    int       cycle;
    int       bank;
    int       pre_phase;
    int       act_phase;
    int       col_phase;  // -1 without a column command
    bit [7:0] pre_mask;
    bit [7:0] opened;
  } pair_t;

  bank_cmd_t bank_log[$];
  pair_t pairs[$];
  int watch_bank = -1;
  int rank0_peak = 0;  // rank 0's window after each of its ACTs

  function automatic int rank_window(int rank, int time_at);
    int used = 0;
    foreach (act_history[rank][i])
      if (act_history[rank][i].time_at > time_at - t_faw && act_history[rank][i].time_at <= time_at)
        used += act_history[rank][i].cost;
    return used;
  endfunction

  // Sampled after the device model has taken the bundle. Woken on the rising edge instead, 5 ns
  // after the falling one, this block stopped every command in the Verilator build.
  always begin
    @(negedge clk);
    #4;
    if (running && rst_n && pwr_init_done && !pwr_cmd_valid) begin
      automatic int act_phase = -1, pre_phase = -1, col_phase = -1;
      automatic int act_bank = -1, pre_bank = -1;
      automatic bit [7:0] pre_mask = '0;
      for (int p = 0; p < PV_PHASES; p++) begin
        automatic bit [23:0] addr = sch_cmd_addr[24*p+:24];
        automatic int bank = sch_cmd_rank[2*p+:2] * 16 + addr[5:4] * 4 + addr[7:6];
        automatic bit [7:0] mask = 8'd0;
        if (!sch_cmd_valid[p]) continue;
        case (addr[3:0])
          PV_OP_ACT: begin
            act_phase = p;
            act_bank = bank;
            mask = open_sectors(bank);
            if (bank / 16 == 0 && rank_window(0, 4 * cycle + p) > rank0_peak)
              rank0_peak = rank_window(0, 4 * cycle + p);
          end
          PV_OP_PRE: begin
            pre_phase = p;
            pre_bank = bank;
            pre_mask = addr[15:8];
            mask = addr[15:8];
          end
          PV_OP_RD, PV_OP_WR: begin
            col_phase = p;
            mask = addr[22:15];
          end
          default: ;
        endcase
        if (bank == watch_bank)
          bank_log.push_back('{cycle: cycle, phase: p, opcode: addr[3:0], mask: mask,
                               write_mode: u_sch.write_mode_q});
      end

      // The device must never see the ACT of a pair ahead of its PRE
      if (act_bank >= 0 && act_bank == pre_bank) begin
        pairs.push_back('{cycle: cycle, bank: act_bank, pre_phase: pre_phase, act_phase: act_phase,
                          col_phase: col_phase, pre_mask: pre_mask,
                          opened: open_sectors(act_bank)});
        if (pre_phase >= act_phase)
          fail($sformatf("pair to bank %0d with the PRE at phase %0d and the ACT at phase %0d",
                         act_bank, pre_phase, act_phase));
        if (open_sectors(act_bank) != pre_mask)
          fail($sformatf("pair to bank %0d latched %02h and left %02h open", act_bank, pre_mask,
                         open_sectors(act_bank)));
      end
    end
  end

  function automatic string op_name(bit [3:0] opcode);
    case (opcode)
      PV_OP_ACT: return "ACT";
      PV_OP_PRE: return "PRE";
      PV_OP_RD: return "RD";
      PV_OP_WR: return "WR";
      default: return $sformatf("op %h", opcode);
    endcase
  endfunction

  function automatic string bank_log_text();
    string text = "";
    foreach (bank_log[i]) begin
      string mode = "";
      if (bank_log[i].write_mode) mode = ", write mode";
      text = {text, $sformatf(" %s %02h (cycle %0d phase %0d%s)", op_name(bank_log[i].opcode),
                              bank_log[i].mask, bank_log[i].cycle, bank_log[i].phase, mode)};
    end
    return (text == "") ? " nothing" : text;
  endfunction

  // Position of the n-th logged command of a kind, or -1
  function automatic int logged(bit [3:0] opcode, int n);
    foreach (bank_log[i])
      if (bank_log[i].opcode == opcode) begin
        if (n == 0) return i;
        n--;
      end
    return -1;
  endfunction

  function automatic int logged_count(bit [3:0] opcode);
    int count = 0;
    foreach (bank_log[i]) count += (bank_log[i].opcode == opcode);
    return count;
  endfunction

  task automatic wait_write(int entry, string what);
    int start = cycle;
    while (wq[entry].valid && cycle - start < 2000) step();
    if (wq[entry].valid) fail($sformatf("%s did not issue in 2000 cycles", what));
  endtask

  task automatic open_row(int bank, bit [15:0] row);
    int opener = add_read(bank, row, 7'd1, 8'hFF);
    wait_issued(opener, "opening read");
  endtask

  // STATE OF A PAIR
  // The bank is open in another row. A read of word 0 of the row gets a PRE that latches {0},
  // and the rank is claimed, as pv_pwr claims it, in the cycle that PRE is seen. The widening
  // read arrives under the claim and tRP runs out, so the ACT and the widening PRE are both
  // ready when the claim falls and are picked for one bundle.
  task automatic pair_setup(int bank, bit [15:0] row, bit [7:0] widen, bit capped,
                            output int first, output int second);
    int start = cycle;
    int pres = pre_seen[bank];
    first = add_read(bank, row, 7'd2, 8'h01);
    rq[first].capped = capped;
    while (pre_seen[bank] == pres && cycle - start < 400) step();
    pwr_block_next[bank/16] = 1'b1;
    if (pre_seen[bank] == pres || pre_mask_seen[bank] != 8'h01 ||
        act_seen_at[bank] > pre_seen_at[bank])
      fail($sformatf("bank %0d did not reach the latch of {0} with its ACT held:%s", bank,
                     bank_log_text()));
    second = add_read(bank, row, 7'd3, widen);
    repeat (t_rp / 4 + 4) step();
  endtask

  // PAIR PHASE ORDER
  // A pair on rank 0 shares its bundle with a RD to rank 1. The RD is due at its ACT plus tRCD,
  // and tRCD moves it over phases 0 to 3. The claim falls a cycle after pwr_block_next and the
  // rank takes its first command a cycle later, so the claim is released two cycles ahead of the
  // RD. The PRE must take the first phase the RD leaves free, and the ACT the next free phase,
  // because every other timer of the pair has run out.
  task automatic test_pair_phase_order();
    bit [3:0] covered = '0;
    rules_start();
    for (int round = 0; round < 8; round++) begin
      int pair_bank = 1;
      int col_bank = 16 + 6;
      bit [7:0] widen = 8'd1 << (1 + round % 7);
      int first, second, column, rd_at, start, acts;
      int pre_phase, act_phase;
      timing_defaults();
      t_rp = 40;
      t_rcd = 20 + round;
      reset_dut();
      repeat (4) step();
      open_row(pair_bank, 16'h10);
      watch_bank = pair_bank;
      bank_log.delete();
      pair_setup(pair_bank, 16'h20, widen, 1'b0, first, second);

      acts = act_seen[col_bank];
      column = add_read(col_bank, 16'h30, 7'd4, 8'hFF);
      start = cycle;
      while (act_seen[col_bank] == acts && cycle - start < 100) step();
      rd_at = bank_act_at[col_bank] + t_rcd;
      while (cycle < rd_at / 4 - 2) step();
      pairs.delete();
      bank_log.delete();
      pwr_block_next[0] = 1'b0;
      wait_issued(first, "read of word 0");
      wait_issued(second, "widening read");
      wait_issued(column, "rank 1 read");

      pre_phase = (rd_at % 4 == 0) ? 1 : 0;
      act_phase = pre_phase + 1;
      if (act_phase == rd_at % 4) act_phase++;
      $display("round %0d: tRCD %0d, RD at phase %0d, %0d pairs:%s", round, t_rcd, rd_at % 4,
               pairs.size(), bank_log_text());
      if (bank_rd_at[col_bank] != rd_at)
        fail($sformatf("round %0d: rank 1 RD at %0d, due at %0d", round, bank_rd_at[col_bank],
                       rd_at));
      if (pairs.size() != 1 || pairs[0].bank != pair_bank || pairs[0].cycle != rd_at / 4 ||
          pairs[0].col_phase != rd_at % 4) begin
        fail($sformatf("round %0d: expected one pair to bank %0d beside the RD of cycle %0d, %0d seen",
                       round, pair_bank, rd_at / 4, pairs.size()));
        continue;
      end
      covered[rd_at%4] = 1'b1;
      if (pairs[0].pre_phase != pre_phase || pairs[0].act_phase != act_phase)
        fail($sformatf("round %0d: RD at phase %0d, PRE at %0d and ACT at %0d, expected %0d and %0d",
                       round, rd_at % 4, pairs[0].pre_phase, pairs[0].act_phase, pre_phase,
                       act_phase));
      if (pairs[0].pre_mask != (8'h01 | widen) || pairs[0].opened != (8'h01 | widen))
        fail($sformatf("round %0d: pair latched %02h and opened %02h, expected %02h", round,
                       pairs[0].pre_mask, pairs[0].opened, 8'h01 | widen));
      if (logged_count(PV_OP_ACT) != 1)
        fail($sformatf("round %0d: %0d ACTs to the pair's bank:%s", round, logged_count(PV_OP_ACT),
                       bank_log_text()));
      expect_moved(first, 8'h01, $sformatf("round %0d: read of word 0", round));
      expect_moved(second, widen, $sformatf("round %0d: widening read", round));
      drain(400);
    end
    if (covered != 4'hF) fail($sformatf("RD phases beside a pair %b, expected all four", covered));
  endtask

  // PAIR AGAINST A FULL WINDOW
  // The rows of bank 1 and bank 6 are opened more than tFAW before rank 0's window is filled.
  // Three banks with no latch then cost 8 sectors each, and with seven set, a read of 0x7F to
  // another row of bank 6 adds an ACT of 7. The pair is set up on bank 1 within the same tFAW.
  // At 31 sectors a pair counted at 8 does not fit, so the PRE must go alone and the ACT wait
  // for room for the widened mask. When the ACT's request is capped, the ACT goes alone instead
  // and the widening read takes its own PRE and ACT. At 24 sectors the pair fits in one bundle.
  task automatic window_round(bit seven, bit capped);
    int pair_bank = 1;
    int fill_banks[3] = '{11, 15, 3};
    int fills[3];
    int narrow = -1, first, second, window;
    int expected = seven ? 31 : 24;
    string what = $sformatf("window %0d", expected);
    if (capped) what = {what, ", capped ACT"};
    timing_defaults();
    t_faw = 200;
    t_rp = 40;
    reset_dut();
    repeat (4) step();
    open_row(pair_bank, 16'h10);
    if (seven) open_row(6, 16'h10);
    repeat (t_faw / 4 + 8) step();

    if (seven) narrow = add_read(6, 16'h11, 7'd5, 8'h7F);
    foreach (fill_banks[n]) fills[n] = add_read(fill_banks[n], 16'h12, 7'd6, 8'hFF);
    foreach (fills[n]) wait_issued(fills[n], "read that fills the window");
    if (seven) wait_issued(narrow, "read of seven sectors");

    watch_bank = pair_bank;
    bank_log.delete();
    rank0_peak = 0;
    pair_setup(pair_bank, 16'h20, 8'h08, capped, first, second);
    window = rank_window(0, 4 * cycle);
    pairs.delete();
    bank_log.delete();
    pwr_block_next[0] = 1'b0;
    wait_issued(first, "read of word 0");
    wait_issued(second, "widening read");
    $display("%s: window %0d at the release, peak %0d, %0d pairs:%s", what, window, rank0_peak,
             pairs.size(), bank_log_text());

    if (window != expected) fail($sformatf("%s: rank 0 window at %0d", what, window));
    if (rank0_peak > PV_ACT_BUDGET)
      fail($sformatf("%s: rank 0 window reached %0d", what, rank0_peak));
    expect_moved(first, 8'h01, $sformatf("%s: read of word 0", what));
    expect_moved(second, 8'h08, $sformatf("%s: widening read", what));

    if (!seven) begin
      if (pairs.size() != 1 || pairs[0].pre_mask != 8'h09 || pairs[0].opened != 8'h09 ||
          logged_count(PV_OP_ACT) != 1 || logged_count(PV_OP_PRE) != 1)
        fail($sformatf("%s: expected one pair opening 09:%s", what, bank_log_text()));
    end else if (!capped) begin
      int pre = logged(PV_OP_PRE, 0), act = logged(PV_OP_ACT, 0);
      if (pairs.size() != 0 || pre != 0 || act < 0 || logged_count(PV_OP_ACT) != 1 ||
          logged_count(PV_OP_PRE) != 1 || bank_log[pre].mask != 8'h09 ||
          bank_log[act].mask != 8'h09)
        fail($sformatf("%s: expected PRE 09 alone, then one ACT opening 09:%s", what,
                       bank_log_text()));
    end else begin
      int act = logged(PV_OP_ACT, 0), pre = logged(PV_OP_PRE, 0), late = logged(PV_OP_ACT, 1);
      if (pairs.size() != 0 || act != 0 || pre < 0 || late < 0 || logged_count(PV_OP_ACT) != 2 ||
          logged_count(PV_OP_PRE) != 1 || bank_log[act].mask != 8'h01 ||
          bank_log[pre].mask != 8'h08 || bank_log[late].mask != 8'h08 || late < pre)
        fail($sformatf("%s: expected ACT 01 alone, then PRE 08 and ACT 08:%s", what,
                       bank_log_text()));
    end
    drain(400);
  endtask

  task automatic test_pair_window_full();
    rules_start();
    window_round(1'b1, 1'b0);
    window_round(1'b0, 1'b0);
  endtask

  task automatic test_pair_capped_alone();
    rules_start();
    window_round(1'b1, 1'b1);
  endtask

  // LATCH OF ANOTHER ROW
  // The bank is open in row 10, and a write of words 4 to 7 to row 20, queued alone, takes the
  // scheduler to write mode and gets the PRE that latches F0. A long tRP holds its ACT back. A
  // read of row 30 then returns the scheduler to read mode, where the write is not of the
  // current mode, so the read may replace the latch. Its PRE carries its own word alone, and
  // its ACT opens that one sector, also when the old latch covers the word. The write is served
  // afterwards.
  task automatic test_latch_other_row();
    rules_start();
    t_rp = 120;
    t_rc = t_ras + t_rp;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 4; round++) begin
      int bank = 32 + 4 * round + 1;
      bit [7:0] word = (round % 2 == 0) ? 8'h01 : 8'h20;
      bit capped = (round >= 2);
      string what = $sformatf("round %0d: read of %02h", round, word);
      int write, read, pres, start, pre, act, rd;
      if (capped) what = {what, ", capped"};
      open_row(bank, 16'h10);
      watch_bank = bank;
      bank_log.delete();
      pres = pre_seen[bank];
      write = add_write(bank, 16'h20, 7'd2, 8'hF0);
      start = cycle;
      while (pre_seen[bank] == pres && cycle - start < 400) step();
      if (pre_seen[bank] == pres || pre_mask_seen[bank] != 8'hF0 ||
          logged_count(PV_OP_ACT) != 0) begin
        fail($sformatf("%s: bank %0d did not reach the latch of F0 for the write:%s", what, bank,
                       bank_log_text()));
        continue;
      end

      bank_log.delete();
      read = add_read(bank, 16'h30, 7'd3, word);
      rq[read].capped = capped;
      wait_issued(read, what);
      pre = logged(PV_OP_PRE, 0);
      act = logged(PV_OP_ACT, 0);
      rd = logged(PV_OP_RD, 0);
      $display("%s:%s", what, bank_log_text());
      if (pre != 0 || act != 1 || rd != 2 || bank_log[pre].mask != word ||
          bank_log[act].mask != word || bank_log[rd].mask != word)
        fail($sformatf("%s: expected PRE %02h, ACT opening %02h and RD:%s", what, word, word,
                       bank_log_text()));
      wait_write(write, $sformatf("%s: write of the old latch's row", what));
      drain(400);
    end
  endtask

  // ROW OF A READ CAPPED AFTER ITS PRE OR ACT
  // A plain read of row 20 gets the bank's PRE, its ACT, or both, and reaches the age cap
  // before its RD, which tRCD holds back. A capped read of row 30 then queues for the same bank
  // and must leave row 20 alone until the RD has gone. The first kind opens an unlatched bank,
  // the second latches row 20 and waits out a long tRP, and the third opens the latched row. In
  // the odd rounds the capped read queues in the cycle the first read reaches the cap.
  task automatic test_capped_after_open();
    qos_random = 1'b0;
    t_rcd = 60;
    t_ras = 4;
    t_rp = 120;
    t_rc = t_ras + t_rp;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 6; round++) begin
      int rank = 1 + round % 3;
      int bank = rank * 16 + 2 * round + 1;
      int kind = round % 3;
      bit same_cycle = round % 2;
      string what = (kind == 0) ? "unlatched ACT" : (kind == 1) ? "latching PRE" : "latched ACT";
      int first, second, pres, acts, start, held;

      if (kind != 0) open_row(bank, 16'h10);
      watch_bank = bank;
      bank_log.delete();
      pres = pre_seen[bank];
      acts = act_seen[bank];

      // Plain read up to its PRE or ACT
      first = add_predicted(bank, 16'h20, 7'd1, 8'h01, 8'd0);
      start = cycle;
      if (kind == 1) begin
        while (pre_seen[bank] == pres && cycle - start < 400) step();
      end else begin
        while (act_seen[bank] == acts && cycle - start < 400) step();
      end
      if ((kind == 1) ? (pre_seen[bank] == pres || act_seen[bank] != acts) :
                        (act_seen[bank] == acts) || !rq[first].valid) begin
        fail($sformatf("round %0d: bank %0d did not reach the %s with the read waiting:%s",
                       round, bank, what, bank_log_text()));
        continue;
      end

      // Cap, then the capped read of another row
      rq[first].capped = 1'b1;
      if (!same_cycle) repeat (3) step();
      held = pre_seen[bank];
      second = add_predicted(bank, 16'h30, 7'd2, 8'h02, 8'd0);
      rq[second].capped = 1'b1;
      wait_issued(first, "read of row 20");
      if (pre_seen[bank] != held)
        fail($sformatf("round %0d: after the %s, bank %0d took %0d PREs before the RD of the row whose read reached the cap:%s",
                       round, what, bank, pre_seen[bank] - held, bank_log_text()));
      wait_issued(second, "capped read of row 30");
      $display("round %0d: %s, %0d PREs and %0d ACTs to bank %0d:%s", round, what,
               pre_seen[bank] - pres, act_seen[bank] - acts, bank, bank_log_text());
      if (pre_seen[bank] - pres != 1 + (kind != 0) || act_seen[bank] - acts != 2)
        fail($sformatf("round %0d: %0d PREs and %0d ACTs, expected %0d and 2", round,
                       pre_seen[bank] - pres, act_seen[bank] - acts, 1 + (kind != 0)));
      drain(400);
    end
    drain(ISSUE_BOUND);
  endtask
