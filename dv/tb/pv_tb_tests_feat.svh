  // PREDICTOR HELPERS
  localparam bit [15:0] SIG_TRAIN = 16'h1234;     // entry 0x03D
  localparam bit [15:0] SIG_QUIET = 16'h0000;     // entry 0x000, never followed up

  function int pred_index(bit [15:0] sig);
    return int'(sig[8:0] ^ {2'b00, sig[15:9]});
  endfunction

  function pv_axi_txn sig_read(int port, bit [34:0] line, bit [7:0] mask, bit [15:0] sig);
    return make_read(port, line, 1, 5, PV_BURST_INCR, {sig, mask});
  endfunction

  // Directed predictor cases run with refresh off, because its PREA closes the banks under test
  task pred_start(input bit pred_en);
    tm.pred_en = pred_en;
    tm.coal_en = 0;
    tm.ref_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    $display("NOTE  signature %04x uses entry %03x, signature %04x entry %03x",
             SIG_TRAIN, pred_index(SIG_TRAIN), SIG_QUIET, pred_index(SIG_QUIET));
  endtask

  task set_pred_en(input bit enable);
    tm.pred_en = enable;
    reg_write(PV_REG_CTRL, tm.ctrl_value());
    repeat (20) @(posedge vif.clk);
  endtask

  // One read alone on an idle controller, then the delivered mask of its line
  task pred_step(input pv_axi_txn txn, output bit [7:0] ruser);
    do_txn(txn);
    repeat (50) @(posedge vif.clk);
    ruser = txn.group_ruser.size() != 0 ? txn.group_ruser[0] : 8'h00;
  endtask

  function bit expect_ruser(string what, bit [7:0] got, bit [7:0] want);
    if (got != want) begin
      tb_fail("test", $sformatf("%s: RUSER %02x, expected %02x", what, got, want));
      return 0;
    end
    tb_note("test", $sformatf("%s: RUSER %02x", what, got));
    return 1;
  endfunction

  // ACTs to one bank from a point in the device's ACT log, with the sectors of the last one
  function void acts_since(int start, int bank, output int count, output bit [7:0] sectors);
    count = 0;
    sectors = 0;
    for (int i = start; i < dev.act_log_bank.size(); i++)
      if (dev.act_log_bank[i] == bank) begin
        count++;
        sectors = dev.act_log_sectors[i];
      end
  endfunction

  // S brings a line in with word 0, then a follow-up of that line misses word 1 and trains S with it
  task pred_train_word1(input bit [34:0] line);
    bit [7:0] ruser;
    pred_step(sig_read(0, line, 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser("first read of the training line", ruser, 8'h01));
    pred_step(sig_read(1, line, 8'h02, SIG_TRAIN), ruser);
    void'(expect_ruser("follow-up of the training line", ruser, 8'h02));
  endtask

  // S reads a new line with word 0; word 1 must come along and the follow-up for it must hit the open row
  task pred_new_line(input bit [34:0] line, input string where_text);
    int bank = bank_of_line(line[34:6]);
    int act_mark = dev.act_log_bank.size();
    int pre_mark;
    int count;
    bit [7:0] sectors;
    bit [7:0] ruser;
    pred_step(sig_read(2, line, 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser({"trained signature, new line in ", where_text}, ruser, 8'h03));
    acts_since(act_mark, bank, count, sectors);
    if (count != 1 || (sectors & 8'h03) != 8'h03)
      tb_fail("test", $sformatf("%s: %0d ACTs to the bank, last opened sectors %02x, expected one ACT covering 03",
                                where_text, count, sectors));
    act_mark = dev.act_log_bank.size();
    pre_mark = dev.bank_pre_count[bank];
    pred_step(sig_read(3, line, 8'h02, SIG_TRAIN), ruser);
    void'(expect_ruser({"follow-up for word 1 in ", where_text}, ruser, 8'h02));
    acts_since(act_mark, bank, count, sectors);
    if (count != 0 || dev.bank_pre_count[bank] != pre_mark)
      tb_fail("test", $sformatf("%s: follow-up for word 1 took %0d PRE and %0d ACT, expected a row hit",
                                where_text, dev.bank_pre_count[bank] - pre_mark, count));
  endtask

  // PREDICTOR

  task test_pred_train();
    bit [34:0] train_line = addr_of(0, 0, 0, 100, 0);
    bit [34:0] closed_line = addr_of(0, 1, 0, 200, 0);
    bit [34:0] other_row = addr_of(0, 2, 0, 299, 4);
    bit [34:0] miss_line = addr_of(0, 2, 0, 300, 0);
    bit [7:0] ruser;
    pred_start(1);
    pred_train_word1(train_line);

    // Bank never opened since init
    pred_new_line(closed_line, "a closed bank");

    // Bank open in another row, so the ACT opens what the PRE latched
    pred_step(sig_read(0, other_row, 8'hFF, SIG_QUIET), ruser);
    pred_new_line(miss_line, "a bank open in another row");
    settle(200);
  endtask

  task test_pred_open_hit();
    bit [34:0] train_line = addr_of(0, 0, 0, 100, 0);
    bit [34:0] check_line = addr_of(0, 1, 0, 200, 0);
    bit [34:0] other_row = addr_of(0, 2, 1, 400, 0);
    bit [34:0] open_line = addr_of(0, 2, 1, 401, 0);
    bit [34:0] hit_line = addr_of(0, 2, 1, 401, 5);
    int bank = bank_of_line(open_line[34:6]);
    int act_mark;
    int pre_mark;
    int count;
    bit [7:0] sectors;
    bit [7:0] ruser;
    pred_start(1);
    pred_train_word1(train_line);
    pred_step(sig_read(1, check_line, 8'h01, SIG_TRAIN), ruser);
    if (!expect_ruser("trained signature on a new line", ruser, 8'h03))
      tb_fail("test", "word 1 was not trained, so the open-row case cannot be set up");

    // Row opened with sector 0 alone by the untrained signature
    pred_step(sig_read(2, other_row, 8'hFF, SIG_QUIET), ruser);
    pred_step(sig_read(2, open_line, 8'h01, SIG_QUIET), ruser);
    void'(expect_ruser("untrained signature opens sector 0", ruser, 8'h01));
    if (!dev.bank_open[bank] || dev.bank_row[bank] != 16'd401 || dev.bank_sectors[bank] != 8'h01)
      tb_fail("test", $sformatf("bank open %0d in row %0d with sectors %02x, expected row 401 with sectors 01",
                                dev.bank_open[bank], dev.bank_row[bank], dev.bank_sectors[bank]));

    // Demand open, predicted word closed
    act_mark = dev.act_log_bank.size();
    pre_mark = dev.bank_pre_count[bank];
    pred_step(sig_read(3, hit_line, 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser("trained signature on a row open in sector 0 only", ruser, 8'h01));
    acts_since(act_mark, bank, count, sectors);
    if (count != 0 || dev.bank_pre_count[bank] != pre_mark)
      tb_fail("test", $sformatf("prediction turned a row hit into %0d PRE and %0d ACT",
                                dev.bank_pre_count[bank] - pre_mark, count));
    settle(200);
  endtask

  // Lines 0 to 15 after training still fetch word 1; line 16 evicts line 0 and clears it
  task test_pred_decay();
    bit [34:0] train_line = addr_of(0, 0, 0, 100, 0);
    bit [7:0] seen[$];
    string text = "";
    pred_start(1);
    pred_train_word1(train_line);
    for (int i = 0; i < 20; i++) begin
      bit [7:0] ruser;
      pred_step(sig_read(i % 4, addr_of(1, i % 4, (i / 4) % 4, 500 + i, 2 * i), 8'h01, SIG_TRAIN), ruser);
      seen.push_back(ruser);
      text = {text, $sformatf(" %02x", ruser)};
    end
    $display("NOTE  RUSER of 20 new lines read for word 0 after training word 1:%s", text);
    if (seen[0] != 8'h03)
      tb_fail("test", $sformatf("first line after training delivered %02x, expected 03, so no decay can be seen", seen[0]));
    else
      for (int i = 1; i < 16; i++)
        if (seen[i] != 8'h03)
          tb_fail("test", $sformatf("line %0d delivered %02x before the history turned over, expected 03", i, seen[i]));
    if (seen[16] != 8'h03 && seen[16] != 8'h01)
      tb_fail("test", $sformatf("line 16 delivered %02x, expected 01 or 03", seen[16]));
    for (int i = 17; i < 20; i++)
      if (seen[i] != 8'h01)
        tb_fail("test", $sformatf("line %0d delivered %02x after the history turned over, expected 01", i, seen[i]));
    settle(200);
  endtask

  // With PRED_EN and COAL_EN clear the delivered mask is the demand; clearing PRED_EN empties the table.
  // need_training makes the prediction before the clear a requirement, so the clear is really exercised.
  task pred_clear_sequence(input bit need_training);
    bit [7:0] ruser;
    pv_axi_txn reads[$];
    int checked = 0;
    pred_start(0);
    pred_train_word1(addr_of(0, 0, 0, 100, 0));
    pred_step(sig_read(2, addr_of(0, 1, 0, 200, 0), 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser("PRED_EN clear, new line in a closed bank", ruser, 8'h01));
    pred_step(sig_read(0, addr_of(0, 2, 0, 299, 4), 8'hFF, SIG_QUIET), ruser);
    pred_step(sig_read(2, addr_of(0, 2, 0, 300, 0), 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser("PRED_EN clear, new line in a bank open in another row", ruser, 8'h01));

    // Random traffic, every line's RUSER exactly its demand
    set_ports(90, 90, 1);
    rank_lo = 0;
    rank_hi = 1;
    row_span = 2;
    col_span = 4;
    for (int sent = 0; sent < 300;) begin
      for (int p = 0; p < 4; p++)
        if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < 6 && sent < 300) begin
          pv_axi_txn txn = rand_txn(p, chance(30));
          if (!txn.is_write) begin
            txn.user[23:8] = chance(50) ? SIG_TRAIN : SIG_QUIET;
            if (txn.burst != PV_BURST_FIXED) reads.push_back(txn);
          end
          send(txn);
          sent++;
        end
      @(posedge vif.clk);
    end
    wait_idle(200000);
    foreach (reads[i])
      foreach (reads[i].group_ruser[g]) begin
        checked++;
        if (reads[i].group_ruser[g] != reads[i].group_demand[g])
          tb_fail("test", $sformatf("RUSER %02x with demand %02x and PRED_EN and COAL_EN clear, %s",
                                    reads[i].group_ruser[g], reads[i].group_demand[g], reads[i].describe()));
      end
    tb_note("test", $sformatf("%0d random read lines delivered exactly their demand", checked));
    settle(500);

    // Train with PRED_EN set, clear it, set it again
    set_ports(100, 100, 0);
    set_pred_en(1);
    pred_train_word1(addr_of(2, 0, 1, 110, 0));
    pred_step(sig_read(1, addr_of(2, 1, 1, 210, 0), 8'h01, SIG_TRAIN), ruser);
    if (need_training) begin
      if (!expect_ruser("trained signature before the clear", ruser, 8'h03))
        tb_fail("test", "word 1 was not trained, so clearing the table is not exercised");
    end else tb_note("test", $sformatf("trained signature before the clear: RUSER %02x", ruser));
    set_pred_en(0);
    pred_step(sig_read(2, addr_of(2, 2, 1, 310, 0), 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser("trained signature with PRED_EN clear", ruser, 8'h01));
    set_pred_en(1);
    pred_step(sig_read(3, addr_of(2, 3, 1, 410, 0), 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser("trained signature after PRED_EN was cleared and set again", ruser, 8'h01));
    settle(200);
  endtask

  task test_pred_off();   pred_clear_sequence(0); endtask
  task test_pred_clear(); pred_clear_sequence(1); endtask

  // PRED_EN is set from core reset on, so only the reset itself empties the table here
  task test_pred_reset_empty();
    bit [7:0] ruser;
    pred_start(1);
    pred_step(sig_read(0, addr_of(0, 0, 0, 100, 0), 8'h01, SIG_TRAIN), ruser);
    void'(expect_ruser("first read after reset, untrained signature", ruser, 8'h01));
    pred_step(sig_read(1, addr_of(0, 1, 0, 200, 0), 8'h10, SIG_QUIET), ruser);
    void'(expect_ruser("second untrained signature", ruser, 8'h10));
    settle(200);
  endtask

  // Reads from a few signatures over a small set of lines, so that lines are followed up while in the history
  function pv_axi_txn pred_rand_read(int port);
    bit [15:0] sigs[4] = '{SIG_TRAIN, 16'h0A0B, 16'hBEEF, 16'h0001};
    bit [23:0] user = {sigs[rand_range(0, 3)], 8'h00};
    bit [34:0] line = rand_addr() & ~35'h3F;
    bit [7:0] id = 8'(rand_range(0, 7));
    pv_axi_txn txn;
    if (chance(25)) begin
      txn = make_read(port, line + 35'(8 * rand_range(0, 7)), 0, 3, PV_BURST_INCR, user, id);
    end else begin
      int words = rand_range(1, 3);
      for (int i = 0; i < words; i++) user[rand_range(0, 7)] = 1'b1;
      txn = make_read(port, line, 1, 5, PV_BURST_INCR, user, id);
    end
    txn.qos = 4'(rand32());
    return txn;
  endfunction

  // Widening is counted with COAL_EN clear, so it comes from the predictor alone
  task test_pred_rand();
    pv_axi_txn reads[$];
    int lines = 0;
    int widened = 0;
    int bursts = 1500;
    bit toggled = 0;
    tm.pred_en = 1;
    tm.coal_en = 0;
    tm.set_latency(seed % 2, 0);
    tb_start();
    set_ports(90, 90, 1);
    rank_lo = 0;
    rank_hi = 0;
    row_span = 2;
    col_span = 4;
    for (int sent = 0; sent < bursts;) begin
      for (int p = 0; p < 4; p++)
        if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < 6 && sent < bursts) begin
          pv_axi_txn txn = chance(30) ? rand_txn(p, 1) : pred_rand_read(p);
          if (!txn.is_write) reads.push_back(txn);
          send(txn);
          sent++;
        end
      // One seed in three clears and sets PRED_EN under traffic
      if (seed % 3 == 2 && !toggled && sent >= bursts / 2) begin
        set_pred_en(0);
        set_pred_en(1);
        toggled = 1;
      end
      @(posedge vif.clk);
    end
    wait_idle(200000);
    foreach (reads[i])
      if (reads[i].burst != PV_BURST_FIXED)
        foreach (reads[i].group_ruser[g]) begin
          lines++;
          if ((reads[i].group_ruser[g] & ~reads[i].group_demand[g]) != 0) widened++;
        end
    $display("NOTE  %0d read lines, %0d widened beyond their demand", lines, widened);
    if (widened == 0) tb_fail("test", "no line was widened by the predictor, so no predicted word was checked");
    settle();
  endtask

  // QOS CLASS
  // Members rather than locals, because Verilator hands a forked process its own copy of a local it only reads
  bit qos_flood_on;
  int qos_probes_done;

  // Ports 0 and 3 keep one single-line read outstanding each and take R at once. Port 0 is of the
  // high class. Ports 1 and 2 flood the same two banks with row hits and row changes.
  task test_qos_class();
    int probe_port[2] = '{0, 3};
    int reads_each = 150;
    int bound;
    longint total[2];
    longint worst[2];
    real mean[2];
    longint ar_wait_worst[2];
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.prio = '{15, 0, 0, 0};
    tm.class_thr = 8;
    tm.age_cap = 128;
    bound = 4 * tm.age_cap;
    tb_start();
    set_ports(100, 100, 0);
    qos_flood_on = 1;
    qos_probes_done = 0;
    fork
      begin
        int next[4] = '{0, 0, 0, 0};
        while (qos_flood_on) begin
          for (int p = 1; p <= 2; p++)
            if (mst[p].ar_queue.size() < 8) begin
              int row = 2000 + 100 * p + next[p] / 16;
              send(make_read(p, addr_of(0, next[p] % 2, 0, row, (next[p] / 2) % 128), 1, 5,
                             PV_BURST_INCR, 0, 8'(next[p] % 16)));
              next[p]++;
            end
          @(posedge vif.clk);
        end
      end
    join_none
    repeat (500) @(posedge vif.clk);

    foreach (probe_port[k]) begin
      total[k] = 0;
      worst[k] = 0;
      ar_wait_worst[k] = 0;
    end
    for (int k = 0; k < 2; k++)
      fork
        automatic int slot = k;
        begin
          for (int i = 0; i < reads_each; i++) begin
            pv_axi_txn txn = make_read(probe_port[slot], addr_of(0, rand_range(0, 1), 0, rand_range(3000, 3999),
                                       rand_range(0, 127)), 1, 5);
            longint latency;
            longint offered = now_cycle;
            send(txn);
            wait_done(txn, 20000);
            if (txn.t_done < 0) break;
            if (txn.t_addr - offered > ar_wait_worst[slot]) ar_wait_worst[slot] = txn.t_addr - offered;
            latency = txn.t_done - txn.t_addr;
            total[slot] += latency;
            if (latency > worst[slot]) worst[slot] = latency;
            if (latency > bound)
              tb_fail("test", $sformatf("port %0d read took %0d cycles from AR to RLAST, bound %0d",
                                        probe_port[slot], latency, bound));
          end
          qos_probes_done++;
        end
      join_none
    while (qos_probes_done < 2) @(posedge vif.clk);
    qos_flood_on = 0;
    wait_idle(200000);

    foreach (probe_port[k]) mean[k] = real'(total[k]) / real'(reads_each);
    $display("MEASURE qos_class port %0d high class: %0d reads, mean %0.1f max %0d cycles AR to RLAST (bound %0d), AR waited up to %0d",
             probe_port[0], reads_each, mean[0], worst[0], bound, ar_wait_worst[0]);
    $display("MEASURE qos_class port %0d low class: %0d reads, mean %0.1f max %0d cycles AR to RLAST (bound %0d), AR waited up to %0d",
             probe_port[1], reads_each, mean[1], worst[1], bound, ar_wait_worst[1]);
    if (mean[0] >= mean[1])
      tb_fail("test", $sformatf("high-class mean latency %0.1f is not below the low-class %0.1f", mean[0], mean[1]));
    if (worst[0] >= worst[1])
      tb_fail("test", $sformatf("high-class maximum latency %0d is not below the low-class %0d", worst[0], worst[1]));
    settle(200);
  endtask

  // THROUGHPUT AND LATENCY

  // Each AR is one beat but asks for the whole line through ARUSER, so one AR a cycle fills the channel
  task test_perf_one_port();
    pv_axi_txn reads[$];
    longint next_line = 0;
    longint t_start;
    longint t_stop;
    longint bytes = 0;
    int ars;
    longint beats;
    int window = 4000;
    real ratio;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    fork
      for (int c = 0; c < 6000; c++) begin
        while (mst[0].ar_queue.size() < 4) begin
          pv_axi_txn txn = make_read(0, 35'(next_line * 64), 0, 5, PV_BURST_INCR, 24'h00_00FF, 8'(next_line % 16));
          reads.push_back(txn);
          send(txn);
          next_line++;
        end
        @(posedge vif.clk);
      end
    join_none
    repeat (1000) @(posedge vif.clk);
    t_start = now_cycle;
    ars = sb.read_bursts;
    beats = rd_beat_total;
    repeat (window) @(posedge vif.clk);
    t_stop = now_cycle;
    ars = sb.read_bursts - ars;
    beats = rd_beat_total - beats;
    wait fork;
    wait_idle();
    foreach (reads[i])
      if (reads[i].t_done >= t_start && reads[i].t_done < t_stop)
        bytes += 8 * popcount8(reads[i].group_ruser[0]);
    ratio = real'(bytes) / (64.0 * real'(t_stop - t_start));
    $display("MEASURE perf_one_port sequential full-mask single-line reads, one port: %0.1f%% of 25.6 GB/s delivered (limit 90%%), %0.2f AR per cycle, %0.1f%% DFI read beats",
             100.0 * ratio, real'(ars) / real'(t_stop - t_start), 100.0 * real'(beats) / (8.0 * real'(t_stop - t_start)));
    if (ratio < 0.9) tb_fail("test", $sformatf("one-port bandwidth %0.3f of peak", ratio));
    settle(200);
  endtask

  // A short write holds every read of the rank behind tWTR, so the reads queued meanwhile become legal
  // together, and the write's length moves that instant across the four phases. RDLAT stays at 22, so
  // RDs in phases 2 and 3 of one cycle and phases 0 and 1 of the next return in one DFI cycle.
  task test_latency_b2b();
    int together[5] = '{0, 0, 0, 0, 0};
    int worst = -1;
    int lengths[4] = '{1, 3, 5, 7};
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.tccd_s = 1;
    tm.tccd_l = 1;
    tm.twtr_s = 100;
    tm.twtr_l = 100;
    tm.wm_high = 1;
    tm.wm_low = 0;
    tb_start();
    set_ports(100, 100, 0);
    for (int g = 0; g < 4; g++) do_txn(make_read(g, addr_of(0, g, 0, 40, 0), 1, 5));
    do_txn(make_read(0, addr_of(0, 0, 1, 41, 0), 1, 5));
    settle(200);
    log_reads = 1;

    for (int k = 2; k <= 4; k++)
      for (int round = 0; round < 8; round++) begin
        pv_axi_txn reads[$];
        int ends[longint];
        int wr_before = dev.wr_count;
        int waited = 0;
        int most = 0;
        int per_cycle[longint];
        int rds_together = 0;
        string text = "";
        ends.delete();
        per_cycle.delete();
        send(make_write(0, addr_of(0, 0, 1, 41, 8 * k + round), lengths[round % 4] - 1, 3));
        while (dev.wr_count == wr_before && waited < 4000) begin
          @(posedge vif.clk);
          waited++;
        end
        if (dev.wr_count == wr_before) tb_fail("test", "the write never reached the DFI");
        for (int p = 0; p < 4; p++) first_rvalid_cycle[p] = -1;
        rd_cmd_log.delete();
        rd_lanes.delete();
        for (int p = 0; p < k; p++) begin
          pv_axi_txn txn = make_read(p, addr_of(0, p, 0, 40, 1 + 8 * k + round, 8 * ((round + p) % 8)), 0, 3);
          reads.push_back(txn);
          send(txn);
        end
        wait_idle();
        repeat (20) @(posedge vif.clk);

        foreach (reads[i]) begin
          bit [28:0] line = reads[i].addr[34:6];
          longint last_pos = -1;
          longint last_cycle;
          int latency;
          foreach (rd_cmd_log[c])
            if (rd_cmd_log[c].bank == bank_of_line(line) && rd_cmd_log[c].col == line[PV_LA_COL_LSB+:PV_COL_W])
              last_pos = 2 * (rd_cmd_log[c].t + tm.rdlat) + popcount8(rd_cmd_log[c].mask) - 1;
          if (last_pos < 0) begin
            tb_fail("test", $sformatf("no RD on the DFI for %s", reads[i].describe()));
            continue;
          end
          last_cycle = last_pos / 8;
          if (!rd_lanes.exists(last_cycle) || !rd_lanes[last_cycle][last_pos % 8])
            tb_fail("test", $sformatf("no beat on dfi_rddata lane %0d in cycle %0d for %s", last_pos % 8, last_cycle,
                                      reads[i].describe()));
          latency = int'(first_rvalid_cycle[reads[i].port] - last_cycle);
          if (first_rvalid_cycle[reads[i].port] < 0 || latency > 4)
            tb_fail("test", $sformatf("port %0d RVALID %0d cycles after its last beat in cycle %0d (limit 4)",
                                      reads[i].port, latency, last_cycle));
          if (latency > worst) worst = latency;
          ends[last_cycle]++;
          text = {text, $sformatf(" p%0d:end %0d rvalid +%0d", reads[i].port, last_cycle, latency)};
        end
        foreach (ends[c]) if (ends[c] > most) most = ends[c];
        together[most]++;
        foreach (rd_cmd_log[c]) per_cycle[rd_cmd_log[c].t / 4]++;
        foreach (per_cycle[c]) if (per_cycle[c] > rds_together) rds_together = per_cycle[c];
        $display("NOTE  %0d reads, at most %0d RDs in one cycle and %0d bursts ending in one DFI cycle:%s",
                 k, rds_together, most, text);
      end
    log_reads = 0;

    $display("MEASURE latency_b2b worst last PHY beat to RVALID %0d cycles (limit 4), rounds with 2, 3 and 4 bursts ending in one DFI cycle: %0d %0d %0d",
             worst, together[2], together[3], together[4]);
    // One column command a cycle lets at most two bursts end in one DFI cycle
    if (together[2] == 0) tb_fail("test", "no round had 2 bursts ending in one DFI cycle");
    settle(200);
  endtask
