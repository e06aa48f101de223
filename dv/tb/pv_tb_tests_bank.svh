  // BANK TIMERS

  // A command is due at the latest time that the timing rules allow it, replayed from the command
  // log. Only commands with an earlier command to their own bank in the log are checked, because
  // the first one of a bank also waits for its request to arrive. A checked command that comes
  // later than it is due counts as late unless every device clock in between was taken, either by
  // a command in that phase or by a command of the same kind (ACT, PRE or column) in that cycle.
  // The scheduler spaces the commands of one bank by two cycles or more, and in the rounds below
  // 8 nCK a PRE never came before the fourth cycle after the column command to its bank. The
  // timing sets of the exact checks therefore keep the same-bank values at 8 nCK or more and tRTP
  // at 16 nCK or more.

  // Outcome of the last check
  int bank_checked;
  int bank_exact;
  int bank_late;
  int bank_early;
  int bank_bound[string];    // exact gaps by the rule that set them

  function int bank_cmd_kind(bit [3:0] op);
    case (op)
      PV_OP_ACT:           return 0;
      PV_OP_PRE:           return 1;
      PV_OP_RD, PV_OP_WR:  return 2;
      default:             return 3;
    endcase
  endfunction

  // Phases and kinds of the commands in each cycle of the log
  bit [3:0] slot_phases[longint];
  int       slot_kinds[longint][4];

  function void bank_index_slots();
    slot_phases.delete();
    slot_kinds.delete();
    foreach (cmd_log[i]) begin
      longint cycle = cmd_log[i].t / 4;
      if (!slot_phases.exists(cycle)) begin
        slot_phases[cycle] = 0;
        for (int k = 0; k < 4; k++) slot_kinds[cycle][k] = 0;
      end
      slot_phases[cycle][cmd_log[i].t % 4] = 1;
      slot_kinds[cycle][bank_cmd_kind(cmd_log[i].op)]++;
    end
  endfunction

  // True when device clock t can carry no command of the kind of command self
  function bit bank_clock_taken(longint t, int self);
    longint cycle = t / 4;
    int kind = bank_cmd_kind(cmd_log[self].op);
    int same;
    if (!slot_phases.exists(cycle)) return 0;
    if (slot_phases[cycle][t % 4]) return 1;
    same = slot_kinds[cycle][kind] - (cmd_log[self].t / 4 == cycle);
    return same > 0 || slot_kinds[cycle][3] > 0;
  endfunction

  // Raises due to time when it is later, and names the rule
  function void bank_due(ref longint due, ref string rule, input longint time_from, input int gap, input string name);
    if (time_from < 0) return;
    if (time_from + gap > due) begin
      due = time_from + gap;
      rule = name;
    end else if (time_from + gap == due) rule = {rule, "+", name};
  endfunction

  function int half_up(bit [7:0] mask);
    return (popcount8(mask) + 1) / 2;
  endfunction

  function void bank_check(string tag, bit strict, bit show);
    bit     open[64];
    longint act_at[64], pre_at[64], rd_at[64], wr_pre_ok[64];
    longint act_bg[4][4], rd_bg[4][4], wr_bg[4][4], wr_rd_ok[4][4];
    longint bus_end = -1;
    int     bus_rank = -1;
    bit     bus_read;
    bank_checked = 0;
    bank_exact = 0;
    bank_late = 0;
    bank_early = 0;
    bank_bound.delete();
    bank_index_slots();
    foreach (act_at[b]) begin
      act_at[b] = -1; pre_at[b] = -1; rd_at[b] = -1; wr_pre_ok[b] = -1;
    end
    foreach (act_bg[r, g]) begin
      act_bg[r][g] = -1; rd_bg[r][g] = -1; wr_bg[r][g] = -1; wr_rd_ok[r][g] = -1;
    end

    foreach (cmd_log[i]) begin
      pv_cmd_rec c = cmd_log[i];
      int     b = c.bank;
      int     rank = c.rank;
      int     bg = c.address[PV_DA_BG_LSB+:2];
      bit [7:0] mask = c.address[PV_DA_CMASK_LSB+:8];
      longint due = -1;
      string  rule = "";
      bit     same_bank = 0;

      // Due time
      case (c.op)
        PV_OP_ACT: begin
          same_bank = pre_at[b] >= 0 || act_at[b] >= 0;
          bank_due(due, rule, pre_at[b], tm.trp, "tRP");
          bank_due(due, rule, act_at[b], tm.trc, "tRC");
          for (int g = 0; g < 4; g++)
            bank_due(due, rule, act_bg[rank][g], g == bg ? tm.trrd_l : tm.trrd_s, g == bg ? "tRRD_L" : "tRRD_S");
        end
        PV_OP_PRE: if (open[b]) begin
          same_bank = act_at[b] >= 0;
          bank_due(due, rule, act_at[b], tm.tras, "tRAS");
          bank_due(due, rule, rd_at[b], tm.trtp, "tRTP");
          bank_due(due, rule, wr_pre_ok[b], 0, "tWR");
        end
        PV_OP_RD, PV_OP_WR: begin
          bit     is_read = c.op == PV_OP_RD;
          int     offset = is_read ? tm.cl : tm.cwl;
          same_bank = act_at[b] >= 0;
          bank_due(due, rule, act_at[b], tm.trcd, "tRCD");
          for (int g = 0; g < 4; g++) begin
            bank_due(due, rule, is_read ? rd_bg[rank][g] : wr_bg[rank][g], g == bg ? tm.tccd_l : tm.tccd_s, "tCCD");
            if (is_read) bank_due(due, rule, wr_rd_ok[rank][g], g == bg ? tm.twtr_l : tm.twtr_s, "tWTR");
          end
          if (bus_end >= 0) begin
            int gap = 0;
            if (bus_read && !is_read) gap = tm.trtw;
            if (bus_rank != rank && tm.trtrs > gap) gap = tm.trtrs;
            bank_due(due, rule, bus_end - offset, gap, "bus");
          end
        end
        default: ;
      endcase

      // Verdict
      if (same_bank && due >= 0) begin
        bank_checked++;
        if (c.t == due) begin
          string parts[$];
          bank_exact++;
          split_rule(rule, parts);
          foreach (parts[k]) bank_bound[parts[k]] = bank_bound.exists(parts[k]) ? bank_bound[parts[k]] + 1 : 1;
        end else if (c.t < due) begin
          bank_early++;
          if (strict) tb_fail("test", $sformatf("%s: %s to %s at %0d (cycle %0d phase %0d), due at %0d by %s",
                                    tag, op_name(c.op), dev.where(b), c.t, c.t / 4, c.t % 4, due, rule));
        end else begin
          bit covered = 1;
          for (longint t = due; t < c.t; t++)
            if (!bank_clock_taken(t, i)) begin
              covered = 0;
              break;
            end
          if (!covered) begin
            bank_late++;
            if (strict)
              tb_fail("test", $sformatf("%s: %s to %s at %0d (cycle %0d phase %0d), due at %0d (cycle %0d phase %0d) by %s, %0d nCK late with a free slot between",
                                        tag, op_name(c.op), dev.where(b), c.t, c.t / 4, c.t % 4, due, due / 4, due % 4,
                                        rule, c.t - due));
          end
        end
        if (show)
          $display("MEASURE %s %s to %s at cycle %0d phase %0d, due by %s at cycle %0d phase %0d",
                   tag, op_name(c.op), dev.where(b), c.t / 4, c.t % 4, rule, due / 4, due % 4);
      end

      // State after the command
      case (c.op)
        PV_OP_ACT: begin
          open[b] = 1;
          act_at[b] = c.t;
          act_bg[rank][bg] = c.t;
        end
        PV_OP_PRE: if (open[b]) begin
          open[b] = 0;
          pre_at[b] = c.t;
        end
        PV_OP_RD: begin
          rd_at[b] = c.t;
          rd_bg[rank][bg] = c.t;
          bus_end = c.t + tm.cl + half_up(mask);
          bus_rank = rank;
          bus_read = 1;
        end
        PV_OP_WR: begin
          wr_pre_ok[b] = c.t + tm.cwl + half_up(mask) + tm.twr;
          wr_bg[rank][bg] = c.t;
          wr_rd_ok[rank][bg] = c.t + tm.cwl + half_up(mask);
          bus_end = c.t + tm.cwl + half_up(mask);
          bus_rank = rank;
          bus_read = 0;
        end
        default:
          for (int k = 0; k < 16; k++)
            if (open[16 * rank + k]) begin
              open[16 * rank + k] = 0;
              pre_at[16 * rank + k] = c.t;
            end
      endcase
    end
  endfunction

  function void split_rule(string rule, ref string parts[$]);
    int start = 0;
    for (int k = 0; k <= rule.len(); k++)
      if (k == rule.len() || rule[k] == "+") begin
        parts.push_back(rule.substr(start, k - 1));
        start = k + 1;
      end
  endfunction

  function string op_name(bit [3:0] op);
    case (op)
      PV_OP_ACT: return "ACT";
      PV_OP_PRE: return "PRE";
      PV_OP_RD:  return "RD";
      PV_OP_WR:  return "WR";
      default:   return $sformatf("op %0d", op);
    endcase
  endfunction

  function string bank_rules_text();
    return $sformatf("tRCD %0d tRP %0d tRAS %0d tRC %0d tRTP %0d tWR %0d CL %0d CWL %0d tRRD_S %0d tRRD_L %0d tCCD_S %0d tCCD_L %0d tRTRS %0d",
                     tm.trcd, tm.trp, tm.tras, tm.trc, tm.trtp, tm.twr, tm.cl, tm.cwl, tm.trrd_s, tm.trrd_l,
                     tm.tccd_s, tm.tccd_l, tm.trtrs);
  endfunction

  // Copies TIM0 to TIM3 to the active set with nothing in flight
  task bank_apply_timing();
    for (int i = 0; i < 4; i++) reg_write(PV_REG_TIM0 + 12'(4 * i), tm.reg_value(PV_REG_TIM0 + 12'(4 * i)));
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 400);
    repeat (20) @(posedge vif.clk);
  endtask

  task bank_quiet_start();
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.scrub_en = 0;
    tm.age_cap = 1023;
    tm.wm_high = 1;
    tm.wm_low = 0;
    tm.tfaw = 1;
    tm.trrd_s = 1; tm.trrd_l = 1;
    tm.tccd_s = 1; tm.tccd_l = 1;
    tm.twtr_s = 1; tm.twtr_l = 1;
    tm.trtw = 1; tm.trtrs = 1;
    tm.cl = rand_range(16, 23);
    tm.cwl = rand_range(16, 21);
    tm.set_latency(0, 0);
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
  endtask

  // ONE BANK ALONE
  // Each round sends three requests to three rows of one bank, so the bank sees ACT, column, PRE,
  // ACT, column, PRE, ACT, column. The timing set of the round decides which rule binds each gap.

  localparam int BANK_SET_SHORT = 0;    // tRCD, tRTP and tRP bind
  localparam int BANK_SET_LONG  = 1;    // tRAS and tRC bind
  localparam int BANK_SET_WRITE = 2;    // tRCD and CWL + ceil(n/2) + tWR bind
  localparam int BANK_SET_TINY  = 3;    // every value below 8, lower bound only

  function void bank_pick_set(int set);
    case (set)
      BANK_SET_SHORT: begin
        tm.trcd = rand_range(8, 28); tm.trtp = rand_range(16, 30); tm.trp = rand_range(8, 28);
        tm.tras = rand_range(4, 16); tm.trc = rand_range(1, 16); tm.twr = rand_range(1, 30);
      end
      BANK_SET_LONG: begin
        tm.trcd = rand_range(8, 24); tm.trtp = rand_range(16, 24); tm.trp = rand_range(8, 24);
        tm.tras = tm.trcd + tm.trtp + rand_range(1, 12);
        tm.trc = tm.tras + tm.trp + rand_range(1, 12);
        tm.twr = rand_range(1, 30);
      end
      BANK_SET_WRITE: begin
        tm.trcd = rand_range(8, 28); tm.trtp = rand_range(1, 30); tm.trp = rand_range(8, 24);
        tm.tras = rand_range(4, 16); tm.trc = rand_range(1, 16); tm.twr = rand_range(1, 30);
      end
      default: begin
        tm.trcd = rand_range(1, 7); tm.trtp = rand_range(1, 7); tm.trp = rand_range(1, 7);
        tm.tras = rand_range(1, 7); tm.trc = rand_range(1, 7); tm.twr = rand_range(1, 7);
      end
    endcase
  endfunction

  task test_bank_timer_min();
    int rank = rand_range(0, 3);
    int bg = rand_range(0, 3);
    int ba = rand_range(0, 3);
    int bank = 16 * rank + 4 * bg + ba;
    int bound[string];
    string need[$] = '{"tRCD", "tRTP", "tRP", "tRAS", "tRC", "tWR"};
    bank_quiet_start();

    for (int round = 0; round < 8; round++) begin
      int set = round % 4;
      bit is_write = set == BANK_SET_WRITE;
      pv_axi_txn txns[$];
      bank_pick_set(set);
      bank_apply_timing();
      $display("NOTE  bank_timer_min round %0d on %s: %s", round, dev.where(bank), bank_rules_text());

      cmd_log.delete();
      log_cmds = 1;
      for (int k = 0; k < 3; k++) begin
        bit [34:0] addr = addr_of(rank, bg, ba, 100 + 3 * round + k, rand_range(0, 127));
        pv_axi_txn txn;
        if (is_write) begin
          bit [7:0] filter = 8'(rand_range(1, 255));
          txn = make_write(k, addr, 1, 5, PV_BURST_INCR, {1'b0, filter});
        end else txn = make_read(k, addr, 1, 5);
        txns.push_back(txn);
        send(txn);
      end
      wait_idle();
      repeat (150) @(posedge vif.clk);
      log_cmds = 0;

      bank_check($sformatf("bank_timer_min round %0d", round), set != BANK_SET_TINY, 1);
      foreach (bank_bound[name]) bound[name] = bound.exists(name) ? bound[name] + bank_bound[name] : bank_bound[name];
      if (set != BANK_SET_TINY && bank_checked < 7)
        tb_fail("test", $sformatf("round %0d checked only %0d commands of the bank, expected 7", round, bank_checked));
      $display("MEASURE bank_timer_min round %0d: %0d checked, %0d at the minimum, %0d late, %0d early",
               round, bank_checked, bank_exact, bank_late, bank_early);

      // Read the written lines back through the reference model
      if (is_write) foreach (txns[k]) do_txn(make_read(k, txns[k].addr, 1, 5));
    end

    foreach (need[k])
      if (!bound.exists(need[k])) tb_fail("test", $sformatf("no gap was measured at the %s minimum", need[k]));
      else $display("MEASURE bank_timer_min %s bound %0d gaps, each at its minimum", need[k], bound[need[k]]);
    settle(200);
  endtask

  // SEVERAL BANKS AT ONCE
  // Banks of one or two ranks run their row sequences side by side, so one cycle can carry a PRE,
  // a column command and an ACT to different banks. Every command must still keep its own bank's
  // gaps, moved only by a slot that another command took.

  task test_bank_timer_cross();
    int sets[5][4] = '{'{0, 4, -1, -1}, '{1, 9, 2, -1}, '{5, 13, 6, 11}, '{3, 16 + 3, 10, 16 + 5}, '{7, 16 + 12, -1, -1}};
    int total_checked = 0;
    int shared = 0;
    int full = 0;
    bank_quiet_start();

    for (int round = 0; round < 10; round++) begin
      int banks[$];
      foreach (sets[round % 5][k]) if (sets[round % 5][k] >= 0) banks.push_back(sets[round % 5][k]);
      tm.trcd = rand_range(8, 24); tm.trtp = rand_range(16, 28); tm.trp = rand_range(8, 24);
      tm.tras = rand_range(8, tm.trcd + tm.trtp + 8);
      tm.trc = rand_range(8, 64);
      tm.twr = rand_range(1, 30);
      tm.trrd_s = rand_range(1, 4); tm.trrd_l = rand_range(tm.trrd_s, 8);
      tm.tccd_s = rand_range(1, 4); tm.tccd_l = rand_range(tm.tccd_s, 8);
      tm.trtrs = rand_range(1, 4);
      bank_apply_timing();
      $display("NOTE  bank_timer_cross round %0d, %0d banks: %s", round, banks.size(), bank_rules_text());

      cmd_log.delete();
      log_cmds = 1;
      foreach (banks[j]) begin
        automatic int b = banks[j];
        automatic int port = j;
        automatic int lead = rand_range(0, 6) * (j > 0);
        automatic int row_base = 200 + 4 * round;
        fork
          begin
            repeat (lead) @(posedge vif.clk);
            for (int k = 0; k < 3; k++)
              send(make_read(port, addr_of(b / 16, (b / 4) % 4, b % 4, row_base + k, rand_range(0, 127)), 1, 5, PV_BURST_INCR,
                             {16'd0, 8'(k == 1 ? rand_range(1, 255) : 255)}));
          end
        join_none
      end
      repeat (4) @(posedge vif.clk);
      wait_idle();
      repeat (150) @(posedge vif.clk);
      log_cmds = 0;

      bank_check($sformatf("bank_timer_cross round %0d", round), 1, $test$plusargs("BANK_SHOW"));
      total_checked += bank_checked;
      for (int i = 0; i < cmd_log.size(); i++) begin
        bit kinds[3];
        int count = 0;
        kinds = '{0, 0, 0};
        foreach (cmd_log[j])
          if (cmd_log[j].t / 4 == cmd_log[i].t / 4 && bank_cmd_kind(cmd_log[j].op) < 3) kinds[bank_cmd_kind(cmd_log[j].op)] = 1;
        if (i > 0 && cmd_log[i - 1].t / 4 == cmd_log[i].t / 4) continue;
        foreach (kinds[k]) count += kinds[k];
        if (count >= 2) shared++;
        if (count == 3) full++;
      end
      $display("MEASURE bank_timer_cross round %0d: %0d checked, %0d at the minimum, %0d moved only by taken slots, %0d late, %0d early",
               round, bank_checked, bank_exact, bank_checked - bank_exact - bank_late - bank_early,
               bank_late, bank_early);
    end

    $display("MEASURE bank_timer_cross: %0d commands checked, %0d cycles with two kinds of bank command, %0d with ACT, PRE and a column command",
             total_checked, shared, full);
    if (shared == 0) tb_fail("test", "no cycle carried commands of two kinds to different banks");
    settle(200);
  endtask

  // RANDOM TIMING AND TRAFFIC
  // Ports 0 to 2 send random bursts over a few banks and rows. Port 3 keeps one single-line read
  // outstanding and takes its beats at once, so its RLAST must come within 4 x AGE_CAP cycles of the
  // AR. The values stay at or below 128 nCK and tFAW at or below 64 nCK, so the bank and bus
  // timing of the probe and of the capped reads ahead of it fit the 3 x AGE_CAP that the bound
  // assumes.

  task test_bank_timer_random();
    int bas[2];
    int probes = 0;
    longint worst = 0;
    bit traffic_done = 0;
    tm.ref_en = 0;
    tm.trcd = rand_range(1, 128); tm.trp = rand_range(1, 128); tm.tras = rand_range(1, 128); tm.trc = rand_range(1, 128);
    tm.trtp = rand_range(1, 128); tm.twr = rand_range(1, 128);
    tm.trrd_s = rand_range(1, 16); tm.trrd_l = rand_range(1, 16); tm.tfaw = rand_range(1, 64);
    tm.tccd_s = rand_range(1, 8); tm.tccd_l = rand_range(1, 8);
    tm.twtr_s = rand_range(1, 16); tm.twtr_l = rand_range(1, 16);
    tm.trtw = rand_range(1, 8); tm.trtrs = rand_range(1, 4);
    tm.cl = rand_range(16, 40);
    tm.cwl = rand_range(16, 32);
    tm.set_latency(rand_range(0, 2), rand_range(0, 1));
    tm.age_cap = rand_range(384, 768);
    bas[0] = rand_range(0, 3);
    bas[1] = rand_range(0, 3);
    watchdog_limit = 300000;
    tb_start();
    $display("NOTE  bank_timer_random: %s tFAW %0d AGE_CAP %0d, banks %0d and %0d of each bank group in ranks 0 and 1",
             bank_rules_text(), tm.tfaw, tm.age_cap, bas[0], bas[1]);
    set_ports(90, 90, 1);
    mst[3].rready_pct = 100;
    row_span = 3;
    col_span = 8;
    log_cmds = 1;

    fork
      begin
        int sent = 0;
        while (sent < 2000) begin
          for (int p = 0; p < 3; p++)
            if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < 3 && sent < 2000) begin
              pv_axi_txn txn = rand_txn(p, chance(40));
              txn.addr[34:33] = 2'(rand_range(0, 1));
              txn.addr[16:15] = 2'(bas[rand_range(0, 1)]);
              txn.compute();
              send(txn);
              sent++;
            end
          @(posedge vif.clk);
        end
        traffic_done = 1;
      end
      while (!traffic_done) begin
        pv_axi_txn probe = make_read(3, addr_of(rand_range(0, 1), rand_range(0, 3), bas[rand_range(0, 1)],
                                                rand_range(0, 2), rand_range(0, 7)), rand_range(0, 1), 5);
        send(probe);
        while (probe.t_done < 0) @(posedge vif.clk);
        probes++;
        if (probe.t_done - probe.t_addr > worst) worst = probe.t_done - probe.t_addr;
        if (probe.t_done - probe.t_addr > 4 * tm.age_cap)
          tb_fail("test", $sformatf("probe read of %09x took %0d cycles from AR to RLAST, limit %0d",
                                    probe.addr, probe.t_done - probe.t_addr, 4 * tm.age_cap));
      end
    join
    wait_idle(200000);
    log_cmds = 0;

    bank_check("bank_timer_random", 0, 0);
    $display("MEASURE bank_timer_random: %0d probe reads, longest AR to RLAST %0d cycles of %0d allowed; %0d commands checked, %0d at the minimum, %0d later with a free slot between",
             probes, worst, 4 * tm.age_cap, bank_checked, bank_exact, bank_late);
    if (probes == 0) tb_fail("test", "no probe read completed");
    settle(500);
  endtask
