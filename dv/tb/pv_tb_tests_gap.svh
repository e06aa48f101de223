  // INVARIANTS

  // Every RD and WR moves exactly the words of its mask. The harness checks the enables lane by lane,
  // and here the totals are held against the returned beats and the beat counters as well.
  task test_inv_beats();
    bit [31:0] value;
    tb_start();
    set_ports(85, 85, 1);
    partial_pct = 40;
    mask_pct = 40;
    filter_pct = 20;
    for (int round = 0; round < 4; round++) begin
      bit [34:0] a = addr_of(round, round, 1, 60 + round, 3 * round);
      for (int w = 0; w < 8; w += 3) dev.inject(a[34:6], w, 72'h1 << (5 * w + round));
      send(make_read(round, a, 1, 5));
      rand_traffic(150, 45);
    end
    settle(3000);
    $display("NOTE  RD mask beats %0d, returned %0d; WR mask beats %0d, at the pins %0d",
             rd_cmd_beats, rd_beat_total, wr_cmd_beats, wr_beat_total);
    if (rd_cmd_beats == 0 || wr_cmd_beats == 0) tb_fail("test", "no RD or WR on the DFI");
    if (rd_beat_total != rd_cmd_beats)
      tb_fail("test", $sformatf("%0d read beats returned for %0d in the RD masks", rd_beat_total, rd_cmd_beats));
    if (wr_beat_total != wr_cmd_beats)
      tb_fail("test", $sformatf("%0d write beats at the pins for %0d in the WR masks", wr_beat_total, wr_cmd_beats));
    reg_read(PV_REG_RD_BEATS, value);
    if (value != 32'(rd_cmd_beats)) tb_fail("test", $sformatf("RD_BEATS %0d, RD masks hold %0d", value, rd_cmd_beats));
    reg_read(PV_REG_WR_BEATS, value);
    if (value != 32'(wr_cmd_beats)) tb_fail("test", $sformatf("WR_BEATS %0d, WR masks hold %0d", value, wr_cmd_beats));
  endtask

  // Activations of every width to new rows of one rank, so the sector budget binds, not tRRD.
  // The device model fails any window over the budget; the test also asks that the window got full.
  task test_inv_act_budget();
    tm.set_act_rate();
    tm.pred_en = 0;
    tm.coal_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    for (int i = 0; i < 1600; i++) begin
      bit [7:0] mask = 8'(rand32());
      int b = rand_range(0, 15);
      if (mask == 0) mask = 8'h01;
      if (i % 3 == 0) mask = 8'h01 << rand_range(0, 7);
      send(make_read(i % 4, addr_of(seed % 4, b / 4, b % 4, rand_range(0, 4095), rand_range(0, 127)), 1, 5,
                     PV_BURST_INCR, {16'(i), mask}, 8'(i % 16)));
      if (i % 4 == 3)
        while (mst[0].ar_queue.size() > 4) @(posedge vif.clk);
    end
    wait_idle();
    $display("NOTE  most sector activations in one tFAW window: %0d of %0d", act_window_max_of(seed % 4), PV_ACT_BUDGET);
    if (act_window_max_of(seed % 4) < PV_ACT_BUDGET - 7)
      tb_fail("test", $sformatf("the window never came within one ACT of the budget, most %0d", act_window_max_of(seed % 4)));
    settle();
  endtask

  function int act_window_max_of(int rank);
    return dev.act_window_max[rank];
  endfunction

  // Every port writes and reads the same few lines with partial strobes, narrow bursts and masks,
  // so merges, forwarding, RMW and coalescing all meet on one line
  task test_inv_newest();
    tb_start();
    set_ports(80, 80, 1);
    rank_lo = seed % 4;
    rank_hi = seed % 4;
    row_span = 2;
    col_span = 2;
    partial_pct = 50;
    narrow_pct = 50;
    mask_pct = 30;
    poison_pct = 0;
    fixed_pct = 0;
    rand_traffic(1200, 50, 8);
    settle();
    $display("NOTE  bytes checked %0d", sb.checked_bytes);
    if (sb.checked_bytes < 5000) tb_fail("test", $sformatf("only %0d bytes checked", sb.checked_bytes));
  endtask

  // Traffic, idle power-down and self-refresh held from a few cycles up to beyond the refresh limit,
  // at a short tREFI. The device model fails any REF interval past 9 x tREFI outside self-refresh.
  task test_inv_ref_power();
    int waited;
    tm.pd_en = 1;
    tm.pd_idle = 8;
    tm.trefi = 200;
    tm.trfc = 40;
    tm.txs = 48;
    tm.txp = 12;
    watchdog_limit = 800000;
    tb_start();
    set_ports(100, 100, 0);
    for (int round = 0; round < 10; round++) begin
      int rank = round % 4;
      for (int i = 0; i < 40; i++) begin
        send(make_read(i % 4, addr_of(chance(70) ? rank : rand_range(0, 3), rand_range(0, 3), rand_range(0, 3),
                                      rand_range(0, 15), rand_range(0, 127)), 1, 5));
        if (chance(30)) send(make_write((i + 1) % 4, addr_of(rank, rand_range(0, 3), 0, 3, rand_range(0, 127)), 0, 5));
        repeat (rand_range(0, 40)) @(posedge vif.clk);
      end

      // Power-down, then self-refresh entered from it or under traffic
      repeat (rand_range(0, 12 * tm.trefi / 4)) @(posedge vif.clk);
      if (round % 3 == 1) send(make_read(0, addr_of(rank, 0, 0, 1, 1), 1, 5));
      vif.pwr_sr_req = 1;
      waited = 0;
      while (!vif.pwr_sr_ack && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never rose");
      repeat (rand_range(0, 12 * tm.trefi / 4)) @(posedge vif.clk);
      vif.pwr_sr_req = 0;
      waited = 0;
      while (vif.pwr_sr_ack && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never fell");
      wait_idle();
    end
    repeat (20 * tm.trefi / 4) @(posedge vif.clk);
    for (int r = 0; r < 4; r++) begin
      $display("NOTE  rank %0d: %0d REF, %0d PDE, %0d SRE, longest interval %0d nCK of %0d allowed",
               r, dev.ref_count[r], dev.pde_count[r], dev.sre_count[r], dev.ref_gap_max[r], 9 * tm.trefi);
      if (dev.pde_count[r] == 0 || dev.sre_count[r] == 0)
        tb_fail("test", $sformatf("rank %0d saw no power-down or no self-refresh", r));
      if (dev.ref_gap_max[r] > 9 * tm.trefi)
        tb_fail("test", $sformatf("rank %0d went %0d nCK between refreshes", r, dev.ref_gap_max[r]));
    end
    settle();
  endtask

  // CORNER: REFRESH DUE DURING POWER-DOWN EXIT

  // An idle rank in power-down leaves it for refresh at a steady period. That period is measured,
  // then a read is sent so that its exit lands on each cycle around the next refresh exit.
  task wait_refresh_exit(input int rank, output longint at);
    int pdx_before = dev.pdx_times[rank].size();
    int waited = 0;
    at = -1;
    while (waited < 40 * tm.trefi) begin
      @(posedge vif.clk);
      waited++;
      if (dev.pdx_times[rank].size() > pdx_before) begin
        at = dev.pdx_times[rank][$] / 4;
        return;
      end
    end
    tb_fail("test", $sformatf("rank %0d never left power-down for refresh", rank));
  endtask

  task test_corner_ref_pd_exit();
    int rank = 1 + seed % 3;
    int hits = 0;
    longint first, second, period, target;
    pv_axi_txn txn;
    tm.pd_en = 1;
    tm.pd_idle = 4;
    tm.trefi = 400;
    tm.trfc = 40;
    tm.txs = 48;
    tm.txp = 12;
    watchdog_limit = 1500000;
    tb_start();
    set_ports(100, 100, 0);
    for (int offset = -8; offset <= 8; offset++) begin
      wait_idle();
      wait_refresh_exit(rank, first);
      wait_refresh_exit(rank, second);
      period = second - first;
      target = second + period + offset;
      while (now_cycle < target - 2) @(posedge vif.clk);
      txn = make_read(0, addr_of(rank, offset & 3, 2, 30 + offset, offset & 127), 1, 5);
      send(txn);
      wait_idle();
      if (txn.t_done < 0) tb_fail("test", $sformatf("read at offset %0d never completed", offset));
      foreach (dev.pdx_times[rank][i])
        if (dev.pdx_times[rank][i] / 4 >= target - 2 && dev.pdx_times[rank][i] / 4 <= target + 2) hits++;
      $display("NOTE  offset %0d: refresh exit period %0d cycles", offset, period);
    end
    $display("NOTE  exits within two cycles of a refresh exit: %0d of 17", hits);
    if (hits == 0) tb_fail("test", "no request exit came near a refresh exit");
    settle();
  endtask

  // RESETS

  // Resets the bench's view of everything in flight, in the edge where rst_n falls
  task core_reset_assert();
    @(negedge vif.clk);
    vif.rst_n = 0;
    for (int r = 0; r < 4; r++) dev.ref_armed[r] = 0;
    for (int p = 0; p < 4; p++) mst[p].reset();
    sb.flush();
    phy.reset();
    dev.wr_key.delete();
    rd_en_due.delete();
    wr_en_due.delete();
  endtask

  // Registers and logs that a core reset must clear, after events that set them
  task expect_core_reset_values();
    bit [11:0] offsets[14] = '{PV_REG_CTRL, PV_REG_STATUS, PV_REG_IRQ_STAT, PV_REG_IRQ_EN, PV_REG_TIM0,
                               PV_REG_PWR, PV_REG_QOS, PV_REG_SCHED, PV_REG_CE_ADDR, PV_REG_CE_INFO,
                               PV_REG_CE_CNT, PV_REG_RD_BEATS, PV_REG_WR_BEATS, PV_REG_ACT_CNT1};
    bit [31:0] resets[14] = '{32'h0000_00F0, 32'h0, 32'h0, 32'h0, 32'h4A34_1616,
                              32'h0000_0040, 32'h0, 32'h0100_0820, 32'h0, 32'h0,
                              32'h0, 32'h0, 32'h0, 32'h0};
    foreach (offsets[i]) reg_expect(offsets[i], resets[i]);
    if (vif.irq) tb_fail("test", "irq high after core reset");
  endtask

  // Core reset alone, under traffic and with an APB write in flight. Every port offers a read and a
  // write through the reset and into the first cycle after it; they must wait for init and complete.
  task test_reset_core_offer();
    bit [31:0] value;
    bit err, lost;
    bit [34:0] a = addr_of(2, 1, 1, 70, 5);
    pv_axi_txn first[$];
    tb_start();
    reg_write(PV_REG_QOS, 32'h0001_2345);
    reg_write(PV_REG_PWR, 32'h0000_0123);
    dev.inject(a[34:6], 4, 72'h1 << 9);
    do_txn(make_read(0, a, 1, 5));
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
    set_ports(80, 80, 1);
    fork
      rand_traffic(400, 40);
    join_none
    repeat (1200 + 37 * (seed % 8)) @(posedge vif.clk);

    // The write is in its access phase, waiting on the crossing, when rst_n falls
    fork
      apb_access(1, PV_REG_QOS, 32'h0000_0777, value, err, lost);
      begin
        @(posedge vif.pclk);
        @(posedge vif.pclk);
        core_reset_assert();
      end
    join
    disable fork;
    for (int p = 0; p < 4; p++) mst[p].reset();
    if (!err) tb_note("test", "the APB write finished before rst_n fell");

    // In reset: APB gets PSLVERR at once, every port offers a transfer and none is taken
    apb_access(1, PV_REG_PWR, 32'h0000_0456, value, err, lost);
    if (!err) tb_fail("test", "APB write in core reset without PSLVERR");
    apb_access(0, PV_REG_ID, 0, value, err, lost);
    if (!err) tb_fail("test", "APB read in core reset without PSLVERR");
    offer_in_reset = 1;
    for (int p = 0; p < 4; p++) begin
      pv_axi_txn rd = make_read(p, addr_of(p, 2, 3, 11, p), 1, 5);
      pv_axi_txn wr = make_write(p, addr_of(p, 3, 2, 12, p), 1, 5, PV_BURST_INCR, 0, 8'(p), p % 2);
      first.push_back(rd);
      first.push_back(wr);
      send(rd);
      send(wr);
    end
    repeat (30) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1;
    @(posedge vif.clk);
    @(negedge vif.clk);
    for (int p = 0; p < 4; p++)
      if (!vif.axi_arvalid[p]) tb_fail("test", $sformatf("port %0d AR not offered in the first cycle after reset", p));
    offer_in_reset = 0;

    // The APB side may refuse for two clk and five pclk cycles, then every register reads its reset value
    apb_access(0, PV_REG_ID, 0, value, err, lost);
    if (!err && value != PV_ID_VALUE) tb_fail("test", $sformatf("ID read %08x just after core reset", value));
    repeat (4) @(posedge vif.pclk);
    expect_core_reset_values();

    program_registers();
    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
    wait_idle();
    foreach (first[i])
      if (first[i].t_done < 0) tb_fail("test", $sformatf("%s offered through reset never completed", first[i].describe()));
    foreach (first[i])
      if (first[i].is_write) send(make_read((i + 1) % 4, first[i].addr, 1, 5));
    rand_traffic(150, 40);
    wait_idle();
    settle();
  endtask

  // Core reset on an idle controller, then a write and a read offered in the cycle it ends
  task test_reset_core_idle();
    bit [31:0] value;
    pv_axi_txn wr, rd;
    tb_start();
    do_txn(make_write(1, addr_of(0, 1, 1, 9, 9), 1, 5));
    settle(500);
    core_reset_assert();
    repeat (10) @(posedge vif.clk);
    wr = make_write(3, addr_of(3, 0, 1, 9, 9), 1, 5);
    rd = make_read(2, addr_of(3, 0, 1, 9, 9), 0, 3);
    @(negedge vif.clk);
    vif.rst_n = 1;
    send(wr);
    send(rd);
    repeat (16) @(posedge vif.pclk);
    expect_core_reset_values();
    program_registers();
    run_init();
    wait_idle();
    if (wr.t_done < 0 || rd.t_done < 0) tb_fail("test", "access after core reset never completed");
    settle();
    reg_read(PV_REG_WR_BEATS, value);
    if (value != 8) tb_fail("test", $sformatf("WR_BEATS %0d after one line since reset", value));
  endtask

  // APB reset alone, several times under traffic, with a write in flight and an access in the first
  // pclk cycle after release. The core keeps its registers, counters, interrupt and traffic.
  task test_reset_apb_write();
    bit [31:0] value, count_before;
    bit err, lost;
    bit [34:0] a = addr_of(1, 2, 2, 33, 8);
    tb_start();
    dev.inject(a[34:6], 2, 72'h1 << 40);
    do_txn(make_read(0, a, 1, 5));
    if (!vif.irq) tb_fail("test", "irq low after a corrected error");
    reg_read(PV_REG_CE_CNT, count_before);
    set_ports(80, 80, 1);
    fork
      rand_traffic(600, 40);
    join_none
    for (int round = 0; round < 8; round++) begin
      bit [31:0] qos_old = 32'(round);
      bit [31:0] qos_new = 32'h100 + 32'(round);
      reg_write(PV_REG_QOS, qos_old);
      repeat (rand_range(50, 300)) @(posedge vif.clk);
      fork
        apb_access(1, PV_REG_QOS, qos_new, value, err, lost);
        begin
          repeat (1 + round % 3) @(posedge vif.pclk);
          @(negedge vif.pclk);
          vif.presetn = 0;
        end
      join
      repeat (1 + round % 4) @(posedge vif.pclk);
      if (!vif.irq) tb_fail("test", "irq fell in APB reset");
      @(negedge vif.pclk);
      vif.presetn = 1;
      apb_access(0, PV_REG_QOS, 0, value, err, lost, 1);
      if (err || lost) tb_fail("test", $sformatf("first APB read after presetn: PSLVERR %0d, lost %0d", err, lost));
      else if (value != qos_old && value != qos_new)
        tb_fail("test", $sformatf("QOS %08x after a write lost to presetn, expected %08x or %08x", value, qos_old, qos_new));
      reg_expect(PV_REG_CTRL, tm.ctrl_value());
      reg_expect(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
      reg_expect(PV_REG_STATUS, 32'd1 << PV_STAT_INIT_DONE, 32'h7);
    end
    reg_write(PV_REG_QOS, 0);
    wait fork;
    wait_idle();
    reg_read(PV_REG_CE_CNT, value);
    if (value < count_before) tb_fail("test", $sformatf("CE_CNT fell from %0d to %0d across APB resets", count_before, value));
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
    settle();
  endtask
