  // NEW READS IN THE FIRST PICK AND ACT TIMER EDGES

  // SECTOR COST FROM THE DFI
  // The log must start after init with refresh off, so that no bank has a latched mask at its start
  function bit [7:0] latch_before(int i);
    bit [7:0] latch = 8'hFF;
    for (int j = 0; j < i; j++) begin
      if (cmd_log[j].rank != cmd_log[i].rank) continue;
      case (cmd_log[j].op)
        PV_OP_PRE: if (cmd_log[j].bank == cmd_log[i].bank) latch = cmd_log[j].address[PV_DA_PMASK_LSB+:8];
        PV_OP_PREA, PV_OP_REF: latch = 8'hFF;
        default: ;
      endcase
    end
    return latch;
  endfunction

  function bit [7:0] demand_of(pv_axi_txn txn);
    txn.compute();
    return txn.group_demand[0];
  endfunction

  function int row_of(bit [34:0] addr);
    return int'(addr[6+PV_LA_ROW_LSB+:PV_ROW_W]);
  endfunction

  int act_counts[9];

  task read_act_counts(output int counts[9]);
    for (int n = 1; n <= 8; n++) begin
      bit [31:0] value;
      reg_read(PV_REG_ACT_CNT1 + 12'(4 * (n - 1)), value);
      counts[n] = int'(value);
    end
  endtask

  // ACT_CNTn must have grown by exactly the costs counted from the DFI since the last call
  task check_act_counts(input int want[9], input string what);
    int now_counts[9];
    read_act_counts(now_counts);
    for (int n = 1; n <= 8; n++) begin
      if (now_counts[n] - act_counts[n] != want[n])
        tb_fail("test", $sformatf("%s: ACT_CNT%0d grew by %0d, expected %0d from the DFI", what, n,
                                  now_counts[n] - act_counts[n], want[n]));
      act_counts[n] = now_counts[n];
    end
  endtask

  // ONE READ FROM AR TO RD
  // The idle bound of six cycles from the AR handshake is applied to the ACT, the read's first command
  task check_new_read(input pv_axi_txn txn, input string what, inout int costs[9]);
    int bank = bank_of_line(txn.addr[34:6]);
    int row = row_of(txn.addr);
    bit [7:0] demand = demand_of(txn);
    int act;
    int rd;
    longint act_due;
    longint rd_due;
    bit [7:0] opened;

    act = logged_index(PV_OP_ACT, bank, 4 * txn.t_addr);
    rd = logged_index(PV_OP_RD, bank, 4 * txn.t_addr);
    if (txn.t_addr < 0 || act < 0 || rd < 0) begin
      tb_fail("test", $sformatf("%s: AR at %0d, ACT index %0d, RD index %0d", what, txn.t_addr, act, rd));
      return;
    end
    if (cmd_log[act].address[PV_DA_ROW_LSB+:16] != 16'(row))
      tb_fail("test", $sformatf("%s: ACT opens row %0d, read is to row %0d", what,
                                cmd_log[act].address[PV_DA_ROW_LSB+:16], row));

    act_due = latest(4 * (txn.t_addr + 6), act_earliest(act));
    rd_due = rd_earliest(rd);
    opened = latch_before(act);
    costs[popcount8(opened)]++;
    $display("NOTE  %s: demand %02x, AR in cycle %0d, ACT at %0d (cycle +%0d phase %0d, due by %0d) opening %02x, RD at %0d (due %0d) mask %02x",
             what, demand, txn.t_addr, cmd_log[act].t, cmd_log[act].t / 4 - txn.t_addr, cmd_log[act].t % 4, act_due,
             opened, cmd_log[rd].t, rd_due, cmd_log[rd].address[PV_DA_CMASK_LSB+:8]);

    if (cmd_log[act].t > act_due)
      tb_fail("test", $sformatf("%s: ACT at %0d (cycle %0d phase %0d), due by %0d (cycle %0d phase %0d), AR in cycle %0d",
                                what, cmd_log[act].t, cmd_log[act].t / 4, cmd_log[act].t % 4,
                                act_due, act_due / 4, act_due % 4, txn.t_addr));
    if (cmd_log[rd].t != rd_due)
      tb_fail("test", $sformatf("%s: RD at %0d (cycle %0d phase %0d), first legal at %0d (cycle %0d phase %0d)",
                                what, cmd_log[rd].t, cmd_log[rd].t / 4, cmd_log[rd].t % 4, rd_due, rd_due / 4, rd_due % 4));
    if (cmd_log[rd].address[PV_DA_CMASK_LSB+:8] != demand)
      tb_fail("test", $sformatf("%s: RD mask %02x, demand %02x", what, cmd_log[rd].address[PV_DA_CMASK_LSB+:8], demand));
    if ((opened & demand) != demand)
      tb_fail("test", $sformatf("%s: ACT opens %02x, demand %02x", what, opened, demand));

    // A PRE ahead of the ACT may only latch the read's own words
    for (int j = 0; j < act; j++)
      if (cmd_log[j].op == PV_OP_PRE && cmd_log[j].bank == bank && cmd_log[j].t >= 4 * txn.t_addr &&
          cmd_log[j].address[PV_DA_PMASK_LSB+:8] != demand)
        tb_fail("test", $sformatf("%s: PRE at %0d latches %02x, demand %02x", what, cmd_log[j].t,
                                  cmd_log[j].address[PV_DA_PMASK_LSB+:8], demand));
    foreach (dev.act_log_time[m])
      if (dev.act_log_time[m] == cmd_log[act].t && dev.act_log_bank[m] == bank && dev.act_log_sectors[m] != opened)
        tb_fail("test", $sformatf("%s: device model opened %02x, DFI latch %02x", what, dev.act_log_sectors[m], opened));
  endtask

  // Mask of n sectors, rotated so that every word takes part
  function bit [7:0] sector_mask(int n, int turn);
    bit [15:0] wide = 16'((1 << n) - 1) << (turn % 8);
    return wide[7:0] | wide[15:8];
  endfunction

  // tRRD_S of 6 and tRRD_L of 9 move the second ACT of a pair off phase 0 when its AR follows one
  // or two cycles after the first
  int ar_delay;

  task test_new_read_first_pick();
    int costs[9];
    int pairs_phase[4] = '{0, 0, 0, 0};
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.trrd_s = 6;
    tm.trrd_l = 9;
    hang_limit = 5000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    read_act_counts(act_counts);
    log_cmds = 1;
    cmd_log.delete();

    // SINGLE READS, BANKS 0 TO 31
    for (int port = 0; port < 4; port++)
      for (int n = 1; n <= 8; n++) begin
        int bank = 8 * port + n - 1;
        bit [7:0] mask = sector_mask(n, port + n + seed);
        pv_axi_txn txn = make_read(port, addr_of(bank / 16, (bank / 4) % 4, bank % 4, 40 + seed, rand_range(0, 127)),
                                   1, 5, PV_BURST_INCR, {16'(rand32()), mask}, 8'(n));
        costs = '{default: 0};
        @(posedge vif.clk);
        ar_delay = now_cycle;
        send(txn);
        wait_idle(5000);
        ar_delay = int'(txn.t_addr - ar_delay);
        repeat (20) @(posedge vif.clk);
        check_new_read(txn, $sformatf("port %0d, %0d sectors", port, n), costs);
        check_act_counts(costs, $sformatf("port %0d, %0d sectors", port, n));
      end

    // PAIRS, BANKS OF RANKS 2 AND 3
    // Even pairs use two banks of one bank group (tRRD_L) and odd pairs two groups (tRRD_S).
    for (int port = 0; port < 4; port++)
      for (int gap = 1; gap <= 3; gap++) begin
        int pair = 3 * port + gap - 1;
        int rank = 2 + pair % 2;
        int m = pair / 2;
        int group_a = m % 4;
        int group_b = pair % 2 ? (m + 1) % 4 : group_a;
        int ba_a = (m / 4) * 2;
        int ba_b = ba_a + 1;
        bit [7:0] mask_a = sector_mask(1 + (pair + seed) % 8, pair);
        bit [7:0] mask_b = sector_mask(1 + (pair + seed + 3) % 8, pair + 5);
        pv_axi_txn first = make_read(port, addr_of(rank, group_a, ba_a, 60 + seed, rand_range(0, 127)),
                                     1, 5, PV_BURST_INCR, {16'(rand32()), mask_a}, 8'd1);
        pv_axi_txn second = make_read((port + 1) % 4, addr_of(rank, group_b, ba_b, 61 + seed, rand_range(0, 127)),
                                      1, 5, PV_BURST_INCR, {16'(rand32()), mask_b}, 8'd2);
        string what = $sformatf("port %0d then %0d, gap %0d, %s", port, (port + 1) % 4, gap,
                                group_a == group_b ? "same bank group" : "other bank group");
        costs = '{default: 0};
        @(posedge vif.clk);
        send(first);
        repeat (gap) @(posedge vif.clk);
        send(second);
        wait_idle(5000);
        repeat (20) @(posedge vif.clk);
        if (second.t_addr - first.t_addr != gap)
          tb_fail("test", $sformatf("%s: ARs accepted in cycles %0d and %0d", what, first.t_addr, second.t_addr));
        check_new_read(first, {what, ", first"}, costs);
        check_new_read(second, {what, ", second"}, costs);
        check_act_counts(costs, what);
      end

    // LATCHED ROW
    // Y is of the high class and reads latched words of X's row. Its AR is timed so that its first
    // pick is in the cycle in which tRP runs out, at phases 0 to 3.
    tm.class_thr = 8;
    reg_write(PV_REG_QOS, tm.reg_value(PV_REG_QOS));
    for (int step = 0; step < 4; step++) begin
      int bank = 32 + 4 * (2 + step / 2) + 2 + step % 2;
      int group = (bank / 4) % 4;
      int ba = bank % 4;
      bit [7:0] mask_x = sector_mask(3 + step, step + seed);
      bit [7:0] mask_y = sector_mask(1 + step % 3, step + seed + 1);
      pv_axi_txn w = make_read(step, addr_of(2, group, ba, 80, 0), 1, 5);
      pv_axi_txn x = make_read(step, addr_of(2, group, ba, 81, 1), 1, 5, PV_BURST_INCR, {16'd0, mask_x});
      pv_axi_txn y = make_read((step + 1) % 4, addr_of(2, group, ba, 81, 2), 1, 5, PV_BURST_INCR,
                               {16'd0, mask_x & mask_y}, 8'd3);
      string what = $sformatf("latched row, tRP %0d, port %0d", 60 + step, (step + 1) % 4);
      longint sent_at;
      longint act_due;
      int pre;
      int act;
      y.qos = 15;
      tm.trp = 60 + step;
      set_timing_now();
      costs = '{default: 0};
      do_txn(w);
      repeat (20) @(posedge vif.clk);
      @(posedge vif.clk);
      send(x);
      pre = -1;
      for (int i = 0; i < 200 && pre < 0; i++) begin
        @(posedge vif.clk);
        pre = logged_index(PV_OP_PRE, bank, 4 * x.t_addr);
      end
      if (pre < 0) begin
        tb_fail("test", $sformatf("%s: no PRE for X", what));
        break;
      end
      act_due = cmd_log[pre].t + tm.trp;
      while (now_cycle < act_due / 4 - 6 - ar_delay) @(posedge vif.clk);
      sent_at = now_cycle;
      send(y);
      wait_idle(5000);
      repeat (20) @(posedge vif.clk);
      act = logged_index(PV_OP_ACT, bank, cmd_log[pre].t);
      if (act < 0) begin
        tb_fail("test", $sformatf("%s: no ACT for row 81", what));
        break;
      end
      costs[8]++;
      costs[popcount8(latch_before(act))]++;
      $display("NOTE  %s: X latched %02x at %0d, Y demand %02x accepted in cycle %0d (sent in %0d), ACT at %0d (cycle %0d phase %0d), due %0d, opening %02x",
               what, mask_x, cmd_log[pre].t, mask_x & mask_y, y.t_addr, sent_at, cmd_log[act].t, cmd_log[act].t / 4,
               cmd_log[act].t % 4, act_due, latch_before(act));
      if (y.t_addr != act_due / 4 - 6)
        tb_fail("test", $sformatf("%s: Y accepted in cycle %0d, wanted %0d", what, y.t_addr, act_due / 4 - 6));
      if (cmd_log[act].t != act_due)
        tb_fail("test", $sformatf("%s: ACT at %0d (cycle %0d phase %0d), due at %0d (cycle %0d phase %0d)", what,
                                  cmd_log[act].t, cmd_log[act].t / 4, cmd_log[act].t % 4, act_due, act_due / 4, act_due % 4));
      if (latch_before(act) != mask_x)
        tb_fail("test", $sformatf("%s: ACT opens %02x, X latched %02x", what, latch_before(act), mask_x));
      for (int i = act + 1; i < cmd_log.size(); i++)
        if (cmd_log[i].op == PV_OP_RD && cmd_log[i].bank == bank && cmd_log[i].t != rd_earliest(i))
          tb_fail("test", $sformatf("%s: RD at %0d, first legal at %0d", what, cmd_log[i].t, rd_earliest(i)));
      check_act_counts(costs, what);
    end

    log_cmds = 0;
    settle(200);
  endtask

  // ACT AT THE TIMER EDGE
  // The window fit is formed for phase 0 only, so an ACT held by tFAW is due in the first cycle
  // whose phase 0 fits rather than at its first legal nCK.
  longint edge_bound;
  string  edge_rule;

  task set_timing_now();
    reg_write(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
    reg_write(PV_REG_TIM1, tm.reg_value(PV_REG_TIM1));
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 200);
  endtask

  task edge_check(input pv_axi_txn y, input int rule, input int step, inout int placed[5][4]);
    int bank = bank_of_line(y.addr[34:6]);
    int act = logged_index(PV_OP_ACT, bank, 4 * y.t_addr);
    longint legal;
    longint due;
    if (act < 0) begin
      tb_fail("test", $sformatf("%s step %0d: no ACT for Y", edge_rule, step));
      return;
    end
    legal = act_earliest(act);
    due = rule == 4 ? 4 * ((legal + 3) / 4) : legal;
    $display("NOTE  %s step %0d: Y accepted in cycle %0d, ACT legal from %0d (phase %0d, rule bound %0d), due %0d, seen %0d (phase %0d)",
             edge_rule, step, y.t_addr, legal, legal % 4, edge_bound, due, cmd_log[act].t, cmd_log[act].t % 4);
    if (legal != edge_bound) begin
      tb_fail("test", $sformatf("%s step %0d: the ACT is held until %0d, not by the rule alone (%0d)",
                                edge_rule, step, legal, edge_bound));
      return;
    end
    if (4 * (y.t_addr + 6) >= legal) begin
      tb_fail("test", $sformatf("%s step %0d: Y accepted in cycle %0d, too late for the edge at %0d",
                                edge_rule, step, y.t_addr, legal));
      return;
    end
    if (cmd_log[act].t != due)
      tb_fail("test", $sformatf("%s step %0d: ACT at %0d (cycle %0d phase %0d), due at %0d (cycle %0d phase %0d)",
                                edge_rule, step, cmd_log[act].t, cmd_log[act].t / 4, cmd_log[act].t % 4,
                                due, due / 4, due % 4));
    else placed[rule][legal % 4]++;
  endtask

  task test_act_at_timer_edge();
    string names[5] = '{"tRC", "tRP", "tRRD_L", "tRRD_S", "tFAW"};
    int placed[5][4];
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    hang_limit = 5000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    log_cmds = 1;
    foreach (placed[r, p]) placed[r][p] = 0;

    for (int rule = 0; rule < 5; rule++)
      for (int step = 0; step < 4; step++) begin
        int rank = step;
        int row = 200 + 10 * rule + step + seed;
        bit [7:0] mask = sector_mask(1 + rand_range(0, 7), rand_range(0, 7));
        pv_axi_txn x;
        pv_axi_txn y;
        edge_rule = names[rule];
        tm.trcd = 22; tm.tras = 30; tm.trp = 6; tm.trc = 36;
        tm.trrd_s = 4; tm.trrd_l = 8; tm.tfaw = 34;
        case (rule)
          0: begin tm.trp = 6; tm.tras = 40; tm.trc = 161 + step; end
          1: begin tm.tras = 30; tm.trc = 31; tm.trp = 45 + step; end
          2: begin tm.trrd_l = 41 + step; tm.trrd_s = 4; end
          3: begin tm.trrd_s = 41 + step; tm.trrd_l = 45; end
          4: begin tm.tfaw = 81 + step; tm.trrd_s = 4; tm.trrd_l = 8; end
        endcase
        set_timing_now();
        repeat (40) @(posedge vif.clk);
        cmd_log.delete();

        case (rule)
          // X opens a row and Y needs another row of the same bank
          0, 1: begin
            int bank = 16 * rank + 4 * rule;
            x = make_read(0, addr_of(rank, rule, 0, row, 1), 1, 5);
            do_txn(x);
            y = make_read(1, addr_of(rank, rule, 0, row + 1, 2), 1, 5, PV_BURST_INCR, {16'd0, mask});
            send(y);
            wait_idle(5000);
            begin
              int first_act = logged_index(PV_OP_ACT, bank, 0);
              int pre = logged_index(PV_OP_PRE, bank, 0);
              if (first_act < 0 || pre < 0) begin
                tb_fail("test", $sformatf("%s step %0d: no ACT or PRE for X and Y", edge_rule, step));
                continue;
              end
              edge_bound = rule == 0 ? cmd_log[first_act].t + tm.trc : cmd_log[pre].t + tm.trp;
            end
          end
          // X and Y open two closed banks of one rank
          2, 3: begin
            int group_x = rule == 2 ? 2 : 3;
            int group_y = rule == 2 ? 2 : 0;
            x = make_read(0, addr_of(rank, group_x, 1, row, 1), 1, 5);
            y = make_read(1, addr_of(rank, group_y, 2, row, 2), 1, 5, PV_BURST_INCR, {16'd0, mask});
            send(x);
            repeat (1) @(posedge vif.clk);
            send(y);
            wait_idle(5000);
            begin
              int first_act = logged_index(PV_OP_ACT, 16 * rank + 4 * group_x + 1, 0);
              if (first_act < 0) begin
                tb_fail("test", $sformatf("%s step %0d: no ACT for X", edge_rule, step));
                continue;
              end
              edge_bound = cmd_log[first_act].t + (rule == 2 ? tm.trrd_l : tm.trrd_s);
            end
          end
          // Four closed banks of four groups take 32 sectors, so Y waits for the first to leave
          default: begin
            pv_axi_txn fill[4];
            for (int g = 0; g < 4; g++) begin
              fill[g] = make_read(g, addr_of(rank, g, 3, row, 1), 1, 5);
              send(fill[g]);
            end
            repeat (1) @(posedge vif.clk);
            y = make_read(0, addr_of(rank, 1, 2, row, 2), 1, 5, PV_BURST_INCR, {16'd0, mask});
            send(y);
            wait_idle(5000);
            begin
              longint first_time = -1;
              foreach (cmd_log[i])
                if (cmd_log[i].op == PV_OP_ACT && cmd_log[i].bank % 4 == 3 && first_time < 0) first_time = cmd_log[i].t;
              if (first_time < 0) begin
                tb_fail("test", $sformatf("%s step %0d: no ACT for the four fill reads", edge_rule, step));
                continue;
              end
              edge_bound = first_time + tm.tfaw;
            end
          end
        endcase
        edge_check(y, rule, step, placed);
        repeat (60) @(posedge vif.clk);
      end

    log_cmds = 0;
    for (int rule = 0; rule < 5; rule++) begin
      $display("MEASURE act_at_timer_edge %s: ACT at the edge on phase 0 to 3: %0d %0d %0d %0d",
               names[rule], placed[rule][0], placed[rule][1], placed[rule][2], placed[rule][3]);
      for (int p = 0; p < 4; p++)
        if (placed[rule][p] == 0) tb_fail("test", $sformatf("%s: no ACT checked at an edge on phase %0d", names[rule], p));
    end
    settle(200);
  endtask

  // RANDOM READS, SECTOR COST
  // With the predictor off, a PRE may latch only words that reads waiting on its row demand, or
  // words already latched for that row
  task test_new_read_cost_random();
    int reads = 800;
    int start;
    int costs[9];
    int sent = 0;
    longint sectors = 0;
    pv_axi_txn issued[$];
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = seed % 2;
    tm.tfaw = 160;
    watchdog_limit = 200000;
    tb_start();
    set_ports(100, 100, 0);
    log_cmds = 1;
    cmd_log.delete();

    // PRELOAD
    for (int i = 0; i < 48; i++) begin
      int bank = rand_range(0, 7);
      send(make_write(i % 4, addr_of(bank / 4, (bank / 2) % 2, bank % 2, rand_range(0, 3), rand_range(0, 7)), 1, 5));
    end
    settle(2000);
    read_act_counts(act_counts);
    start = cmd_log.size();

    // TRAFFIC
    while (sent < reads) begin
      for (int port = 0; port < 4; port++)
        if (mst[port].ar_queue.size() < 3 && sent < reads && chance(40)) begin
          int bank = rand_range(0, 7);
          bit [7:0] mask = 8'(rand_range(1, 255));
          pv_axi_txn txn;
          if (chance(40)) mask = sector_mask(rand_range(1, 3), rand_range(0, 7));
          txn = make_read(port, addr_of(bank / 4, (bank / 2) % 2, bank % 2, rand_range(0, 3), rand_range(0, 7)),
                          1, 5, PV_BURST_INCR, {16'(rand32()), mask}, 8'(rand_range(0, 3)));
          send(txn);
          issued.push_back(txn);
          sent++;
        end
      @(posedge vif.clk);
    end
    wait_idle();
    repeat (50) @(posedge vif.clk);
    log_cmds = 0;

    // COSTS AND LATCHED WORDS
    costs = '{default: 0};
    for (int i = start; i < cmd_log.size(); i++) begin
      if (cmd_log[i].op == PV_OP_WR) tb_fail("test", $sformatf("WR at %0d during the read traffic", cmd_log[i].t));
      if (cmd_log[i].op == PV_OP_ACT) begin
        bit [7:0] opened = latch_before(i);
        costs[popcount8(opened)]++;
        sectors += popcount8(opened);
      end
      if (cmd_log[i].op == PV_OP_PRE) begin
        int act = logged_index(PV_OP_ACT, cmd_log[i].bank, cmd_log[i].t);
        bit [7:0] allowed = 0;
        bit [7:0] latched = cmd_log[i].address[PV_DA_PMASK_LSB+:8];
        int row;
        if (act < 0) begin
          tb_fail("test", $sformatf("PRE at %0d to bank %0d is followed by no ACT", cmd_log[i].t, cmd_log[i].bank));
          continue;
        end
        row = cmd_log[act].address[PV_DA_ROW_LSB+:16];
        foreach (issued[k])
          if (bank_of_line(issued[k].addr[34:6]) == cmd_log[i].bank && row_of(issued[k].addr) == row &&
              issued[k].t_addr <= cmd_log[i].t / 4 && issued[k].t_done >= cmd_log[i].t / 4)
            allowed |= demand_of(issued[k]);
        // Words already latched for the same row, when the PRE goes to a closed bank
        for (int j = i - 1; j >= 0; j--) begin
          if (cmd_log[j].bank != cmd_log[i].bank && cmd_log[j].op != PV_OP_PREA) continue;
          if (cmd_log[j].op == PV_OP_PRE && logged_index(PV_OP_ACT, cmd_log[i].bank, cmd_log[j].t) == act)
            allowed |= cmd_log[j].address[PV_DA_PMASK_LSB+:8];
          if (cmd_log[j].op == PV_OP_PRE || cmd_log[j].op == PV_OP_ACT || cmd_log[j].op == PV_OP_PREA) break;
        end
        if ((latched & ~allowed) != 0)
          tb_fail("test", $sformatf("PRE at %0d to bank %0d row %0d latches %02x, the waiting reads demand %02x",
                                    cmd_log[i].t, cmd_log[i].bank, row, latched, allowed));
      end
    end
    $display("MEASURE new_read_cost_random: %0d reads, %0d ACTs, %0d sectors activated, %0.3f per read, ACT_CNT1 to 8 from the DFI %0d %0d %0d %0d %0d %0d %0d %0d",
             reads, costs[1] + costs[2] + costs[3] + costs[4] + costs[5] + costs[6] + costs[7] + costs[8],
             sectors, real'(sectors) / real'(reads),
             costs[1], costs[2], costs[3], costs[4], costs[5], costs[6], costs[7], costs[8]);
    $display("MEASURE new_read_cost_random: most sector activations in one tFAW window, ranks 0 and 1: %0d %0d",
             dev.act_window_max[0], dev.act_window_max[1]);
    check_act_counts(costs, "random reads");
    settle(200);
  endtask
