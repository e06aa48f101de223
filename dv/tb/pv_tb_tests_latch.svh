  // WIDENING PAIRS AND LATCH OWNERSHIP

  // BANK STATUS INSIDE THE DUT
  // These tests read DUT state only in this group, from the status signals that tb_top drives on
  // the bench interface. A netlist keeps none of them, so a gate-level run reports the status as
  // unreadable and the test fails.
  localparam int LATCH_CANDS = PV_RQ_DEPTH + PV_WQ_DEPTH;

  bit status_watch_on;
  int status_checked;
  int status_candidates;
  int status_skipped;
  int pair_order_checked;

  function bit [LATCH_CANDS-1:0] candidates_valid();
`ifdef PV_GLS
    return '0;
`else
    return {vif.que_wq_valid, vif.que_rq_valid};
`endif
  endfunction

  // Empty when pv_bnk and every steady candidate of the bank in pv_sch_st show the bank open in
  // row with exactly the given sectors
  function string status_mismatch(int bank, bit [15:0] row, bit [7:0] sectors, bit [LATCH_CANDS-1:0] steady);
    string text = "";
`ifdef PV_GLS
    text = "bank status cannot be read in a gate-level run";
`else
    bit        open = vif.bnk_open[bank];
    bit [15:0] open_row = vif.bnk_row[16*bank+:16];
    bit [7:0]  open_mask = vif.bnk_open_mask[8*bank+:8];
    if (!open || open_row != row || open_mask != sectors)
      text = $sformatf(" pv_bnk open %0d row %0d sectors %02x;", open, open_row, open_mask);
    for (int c = 0; c < LATCH_CANDS; c++) begin
      bit [5:0]  cand_bank = vif.cand_bank[6*c+:6];
      bit [15:0] cand_row = vif.cand_row[16*c+:16];
      bit        st_open = vif.st_open[c];
      bit        st_row_open = vif.st_row_open[c];
      bit [7:0]  st_mask = vif.st_open_mask[8*c+:8];
      if (!steady[c] || int'(cand_bank) != bank) continue;
      status_candidates++;
      if (!st_open || st_row_open != (cand_row == row) || st_mask != sectors)
        text = {text, $sformatf(" pv_sch_st candidate %0d (row %0d) open %0d row open %0d sectors %02x;",
                                c, cand_row, st_open, st_row_open, st_mask)};
    end
`endif
    return text;
  endfunction

  // STATUS AGREEMENT AFTER EVERY ACT
  // Three cycles after an ACT on the DFI, pv_bnk and pv_sch_st must hold the row and sectors that
  // the device opened. A snapshot counts only when no other ACT, PRE or rank-wide command reaches
  // the bank within eight cycles of the ACT, so that no command still in the issue pipeline can
  // change the state under comparison.

  function bit touches_bank(pv_cmd_rec command, int bank);
    if (command.op == PV_OP_ACT || command.op == PV_OP_PRE) return command.bank == bank;
    if (command.op == PV_OP_RD || command.op == PV_OP_WR) return 0;
    return command.rank == bank / 16;
  endfunction

  function int act_log_index(int bank, longint t);
    for (int m = dev.act_log_time.size() - 1; m >= 0; m--)
      if (dev.act_log_time[m] == t && dev.act_log_bank[m] == bank) return m;
    return -1;
  endfunction

  task watch_bank_status();
    int        next = 0;
    int        due_index[$];
    int        due_state[$];
    string     due_text[$];
    bit [LATCH_CANDS-1:0] valid_before = '0;
    while (status_watch_on) begin
      bit [LATCH_CANDS-1:0] valid_now;
      @(negedge vif.clk);
      valid_now = candidates_valid();

      // New ACTs, and the order of a PRE to the same bank in the same cycle
      for (int index = next; index < cmd_log.size(); index++) begin
        pv_cmd_rec act = cmd_log[index];
        if (act.op != PV_OP_ACT) continue;
        due_index.push_back(index);
        due_state.push_back(0);
        due_text.push_back("");
        for (int j = (index > 4 ? index - 4 : 0); j < cmd_log.size() && j <= index + 4; j++)
          if (cmd_log[j].op == PV_OP_PRE && cmd_log[j].bank == act.bank && cmd_log[j].t / 4 == act.t / 4) begin
            pair_order_checked++;
            if (cmd_log[j].t > act.t)
              tb_fail("test", $sformatf("PRE at phase %0d after the ACT at phase %0d of cycle %0d, %s",
                                        cmd_log[j].t % 4, act.t % 4, act.t / 4, dev.where(act.bank)));
          end
      end
      next = cmd_log.size();

      // Snapshot, then the verdict once the bank has stayed quiet
      for (int k = 0; k < due_index.size(); k++) begin
        pv_cmd_rec act = cmd_log[due_index[k]];
        longint act_cycle = act.t / 4;
        int m = act_log_index(act.bank, act.t);
        if (due_state[k] == 0 && now_cycle >= act_cycle + 3) begin
          if (m < 0) due_text[k] = " no ACT in the device log;";
          else due_text[k] = status_mismatch(act.bank, dev.act_log_row[m], dev.act_log_sectors[m], valid_now & valid_before);
          due_state[k] = 1;
        end
        if (due_state[k] == 1 && now_cycle >= act_cycle + 8) begin
          bit quiet = 1;
          for (int j = due_index[k] + 1; j < cmd_log.size() && cmd_log[j].t < 4 * (act_cycle + 9); j++)
            if (touches_bank(cmd_log[j], act.bank)) quiet = 0;
          if (!quiet) status_skipped++;
          else begin
            status_checked++;
            if (due_text[k] != "")
              tb_fail("test", $sformatf("after the ACT at %0d to %s, device row %0d sectors %02x:%s", act.t,
                                        dev.where(act.bank), m < 0 ? 0 : dev.act_log_row[m],
                                        m < 0 ? 8'h00 : dev.act_log_sectors[m], due_text[k]));
          end
          due_index.delete(k);
          due_state.delete(k);
          due_text.delete(k);
          k--;
        end
      end
      valid_before = valid_now;
    end
  endtask

  // ONE WIDENING PAIR
  // Bank 5 of rank 0 is open in an older row. The first read (word 0 of row R) precharges it and
  // latches {0} for R, and tRP then keeps its ACT back. The second read (word 3 of row R) is sent
  // lead cycles before the ACT turns legal. Sent early, its widening PRE goes out alone. Sent
  // late, the ACT opens {0} alone. In between, the ACT and the PRE are picked in one cycle.
  localparam int PAIR_BANK = 5;
  localparam int PAIR_EARLY = 0;
  localparam int PAIR_TOGETHER = 1;
  localparam int PAIR_LATE = 2;
  localparam int PAIR_LOST = 3;

  function longint last_command_time(bit [3:0] op, int bank);
    for (int i = cmd_log.size() - 1; i >= 0; i--)
      if (cmd_log[i].op == op && cmd_log[i].bank == bank) return cmd_log[i].t;
    return -1;
  endfunction

  // Commands to a bank between two times, as "PRE 01 at cycle.phase"
  function string bank_story(int bank, longint from, longint stop);
    string text = "";
    foreach (cmd_log[i]) begin
      pv_cmd_rec c = cmd_log[i];
      if (c.bank != bank || c.t < from || c.t > stop) continue;
      case (c.op)
        PV_OP_ACT: begin
          int m = act_log_index(bank, c.t);
          text = {text, $sformatf(" ACT row %0d sectors %02x", c.address[PV_DA_ROW_LSB+:16],
                                  m < 0 ? 8'h00 : dev.act_log_sectors[m])};
        end
        PV_OP_PRE: text = {text, $sformatf(" PRE %02x", c.address[PV_DA_PMASK_LSB+:8])};
        PV_OP_RD:  text = {text, $sformatf(" RD %02x", c.address[PV_DA_CMASK_LSB+:8])};
        PV_OP_WR:  text = {text, $sformatf(" WR %02x", c.address[PV_DA_CMASK_LSB+:8])};
        default:   text = {text, $sformatf(" opcode %0d", c.op)};
      endcase
      text = {text, $sformatf(" at %0d.%0d,", c.t / 4, c.t % 4)};
    end
    return text;
  endfunction

  task pair_round(input int row, input int lead, output int outcome, output longint legal, output longint inserted,
                  output int act_index, output longint first_pre);
    bit [34:0] first_addr = addr_of(0, 1, 1, row, 1);
    pv_axi_txn first = make_read(0, first_addr, 1, 5, PV_BURST_INCR, {16'd0, 8'h01});
    pv_axi_txn second = make_read(1, addr_of(0, 1, 1, row, 2), 1, 5, PV_BURST_INCR, {16'd0, 8'h08});
    int pres = dev.bank_pre_count[PAIR_BANK];
    longint target;
    outcome = PAIR_LOST;
    legal = -1;
    inserted = -1;
    act_index = -1;
    first.qos = 15;
    second.qos = 15;

    send(first);
    for (int i = 0; i < 400 && dev.bank_pre_count[PAIR_BANK] == pres; i++) @(posedge vif.clk);
    first_pre = last_command_time(PV_OP_PRE, PAIR_BANK);
    if (dev.bank_pre_count[PAIR_BANK] == pres || first_pre < 0) begin
      tb_fail("test", $sformatf("row %0d: the first read never precharged bank %0d", row, PAIR_BANK));
      wait_done(first);
      return;
    end
    legal = first_pre + tm.trp;
    target = legal / 4 - lead;
    while (now_cycle < target) @(posedge vif.clk);
    mark_inserts();
    send(second);
    wait_done(first);
    wait_done(second);
    inserted = read_insert(1, 0);

    act_index = act_seen(first_addr, first_pre);
    if (act_index >= 0) begin
      longint act_time = dev.act_log_time[act_index];
      bit together = 0;
      bit early = 0;
      foreach (cmd_log[i])
        if (cmd_log[i].op == PV_OP_PRE && cmd_log[i].bank == PAIR_BANK && cmd_log[i].t > first_pre &&
            cmd_log[i].t < act_time) begin
          if (cmd_log[i].t / 4 == act_time / 4) together = 1;
          else early = 1;
        end
      outcome = together ? PAIR_TOGETHER : early ? PAIR_EARLY : PAIR_LATE;
    end
  endtask

  function string outcome_name(int outcome);
    case (outcome)
      PAIR_EARLY:    return "PRE alone first";
      PAIR_TOGETHER: return "PRE and ACT in one cycle";
      PAIR_LATE:     return "ACT first";
      default:       return "no ACT";
    endcase
  endfunction

  function int next_lead(int lead, int outcome);
    if (outcome == PAIR_EARLY && lead > 0) return lead - 1;
    if (outcome == PAIR_LATE && lead < 20) return lead + 1;
    return lead;
  endfunction

  // WIDENING PAIR AGAINST THE WINDOW
  // tFAW is 255 nCK, so ACTs stay in the window for 64 cycles, and tRP is 160 nCK. Each round
  // first sends full-mask reads to new rows of banks 0, 8 and 12 of rank 0 and a read of sectors
  // 0 to 6 to bank 2, all open in older rows. Their PREs latch 8, 8, 8 and 7 sectors, and their
  // ACTs go out about 40 cycles later. The pair's first read follows 20 cycles after them, so its
  // ACT turns legal about 15 cycles after the last of those ACTs, with 31 sectors in the window.
  // The pair needs room for 8 sectors, so its PRE must go out alone and the ACT must wait until
  // the window has room for the 2 sectors of the widened latch.
  //
  // Where the second read must arrive for a pair is found first on rounds whose window is 24
  // (the 7-sector read goes to rank 1), by moving its lead until the PRE and the ACT leave in one
  // cycle. The measured rounds keep that lead and count only when the second read reached the
  // queue the same number of cycles before the ACT turned legal. Seed 1 measures at 31 sectors
  // and seed 2 at 24, where the pair fits and must go out in one cycle with the PRE first.
  task pair_fill(input int row, input bit seventh_on_rank0);
    int banks[4] = '{0, 8, 12, 2};
    for (int i = 0; i < 4; i++) begin
      int rank = (i == 3 && !seventh_on_rank0) ? 1 : 0;
      bit [7:0] mask = i == 3 ? 8'h7F : 8'hFF;
      send(make_read(2 + i % 2, addr_of(rank, banks[i] / 4, banks[i] % 4, row, 3), 1, 5, PV_BURST_INCR,
                     {16'd0, mask}, 8'(i)));
    end
  endtask

  task test_latch_pair_fit();
    bit tight = seed % 2 == 1;
    int window_want = tight ? 31 : 24;
    int lead = 6;
    int found_lead = -1;
    longint found_gap = -1;
    int rounds = 0;
    int counted = 0;
    int together = 0;
    tm.tfaw = 255;
    tm.trp = 160;
    tm.tras = 52;
    tm.trc = 212;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.age_cap = 1023;
    watchdog_limit = 200000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    log_cmds = 1;

    // Every bank of the round open in an older row, then an empty window
    do_txn(make_read(0, addr_of(0, 1, 1, 99, 0), 1, 5));
    for (int i = 0; i < 4; i++) begin
      int banks[4] = '{0, 8, 12, 2};
      do_txn(make_read(0, addr_of(0, banks[i] / 4, banks[i] % 4, 99, 0), 1, 5));
    end
    do_txn(make_read(0, addr_of(1, 0, 2, 99, 0), 1, 5));

    for (int k = 0; k < 20; k++) begin
      bit measured = found_lead >= 0;
      int outcome;
      int act_index;
      int window;
      longint legal;
      longint inserted;
      longint first_pre;
      repeat (tm.tfaw / 4 + 8) @(posedge vif.clk);
      pair_fill(200 + k, measured && tight);
      repeat (20) @(posedge vif.clk);
      pair_round(400 + k, measured ? found_lead : lead, outcome, legal, inserted, act_index, first_pre);
      if (legal < 0) break;
      window = window_before(0, legal, legal);
      $display("MEASURE latch_pair_fit %s round %0d, window %0d at the ACT's legal time %0d, lead %0d, second read queued %0d cycles ahead: %s. Bank 5:%s",
               measured ? "measured" : "calibration", k, window, legal, measured ? found_lead : lead,
               legal / 4 - inserted, outcome_name(outcome), bank_story(PAIR_BANK, first_pre, 4 * now_cycle));
      if (outcome == PAIR_TOGETHER) together++;
      if (act_index < 0) tb_fail("test", $sformatf("round %0d: no ACT for row %0d", k, 400 + k));

      if (!measured) begin
        if (outcome == PAIR_TOGETHER && window == 24) begin
          found_lead = lead;
          found_gap = legal / 4 - inserted;
        end else lead = next_lead(lead, outcome);
        continue;
      end

      rounds++;
      if (legal / 4 - inserted != found_gap || window != window_want) continue;
      counted++;
      if (act_index >= 0 && dev.act_log_sectors[act_index] != 8'h09)
        tb_fail("test", $sformatf("round %0d, window %0d: the ACT of the pair opened sectors %02x, expected 09 (%s)",
                                  k, window, dev.act_log_sectors[act_index], outcome_name(outcome)));
      if (!tight && outcome != PAIR_TOGETHER)
        tb_fail("test", $sformatf("round %0d, window 24: the pair fits but went out as %s", k, outcome_name(outcome)));
      if (rounds == 4) break;
    end

    log_cmds = 0;
    $display("MEASURE latch_pair_fit window %0d: lead %0d cycles, %0d measured rounds, %0d at the calibrated lead and window, %0d rounds with PRE and ACT in one cycle, most sectors in a rank 0 window %0d of %0d",
             window_want, found_lead, rounds, counted, together, dev.act_window_max[0], PV_ACT_BUDGET);
    if (found_lead < 0) tb_fail("test", "no calibration round sent the PRE and the ACT of a pair in one cycle");
    else if (counted == 0) tb_fail("test", "no measured round reached the pair at the calibrated lead and window");
    settle(200);
  endtask

  // PAIR AGAINST THE COLUMN COMMAND PHASE
  // Ports 2 and 3 stream full-line row hits to banks 0 and 1 of bank group 0 of rank 1, in turn,
  // with tCCD_L at 5 nCK, so four cycles in five carry a RD and its phase steps through 0 to 3.
  // Pairs on bank 5 of rank 0 are formed as in latch_pair_fit, with the lead moved after every
  // round. The pair's cycle follows its first PRE by tRP, so tRP steps from 60 to 76 nCK between
  // groups of rounds, with the stream stopped for the update, until a pair has met a RD at each
  // phase of its cycle. The pair's reads have QoS 15, so the stream does not delay them at the
  // port arbiter. Every ACT of the test is checked against pv_bnk and pv_sch_st.
  bit stream_on;
  int stream_bank;

  task pair_stream();
    while (stream_on) begin
      for (int p = 2; p < 4; p++)
        if (mst[p].ar_queue.size() < 4 && sb.open_reads_of(p) < 16)
          send(make_read(p, addr_of(1, 0, stream_bank++ % 2, 50, rand_range(0, 127)), 1, 5, PV_BURST_INCR, 0,
                         8'(rand_range(0, 15))));
      @(posedge vif.clk);
    end
  endtask

  task test_latch_pair_phase();
    int precharges[5] = '{60, 64, 68, 72, 76};
    int lead = 6;
    int seen[5] = '{0, 0, 0, 0, 0};
    int together = 0;
    int rounds = 0;
    bit covered = 0;
    tm.trp = precharges[0];
    tm.trc = tm.tras + tm.trp;
    tm.tccd_l = 5;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.age_cap = 1023;
    watchdog_limit = 200000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    log_cmds = 1;
    for (int ba = 0; ba < 2; ba++) do_txn(make_read(2, addr_of(1, 0, ba, 50, 0), 1, 5));
    do_txn(make_read(0, addr_of(0, 1, 1, 99, 0), 1, 5));
    status_watch_on = 1;
    fork
      watch_bank_status();
    join_none

    // Each tRP moves the pair's cycle against the 5-cycle pattern of the stream
    foreach (precharges[g]) begin
      if (covered) break;
      if (tm.trp != precharges[g]) begin
        tm.trp = precharges[g];
        tm.trc = tm.tras + tm.trp;
        reg_write(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
        reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
        reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 200);
      end
      stream_on = 1;
      fork
        pair_stream();
      join_none
      repeat (50) @(posedge vif.clk);

      for (int k = 0; k < 12 && !covered; k++) begin
        int row = 600 + rounds;
        int outcome;
        int act_index;
        longint legal;
        longint inserted;
        longint first_pre;
        int phase = 4;
        rounds++;
        repeat (20) @(posedge vif.clk);
        pair_round(row, lead, outcome, legal, inserted, act_index, first_pre);
        if (legal < 0) break;
        if (act_index < 0) begin
          tb_fail("test", $sformatf("tRP %0d: no ACT for row %0d", tm.trp, row));
          continue;
        end
        foreach (cmd_log[i])
          if ((cmd_log[i].op == PV_OP_RD || cmd_log[i].op == PV_OP_WR) && cmd_log[i].bank != PAIR_BANK &&
              cmd_log[i].t / 4 == dev.act_log_time[act_index] / 4)
            phase = cmd_log[i].t % 4;
        if (outcome == PAIR_TOGETHER) begin
          together++;
          seen[phase]++;
          if (dev.act_log_sectors[act_index] != 8'h09)
            tb_fail("test", $sformatf("row %0d: the pair's ACT opened sectors %02x, expected 09", row,
                                      dev.act_log_sectors[act_index]));
        end
        $display("NOTE  latch_pair_phase row %0d, tRP %0d, lead %0d: %s, column command %s in the ACT's cycle. Bank 5:%s",
                 row, tm.trp, lead, outcome_name(outcome), phase < 4 ? $sformatf("at phase %0d", phase) : "absent",
                 bank_story(PAIR_BANK, first_pre, dev.act_log_time[act_index] + 4));
        lead = next_lead(lead, outcome);
        covered = seen[0] > 0 && seen[1] > 0 && seen[2] > 0 && seen[3] > 0;
      end

      stream_on = 0;
      repeat (20) @(posedge vif.clk);
      wait_idle();
      repeat (20) @(posedge vif.clk);
    end

    status_watch_on = 0;
    log_cmds = 0;
    $display("MEASURE latch_pair_phase %0d rounds, %0d pairs in one cycle with a column command at phase 0 to 3: %0d %0d %0d %0d, %0d without one; %0d ACT and PRE of one bank in one cycle checked for order; bank status checked after %0d ACTs with %0d candidate snapshots, %0d skipped",
             rounds, together, seen[0], seen[1], seen[2], seen[3], seen[4], pair_order_checked, status_checked,
             status_candidates, status_skipped);
    for (int p = 0; p < 4; p++)
      if (seen[p] == 0) tb_fail("test", $sformatf("no pair met a column command at phase %0d", p));
    if (status_checked == 0 || status_candidates == 0) tb_fail("test", "no ACT was followed by a bank status check");
    settle(200);
  endtask

  // LATCH OWNERSHIP
  // A write of words 4 to 7 to row W precharges the bank, which then stays closed for tRP of
  // 200 nCK with {4..7} latched for W. A read of another row, for word 0 or for word 5, arrives
  // within that time. Whether its PRE replaces the write's latch at once or follows the write,
  // the ACT that opens the read's row must open the read's one sector. An ACT that used the
  // write's latch for the word-5 read would open four.
  task own_case(input string name, input int rank, input int bg, input int ba, input int row, input int word,
                input int age_cap, input bit busy, input bit write_mode, output int sectors);
    int bank = 16 * rank + 4 * bg + ba;
    bit [34:0] read_addr = addr_of(rank, bg, ba, row + 2, 6);
    pv_axi_txn write = make_write(0, addr_of(rank, bg, ba, row + 1, 4), 1, 5, PV_BURST_INCR, 9'h0F0);
    pv_axi_txn read = make_read(1, read_addr, 1, 5, PV_BURST_INCR, {16'd0, 8'h01 << word});
    int pres;
    longint write_pre;
    int m;
    int first_banks[4] = '{0, 8, 12, 3};
    int second_banks[4] = '{1, 9, 13, 4};
    int fills[4];
    sectors = -1;
    foreach (fills[i]) fills[i] = ba == 1 ? first_banks[i] : second_banks[i];

    // The bank, and in a busy case four more banks of the rank, open in older rows
    do_txn(make_read(0, addr_of(rank, bg, ba, row, 0), 1, 5));
    if (busy)
      foreach (fills[i]) do_txn(make_read(0, addr_of(rank, fills[i] / 4, fills[i] % 4, row, 0), 1, 5));
    repeat (tm.tfaw / 4 + 8) @(posedge vif.clk);
    tm.age_cap = age_cap;
    tm.wm_high = write_mode ? 1 : 32;
    tm.wm_low = write_mode ? 0 : 8;
    reg_write(PV_REG_SCHED, tm.reg_value(PV_REG_SCHED));

    // Full-mask reads to the four banks precharge them ahead of the write, so their 8-sector ACTs
    // fill the window just before the read's ACT turns legal
    if (busy) begin
      foreach (fills[i])
        send(make_read(2 + i % 2, addr_of(rank, fills[i] / 4, fills[i] % 4, row + 3, 1), 1, 5, PV_BURST_INCR,
                       {16'd0, 8'hFF}, 8'(i)));
      repeat (12) @(posedge vif.clk);
    end

    pres = dev.bank_pre_count[bank];
    send(write);
    for (int i = 0; i < 2000 && dev.bank_pre_count[bank] == pres; i++) @(posedge vif.clk);
    write_pre = last_command_time(PV_OP_PRE, bank);
    if (dev.bank_pre_count[bank] == pres || dev.bank_open[bank] || dev.bank_latch[bank] != 8'hF0) begin
      tb_fail("test", $sformatf("case %s: the write did not leave %s closed with F0 latched", name, dev.where(bank)));
      wait_idle();
      return;
    end
    send(read);
    wait_done(read, 5000);
    wait_idle();

    m = act_seen(read_addr, write_pre);
    if (m < 0) begin
      tb_fail("test", $sformatf("case %s: no ACT opened row %0d of %s", name, row + 2, dev.where(bank)));
      return;
    end
    sectors = popcount8(dev.act_log_sectors[m]);
    $display("NOTE  latch_own case %s: read of word %0d, AGE_CAP %0d, WM_HIGH %0d, %0d sectors in the window at its ACT, served %0d cycles after AR, its ACT opened %02x. %s:%s",
             name, word, age_cap, tm.wm_high, window_before(rank, dev.act_log_time[m], dev.act_log_time[m]),
             read.t_done - read.t_addr, dev.act_log_sectors[m],
             dev.where(bank), bank_story(bank, write_pre - 4, 4 * now_cycle));
    if (dev.act_log_sectors[m] != 8'h01 << word)
      tb_fail("test", $sformatf("case %s: the ACT of the read's row opened %02x, expected only word %0d's sector",
                                name, dev.act_log_sectors[m], word));
  endtask

  task test_latch_own();
    string names[8] = '{"a", "b", "c word 0", "c word 5", "c word 0 write mode", "c word 5 write mode",
                        "d", "d write mode"};
    int words[8] = '{0, 5, 0, 5, 0, 5, 5, 5};
    int caps[8] = '{1023, 1023, 2, 2, 2, 2, 8, 8};
    int sectors[8];
    string text = "";
    tm.trp = 200;
    tm.tras = 52;
    tm.trc = 252;
    tm.tfaw = 255;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.age_cap = 1023;
    watchdog_limit = 200000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    log_cmds = 1;

    // Cases a to c on ranks 1 and 2, one bank each, and d on rank 3, whose other banks fill the window
    for (int i = 0; i < 8; i++) begin
      bit busy = i >= 6;
      int rank = busy ? 3 : 1 + i / 3;
      int bg = busy ? 1 : i % 3;
      int ba = busy ? 1 + (i - 6) : 1;
      own_case(names[i], rank, bg, ba, 100 + 10 * i, words[i], caps[i], busy, i == 4 || i == 5 || i == 7, sectors[i]);
      if (i > 0) text = {text, ", "};
      text = {text, $sformatf("(%s) %0d", names[i], sectors[i])};
    end

    log_cmds = 0;
    $display("MEASURE latch_own sectors opened by the read's ACT, each must be 1: %s. Most sectors in a rank 3 window %0d",
             text, dev.act_window_max[3]);
    settle(200);
  endtask
