  // POWER CONTROL AND RESET CROSSING

  bit fix_on;
  bit fix_watch;
  longint fix_ack_fall = -1;
  int fix_lost, fix_early, fix_refused, fix_late_refused;   // outcomes of the accesses met by a reset

  task fix_traffic(input int write_pct, input int backlog);
    while (fix_on) begin
      for (int p = 0; p < 4; p++)
        if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < backlog) send(rand_txn(p, chance(write_pct)));
      @(posedge vif.clk);
    end
  endtask

  // Waits for a command of one opcode to a rank (any rank when negative) logged at or after nCK from
  task fix_wait_cmd(input int rank, input bit [3:0] op, input longint from, input int limit, output longint at);
    int seen = 0;
    int waited = 0;
    at = -1;
    while (seen < cmd_log.size() && cmd_log[seen].t < from) seen++;
    while (at < 0 && waited < limit) begin
      while (seen < cmd_log.size() && at < 0) begin
        if ((rank < 0 || cmd_log[seen].rank == rank) && cmd_log[seen].op == op) at = cmd_log[seen].t;
        seen++;
      end
      if (at < 0) begin
        @(posedge vif.clk);
        waited++;
      end
    end
  endtask

  // REF_EN CLEARED AROUND FORCED REFRESH

  // Every rank stays busy until the 8 x tREFI limit forces its refresh, which comes for all four at
  // once because REF_EN was set for all of them in one write. REF_EN is cleared at a different
  // distance from that point in every round and set again. The first round starts the write from the
  // first PREA it sees, the others from the cycle the previous round set REF_EN, one cycle further
  // each round, so the write lands before, among and after the PREAs and REFs of the sequence.
  task test_ref_en_clear_forced();
    int rounds = 40;
    longint enabled_at = -1;
    longint limit = 8 * 225 / 4;
    int offsets[$];
    tm.trefi = 225;
    tm.trfc = 58;
    watchdog_limit = 1500000;
    log_cmds = 1;
    tb_start();
    set_ports(90, 90, 1);
    fix_on = 1;
    fork
      fix_traffic(40, 8);
    join_none

    for (int round = 0; round < rounds; round++) begin
      longint prea;
      int offset = (round + 7 * seed) % 32 - 10;
      if (enabled_at < 0) begin
        fix_wait_cmd(-1, PV_OP_PREA, 4 * now_cycle, 4000, prea);
        if (prea < 0) tb_fail("test", "no refresh PREA under traffic");
        offset = 0;
      end else while (now_cycle < enabled_at + limit + offset) @(posedge vif.clk);

      // The device model stops its refresh checks before the core sees REF_EN low
      tm.ref_en = 0;
      reg_write(PV_REG_CTRL, tm.ctrl_value());
      offsets.push_back(offset);
      repeat (rand_range(150, 300)) @(posedge vif.clk);

      reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_REF_EN));
      enabled_at = now_cycle;
      for (int r = 0; r < 4; r++) dev.last_ref[r] = 4 * now_cycle;
      tm.ref_en = 1;
    end
    fix_on = 0;
    wait fork;
    wait_idle(200000);
    settle();

    foreach (offsets[i])
      $display("MEASURE ref_en_clear_forced round %0d: CTRL write started %0d cycles from 8 x tREFI after the last REF_EN set",
               i, offsets[i]);
    if (dev.ref_count[0] + dev.ref_count[1] + dev.ref_count[2] + dev.ref_count[3] < rounds)
      tb_fail("test", "fewer REFs than rounds");
  endtask

  // POWER-DOWN WITH REQUESTS QUEUED

  pv_axi_txn fix_reads[$];

  // Cycle of the first RD to the line of a read at or after its AR handshake, -1 when none
  function longint fix_rd_cycle(pv_axi_txn txn);
    int bank = bank_of_line(txn.addr[34:6]);
    bit [6:0] col = txn.addr[6+PV_LA_COL_LSB+:PV_COL_W];
    foreach (cmd_log[i])
      if (cmd_log[i].op == PV_OP_RD && cmd_log[i].t / 4 >= txn.t_addr && cmd_log[i].bank == bank &&
          cmd_log[i].address[PV_DA_COL_LSB+:7] == col)
        return cmd_log[i].t / 4;
    return -1;
  endfunction

  // A read opens a row of rank 0, and four one-beat reads of that row, one from each port, reach the
  // ports around the end of the idle time that follows its burst
  task fix_pd_round(input int round, input int offset, input int stagger);
    pv_axi_txn opener;
    pv_axi_txn group[$];
    longint rd_at;
    int row = 100 + round;
    opener = make_read(0, addr_of(0, 1, 2, row, 0), 0, 5, PV_BURST_INCR, 0, 8'(round));
    fix_reads.push_back(opener);
    send(opener);
    fix_wait_cmd(0, PV_OP_RD, 4 * now_cycle, 4000, rd_at);
    if (rd_at < 0) begin
      tb_fail("test", $sformatf("round %0d: the opening read got no RD", round));
      return;
    end
    while (now_cycle < rd_at / 4 + tm.pd_idle + offset - 2) @(posedge vif.clk);
    for (int p = 0; p < 4; p++) begin
      pv_axi_txn txn = make_read(p, addr_of(0, 1, 2, row, 1 + p + 4 * (round % 8)), 0, 5, PV_BURST_INCR, 0, 8'(16 + p));
      if (stagger > 0) repeat (rand_range(0, stagger)) @(posedge vif.clk);
      fix_reads.push_back(txn);
      group.push_back(txn);
      send(txn);
    end
    wait_idle();
    foreach (group[i])
      if (group[i].t_done < 0) tb_fail("test", $sformatf("round %0d: %s never completed", round, group[i].describe()));
    repeat (tm.pd_idle + 40 + rand_range(0, 40)) @(posedge vif.clk);
  endtask

  // Rounds sweep the arrival from 10 cycles before the idle end to 10 after it, then random
  // arrivals with the reads spread over a few cycles. A PDE of a rank must come at least PD_IDLE
  // cycles after the rank's last RD or WR, and never while a read of the rank is accepted and not
  // yet issued. A read accepted within 8 cycles of the PDE is excused, because the row-hit target
  // takes 6 cycles from AR to the DFI and the PDE is decided a cycle or two before it is sent.
  task test_pd_queued();
    int slack = 8;
    int pde_total = 0;
    int near_total = 0;
    int worst_gap = 1 << 30;
    tm.pd_en = 1;
    tm.pd_idle = 24;
    watchdog_limit = 1500000;
    log_cmds = 1;
    tb_start();
    set_ports(100, 100, 0);
    repeat (200) @(posedge vif.clk);

    for (int offset = -10; offset <= 10; offset++) fix_pd_round(offset + 10, offset, 0);
    for (int round = 21; round < 60; round++) fix_pd_round(round, rand_range(-12, 12), rand_range(0, 4));
    settle(500);

    // Idle time before every PDE
    foreach (cmd_log[i]) begin
      if (cmd_log[i].op != PV_OP_PDE) continue;
      pde_total++;
      for (int j = i - 1; j >= 0; j--)
        if (cmd_log[j].rank == cmd_log[i].rank && (cmd_log[j].op == PV_OP_RD || cmd_log[j].op == PV_OP_WR)) begin
          longint gap = cmd_log[i].t / 4 - cmd_log[j].t / 4;
          if (gap < worst_gap) worst_gap = int'(gap);
          if (gap < tm.pd_idle)
            tb_fail("test", $sformatf("PDE of rank %0d in cycle %0d, %0d cycles after its burst in cycle %0d, PD_IDLE %0d",
                                      cmd_log[i].rank, cmd_log[i].t / 4, gap, cmd_log[j].t / 4, tm.pd_idle));
          break;
        end
    end

    // Reads waiting across a PDE of their rank
    foreach (fix_reads[k]) begin
      pv_axi_txn txn = fix_reads[k];
      int rank = txn.addr[34:33];
      longint rd_at = fix_rd_cycle(txn);
      if (txn.t_addr < 0 || rd_at < 0) begin
        tb_fail("test", $sformatf("%s has no RD", txn.describe()));
        continue;
      end
      foreach (cmd_log[i]) begin
        longint pde_at = cmd_log[i].t / 4;
        if (cmd_log[i].op != PV_OP_PDE || cmd_log[i].rank != rank) continue;
        if (pde_at < txn.t_addr || pde_at > rd_at) continue;
        near_total++;
        if (pde_at - txn.t_addr >= slack)
          tb_fail("test", $sformatf("PDE of rank %0d in cycle %0d with a read accepted in cycle %0d and issued in cycle %0d",
                                    rank, pde_at, txn.t_addr, rd_at));
      end
    end
    $display("MEASURE pd_queued PD_IDLE %0d: %0d PDE, shortest RD or WR to PDE %0d cycles, %0d PDE between a read's AR and its RD",
             tm.pd_idle, pde_total, worst_gap, near_total);
    if (pde_total < 40) tb_fail("test", $sformatf("only %0d PDE", pde_total));
  endtask

  // SELF-REFRESH EXIT AGAINST tXS

  // The acknowledge as the bench sees it, sampled at the falling edge, belongs to the next cycle
  task fix_ack_monitor();
    bit last = 0;
    while (fix_watch) begin
      @(negedge vif.clk);
      if (last && !vif.pwr_sr_ack) fix_ack_fall = now_cycle + 1;
      last = vif.pwr_sr_ack;
    end
  endtask

  // Every tXS of the list, idle and with reads accepted in self-refresh. The acknowledge must fall
  // no earlier than the SRX of every rank plus tXS, all in nCK with the DFI phase.
  task test_sr_exit_txs();
    int values[14] = '{1, 2, 3, 4, 5, 7, 8, 9, 13, 35, 64, 70, 101, 250};
    watchdog_limit = 1500000;
    log_cmds = 1;
    tb_start();
    set_ports(100, 100, 0);
    fix_watch = 1;
    fork
      fix_ack_monitor();
    join_none

    foreach (values[v]) begin
      wait_idle();
      repeat (20) @(posedge vif.clk);
      tm.txs = values[v];
      reg_write(PV_REG_TIM5, tm.reg_value(PV_REG_TIM5));
      reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
      reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 200);

      for (int round = 0; round < 3; round++) begin
        longint release_t;
        longint srx[4];
        longint due = 0;
        int last_rank = 0;
        for (int i = 0; i < 8; i++)
          send(make_read(i % 4, addr_of(i % 4, i % 4, round, 20 + v, i), 0, 5));
        sr_enter();
        if (round > 0)
          for (int p = 0; p < 4; p++) send(make_read(p, addr_of((p + round) % 4, 2, 1, 40 + v, p), round - 1, 5));
        repeat (rand_range(20, 120)) @(posedge vif.clk);
        release_t = 4 * now_cycle;
        fix_ack_fall = -1;
        sr_exit();
        repeat (2) @(posedge vif.clk);
        for (int r = 0; r < 4; r++) begin
          fix_wait_cmd(r, PV_OP_SRX, release_t, 1, srx[r]);
          if (srx[r] < 0) begin
            tb_fail("test", $sformatf("tXS %0d: no SRX to rank %0d", tm.txs, r));
            continue;
          end
          if (srx[r] + tm.txs > due) begin
            due = srx[r] + tm.txs;
            last_rank = r;
          end
        end
        if (fix_ack_fall < 0) tb_fail("test", $sformatf("tXS %0d: no fall of pwr_sr_ack seen", tm.txs));
        else begin
          $display("MEASURE sr_exit_txs tXS %0d round %0d: SRX at %0d %0d %0d %0d nCK, acknowledge falls in cycle %0d (%0d nCK), %0d nCK after the last SRX plus tXS",
                   tm.txs, round, srx[0], srx[1], srx[2], srx[3], fix_ack_fall, 4 * fix_ack_fall, 4 * fix_ack_fall - due);
          if (4 * fix_ack_fall < due)
            tb_fail("test", $sformatf("tXS %0d: pwr_sr_ack fell in cycle %0d (%0d nCK), before SRX of rank %0d at %0d plus tXS",
                                      tm.txs, fix_ack_fall, 4 * fix_ack_fall, last_rank, srx[last_rank]));
        end
        wait_idle();
      end
    end
    fix_watch = 0;
    settle(500);
  endtask

  // SELF-REFRESH EXIT AGAINST tCKE

  // The request falls as soon as the entry is seen, so the last ranks left their SRE only a few
  // cycles before, at each tCKE up to the field's limit. Reads are queued across the exit. The
  // device model checks every SRX against tCKE from the rank's SRE.
  task test_sr_exit_tcke();
    int values[5] = '{8, 24, 40, 100, 255};
    watchdog_limit = 1500000;
    log_cmds = 1;
    tb_start();
    set_ports(100, 100, 0);

    foreach (values[v]) begin
      longint shortest = 1 << 30;
      longint sre_at[4] = '{-1, -1, -1, -1};
      int first = cmd_log.size();
      wait_idle();
      repeat (20) @(posedge vif.clk);
      tm.tcke = values[v];
      reg_write(PV_REG_TIM7, tm.reg_value(PV_REG_TIM7));
      reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
      reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 200);

      for (int round = 0; round < 2; round++) begin
        for (int i = 0; i < 8; i++)
          send(make_read(i % 4, addr_of(i % 4, i % 4, round, 60 + v, i), 0, 5));
        sr_enter();
        sr_exit();
        wait_idle();
      end

      for (int i = first; i < cmd_log.size(); i++) begin
        if (cmd_log[i].op == PV_OP_SRE) sre_at[cmd_log[i].rank] = cmd_log[i].t;
        if (cmd_log[i].op == PV_OP_SRX && sre_at[cmd_log[i].rank] >= 0 &&
            cmd_log[i].t - sre_at[cmd_log[i].rank] < shortest)
          shortest = cmd_log[i].t - sre_at[cmd_log[i].rank];
      end
      $display("MEASURE sr_exit_tcke tCKE %0d: shortest SRE to SRX %0d nCK", tm.tcke, shortest);
    end
    settle(500);
  endtask

  // RESETS AT OFFSETS TO THE OTHER CLOCK

  // Offset 0 keeps the current time step. Verilator schedules a zero delay only with --sched-zero-delay,
  // so the delay is skipped for it rather than run as #0.
  task fix_delay(input realtime delta);
    // verilator lint_off ZERODLY
    if (delta > 0) #(delta);
    // verilator lint_on ZERODLY
  endtask

  // An APB access that reports the times of its setup edge and of the edge that completed it
  task fix_apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata, output bit [31:0] rdata,
               output bit err, output bit lost, output realtime setup_at, output realtime done_at);
    int waited = 0;
    lost = 0;
    rdata = 0;
    err = 0;
    done_at = -1;
    @(negedge vif.pclk);
    vif.apb_psel = 1;
    vif.apb_penable = 0;
    vif.apb_pwrite = write;
    vif.apb_paddr = addr;
    vif.apb_pwdata = wdata;
    @(posedge vif.pclk);
    setup_at = $realtime;
    @(negedge vif.pclk);
    vif.apb_penable = 1;
    forever begin
      @(posedge vif.pclk);
      if (!vif.presetn) begin
        lost = 1;
        break;
      end
      if (vif.apb_pready) begin
        done_at = $realtime;
        rdata = vif.apb_prdata;
        err = vif.apb_pslverr;
        break;
      end
      if (++waited > 2000) begin
        tb_fail("apb", $sformatf("no PREADY for access to %03x", addr));
        break;
      end
    end
    @(negedge vif.pclk);
    vif.apb_psel = 0;
    vif.apb_penable = 0;
  endtask

  // A corrected error on a line that the random traffic never reaches, so IRQ_STAT.CE gets a new event
  task fix_ce_event(input int index);
    bit [34:0] a = addr_of(3, index % 4, 3, 300 + index % 64, 100 + index % 16);
    pv_axi_txn txn = make_read(3, a, 0, 5);
    int waited = 0;
    dev.inject(a[34:6], 1, 72'h1 << (3 + index % 50));
    send(txn);
    while (txn.t_done < 0 && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (txn.t_done < 0) tb_fail("test", "the corrected-error read never completed");
  endtask

  // Bench side of a core reset, at the present time step rather than at a clock edge
  function void fix_core_reset_now();
    vif.rst_n = 0;
    for (int r = 0; r < 4; r++) dev.ref_armed[r] = 0;
    for (int p = 0; p < 4; p++) mst[p].reset();
    sb.flush();
    phy.reset();
    dev.wr_key.delete();
    rd_en_due.delete();
    wr_en_due.delete();
  endfunction

  // presetn falls in mid-access at a step of 0.05 ns from a clk rising edge, offset 0 included, with a
  // write of QOS, a read of TIM3 or a W1C of IRQ_STAT.CE in flight. A newer CE event is raised while
  // the APB side is in reset and must survive. presetn rises at another offset, and the first access
  // after it must complete normally.
  task fix_apb_round(input int round);
    int kind = round % 3;
    bit [31:0] rdata, value;
    bit err, lost;
    realtime setup_at, done_at, drop_at;
    realtime delta = 0.05 * ((round * 7) % 50);
    realtime delta_rise = 0.05 * ((round * 13 + 21) % 50);
    bit [31:0] qos_old = 32'h10 + 32'(round);
    bit [31:0] qos_new = 32'h2000 + 32'(round);

    reg_write(PV_REG_QOS, qos_old);
    if (kind == 2) begin
      fix_ce_event(round);
      reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
    end
    repeat (rand_range(5, 40)) @(posedge vif.clk);

    fork
      case (kind)
        0: fix_apb(1, PV_REG_QOS, qos_new, rdata, err, lost, setup_at, done_at);
        1: fix_apb(0, PV_REG_TIM3, 0, rdata, err, lost, setup_at, done_at);
        default: fix_apb(1, PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, rdata, err, lost, setup_at, done_at);
      endcase
      begin
        repeat (1 + round % 3) @(posedge vif.pclk);
        @(posedge vif.clk);
        fix_delay(delta);
        vif.presetn = 0;
        drop_at = $realtime;
      end
    join
    fix_lost += lost;
    fix_early += !lost && done_at <= drop_at;
    if (!lost && done_at > drop_at && !err)
      tb_fail("test", $sformatf("APB round %0d: access completed OKAY at %0t after presetn fell at %0t", round, done_at, drop_at));
    if (!lost && !err && kind == 1 && rdata != tm.reg_value(PV_REG_TIM3))
      tb_fail("test", $sformatf("APB round %0d: TIM3 read %08x before presetn fell", round, rdata));

    // Newer event while the APB side is in reset
    if (kind == 2) fix_ce_event(round + 100);
    repeat (rand_range(2, 12)) @(posedge vif.pclk);
    if (kind == 2 && !vif.irq) tb_fail("test", $sformatf("APB round %0d: irq low in APB reset after a new CE", round));
    @(posedge vif.clk);
    fix_delay(delta_rise);
    vif.presetn = 1;

    fix_apb(0, kind == 0 ? PV_REG_QOS : kind == 1 ? PV_REG_TIM3 : PV_REG_IRQ_STAT, 0, value, err, lost, setup_at, done_at);
    if (err || lost) tb_fail("test", $sformatf("APB round %0d: first access after presetn, PSLVERR %0d, lost %0d", round, err, lost));
    else case (kind)
      0: if (value != qos_old && value != qos_new)
           tb_fail("test", $sformatf("APB round %0d: QOS %08x, expected %08x or %08x", round, value, qos_old, qos_new));
      1: if (value != tm.reg_value(PV_REG_TIM3))
           tb_fail("test", $sformatf("APB round %0d: TIM3 %08x after presetn", round, value));
      default: if (!value[PV_IRQ_CE])
           tb_fail("test", $sformatf("APB round %0d: IRQ_STAT %08x lost the CE raised after the W1C", round, value));
    endcase
    repeat (60) @(posedge vif.clk);
    if (kind == 0) begin
      reg_read(PV_REG_QOS, rdata);
      if (rdata != value) tb_fail("test", $sformatf("APB round %0d: QOS changed from %08x to %08x after the first read", round, value, rdata));
    end
    if (kind == 2) reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
    reg_expect(PV_REG_CTRL, tm.ctrl_value());
    reg_expect(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
    reg_expect(PV_REG_IRQ_EN, 32'hF);
    reg_expect(PV_REG_STATUS, 32'd1 << PV_STAT_INIT_DONE, 32'h7);
  endtask

  // rst_n falls in mid-access at a step of 0.1 ns from a pclk rising edge, offset 0 included, and
  // rises at another offset. The access in flight may complete OKAY only before the fall or, with
  // the answer that the core gave before it, within three pclk cycles after it. An access whose
  // setup edge is more than two clk and five pclk cycles after the rise must not get PSLVERR.
  task fix_core_round(input int round);
    int kind = round % 3;
    bit [31:0] rdata, value;
    bit err, lost;
    realtime setup_at, done_at, drop_at, rise_at;
    realtime delta = 0.1 * ((round * 9) % 62);
    realtime delta_rise = 0.1 * ((round * 23 + 31) % 62);
    int tries = 0;

    reg_write(PV_REG_QOS, 32'h55 + 32'(round));
    if (kind == 2) fix_ce_event(round);
    repeat (rand_range(5, 40)) @(posedge vif.clk);

    fork
      case (kind)
        0: fix_apb(1, PV_REG_QOS, 32'h3000 + 32'(round), rdata, err, lost, setup_at, done_at);
        1: fix_apb(0, PV_REG_TIM3, 0, rdata, err, lost, setup_at, done_at);
        default: fix_apb(1, PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, rdata, err, lost, setup_at, done_at);
      endcase
      begin
        repeat (1 + round % 3) @(posedge vif.pclk);
        fix_delay(delta);
        fix_on = 0;
        fix_core_reset_now();
        drop_at = $realtime;
      end
    join
    fix_early += !lost && done_at <= drop_at;
    fix_refused += !lost && err;
    if (lost) tb_fail("test", $sformatf("core round %0d: access lost without an APB reset", round));
    else if (done_at > drop_at + 3 * 6.2 && !err)
      tb_fail("test", $sformatf("core round %0d: access completed OKAY at %0t after rst_n fell at %0t", round, done_at, drop_at));
    else if (!err && kind == 1 && rdata != tm.reg_value(PV_REG_TIM3))
      tb_fail("test", $sformatf("core round %0d: TIM3 read %08x before rst_n fell", round, rdata));

    // In reset
    repeat (rand_range(4, 20)) @(posedge vif.clk);
    fix_apb(0, PV_REG_ID, 0, rdata, err, lost, setup_at, done_at);
    if (!err) tb_fail("test", $sformatf("core round %0d: read in core reset without PSLVERR", round));
    @(posedge vif.pclk);
    fix_delay(delta_rise);
    vif.rst_n = 1;
    rise_at = $realtime;

    // First accesses after the rise
    do begin
      fix_apb(0, PV_REG_ID, 0, rdata, err, lost, setup_at, done_at);
      if (!err && rdata != PV_ID_VALUE) tb_fail("test", $sformatf("core round %0d: ID read %08x after core reset", round, rdata));
      if (err && setup_at > rise_at + 5.0 + 5 * 6.2)
        tb_fail("test", $sformatf("core round %0d: PSLVERR on an access set up %0t after rst_n rose", round, setup_at - rise_at));
      fix_late_refused += err;
      tries++;
    end while (err && tries < 20);
    expect_core_reset_values();
    reg_expect(PV_REG_QOS, 0);

    program_registers();
    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
    if (kind == 2) begin
      fix_ce_event(round + 200);
      reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
    end
  endtask

  // APB resets under traffic, then core resets, each with the traffic running into it. The seed
  // shifts the random parts only, the offsets come from the round number.
  task test_reset_offsets();
    int apb_rounds = 30;
    int core_rounds = 12;
    watchdog_limit = 3000000;
    tb_start();
    set_ports(85, 85, 1);
    fix_on = 1;
    fork
      fix_traffic(40, 6);
    join_none
    for (int round = 0; round < apb_rounds; round++) fix_apb_round(round + seed);
    fix_on = 0;
    wait fork;
    wait_idle();

    for (int round = 0; round < core_rounds; round++) begin
      fix_on = 1;
      fork
        fix_traffic(40, 6);
      join_none
      fix_core_round(round + seed);
      wait fork;
    end

    // Traffic after the last reset, over lines the earlier rounds wrote
    fix_on = 1;
    fork
      fix_traffic(40, 6);
    join_none
    repeat (3000) @(posedge vif.clk);
    fix_on = 0;
    wait fork;
    wait_idle();
    settle();
    $display("MEASURE reset_offsets %0d APB and %0d core resets: %0d accesses lost to presetn, %0d done before the reset, %0d refused in it, %0d refused after rst_n rose",
             apb_rounds, core_rounds, fix_lost, fix_early, fix_refused, fix_late_refused);
  endtask
