  // PHASE PLACEMENT AND CAPPED ROWS OF ONE BANK

  // EARLIEST LEGAL TIMES
  // Each applies the timing rules of the specification to the commands logged ahead of command i.
  // The tests that use them run with refresh, power-down and self-refresh off.
  function int logged_beats(int i);
    return popcount8(cmd_log[i].address[PV_DA_CMASK_LSB+:8]);
  endfunction

  function int group_of(int bank);
    return (bank / 4) % 4;
  endfunction

  function longint latest(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function longint rd_earliest(int i);
    longint t = 0;
    for (int j = 0; j < i; j++) begin
      bit same_rank = cmd_log[j].rank == cmd_log[i].rank;
      bit same_group = same_rank && group_of(cmd_log[j].bank) == group_of(cmd_log[i].bank);
      int half = (logged_beats(j) + 1) / 2;
      case (cmd_log[j].op)
        PV_OP_ACT: if (cmd_log[j].bank == cmd_log[i].bank) t = latest(t, cmd_log[j].t + tm.trcd);
        PV_OP_RD: begin
          if (same_rank) t = latest(t, cmd_log[j].t + (same_group ? tm.tccd_l : tm.tccd_s));
          t = latest(t, cmd_log[j].t + half + (same_rank ? 0 : tm.trtrs));
        end
        PV_OP_WR: begin
          if (same_rank) t = latest(t, cmd_log[j].t + tm.cwl + half + (same_group ? tm.twtr_l : tm.twtr_s));
          t = latest(t, cmd_log[j].t + tm.cwl + half + (same_rank ? 0 : tm.trtrs) - tm.cl);
        end
        default: ;
      endcase
    end
    return t;
  endfunction

  // Sector cost of the ACTs of a rank logged before nCK horizon, with times in (t - tFAW, horizon)
  function int window_before(int rank, longint t, longint horizon);
    int sectors = 0;
    foreach (dev.act_log_time[m])
      if (dev.act_log_bank[m] / 16 == rank && dev.act_log_time[m] > t - tm.tfaw && dev.act_log_time[m] < horizon)
        sectors += popcount8(dev.act_log_sectors[m]);
    return sectors;
  endfunction

  function longint act_earliest(int i);
    int cost = 8;
    longint opened = -1;
    longint closed = -1;
    longint t = 0;
    for (int j = 0; j < i; j++) begin
      if (cmd_log[j].rank != cmd_log[i].rank) continue;
      case (cmd_log[j].op)
        PV_OP_ACT: begin
          if (cmd_log[j].bank == cmd_log[i].bank) begin
            opened = cmd_log[j].t;
            closed = -1;
          end
          t = latest(t, cmd_log[j].t + (group_of(cmd_log[j].bank) == group_of(cmd_log[i].bank) ? tm.trrd_l : tm.trrd_s));
        end
        PV_OP_PRE:
          if (cmd_log[j].bank == cmd_log[i].bank) begin
            if (opened >= 0 && closed < 0) closed = cmd_log[j].t;
            cost = popcount8(cmd_log[j].address[PV_DA_PMASK_LSB+:8]);
          end
        PV_OP_PREA: begin
          if (opened >= 0 && closed < 0) closed = cmd_log[j].t;
          cost = 8;
        end
        PV_OP_REF: begin
          cost = 8;
          t = latest(t, cmd_log[j].t + tm.trfc);
        end
        default: ;
      endcase
    end
    if (opened >= 0) t = latest(t, opened + tm.trc);
    if (closed >= 0) t = latest(t, closed + tm.trp);
    while (window_before(cmd_log[i].rank, t, cmd_log[i].t) + cost > PV_ACT_BUDGET) t++;
    return t;
  endfunction

  // First logged command of a kind to a bank at or after time from, or -1
  function int logged_index(bit [3:0] op, int bank, longint from);
    foreach (cmd_log[i])
      if (cmd_log[i].op == op && cmd_log[i].bank == bank && cmd_log[i].t >= from) return i;
    return -1;
  endfunction

  function int column_before(int i);
    for (int j = i - 1; j >= 0; j--)
      if (cmd_log[j].op == PV_OP_RD || cmd_log[j].op == PV_OP_WR) return j;
    return -1;
  endfunction

  // First ACT to the bank and row of an address from nCK from on, as an index of the device's log
  function int act_seen(bit [34:0] addr, longint from);
    int bank = bank_of_line(addr[34:6]);
    bit [15:0] row = addr[6+PV_LA_ROW_LSB+:PV_ROW_W];
    foreach (dev.act_log_time[m])
      if (dev.act_log_bank[m] == bank && dev.act_log_row[m] == row && dev.act_log_time[m] >= from) return m;
    return -1;
  endfunction

  // RANK SWITCH AT EACH PHASE

  // Each round queues a run of reads to new rows of banks 0 and 1 of rank 0, in turn, behind a
  // tRCD of 100 nCK, so they issue back to back once the rows open, tCCD_L (5 nCK) apart. Each
  // read of the run moves the phase of the next by one, so runs of 12 to 15 reads end on each of
  // the four phases. The banks alternate because a bank is never picked in two cycles in a row.
  // tRCD also steps from 100 to 103 nCK between groups of four rounds, applied through
  // CTRL.UPDATE while the controller is idle, which moves the phase of the run's first read.
  // A row-hit read to rank 1 is accepted once the run has started and must follow its last read.
  // Between ranks only the data bus applies, so the rank 1 read is due at the last read's time
  // plus ceil(n/2) plus tRTRS, and it must issue exactly then. The last read of a run has 8 or 3
  // beats, so with tRTRS of 2 that time falls in a later cycle than the read before it.
  task test_pick_rank_switch_phases();
    int rounds = 16;
    int placed[4] = '{0, 0, 0, 0};
    int late = 0;
    bit [34:0] far_row = addr_of(1, 1, 1, 300, 0);
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.trcd = 100;
    tm.tras = 120;
    tm.trc = 150;
    tm.tccd_l = 5;
    hang_limit = 5000;
    watchdog_limit = 200000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    do_txn(make_read(1, far_row, 1, 5));
    log_cmds = 1;

    for (int k = 0; k < rounds; k++) begin
      int count = 12 + k % 4;
      bit [7:0] last_mask = (k / 4) % 2 ? 8'h07 : 8'hFF;
      bit [34:0] first_addr = addr_of(0, 0, 0, 400 + k, 0);
      int trcd = 100 + (k / 4) % 4;
      pv_axi_txn far;
      int m;
      int far_rd;
      int prior;
      longint due;
      longint ready;
      cmd_log.delete();
      if (trcd != tm.trcd) begin
        tm.trcd = trcd;
        reg_write(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
        reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
        reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 200);
      end

      for (int i = 0; i < count; i++) begin
        bit [7:0] mask = i == count - 1 ? last_mask : 8'hFF;
        pv_axi_txn txn = make_read(0, addr_of(0, 0, i % 2, 400 + k, i), 0, 5, PV_BURST_INCR, {16'd0, mask});
        send(txn);
      end

      // The rank 1 read goes out three cycles after the run's first read is legal
      m = -1;
      for (int w = 0; w < 2000 && m < 0; w++) begin
        @(posedge vif.clk);
        m = act_seen(first_addr, 0);
      end
      if (m < 0) begin
        tb_fail("test", $sformatf("round %0d: no ACT for the rank 0 run", k));
        break;
      end
      ready = (dev.act_log_time[m] + tm.trcd) / 4 + 3;
      while (now_cycle < ready) @(posedge vif.clk);
      far = make_read(1, addr_of(1, 1, 1, 300, 1 + k), 0, 5, PV_BURST_INCR, {16'd0, 8'hFF});
      send(far);
      wait_idle(20000);
      if (far.t_done < 0) break;

      far_rd = logged_index(PV_OP_RD, bank_of_line(far_row[34:6]), 4 * far.t_addr);
      prior = far_rd < 0 ? -1 : column_before(far_rd);
      if (far_rd < 0 || prior < 0) begin
        tb_fail("test", $sformatf("round %0d: the rank 1 read or the command before it is missing", k));
        continue;
      end
      due = rd_earliest(far_rd);
      $display("NOTE  round %0d: tRCD %0d, run of %0d, rank %0d %s at %0d (phase %0d, %0d beats) before the rank 1 read at %0d, due %0d, accepted %0d cycles ahead",
               k, tm.trcd, count, cmd_log[prior].rank, cmd_log[prior].op == PV_OP_RD ? "RD" : "WR", cmd_log[prior].t,
               cmd_log[prior].t % 4, logged_beats(prior), cmd_log[far_rd].t, due, cmd_log[prior].t / 4 - far.t_addr);
      if (cmd_log[prior].op != PV_OP_RD || cmd_log[prior].rank != 0) continue;

      // Counted only when the read had more than the idle AR-to-command time to reach the queue
      if (cmd_log[prior].t / 4 - far.t_addr < 8) begin
        late++;
        continue;
      end
      if (cmd_log[far_rd].t != due)
        tb_fail("test", $sformatf("round %0d: rank 1 read at %0d after the rank 0 read at %0d (phase %0d, %0d beats), due at %0d",
                                  k, cmd_log[far_rd].t, cmd_log[prior].t, cmd_log[prior].t % 4, logged_beats(prior), due));
      else placed[cmd_log[prior].t % 4]++;
    end

    log_cmds = 0;
    wait_idle();
    $display("MEASURE pick_rank_switch_phases %0d rounds, rank 1 read placed at its earliest time after a rank 0 read at phase 0 to 3: %0d %0d %0d %0d, %0d accepted too late to count",
             rounds, placed[0], placed[1], placed[2], placed[3], late);
    for (int p = 0; p < 4; p++)
      if (placed[p] == 0) tb_fail("test", $sformatf("no rank switch after a read at phase %0d was checked", p));
    settle(500);
  endtask

  // ACT BEHIND THE COLUMN COMMAND

  // tRCD is 46 and tRP 22 nCK, both 2 mod 4, and tRRD_S and tRRD_L equal tRCD. Each round writes
  // 2, 4, 6 or 8 words to the open row of bank 0 of rank 0 and, once the WR is on the DFI, sends
  // a read X to a new row of that bank. Its PRE waits CWL + ceil(n/2) + tWR after the WR, so the
  // four write sizes put it on four phases. The RD of X is legal from PRE + tRP + tRCD, which
  // keeps the phase of the PRE. Once the ACT of X is on the DFI, a read Y to a closed bank of
  // another bank group of rank 0 is sent. Its ACT is legal from the same time as the RD of X,
  // through tRRD. When that time is phase 3 of a cycle, the RD takes it, and the ACT must issue
  // in the next cycle at phase 0. At the other phases it must take the next phase of the same
  // cycle. Either way it is due one nCK after the RD. The age cap of 32 cycles lets each lone
  // write issue. Bank groups 1 to 3 give twelve closed banks for Y.
  task test_pick_act_behind_col();
    int rounds = 12;
    int cases[4] = '{0, 0, 0, 0};
    int other = 0;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.trcd = 46;
    tm.trp = 22;
    tm.trrd_s = 46;
    tm.trrd_l = 46;
    tm.age_cap = 32;
    hang_limit = 5000;
    watchdog_limit = 200000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    do_txn(make_read(0, addr_of(0, 0, 0, 500, 0), 1, 5));
    log_cmds = 1;

    for (int k = 0; k < rounds; k++) begin
      int words = 2 * (1 + k % 4);
      bit [34:0] x_addr = addr_of(0, 0, 0, 501 + k, 20);
      bit [34:0] y_addr = addr_of(0, 1 + k % 3, k / 3, 700 + k, 30);
      pv_axi_txn w = make_write(0, addr_of(0, 0, 0, 500 + k, 1), 1, 5, PV_BURST_INCR, 9'((1 << words) - 1));
      pv_axi_txn x;
      pv_axi_txn y;
      int m;
      int x_wr;
      int x_rd;
      int y_act;
      longint rd_due;
      longint act_due;
      cmd_log.delete();

      send(w);
      x_wr = -1;
      for (int i = 0; i < 2000 && x_wr < 0; i++) begin
        @(posedge vif.clk);
        x_wr = logged_index(PV_OP_WR, 0, 0);
      end
      if (x_wr < 0) begin
        tb_fail("test", $sformatf("round %0d: the write to the open row never issued", k));
        break;
      end
      x = make_read(0, x_addr, 1, 5);
      send(x);
      m = -1;
      for (int i = 0; i < 2000 && m < 0; i++) begin
        @(posedge vif.clk);
        m = act_seen(x_addr, 0);
      end
      if (m < 0) begin
        tb_fail("test", $sformatf("round %0d: no ACT for X", k));
        break;
      end
      y = make_read(1, y_addr, 1, 5);
      send(y);
      wait_idle(20000);
      if (y.t_done < 0 || x.t_done < 0) break;

      x_rd = logged_index(PV_OP_RD, bank_of_line(x_addr[34:6]), dev.act_log_time[m]);
      y_act = logged_index(PV_OP_ACT, bank_of_line(y_addr[34:6]), 0);
      if (x_rd < 0 || y_act < 0) begin
        tb_fail("test", $sformatf("round %0d: RD of X or ACT of Y missing from the DFI", k));
        continue;
      end
      rd_due = rd_earliest(x_rd);
      act_due = act_earliest(y_act);
      $display("NOTE  round %0d: WR of %0d words at %0d, RD of X at %0d (phase %0d, due %0d), ACT of Y at %0d (due %0d), Y accepted %0d cycles ahead",
               k, words, cmd_log[x_wr].t, cmd_log[x_rd].t, cmd_log[x_rd].t % 4, rd_due, cmd_log[y_act].t, act_due,
               cmd_log[x_rd].t / 4 - y.t_addr);
      if (rd_due != cmd_log[x_rd].t || act_due != cmd_log[x_rd].t || cmd_log[x_rd].t / 4 - y.t_addr < 6) begin
        other++;
        continue;
      end
      cases[cmd_log[x_rd].t % 4]++;
      if (cmd_log[y_act].t != cmd_log[x_rd].t + 1)
        tb_fail("test", $sformatf("round %0d: RD and ACT both legal from %0d (phase %0d), ACT issued at %0d, due at %0d",
                                  k, rd_due, rd_due % 4, cmd_log[y_act].t, rd_due + 1));
    end

    log_cmds = 0;
    wait_idle();
    $display("MEASURE pick_act_behind_col %0d rounds, RD and ACT legal from the same time at phase 0 to 3: %0d %0d %0d %0d, %0d rounds without that case",
             rounds, cases[0], cases[1], cases[2], cases[3], other);
    if (cases[3] == 0) tb_fail("test", "no round made the RD and the ACT legal only at phase 3");
    settle(500);
  endtask

  // CAPPED REQUESTS TO TWO ROWS OF ONE BANK

  // Each round opens a row of a new bank from port 2 and then sends one read from port 0 and one
  // from port 1 to two other rows of it. The first PRE closes the bank, and tRP of 255 nCK keeps
  // it closed past the age cap of 48 cycles, so both reads are capped and each wants its own PRE
  // and ACT while the bank is closed. Each port keeps that one read outstanding, so each must
  // receive RLAST within 4 x AGE_CAP cycles of its AR handshake. A round counts as the case under
  // test when the bank's first ACT after the first PRE comes later than AGE_CAP + 6 cycles after
  // both AR handshakes, 6 being the idle AR-to-command path, so both reads were capped and queued
  // while the bank was closed.
  task test_pick_capped_rows_one_bank();
    int rounds = 8;
    int bound;
    int reached = 0;
    int pre_most = 0;
    longint worst = 0;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.trp = 255;
    tm.trc = 255;
    tm.age_cap = 48;
    bound = 4 * tm.age_cap;
    hang_limit = 5000;
    watchdog_limit = 100000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);

    for (int k = 0; k < rounds; k++) begin
      int rank = k % 4;
      int bg = k % 3;
      int ba = (k / 4) % 4;
      bit [7:0] mask_a = k % 2 ? 8'h0F : 8'hFF;
      bit [7:0] mask_b = k % 2 ? 8'hF0 : 8'hFF;
      pv_axi_txn a = make_read(0, addr_of(rank, bg, ba, 900 + 2 * k, 5), 0, 5, PV_BURST_INCR, {16'd0, mask_a});
      pv_axi_txn b = make_read(1, addr_of(rank, bg, ba, 901 + 2 * k, 6), 0, 5, PV_BURST_INCR, {16'd0, mask_b});
      int bank = 16 * rank + 4 * bg + ba;
      int pres;
      longint capped;
      bit stuck = 0;

      // An older row keeps the bank open
      do_txn(make_read(2, addr_of(rank, bg, ba, 800 + k, 7), 1, 5));
      pres = dev.bank_pre_count[bank];
      send(a);
      repeat (k % 3) @(posedge vif.clk);
      send(b);
      wait_done(a, 2 * bound);
      wait_done(b, 2 * bound);
      if (a.t_done < 0 || b.t_done < 0) stuck = 1;
      for (int i = 0; i < 2; i++) begin
        pv_axi_txn txn = i ? b : a;
        if (txn.t_done < 0) continue;
        if (txn.t_done - txn.t_addr > worst) worst = txn.t_done - txn.t_addr;
        if (txn.t_done - txn.t_addr > bound)
          tb_fail("test", $sformatf("round %0d: port %0d read to rank %0d bank %0d took %0d cycles from AR to RLAST, bound %0d",
                                    k, txn.port, rank, 4 * bg + ba, txn.t_done - txn.t_addr, bound));
      end
      pres = dev.bank_pre_count[bank] - pres;
      if (pres > pre_most) pre_most = pres;
      capped = (a.t_addr > b.t_addr ? a.t_addr : b.t_addr) + tm.age_cap + 6;
      begin
        int act_a = act_seen(a.addr, 4 * a.t_addr);
        int act_b = act_seen(b.addr, 4 * b.t_addr);
        longint first = -1;
        if (act_a >= 0) first = dev.act_log_time[act_a];
        if (act_b >= 0 && (first < 0 || dev.act_log_time[act_b] < first)) first = dev.act_log_time[act_b];
        if (a.t_addr >= 0 && b.t_addr >= 0 && (first < 0 || first / 4 > capped)) reached++;
        $display("NOTE  round %0d: rank %0d bank %0d, AR to RLAST %0d and %0d cycles, first ACT %0d cycles after the later AR, %0d PREs to the bank",
                 k, rank, 4 * bg + ba, a.t_done < 0 ? -1 : a.t_done - a.t_addr, b.t_done < 0 ? -1 : b.t_done - b.t_addr,
                 first < 0 ? -1 : first / 4 - (a.t_addr > b.t_addr ? a.t_addr : b.t_addr), pres);
      end
      if (stuck) break;
    end

    $display("MEASURE pick_capped_rows_one_bank worst AR to RLAST %0d cycles (bound %0d), %0d rounds with both reads capped while the bank was closed, at most %0d PREs to the bank in a round",
             worst, bound, reached, pre_most);
    if (reached == 0) tb_fail("test", "no round had both reads capped while the bank was closed, so the case was not reached");
    wait_idle(4 * bound);
    settle(200);
  endtask
