  // REGISTER WRITES UNDER TRAFFIC

  // Every PWR and CTRL write after bring-up, with the cycles in which its APB access started and
  // completed. The core may take the value in any cycle of that access.
  bit [11:0] live_addr[$];
  bit [31:0] live_value[$];
  longint    live_start[$];
  longint    live_done[$];

  // Power-down margins. The entry is decided exactly pd_lead cycles before the PDE reaches the DFI.
  // The rest is what the wording leaves open: whether the decision cycle itself counts as idle, and
  // the clk edge on which a pclk access is seen. A read counts as queued from pd_insert cycles after
  // its AR handshake, the row-hit latency target on an idle controller.
  int pd_lead = 3;
  int pd_count_margin = 1;
  int pd_apb_margin = 1;
  int pd_insert = 6;

  // Cycles from the pick of a scheduler command to the DFI, allowed for a command picked before a
  // CTRL write took effect
  int pick_margin = 4;

  int live_pde_total;
  int live_pde_in_write;          // PDEs decided inside the access of a PWR or CTRL write

  task live_seed_history();
    live_addr = '{PV_REG_PWR, PV_REG_CTRL};
    live_value = '{tm.reg_value(PV_REG_PWR), tm.ctrl_value()};
    live_start = '{-1, -1};
    live_done = '{-1, -1};
  endtask

  task live_write(input bit [11:0] addr, input bit [31:0] value);
    longint start;
    int waited = 0;
    @(negedge vif.pclk);
    vif.apb_psel = 1;
    vif.apb_penable = 0;
    vif.apb_pwrite = 1;
    vif.apb_paddr = addr;
    vif.apb_pwdata = value;
    @(posedge vif.pclk);
    start = now_cycle;
    @(negedge vif.pclk);
    vif.apb_penable = 1;
    do begin
      @(posedge vif.pclk);
      waited++;
    end while (!vif.apb_pready && waited < 2000);
    if (!vif.apb_pready || vif.apb_pslverr)
      tb_fail("apb", $sformatf("write of %08x to %03x: PREADY %0d, PSLVERR %0d", value, addr, vif.apb_pready, vif.apb_pslverr));
    if (addr == PV_REG_PWR || addr == PV_REG_CTRL) begin
      live_addr.push_back(addr);
      live_value.push_back(value);
      live_start.push_back(start);
      live_done.push_back(now_cycle);
      tb_note("test", $sformatf("%s %08x written from cycle %0d to %0d", addr == PV_REG_PWR ? "PWR" : "CTRL", value, start, now_cycle));
    end
    @(negedge vif.pclk);
    vif.apb_psel = 0;
    vif.apb_penable = 0;
  endtask

  // Lowest and highest value of a register field that a decision in cycle d may have used
  function void live_range(bit [11:0] addr, int lsb, int width, longint d, output int lo, output int hi,
                           output bit in_write);
    int settled = -1;
    lo = 1 << 30;
    hi = -1;
    in_write = 0;
    foreach (live_addr[i]) begin
      int value;
      if (live_addr[i] != addr) continue;
      value = int'((live_value[i] >> lsb) & ((32'd1 << width) - 1));
      if (live_done[i] < 0 || live_done[i] + pd_apb_margin < d) settled = value;
      else if (live_start[i] - pd_apb_margin <= d) begin
        in_write = 1;
        if (value < lo) lo = value;
        if (value > hi) hi = value;
      end
    end
    if (settled >= 0) begin
      if (settled < lo) lo = settled;
      if (settled > hi) hi = settled;
    end
  endfunction

  // Every PDE against its rank's last RD or WR, under each PD_IDLE its entry may have started with
  // and each PD_EN its decision may have used, and against the listed reads that were queued for its rank at the decision. A rank with no
  // burst since init has no lower bound, because its idle count may have run from reset.
  function void live_check_pde(pv_axi_txn reads[$]);
    live_pde_total = 0;
    live_pde_in_write = 0;
    foreach (cmd_log[i]) begin
      longint pde_at = cmd_log[i].t / 4;
      longint decided = pde_at - pd_lead;
      int rank = cmd_log[i].rank;
      int idle_lo, idle_hi, en_lo, en_hi;
      bit idle_moving, en_moving;
      if (cmd_log[i].op != PV_OP_PDE) continue;
      live_pde_total++;
      live_range(PV_REG_PWR, 0, 16, decided, idle_lo, idle_hi, idle_moving);
      live_range(PV_REG_CTRL, PV_CTRL_PD_EN, 1, decided, en_lo, en_hi, en_moving);
      live_pde_in_write += idle_moving || en_moving;
      if (en_hi == 0)
        tb_fail("test", $sformatf("PDE of rank %0d in cycle %0d, decided in cycle %0d with PD_EN clear", rank, pde_at, decided));
      // The entry may have started in any cycle of the idle run, with the PD_IDLE in force then
      for (int j = i - 1; j >= 0; j--)
        if (cmd_log[j].rank == rank && (cmd_log[j].op == PV_OP_RD || cmd_log[j].op == PV_OP_WR)) begin
          longint burst_at = cmd_log[j].t / 4;
          longint idle = decided - burst_at;
          bit started = 0;
          for (longint c = burst_at + 1; c <= decided && !started; c++) begin
            int start_lo, start_hi;
            bit start_moving;
            live_range(PV_REG_PWR, 0, 16, c, start_lo, start_hi, start_moving);
            started = (c - burst_at) + pd_count_margin >= start_lo;
          end
          if (!started)
            tb_fail("test", $sformatf("PDE of rank %0d in cycle %0d, decided in cycle %0d, %0d cycles after its burst in cycle %0d, PD_IDLE %0d to %0d in force",
                                      rank, pde_at, decided, idle, burst_at, idle_lo, idle_hi));
          break;
        end
    end

    foreach (reads[k]) begin
      pv_axi_txn txn = reads[k];
      int rank = txn.addr[34:33];
      longint rd_at = fix_rd_cycle(txn);
      if (txn.t_addr < 0 || rd_at < 0) begin
        tb_fail("test", $sformatf("%s has no RD", txn.describe()));
        continue;
      end
      foreach (cmd_log[i]) begin
        longint pde_at = cmd_log[i].t / 4;
        if (cmd_log[i].op != PV_OP_PDE || cmd_log[i].rank != rank) continue;
        if (pde_at - pd_lead >= txn.t_addr + pd_insert && pde_at < rd_at)
          tb_fail("test", $sformatf("PDE of rank %0d in cycle %0d with a read accepted in cycle %0d and issued in cycle %0d",
                                    rank, pde_at, txn.t_addr, rd_at));
      end
    end
  endfunction

  // Cycle of the first logged command of one opcode to a rank, -1 when none
  function longint live_find(int rank, bit [3:0] op);
    foreach (cmd_log[i])
      if (cmd_log[i].rank == rank && cmd_log[i].op == op) return cmd_log[i].t / 4;
    return -1;
  endfunction

  // PD_IDLE RAISED DURING A POWER-DOWN ENTRY

  // Rank 2 takes a read right after init and then pulls in its refreshes, so its PDE follows the
  // last pulled-in REF about 325 cycles after its burst. A read of rank 3 is sent at a seed-driven
  // distance from that REF, and PWR is written from PD_IDLE 40 to 545 five cycles after the read's
  // RD. The write then lands before, during or after the decision of rank 2's PDE.
  task test_pd_idle_raise();
    pv_axi_txn reads[$];
    pv_axi_txn probe;
    longint last_ref = -1;
    longint rd_at, pde_at, write_start, write_done;
    int seen = 0;
    int offset;
    int waited = 0;
    tm.pd_en = 1;
    tm.trfc = 60;
    tm.txs = 76;
    watchdog_limit = 600000;
    log_cmds = 1;
    tb_start();
    set_ports(100, 100, 0);
    live_seed_history();

    probe = make_read(2, addr_of(2, 1, 2, 30, 4), 0, 5);
    reads.push_back(probe);
    send(probe);
    tm.pd_idle = 40;
    live_write(PV_REG_PWR, tm.reg_value(PV_REG_PWR));

    // The REF that puts rank 2 eight refreshes ahead, the most it may pull in
    while (last_ref < 0 && waited < 4000) begin
      @(posedge vif.clk);
      waited++;
      for (; seen < cmd_log.size(); seen++)
        if (cmd_log[seen].rank == 2 && cmd_log[seen].op == PV_OP_REF && probe.t_done >= 0 &&
            dev.refs_owed(2, cmd_log[seen].t) <= -8)
          last_ref = cmd_log[seen].t / 4;
    end
    if (last_ref < 0) begin
      tb_fail("test", "rank 2 did not finish pulling in its refreshes");
      return;
    end

    offset = rand_range(20, 40);
    void'($value$plusargs("PD_RAISE_OFFSET=%d", offset));
    while (now_cycle < last_ref + offset) @(posedge vif.clk);
    probe = make_read(3, addr_of(3, 1, 2, 30, 4), 0, 5);
    reads.push_back(probe);
    send(probe);
    waited = 0;
    do begin
      @(posedge vif.clk);
      rd_at = live_find(3, PV_OP_RD);
    end while (rd_at < 0 && ++waited < 2000);
    if (rd_at < 0) begin
      tb_fail("test", "the read of rank 3 got no RD");
      return;
    end
    while (now_cycle < rd_at + 5) @(posedge vif.clk);
    tm.pd_idle = 545;
    live_write(PV_REG_PWR, tm.reg_value(PV_REG_PWR));
    write_start = live_start[$];
    write_done = live_done[$];

    repeat (1500) @(posedge vif.clk);
    wait_idle();
    settle(500);
    live_check_pde(reads);

    pde_at = -1;
    for (int i = 0; i < cmd_log.size(); i++)
      if (cmd_log[i].rank == 2 && cmd_log[i].op == PV_OP_PDE && cmd_log[i].t / 4 > last_ref) begin
        pde_at = cmd_log[i].t / 4;
        break;
      end
    $display("MEASURE pd_idle_raise offset %0d: rank 2 burst in cycle %0d, last REF %0d, PDE %0d (decided %0d); rank 3 AR %0d RD %0d; PWR write %0d to %0d",
             offset, fix_rd_cycle(reads[0]), last_ref, pde_at, pde_at - pd_lead, reads[1].t_addr, rd_at, write_start, write_done);
    $display("MEASURE pd_idle_raise %0d PDE, %0d decided inside a PWR or CTRL access", live_pde_total, live_pde_in_write);
    if (pde_at < 0) tb_fail("test", "rank 2 never entered power-down after its refreshes");
  endtask

  // RANDOM REGISTER WRITES UNDER TRAFFIC

  bit       live_on;
  pv_timing live_set;             // timing set active in the core
  int       live_pwr_writes, live_ctrl_writes, live_sched_writes, live_qos_writes;
  int       live_updates, live_sr_rounds, live_ref_toggles, live_pd_toggles;

  // Busy spells on a random range of ranks, with quiet gaps so idle ranks reach power-down
  task live_traffic();
    while (live_on) begin
      int busy = rand_range(100, 1200);
      int backlog = rand_range(1, 6);
      rank_lo = rand_range(0, 3);
      rank_hi = rand_range(rank_lo, 3);
      for (int c = 0; c < busy && live_on; c++) begin
        for (int p = 0; p < 4; p++)
          if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < backlog) send(rand_txn(p, chance(40)));
        @(posedge vif.clk);
      end
      repeat (rand_range(0, 1000)) @(posedge vif.clk);
    end
  endtask

  // The acknowledge must fall no earlier than the last SRX plus tXS. An exit that meets an update is
  // held to the smaller of the two tXS values, as a pair of commands would be.
  task live_self_refresh();
    while (live_on) begin
      longint release_t, due;
      longint srx[4];
      int txs_release;
      repeat (rand_range(1500, 5000)) @(posedge vif.clk);
      if (!live_on) break;
      sr_enter();
      repeat (rand_range(20, 400)) @(posedge vif.clk);
      release_t = 4 * now_cycle;
      txs_release = tm.txs;
      fix_ack_fall = -1;
      sr_exit();
      repeat (2) @(posedge vif.clk);
      due = 0;
      for (int r = 0; r < 4; r++) begin
        fix_wait_cmd(r, PV_OP_SRX, release_t, 1, srx[r]);
        if (srx[r] < 0) tb_fail("test", $sformatf("no SRX to rank %0d after the release in cycle %0d", r, release_t / 4));
        else if (srx[r] + live_min(txs_release, tm.txs) > due) due = srx[r] + live_min(txs_release, tm.txs);
      end
      tb_note("test", $sformatf("pwr_sr_ack fell in cycle %0d, last SRX plus tXS at %0d nCK", fix_ack_fall, due));
      if (fix_ack_fall < 0) tb_fail("test", "no fall of pwr_sr_ack seen");
      else if (4 * fix_ack_fall < due)
        tb_fail("test", $sformatf("pwr_sr_ack fell in cycle %0d (%0d nCK), before the last SRX plus tXS at %0d nCK",
                                  fix_ack_fall, 4 * fix_ack_fall, due));
      live_sr_rounds++;
    end
  endtask

  // Random legal set. CL, CWL and the latencies stay as initialized, and tREFI and tZQ stay fixed,
  // so tRFC is kept low enough for the refresh condition on tREFI.
  function pv_timing live_timing();
    pv_timing next = new();
    next.copy(live_set);
    next.trcd = rand_range(2, 40);
    next.trp = rand_range(2, 40);
    next.tras = rand_range(next.trcd + 2, next.trcd + 40);
    next.trc = next.tras + next.trp + rand_range(0, 8);
    next.trrd_s = rand_range(1, 8);
    next.trrd_l = rand_range(next.trrd_s, 12);
    next.tfaw = rand_range(1, 64);
    next.trtp = rand_range(1, 16);
    next.twr = rand_range(1, 30);
    next.tccd_s = rand_range(1, 8);
    next.tccd_l = rand_range(next.tccd_s, 12);
    next.twtr_s = rand_range(1, 8);
    next.twtr_l = rand_range(next.twtr_s, 16);
    next.trtw = rand_range(1, 8);
    next.trtrs = rand_range(1, 6);
    next.trfc = rand_range(8, 200);
    while (next.lowest_refi() > next.trefi && next.trfc > 8) next.trfc -= 8;
    next.txs = next.trfc + rand_range(8, 32);
    next.txp = rand_range(1, 16);
    next.tcke = rand_range(1, 16);
    return next;
  endfunction

  function int live_min(int a, int b);
    return a < b ? a : b;
  endfunction

  // The harness moves tm over in the cycle in which the active set takes the update, and the device
  // model holds a pair across it to the smaller of the two values
  task live_update();
    pv_timing next = live_timing();
    bit [11:0] offsets[6] = '{PV_REG_TIM0, PV_REG_TIM1, PV_REG_TIM2, PV_REG_TIM3, PV_REG_TIM5, PV_REG_TIM7};
    bit copied;
    foreach (offsets[i]) live_write(offsets[i], next.reg_value(offsets[i]));
    tb_note("test", $sformatf("update to tRCD %0d tRP %0d tRAS %0d tRFC %0d tXS %0d tXP %0d tCKE %0d, from tRFC %0d tXS %0d tXP %0d tCKE %0d",
                              next.trcd, next.trp, next.tras, next.trfc, next.txs, next.txp, next.tcke,
                              live_set.trfc, live_set.txs, live_set.txp, live_set.tcke));
    timing_next = next;
    live_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    upd_wait_copy(copied);
    if (!copied) begin
      tb_fail("test", $sformatf("update %0d never reached the active set", live_updates));
      tm.copy(next);
    end
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 400);
    live_set = next;
    live_updates++;
  endtask

  task live_ctrl();
    bit ref_was = tm.ref_en;
    bit pd_was = tm.pd_en;
    bit fullrow_was = tm.fullrow;
    bit fullrow = chance(20);
    bit ref_en = chance(15) ? !ref_was : ref_was;
    bit [31:0] value;
    tm.pred_en = chance(60);
    tm.coal_en = chance(60);
    tm.scrub_en = chance(60);
    if (chance(30)) tm.pd_en = !tm.pd_en;
    live_pd_toggles += tm.pd_en != pd_was;
    live_ref_toggles += ref_en != ref_was;

    // The device model holds every PRE to 0xFF only once the PREs picked before the write are out.
    // Its refresh checks stop before the core sees REF_EN low and restart from the write that sets it.
    tm.fullrow = fullrow && fullrow_was;
    tm.ref_en = ref_en && ref_was;
    value = tm.ctrl_value() | (32'(fullrow) << PV_CTRL_FULLROW) | (32'(ref_en) << PV_CTRL_REF_EN);
    live_write(PV_REG_CTRL, value);
    if (ref_en && !ref_was) begin
      for (int r = 0; r < 4; r++) dev.last_ref[r] = 4 * now_cycle;
      tm.ref_en = 1;
    end
    repeat (pick_margin) @(posedge vif.clk);
    tm.fullrow = fullrow;
    live_ctrl_writes++;
  endtask

  task live_registers();
    while (live_on) begin
      int pick = rand_range(0, 99);
      repeat (rand_range(20, 400)) @(posedge vif.clk);
      if (!live_on) break;
      if (pick < 35) begin
        int kind = rand_range(0, 9);
        tm.pd_idle = kind < 6 ? rand_range(1, 64) : kind < 9 ? rand_range(65, 600) : rand_range(601, 4000);
        live_write(PV_REG_PWR, tm.reg_value(PV_REG_PWR));
        live_pwr_writes++;
      end else if (pick < 55) begin
        tm.age_cap = chance(30) ? rand_range(8, 64) : rand_range(65, 1023);
        tm.wm_high = rand_range(2, 48);
        tm.wm_low = rand_range(0, tm.wm_high - 1);
        live_write(PV_REG_SCHED, tm.reg_value(PV_REG_SCHED));
        live_sched_writes++;
      end else if (pick < 65) begin
        for (int p = 0; p < 4; p++) tm.prio[p] = rand_range(0, 15);
        tm.class_thr = rand_range(0, 15);
        live_write(PV_REG_QOS, tm.reg_value(PV_REG_QOS));
        live_qos_writes++;
      end else if (pick < 85) live_ctrl();
      else live_update();
    end
  endtask

  // PWR, SCHED, QOS, CTRL and the timing set with UPDATE are rewritten at random times under mixed
  // traffic, power-down, refresh and self-refresh. The reference model checks every read, the device
  // model every command, and every PDE is checked against the PD_IDLE and PD_EN it may have used.
  task test_reg_live_rand();
    pv_axi_txn none[$];
    int cycles = 40000;
    void'($value$plusargs("LIVE_CYCLES=%d", cycles));
    tm.pd_en = 1;
    tm.ref_en = 1;
    tm.pd_idle = rand_range(4, 64);
    tm.trefi = 800;
    tm.trfc = 120;
    tm.txs = 136;
    tm.set_latency(seed % 2, (seed / 2) % 2);
    watchdog_limit = 4 * cycles + 400000;
    log_cmds = 1;
    tb_start();
    live_set = new();
    live_set.copy(tm);
    live_seed_history();
    set_ports(85, 85, 2);

    live_on = 1;
    fix_watch = 1;
    fork
      fix_ack_monitor();
    join_none
    fork
      live_traffic();
      live_self_refresh();
      live_registers();
      begin
        repeat (cycles) @(posedge vif.clk);
        live_on = 0;
      end
    join
    fix_watch = 0;
    wait fork;
    wait_idle(200000);
    settle();
    live_check_pde(none);

    $display("MEASURE reg_live_rand %0d cycles: %0d PWR, %0d CTRL (%0d PD_EN and %0d REF_EN changes), %0d SCHED, %0d QOS writes, %0d updates, %0d self-refresh rounds",
             cycles, live_pwr_writes, live_ctrl_writes, live_pd_toggles, live_ref_toggles, live_sched_writes,
             live_qos_writes, live_updates, live_sr_rounds);
    $display("MEASURE reg_live_rand %0d PDE, %0d decided inside a PWR or CTRL access, %0d REF, %0d SRE",
             live_pde_total, live_pde_in_write, gate_ref_total(), dev.sre_count[0] + dev.sre_count[1] + dev.sre_count[2] + dev.sre_count[3]);
    if (live_pde_total < 20) tb_fail("test", $sformatf("only %0d PDE", live_pde_total));
    if (live_updates == 0 || live_sr_rounds == 0) tb_fail("test", "no update or no self-refresh round ran");
  endtask
