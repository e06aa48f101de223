  // TIMING UPDATES ACROSS COMMAND PAIRS

  // DEVICE MODEL SELF-TEST
  // Each rule gets a fresh device, a pair of commands and an update either inside the pair or
  // just before it. The earlier command of the pair is at PAIR_T1, and the four ACTs that tFAW
  // counts from there end at PAIR_T1 + 6.
  localparam longint PAIR_T1 = 10000;

  // nCK that a rule adds to its timing value, from the earlier command to the later one
  function int pair_offset(pv_timing timing, pv_rule_e rule);
    case (rule)
      RULE_TWR, RULE_TWTR_S, RULE_TWTR_L: return timing.cwl + 1;
      RULE_TRTW:  return timing.cl + 1 - timing.cwl;
      RULE_TRTRS: return 1;
      default:    return 0;
    endcase
  endfunction

  function bit [23:0] mrw_word(int index);
    bit [23:0] word = cmd_word(PV_OP_MRW);
    word[PV_DA_MRA_LSB+:PV_DA_MRA_W] = index;
    return word;
  endfunction

  // Other values of the set, chosen so that only the rule under test can fire
  function void pair_timing(pv_timing timing, pv_rule_e rule);
    if (rule == RULE_TFAW) begin
      timing.trrd_s = 1;
      timing.trrd_l = 1;
    end
    if (rule == RULE_TRC) begin
      timing.tras = 4;
      timing.trp = 2;
    end
  endfunction

  function void pair_lead(pv_dev_model model, pv_rule_e rule);
    case (rule)
      RULE_TRP, RULE_TRTP, RULE_TWR: model.command(PAIR_T1 - 300, 0, cmd_word(PV_OP_ACT, 0, 0, 7));
      RULE_TCCD_S, RULE_TWTR_S, RULE_TRTW: begin
        model.command(PAIR_T1 - 300, 0, cmd_word(PV_OP_ACT, 0, 0, 7));
        model.command(PAIR_T1 - 200, 0, cmd_word(PV_OP_ACT, 1, 0, 7));
      end
      RULE_TCCD_L, RULE_TWTR_L: begin
        model.command(PAIR_T1 - 300, 0, cmd_word(PV_OP_ACT, 0, 0, 7));
        model.command(PAIR_T1 - 200, 0, cmd_word(PV_OP_ACT, 0, 1, 7));
      end
      RULE_TRTRS: begin
        model.command(PAIR_T1 - 300, 0, cmd_word(PV_OP_ACT, 0, 0, 7));
        model.command(PAIR_T1 - 200, 1, cmd_word(PV_OP_ACT, 0, 0, 7));
      end
      RULE_TXP: model.command(PAIR_T1 - 100, 0, cmd_word(PV_OP_PDE));
      RULE_TXS: model.command(PAIR_T1 - 100, 0, cmd_word(PV_OP_SRE));
      default: ;
    endcase
  endfunction

  function void pair_first(pv_dev_model model, pv_rule_e rule);
    case (rule)
      RULE_TRCD, RULE_TRAS, RULE_TRRD_S, RULE_TRRD_L: model.command(PAIR_T1, 0, cmd_word(PV_OP_ACT, 0, 0, 7));
      RULE_TRC: begin
        model.command(PAIR_T1, 0, cmd_word(PV_OP_ACT, 0, 0, 7));
        model.command(PAIR_T1 + 4, 0, cmd_word(PV_OP_PRE, 0, 0, 0, 8'hFF));
      end
      RULE_TFAW:
        for (int g = 0; g < 4; g++) model.command(PAIR_T1 + 2 * g, 0, cmd_word(PV_OP_ACT, g, 0, 7));
      RULE_TRP: model.command(PAIR_T1, 0, cmd_word(PV_OP_PRE, 0, 0, 0, 8'hFF));
      RULE_TRTP, RULE_TCCD_S, RULE_TCCD_L, RULE_TRTW, RULE_TRTRS:
        model.command(PAIR_T1, 0, cmd_word(PV_OP_RD, 0, 0, 3, 8'h01));
      RULE_TWR, RULE_TWTR_S, RULE_TWTR_L: model.command(PAIR_T1, 0, cmd_word(PV_OP_WR, 0, 0, 3, 8'h01));
      RULE_TMRD: model.command(PAIR_T1, 0, mrw_word(2));
      RULE_TRFC: model.command(PAIR_T1, 0, cmd_word(PV_OP_REF));
      RULE_TZQ: model.command(PAIR_T1, 0, cmd_word(PV_OP_ZQC));
      RULE_TXP, RULE_TCKE: model.command(PAIR_T1, 0, cmd_word(rule == RULE_TXP ? PV_OP_PDX : PV_OP_PDE));
      RULE_TXS: model.command(PAIR_T1, 0, cmd_word(PV_OP_SRX));
      RULE_TXPR: begin
        model.init_done[0] = 0;
        model.cke_rise[0] = PAIR_T1;
      end
      default: ;
    endcase
  endfunction

  function void pair_second(pv_dev_model model, pv_rule_e rule, longint t);
    case (rule)
      RULE_TRCD:   model.command(t, 0, cmd_word(PV_OP_RD, 0, 0, 3, 8'h01));
      RULE_TRAS, RULE_TRTP, RULE_TWR: model.command(t, 0, cmd_word(PV_OP_PRE, 0, 0, 0, 8'hFF));
      RULE_TRC, RULE_TRP: model.command(t, 0, cmd_word(PV_OP_ACT, 0, 0, 8));
      RULE_TRRD_S: model.command(t, 0, cmd_word(PV_OP_ACT, 1, 0, 7));
      RULE_TRRD_L: model.command(t, 0, cmd_word(PV_OP_ACT, 0, 1, 7));
      RULE_TFAW:   model.command(t, 0, cmd_word(PV_OP_ACT, 0, 1, 7));
      RULE_TCCD_S, RULE_TWTR_S: model.command(t, 0, cmd_word(PV_OP_RD, 1, 0, 3, 8'h01));
      RULE_TCCD_L, RULE_TWTR_L: model.command(t, 0, cmd_word(PV_OP_RD, 0, 1, 3, 8'h01));
      RULE_TRTW:   model.command(t, 0, cmd_word(PV_OP_WR, 1, 0, 3, 8'h01));
      RULE_TRTRS:  model.command(t, 1, cmd_word(PV_OP_RD, 0, 0, 3, 8'h01));
      RULE_TMRD:   model.command(t, 0, mrw_word(3));
      RULE_TCKE:   model.command(t, 0, cmd_word(PV_OP_PDX));
      RULE_TXPR:   model.command(t, 0, mrw_word(2));
      default:     model.command(t, 0, cmd_word(PV_OP_ACT, 2, 2, 9));
    endcase
  endfunction

  // The set changes from before to after, inside the pair when across is set and just ahead of its
  // first command otherwise, with a middle value in between when middle is positive. The later
  // command goes out gap nCK after the rule's offset.
  function void pair_case(pv_rule_e rule, int from_value, int middle_value, int to_value, bit across, int gap, bit flagged);
    pv_timing    timing = new();
    pv_phy_model phy_local = new();
    pv_dev_model model;
    string       want[$];
    string       step = "";
    string       place;
    longint      boundary = PAIR_T1 + (rule == RULE_TFAW ? 7 : 1);
    pair_timing(timing, rule);
    timing.set_rule_value(rule, from_value);
    model = new(timing, phy_local);
    model.collect = 1;
    model.check_refresh = 0;
    for (int r = 0; r < 4; r++) begin
      model.init_done[r] = 1;
      model.cke_rise[r] = -100000;
    end
    pair_lead(model, rule);

    if (!across) begin
      timing.set_rule_value(rule, to_value);
      model.track_timing(PAIR_T1 - 1);
    end
    pair_first(model, rule);
    if (across) begin
      if (middle_value > 0) begin
        timing.set_rule_value(rule, middle_value);
        model.track_timing(boundary);
      end
      timing.set_rule_value(rule, to_value);
      model.track_timing(boundary);
    end
    pair_second(model, rule, PAIR_T1 + pair_offset(timing, rule) + gap);

    if (flagged) want.push_back(rule_name(rule));
    if (middle_value > 0) step = $sformatf(" by %0d", middle_value);
    if (across) place = "inside";
    else place = "ahead of";
    expect_rules(model, $sformatf("%s from %0d to %0d%s, %s the pair, %0d nCK", rule_name(rule), from_value, to_value,
                                  step, place, gap), want);
  endfunction

  // Small and large values per rule, both at least the offsets the pairs of pair_first need
  function void pair_values(pv_rule_e rule, output int low, output int high);
    case (rule)
      RULE_TRFC, RULE_TXS, RULE_TXPR, RULE_TZQ: begin low = 100; high = 400; end
      RULE_TRC, RULE_TRAS, RULE_TFAW: begin low = 20; high = 60; end
      RULE_TRTRS: begin low = 2; high = 8; end
      default: begin low = 10; high = 40; end
    endcase
  endfunction

  task test_selftest_dev_update();
    for (int r = 0; r < RULE_COUNT; r++) begin
      pv_rule_e rule = pv_rule_e'(r);
      int low, high;
      pair_values(rule, low, high);
      for (int raise = 0; raise < 2; raise++) begin
        int from_value = raise ? low : high;
        int to_value = raise ? high : low;

        // Across the update the smaller value holds, ahead of it the new one
        pair_case(rule, from_value, 0, to_value, 1, low - 1, 1);
        pair_case(rule, from_value, 0, to_value, 1, low, 0);
        pair_case(rule, from_value, 0, to_value, 0, to_value - 1, 1);
        pair_case(rule, from_value, 0, to_value, 0, to_value, 0);
      end

      // Two updates inside the pair, down and back up
      pair_case(rule, high, low, high, 1, low - 1, 1);
      pair_case(rule, high, low, high, 1, low, 0);
    end
  endtask

  // UPDATES UNDER TRAFFIC
  // Groups of fields that one update moves together
  localparam int UPD_BANK = 0;
  localparam int UPD_ACT = 1;
  localparam int UPD_COLUMN = 2;
  localparam int UPD_RANK = 3;
  localparam int UPD_ALL = 4;
  localparam int UPD_INIT = 5;

  bit upd_traffic_on;
  bit upd_hold;              // traffic waits while set
  int upd_pause_pct;         // chance per cycle of an idle pause in the traffic
  int upd_copies;

  function void upd_group_rules(int group, output pv_rule_e rules[$]);
    case (group)
      UPD_BANK:   rules = '{RULE_TRCD, RULE_TRP, RULE_TRAS, RULE_TRC, RULE_TRTP, RULE_TWR};
      UPD_ACT:    rules = '{RULE_TRRD_S, RULE_TRRD_L, RULE_TFAW};
      UPD_COLUMN: rules = '{RULE_TCCD_S, RULE_TCCD_L, RULE_TWTR_S, RULE_TWTR_L, RULE_TRTW, RULE_TRTRS};
      UPD_RANK:   rules = '{RULE_TRFC, RULE_TXS, RULE_TXP, RULE_TCKE};
      UPD_INIT:   rules = '{RULE_TMRD, RULE_TZQ, RULE_TXPR};
      default:
        rules = '{RULE_TRCD, RULE_TRP, RULE_TRAS, RULE_TRC, RULE_TRTP, RULE_TWR, RULE_TRRD_S, RULE_TRRD_L,
                  RULE_TFAW, RULE_TCCD_S, RULE_TCCD_L, RULE_TWTR_S, RULE_TWTR_L, RULE_TRTW, RULE_TRTRS,
                  RULE_TRFC, RULE_TXS, RULE_TXP, RULE_TCKE};
    endcase
  endfunction

  // Below the reset value when lower is set, above it otherwise. tRFC and tXS stay low enough for
  // the tREFI bound of the reset set. A raised tXP or tCKE starts at 128, so that it outlasts the
  // APB write of the update that a PDX or PDE sets off.
  function int upd_value(pv_rule_e rule, bit lower);
    pv_timing reset_set = new();
    int reset_value = reset_set.rule_value(rule);
    int bottom = reset_value + 1;
    int top = 255;
    if (rule == RULE_TRFC || rule == RULE_TXS) top = 1500;
    if (rule == RULE_TZQ || rule == RULE_TXPR) top = 2000;
    if (rule == RULE_TXP || rule == RULE_TCKE) bottom = 128;
    return lower ? rand_range(1, reset_value - 1) : rand_range(bottom, top);
  endfunction

  task upd_traffic(input int write_pct);
    while (upd_traffic_on) begin
      if (!upd_hold)
        for (int p = 0; p < 4; p++)
          if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < 6) send(rand_txn(p, chance(write_pct)));
      if (chance(upd_pause_pct)) repeat (rand_range(50, 400)) @(posedge vif.clk);
      @(posedge vif.clk);
    end
  endtask

  task upd_stage(input pv_timing next);
    for (int i = 0; i < 8; i++) reg_write(PV_REG_TIM0 + 12'(4 * i), next.reg_value(PV_REG_TIM0 + 12'(4 * i)));
  endtask

  // The harness moves the device model over in the cycle in which the active set changes. A
  // transaction in after is sent once the UPDATE write has finished, so it waits for the copy.
  // Wait for the harness to move tm over to timing_next, which it does in the cycle of the copy
  task upd_wait_copy(output bit copied);
    int waited = 0;
    while (timing_next != null && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    copied = timing_next == null;
    timing_next = null;
  endtask

  task upd_go(input pv_timing next, input pv_axi_txn after = null);
    bit copied;
    timing_next = next;
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    if (after != null) send(after);
    upd_wait_copy(copied);
    if (!copied) tb_fail("test", $sformatf("update %0d never reached the active set", upd_copies));
    else upd_copies++;
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 400);
  endtask

  function void upd_report(int group, pv_rule_e required[$]);
    pv_rule_e rules[$];
    string text = "";
    upd_group_rules(group, rules);
    foreach (rules[i]) text = {text, $sformatf(" %s %0d", rule_name(rules[i]), dev.old_value_pairs[rules[i]])};
    tb_note("test", $sformatf("%0d updates, pairs that only an older value allows:%s", upd_copies, text));
    foreach (required[i])
      if (dev.old_value_pairs[required[i]] == 0)
        tb_fail("test", $sformatf("no %s pair across an update needed the older value", rule_name(required[i])));
  endfunction

  // A rank that is in power-down, or -1 when none is
  function int upd_rank_down();
    for (int r = 0; r < 4; r++) if (dev.power_down[r]) return r;
    return -1;
  endfunction

  // Cycles within which an idle rank with power-down on enters it. The rank first takes every
  // refresh it owes and 8 pulled in, at most 17 and more as ticks fall due meanwhile.
  function int upd_pd_limit();
    int per_ref = (tm.trfc + 3) / 4 + 32;
    int refs = 17;
    repeat (4) refs = 17 + (refs * per_ref * 4 + tm.trefi - 1) / tm.trefi;
    return 2000 + tm.pd_idle + refs * per_ref;
  endfunction

  // Rank group: each update meets a REF in its tRFC, a self-refresh exit, a power-down exit or a
  // power-down entry
  task upd_rank_trigger(input int kind, input pv_timing next);
    bit found;
    int waited = 0;
    int rank;
    case (kind)
      0: begin
        gate_wait_op(-1, PV_OP_REF, PV_OP_REF, 20000, found);
        if (!found) tb_fail("test", "no REF to align the update with");
        upd_go(next);
      end
      1: begin
        sr_enter();
        repeat (rand_range(0, 100)) @(posedge vif.clk);
        fork
          sr_exit();
          begin
            repeat (rand_range(0, 8)) @(posedge vif.clk);
            upd_go(next);
          end
        join
      end
      default: begin
        // The held traffic drains first, because under a slow set it takes longer than the limit
        upd_hold = 1;
        wait_idle();
        rank = upd_rank_down();
        while (rank < 0 && waited < upd_pd_limit()) begin
          @(posedge vif.clk);
          waited++;
          rank = upd_rank_down();
        end
        if (rank < 0) begin
          tb_fail("test", "no rank entered power-down");
          upd_go(next);
        end else if (kind == 2) begin
          // The update goes out once the PDX is seen, so that it lands inside the rank's tXP
          send(make_read(rank % 4, addr_of(rank, rand_range(0, 3), rand_range(0, 3), rand_range(0, 3), 0), 1, 5));
          gate_wait_op(rank, PV_OP_PDX, PV_OP_PDX, 8000, found);
          if (!found) tb_fail("test", $sformatf("rank %0d did not leave power-down", rank));
          fork
            upd_go(next);
            send(make_read(rank % 4, addr_of(rank, rand_range(0, 3), rand_range(0, 3), rand_range(0, 3), 1), 1, 5));
          join
        end else begin
          // Wait for the rank's next entry after its exit, so the update lands inside its tCKE
          send(make_read(rank % 4, addr_of(rank, rand_range(0, 3), rand_range(0, 3), rand_range(0, 3), 0), 1, 5));
          gate_wait_op(rank, PV_OP_PDX, PV_OP_PDX, 8000, found);
          if (!found) tb_fail("test", $sformatf("rank %0d did not leave power-down", rank));
          gate_wait_op(rank, PV_OP_PDE, PV_OP_PDE, upd_pd_limit(), found);
          if (!found) tb_fail("test", $sformatf("rank %0d did not enter power-down again", rank));
          fork
            upd_go(next);
            begin
              repeat (rand_range(0, 12)) @(posedge vif.clk);
              send(make_read(rank % 4, addr_of(rank, rand_range(0, 3), rand_range(0, 3), rand_range(0, 3), 1), 1, 5));
            end
          join
        end
        upd_hold = 0;
      end
    endcase
  endtask

  // Column group: two column commands to the same rank across a raised rule (WR then RD for tWTR,
  // RD then WR for tRTW, RD then RD for tCCD_L). The second follows the UPDATE write to a column of
  // the first one's open row, or to another bank group for tWTR_S, so it goes out soon after the copy
  // and only the older value allows it.
  task upd_column_pair(input pv_timing next, input pv_rule_e rule);
    bit found;
    int waited = 0;
    int rank = rand_range(0, 3);
    int group = rand_range(0, 3);
    int bank = rand_range(0, 3);
    int row = rand_range(0, 3);
    int second_group = rule == RULE_TWTR_S ? (group + rand_range(1, 3)) % 4 : group;
    bit first_write = rule == RULE_TWTR_L || rule == RULE_TWTR_S;
    bit [34:0] first_addr = addr_of(rank, group, bank, row, 0);
    bit [34:0] second_addr = addr_of(rank, second_group, bank, row, 1);
    bit [3:0] first_op = first_write ? PV_OP_WR : PV_OP_RD;
    upd_hold = 1;
    wait_idle();

    // An idle rank pulls in refreshes, and a REF between the two commands holds the second past the
    // raised value. The pair therefore starts once the rank has pulled in all 8 and its next tREFI
    // tick is at least 500 cycles away.
    while (waited < 20000 && (dev.refs_owed(rank, 4 * now_cycle) > -8 ||
                              (4 * now_cycle - dev.credit_from[rank]) % tm.trefi > tm.trefi - 2000)) begin
      @(posedge vif.clk);
      waited++;
    end
    if (waited >= 20000) tb_fail("test", $sformatf("rank %0d never had 8 refreshes pulled in", rank));

    send(first_write ? make_write(rank % 4, first_addr, 1, 5) : make_read(rank % 4, first_addr, 1, 5));
    gate_wait_op(rank, first_op, first_op, 8000, found);
    if (!found) tb_fail("test", $sformatf("rank %0d got no %s ahead of the update", rank, first_write ? "WR" : "RD"));
    upd_go(next, rule == RULE_TRTW ? make_write(rank % 4, second_addr, 1, 5) : make_read(rank % 4, second_addr, 1, 5));
    upd_hold = 0;
  endtask

  task upd_run(input int group, input int updates, input int write_pct, input pv_rule_e required[$]);
    pv_rule_e rules[$];
    int column_pairs = 0;
    upd_group_rules(group, rules);
    upd_stop_watch = 1;
    log_cmds = group == UPD_RANK || group == UPD_ALL || group == UPD_COLUMN;
    upd_traffic_on = 1;
    fork
      upd_traffic(write_pct);
    join_none
    repeat (rand_range(200, 800)) @(posedge vif.clk);

    for (int u = 0; u < updates; u++) begin
      pv_timing next = new();
      next.copy(tm);
      foreach (rules[i]) next.set_rule_value(rules[i], upd_value(rules[i], group == UPD_ALL ? chance(50) : (u + u / 4) % 2 == 0));
      upd_stage(next);
      if (group == UPD_RANK || group == UPD_ALL) upd_rank_trigger(u % 4, next);
      else upd_go(next);
      begin
        string text = "";
        foreach (rules[i]) text = {text, $sformatf(" %s %0d", rule_name(rules[i]), tm.rule_value(rules[i]))};
        tb_note("test", $sformatf("update %0d active from cycle %0d:%s", u, timing_switch_cycle, text));
      end
      repeat (rand_range(150, 800)) @(posedge vif.clk);

      // Column group: after every update that lowers the group, two more raise one rule and put it back
      if (group == UPD_COLUMN && tm.twtr_l <= 12 && tm.twtr_s <= 4) begin
        pv_timing raised = new();
        pv_timing back = new();
        pv_rule_e planted[4] = '{RULE_TWTR_L, RULE_TWTR_S, RULE_TRTW, RULE_TCCD_L};
        pv_rule_e rule = planted[column_pairs % 4];
        int pairs_before = dev.old_value_pairs[rule];
        back.copy(tm);
        raised.copy(tm);
        raised.set_rule_value(rule, rand_range(160, 255));
        upd_stage(raised);
        upd_column_pair(raised, rule);
        upd_stage(back);
        upd_go(back);
        tb_note("test", $sformatf("%s raised to %0d for a planted pair and put back, %0d pairs counted",
                                  rule_name(rule), raised.rule_value(rule), dev.old_value_pairs[rule] - pairs_before));
        column_pairs++;
        repeat (rand_range(150, 800)) @(posedge vif.clk);
      end
    end

    upd_traffic_on = 0;
    wait fork;
    wait_idle(400000);
    settle();
    upd_stop_watch = 0;
    upd_report(group, required);
  endtask

  task test_update_bank();
    tb_start();
    set_ports(90, 90, 1);
    upd_run(UPD_BANK, 20, 40, '{RULE_TRCD, RULE_TRP, RULE_TRAS, RULE_TRC, RULE_TRTP, RULE_TWR});
  endtask

  // Rows mostly miss, and full-row mode on odd seeds makes every ACT cost 8
  task test_update_act();
    tm.fullrow = seed % 2;
    tb_start();
    set_ports(90, 90, 1);
    row_span = 64;
    upd_run(UPD_ACT, 20, 30, '{RULE_TRRD_S, RULE_TRRD_L, RULE_TFAW});
  endtask

  task test_update_column();
    tb_start();
    set_ports(90, 90, 1);
    upd_run(UPD_COLUMN, 24, 50, '{RULE_TCCD_S, RULE_TCCD_L, RULE_TWTR_S, RULE_TWTR_L, RULE_TRTW, RULE_TRTRS});
  endtask

  task test_update_rank();
    tm.pd_en = 1;
    tm.pd_idle = 16;
    watchdog_limit = 1000000;
    tb_start();
    set_ports(90, 90, 1);
    upd_pause_pct = 1;
    upd_run(UPD_RANK, 24, 40, '{RULE_TRFC, RULE_TXS, RULE_TXP, RULE_TCKE});
  endtask

  // Every field up or down on its own
  task test_update_all();
    tm.pd_en = 1;
    tm.pd_idle = 16;
    watchdog_limit = 1000000;
    tb_start();
    set_ports(90, 90, 1);
    upd_pause_pct = 1;
    upd_run(UPD_ALL, 16, 40, '{});
  endtask

  // An update during init, landing in tXPR, among the MRWs or in tZQ. Seeds 1 to 6 cover each place
  // with the values raised and lowered. Reads queued ahead of init go out as soon as it is done.
  task test_update_init();
    pv_timing next = new();
    pv_rule_e rules[$];
    pv_rule_e target = seed % 3 == 0 ? RULE_TXPR : seed % 3 == 1 ? RULE_TMRD : RULE_TZQ;
    bit lower = (seed / 3) % 2;
    bit found;
    upd_group_rules(UPD_INIT, rules);
    foreach (rules[i]) tm.set_rule_value(rules[i], upd_value(rules[i], !lower));
    next.copy(tm);
    foreach (rules[i]) next.set_rule_value(rules[i], upd_value(rules[i], lower));
    tb_note("test", $sformatf("%s tMRD %0d to %0d, tZQ %0d to %0d, tXPR %0d to %0d, update in %s",
                              lower ? "lower" : "raise", tm.tmrd, next.tmrd, tm.tzq, next.tzq, tm.txpr, next.txpr,
                              rule_name(target)));
    upd_stop_watch = 1;
    log_cmds = 1;

    phy.rd_delay = tm.phy_rd_delay;
    phy.wr_delay = tm.phy_wr_delay;
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.presetn = 0;
    repeat (8) @(negedge vif.clk);
    vif.rst_n = 1;
    vif.presetn = 1;
    repeat (16) @(posedge vif.pclk);
    program_registers();
    upd_stage(next);
    set_ports(100, 100, 0);
    for (int p = 0; p < 4; p++) send(make_read(p, addr_of(p, p, 0, 5, 0), 1, 5));

    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_INIT));
    case (target)
      RULE_TXPR: begin
        while (!dev.cke_seen[0]) @(posedge vif.clk);
        repeat (rand_range(0, 40)) @(posedge vif.clk);
      end
      RULE_TMRD: gate_wait_op(-1, PV_OP_MRW, PV_OP_MRW, 20000, found);
      default: gate_wait_op(-1, PV_OP_ZQC, PV_OP_ZQC, 20000, found);
    endcase
    upd_go(next);
    reg_poll(PV_REG_STATUS, PV_STAT_INIT_DONE, 1, 4000);
    for (int r = 0; r < 4; r++) begin
      if (!dev.init_done[r]) tb_fail("init", $sformatf("rank %0d got no ZQC", r));
      if (dev.mr[r][0] != 16'(tm.cl) || dev.mr[r][1] != 16'(tm.cwl))
        tb_fail("init", $sformatf("rank %0d mode registers %04x %04x", r, dev.mr[r][0], dev.mr[r][1]));
    end
    reg_write(PV_REG_IRQ_EN, 32'hF);
    wait_idle();
    set_ports(90, 90, 1);
    rand_traffic(200, 40);
    wait_idle(200000);
    settle();
    upd_stop_watch = 0;

    // The ranks get no command until tZQ has passed after the last ZQC, so no pair can need a
    // raised tZQ's older value
    if (lower || target == RULE_TZQ) upd_report(UPD_INIT, '{});
    else upd_report(UPD_INIT, '{target});
  endtask

  task run_update_test(input string name);
    case (name)
      "selftest_dev_update": test_selftest_dev_update();
      "update_bank":         test_update_bank();
      "update_act":          test_update_act();
      "update_column":       test_update_column();
      "update_rank":         test_update_rank();
      "update_all":          test_update_all();
      "update_init":         test_update_init();
      default: tb_fail("test", $sformatf("no test named %s", name));
    endcase
  endtask
