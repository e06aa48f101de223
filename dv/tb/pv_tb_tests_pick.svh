  // PICK ORDER, AGE CAP AND ACTIVATION GUARD
  // Members rather than locals, because forked feeders read them while the test body changes them
  bit        pick_feed_on;
  bit [34:0] pick_written[$];
  pv_axi_txn pick_writes[$];

  // Counts the read waiting on the AR channel as well as those accepted
  function int reads_in_flight(int port);
    return mst[port].ar_queue.size() + (mst[port].ar_valid ? 1 : 0) + sb.open_reads_of(port);
  endfunction

  // Sector activations of a rank with ACT times in (t - tFAW, t], from the device's ACT log
  function int window_sectors(int rank, longint t);
    int sectors = 0;
    foreach (dev.act_log_time[i])
      if (dev.act_log_bank[i] / 16 == rank && dev.act_log_time[i] > t - tm.tfaw && dev.act_log_time[i] <= t)
        sectors += popcount8(dev.act_log_sectors[i]);
    return sectors;
  endfunction

  // First ACT to the bank and row of an address from cycle after on, in nCK, or -1
  function longint act_time_of(bit [34:0] addr, longint after, output int sectors);
    int bank = bank_of_line(addr[34:6]);
    bit [15:0] row = addr[6+PV_LA_ROW_LSB+:PV_ROW_W];
    sectors = 0;
    foreach (dev.act_log_time[i])
      if (dev.act_log_bank[i] == bank && dev.act_log_row[i] == row && dev.act_log_time[i] >= 4 * after) begin
        sectors = popcount8(dev.act_log_sectors[i]);
        return dev.act_log_time[i];
      end
    return -1;
  endfunction

  // Longest time between consecutive ACTs of a rank over the pairs that overlap [from, to], in nCK.
  // A rank with no ACT since the last one counts up to now.
  function longint act_gap_max(int rank, longint from, longint to);
    longint last = -1;
    longint gap = 0;
    foreach (dev.act_log_time[i]) begin
      longint t = dev.act_log_time[i];
      if (dev.act_log_bank[i] / 16 != rank) continue;
      if (last > to) return gap;
      if (last >= 0 && t >= from && t - last > gap) gap = t - last;
      last = t;
    end
    if (last < 0) last = from;
    if (last <= to && 4 * now_cycle - last > gap) gap = 4 * now_cycle - last;
    return gap;
  endfunction

  // Rank 0's window at a probe's cap, known only when the probe's ACT came after it
  function string cap_note(longint t_cap, longint t_act);
    if (t_act >= 0 && t_act / 4 <= t_cap) return "ACT before the cap";
    return $sformatf("window %0d sectors at the cap", window_sectors(0, 4 * t_cap));
  endfunction

  // First column command to a line from cycle after on, or -1
  function longint column_cycle_of(bit [34:0] addr, bit is_read, longint after);
    foreach (burst_log[i])
      if (burst_log[i].line == addr[34:6] && burst_log[i].is_read == is_read && burst_log[i].cycle >= after)
        return burst_log[i].cycle;
    return -1;
  endfunction

  // Writes known to be in the write queue in a cycle: B taken and no WR on the DFI yet
  function int writes_queued(pv_axi_txn writes[$], longint wr_cycle[$], longint cycle);
    int count = 0;
    foreach (writes[i])
      if (writes[i].t_done >= 0 && writes[i].t_done <= cycle && (wr_cycle[i] < 0 || wr_cycle[i] > cycle)) count++;
    return count;
  endfunction

  function int write_commands_between(longint from, longint to);
    int count = 0;
    foreach (burst_log[i])
      if (!burst_log[i].is_read && burst_log[i].cycle >= from && burst_log[i].cycle < to) count++;
    return count;
  endfunction

  // Single-line reads to new rows of banks lo to hi of one rank, at most depth in flight on the port.
  // Bank numbers are bg * 4 + ba within the rank.
  task miss_feeder(input int port, input int rank, input int lo, input int hi, input int depth,
                   input bit [7:0] mask, input int row_base);
    int count = 0;
    while (pick_feed_on) begin
      if (reads_in_flight(port) < depth) begin
        int bank = lo + count % (hi - lo + 1);
        bit [7:0] demand = (mask == 8'h0F && count % 2 == 1) ? 8'hF0 : mask;
        int offset = demand[0] ? 0 : 32;
        send(make_read(port, addr_of(rank, bank / 4, bank % 4, row_base + count, rand_range(0, 127), offset), 0, 5,
                       PV_BURST_INCR, {16'd0, demand}, 8'(count % 8)));
        count++;
      end
      @(posedge vif.clk);
    end
  endtask

  // Reads to new rows spread over the sixteen banks of ranks 1 to 3
  task other_rank_feeder(input int port, input int depth, input int row_base);
    int count = 0;
    while (pick_feed_on) begin
      if (reads_in_flight(port) < depth) begin
        int rank = 1 + count % 3;
        int bank = (count / 3) % 16;
        send(make_read(port, addr_of(rank, bank / 4, bank % 4, row_base + count, rand_range(0, 127)), 0, 5,
                       PV_BURST_INCR, {16'd0, 8'hFF}, 8'(count % 8)));
        count++;
      end
      @(posedge vif.clk);
    end
  endtask

  // Full-line writes to one row in each of banks lo to hi of rank 0, with a backlog of four bursts
  task write_flood(input int port, input int lo, input int hi, input int row_base);
    int count = 0;
    while (pick_feed_on) begin
      if (mst[port].aw_queue.size() < 4) begin
        int bank = rand_range(lo, hi);
        pv_axi_txn txn = make_write(port, addr_of(0, bank / 4, bank % 4, row_base + bank, rand_range(0, 127)), 1, 5,
                                    PV_BURST_INCR, 0, 8'(count % 8));
        send(txn);
        pick_writes.push_back(txn);
        count++;
      end
      @(posedge vif.clk);
    end
  endtask

  // GUARD IN WRITE MODE

  // Ports 1 and 2 keep rank 0's window full with high-class 8-sector reads to new rows. Each probe
  // read on port 0 goes to a new row of bank 15 and waits for the window until it reaches the age
  // cap. Port 3 writes to new rows of rank 0, one below WM_HIGH, from 30 cycles after the probe to
  // 60 cycles ahead of it, so they reach their own cap around the probe's. Three more writes push
  // the queue past WM_HIGH just after the probe's cap. The bound is that of the specification for
  // a single outstanding read, and every write must complete. A probe counts as the case under
  // test when a capped write to rank 0 is queued while the probe, past its cap and refused by a
  // full window, waits for its ACT, and at least WM_HIGH writes are queued meanwhile, which puts
  // the scheduler in write mode. The queue count is a lower bound from the ports and the DFI:
  // writes whose B was taken and whose WR has not yet been issued.
  task test_pick_guard_write_mode();
    int probes = 16;
    int bound;
    int held = 0;
    int capped_meet = 0;
    int write_mode = 0;
    int wr_during = 0;
    pv_axi_txn sent[$];
    int write_row = 20000;
    longint worst = 0;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.tfaw = 200;
    tm.age_cap = 96;
    tm.wm_high = 8;
    tm.wm_low = 2;
    tm.prio = '{0, 15, 15, 0};
    tm.class_thr = 8;
    bound = 4 * tm.age_cap;
    hang_limit = 5000;
    watchdog_limit = 200000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    pick_feed_on = 1;
    fork
      miss_feeder(1, 0, 0, 5, 3, 8'hFF, 1000);
      miss_feeder(2, 0, 6, 11, 3, 8'hFF, 3000);
    join_none
    repeat (400) @(posedge vif.clk);

    for (int k = 0; k < probes; k++) begin
      int lead = 6 * k - 30;
      bit [34:0] addr = addr_of(0, 3, 3, 5000 + k, 9);
      pv_axi_txn probe = make_read(0, addr, 0, 5, PV_BURST_INCR, {16'd0, 8'hFF}, 8'h00);
      pv_axi_txn last_write;
      pv_axi_txn batch[$];
      longint latency;
      longint t_cap;
      longint t_act;
      int sectors;
      int full_at_cap;
      int writes;
      int queued_max = 0;
      bit meet = 0;

      // Writes below the watermark and the probe, in either order
      if (lead < 0) send(probe);
      repeat (lead < 0 ? -lead : 0) @(posedge vif.clk);
      for (int i = 0; i < tm.wm_high - 1; i++) begin
        int bank = write_row % 15;
        last_write = make_write(3, addr_of(0, bank / 4, bank % 4, write_row, rand_range(0, 127)), 1, 5);
        send(last_write);
        batch.push_back(last_write);
        sent.push_back(last_write);
        write_row++;
      end
      repeat (lead > 0 ? lead : 0) @(posedge vif.clk);
      if (lead >= 0) send(probe);
      wait_accepted(probe, 2000);
      if (probe.t_addr < 0) break;

      // Past the watermark once the probe has reached its cap
      while (now_cycle < probe.t_addr + tm.age_cap + 4) @(posedge vif.clk);
      for (int i = 0; i < 3; i++) begin
        int bank = write_row % 15;
        last_write = make_write(3, addr_of(0, bank / 4, bank % 4, write_row, rand_range(0, 127)), 1, 5);
        send(last_write);
        batch.push_back(last_write);
        sent.push_back(last_write);
        write_row++;
      end

      wait_done(probe, 10 * bound);
      if (probe.t_done < 0) break;
      latency = probe.t_done - probe.t_addr;
      if (latency > worst) worst = latency;
      if (latency > bound)
        tb_fail("test", $sformatf("probe %0d (write lead %0d cycles) took %0d cycles from AR to RLAST, bound %0d",
                                  k, lead, latency, bound));

      // Whether the window refused the probe at its cap, and what was written meanwhile
      t_cap = probe.t_addr + tm.age_cap;
      t_act = act_time_of(addr, probe.t_addr, sectors);
      full_at_cap = window_sectors(0, 4 * t_cap) + 8 > PV_ACT_BUDGET;
      writes = t_act < 0 ? 0 : write_commands_between(t_cap, t_act / 4);
      if (t_act < 0) tb_fail("test", $sformatf("probe %0d has no ACT to its row on the DFI", k));
      else begin
        if (sectors != 8) tb_fail("test", $sformatf("probe %0d ACT opened %0d sectors, expected 8", k, sectors));
        if (t_act / 4 > t_cap && full_at_cap) begin
          held++;
          wr_during += writes;

          // A write past its cap and not yet written while the probe waited
          foreach (batch[i]) begin
            longint capped = batch[i].t_addr + tm.age_cap;
            longint written = column_cycle_of(batch[i].addr, 0, batch[i].t_addr);
            if (batch[i].t_addr >= 0 && (capped > t_cap ? capped : t_cap) < (written >= 0 && written < t_act / 4 ? written : t_act / 4))
              meet = 1;
          end
          capped_meet += meet;

          // Writes queued while the probe waited
          foreach (batch[i]) wait_done(batch[i], 10 * bound);
          begin
            longint wr_cycle[$];
            foreach (sent[i]) wr_cycle.push_back(column_cycle_of(sent[i].addr, 0, sent[i].t_addr));
            for (longint c = t_cap; c <= t_act / 4; c++) begin
              int queued = writes_queued(sent, wr_cycle, c);
              if (queued > queued_max) queued_max = queued;
            end
          end
          if (meet && queued_max >= tm.wm_high) write_mode++;
        end
      end
      $display("NOTE  probe %0d: write lead %0d cycles, ACT %0d and RLAST %0d cycles after AR, %s, %0d WR meanwhile, capped write waiting %0d, up to %0d writes queued",
               k, lead, t_act < 0 ? -1 : t_act / 4 - probe.t_addr, latency, cap_note(t_cap, t_act), writes, meet, queued_max);

      foreach (batch[i]) wait_done(batch[i], 10 * bound);
      repeat (rand_range(50, 150)) @(posedge vif.clk);
    end

    pick_feed_on = 0;
    wait_idle();
    foreach (sent[i])
      if (sent[i].t_done < 0) tb_fail("test", $sformatf("write %0d to %09x never completed", i, sent[i].addr));
    $display("MEASURE pick_guard_write_mode %0d probes, worst AR to RLAST %0d cycles (bound %0d), %0d held by a full window past the cap, %0d of them with a capped write to rank 0 queued, %0d of those with WM_HIGH writes queued, %0d WR issued while they were held, %0d writes completed",
             probes, worst, bound, held, capped_meet, write_mode, wr_during, sent.size());
    if (capped_meet == 0)
      tb_fail("test", "no probe met a capped write while held by a full window past its cap, so the case was not reached");
    if (write_mode == 0)
      tb_fail("test", "no held probe saw WM_HIGH writes queued with a capped write among them, so write mode was not reached");
    settle(500);
  endtask

  // CAPPED READS AND WRITES TAKE TURNS

  // Ports 0 to 2 flood open rows in bank groups 1 to 3 of rank 0 with full-line writes. They arrive
  // at 1.5 lines a cycle and the data bus drains one, so the write queue stays full, a write can
  // issue in nearly every cycle and every write passes the small age cap. Port 3 keeps one
  // full-line read outstanding to a row of bank group 0, which no write touches, so every read hits.
  // The bound is the specification's 4 x AGE_CAP from AR to RLAST for a single outstanding read.
  // It holds here because no other read is queued, so once capped the read waits for at most
  // one capped write by the turn rule, then the write-to-read turnaround and its own burst. A read
  // counts as the case under test when its RD came after its cap while a capped write (B taken
  // more than AGE_CAP cycles before) was still waiting for its WR.
  task test_pick_capped_turns();
    int reads = 150;
    int bound;
    int capped_writes = 0;
    int drained = 0;
    int wr_during = 0;
    int met = 0;
    longint write_wr[$];
    longint worst = 0;
    longint total = 0;
    pv_axi_txn probes[$];
    longint ar_wait_worst = 0;
    longint write_wait_worst = 0;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.age_cap = 16;
    bound = 4 * tm.age_cap;
    hang_limit = 5000;
    watchdog_limit = 300000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);

    // Data for the probe row, which also opens it
    for (int col = 0; col < 16; col++) send(make_write(3, addr_of(0, 0, 0, 77, col), 1, 5));
    wait_idle();
    do_txn(make_read(3, addr_of(0, 0, 0, 77, 0), 1, 5));
    settle(300);

    pick_feed_on = 1;
    fork
      write_flood(0, 4, 15, 200);
      write_flood(1, 4, 15, 200);
      write_flood(2, 4, 15, 200);
    join_none
    repeat (1500) @(posedge vif.clk);

    for (int i = 0; i < reads; i++) begin
      pv_axi_txn txn = make_read(3, addr_of(0, 0, 0, 77, i % 16), 1, 5, PV_BURST_INCR, 0, 8'(i % 4));
      longint offered = now_cycle;
      longint latency;
      send(txn);
      probes.push_back(txn);
      wait_done(txn, 10 * bound);
      if (txn.t_done < 0) break;
      if (txn.t_addr - offered > ar_wait_worst) ar_wait_worst = txn.t_addr - offered;
      latency = txn.t_done - txn.t_addr;
      total += latency;
      if (latency > worst) worst = latency;
      wr_during += write_commands_between(txn.t_addr, txn.t_done);
      if (latency > bound)
        tb_fail("test", $sformatf("read %0d took %0d cycles from AR to RLAST under capped writes, bound %0d", i, latency, bound));
    end
    pick_feed_on = 0;
    wait_idle(400000);

    // Queue time of the writes, from B (every line inserted) to their WR on the DFI
    foreach (pick_writes[i]) write_wr.push_back(column_cycle_of(pick_writes[i].addr, 0, pick_writes[i].t_addr));
    foreach (pick_writes[i]) begin
      longint wr = write_wr[i];
      if (wr < 0 || pick_writes[i].t_done < 0) continue;
      drained++;
      if (wr - pick_writes[i].t_done > tm.age_cap) capped_writes++;
      if (wr - pick_writes[i].t_done > write_wait_worst) write_wait_worst = wr - pick_writes[i].t_done;
    end
    // Reads issued past their cap with a capped write waiting
    foreach (probes[i]) begin
      longint rd = column_cycle_of(probes[i].addr, 1, probes[i].t_addr);
      if (rd < 0 || rd <= probes[i].t_addr + tm.age_cap + 6) continue;
      foreach (pick_writes[j]) begin
        longint wr = write_wr[j];
        if (pick_writes[j].t_done >= 0 && pick_writes[j].t_done + tm.age_cap < rd && (wr < 0 || wr > rd)) begin
          met++;
          break;
        end
      end
    end
    $display("MEASURE pick_capped_turns %0d row-hit reads under a write flood: mean %0.1f, worst %0d cycles AR to RLAST (bound %0d), AR waited up to %0d, %0d issued past their cap with a capped write waiting",
             reads, real'(total) / real'(reads), worst, bound, ar_wait_worst, met);
    if (met == 0) tb_fail("test", "no read issued past its cap while a capped write waited, so the case was not reached");
    $display("MEASURE pick_capped_turns %0d writes drained, %0d waited past the age cap of %0d from B to WR, longest %0d cycles, %0d WR during the reads",
             drained, capped_writes, tm.age_cap, write_wait_worst, wr_during);
    if (capped_writes == 0) tb_fail("test", "no write waited past the age cap, so capped reads never met capped writes");
    settle(500);
  endtask

  // 8-SECTOR ACT BEHIND 4-SECTOR ACTS

  // Ports 1 and 2 keep twelve 4-sector reads to new rows of rank 0 in flight, which fills its
  // window without any of them reaching the age cap. Port 3 keeps nine full-mask reads in flight to
  // ranks 1 to 3. Each probe on port 0 is an 8-sector read to a new row of bank group 3 of rank 0.
  // Its ACT must be on the DFI within AGE_CAP + ceil(tFAW / 4) + 8 cycles of its AR handshake. The
  // 8 cycles are the 6 of the idle AR-to-command path, one for the guard to follow the refusal
  // and one for an ACT admitted in that cycle. While a probe is held past its cap, ranks 1 to 3
  // must each see an ACT in every tFAW, counted between consecutive ACTs of the rank.
  task test_pick_wide_act_guard();
    int probes = 10;
    int act_bound;
    int bound;
    int held = 0;
    longint worst_act = 0;
    longint worst = 0;
    longint worst_gap[4] = '{0, 0, 0, 0};
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.tfaw = 160;
    tm.age_cap = 128;
    act_bound = tm.age_cap + (tm.tfaw + 3) / 4 + 8;
    bound = 4 * tm.age_cap;
    hang_limit = 5000;
    watchdog_limit = 200000;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    pick_feed_on = 1;
    fork
      miss_feeder(1, 0, 0, 5, 6, 8'h0F, 1000);
      miss_feeder(2, 0, 6, 11, 6, 8'h0F, 3000);
      other_rank_feeder(3, 9, 1000);
    join_none
    repeat (500) @(posedge vif.clk);

    for (int k = 0; k < probes; k++) begin
      bit [34:0] addr = addr_of(0, 3, k % 4, 6000 + k, 17);
      pv_axi_txn probe = make_read(0, addr, 0, 5, PV_BURST_INCR, {16'd0, 8'hFF}, 8'h00);
      longint t_cap;
      longint t_act;
      longint wait_act;
      int sectors;
      send(probe);
      wait_done(probe, 10 * bound);
      if (probe.t_done < 0) break;
      if (probe.t_done - probe.t_addr > worst) worst = probe.t_done - probe.t_addr;
      if (probe.t_done - probe.t_addr > bound)
        tb_fail("test", $sformatf("probe %0d took %0d cycles from AR to RLAST, bound %0d", k, probe.t_done - probe.t_addr, bound));

      t_cap = probe.t_addr + tm.age_cap;
      t_act = act_time_of(addr, probe.t_addr, sectors);
      if (t_act < 0) begin
        tb_fail("test", $sformatf("probe %0d has no ACT to its row on the DFI", k));
        continue;
      end
      wait_act = t_act / 4 - probe.t_addr;
      if (wait_act > worst_act) worst_act = wait_act;
      if (sectors != 8) tb_fail("test", $sformatf("probe %0d ACT opened %0d sectors, expected 8", k, sectors));
      if (wait_act > act_bound)
        tb_fail("test", $sformatf("probe %0d 8-sector ACT came %0d cycles after its AR, bound %0d", k, wait_act, act_bound));

      // Other ranks while the probe was held
      if (t_act / 4 > t_cap) begin
        if (window_sectors(0, 4 * t_cap) + 8 > PV_ACT_BUDGET) held++;
        for (int r = 1; r < 4; r++) begin
          longint gap = act_gap_max(r, 4 * t_cap, t_act);
          if (gap > worst_gap[r]) worst_gap[r] = gap;
          if (gap > tm.tfaw)
            tb_fail("test", $sformatf("probe %0d held rank 0 and rank %0d had no ACT for %0d nCK, limit %0d",
                                      k, r, gap, tm.tfaw));
        end
      end
      $display("NOTE  probe %0d: ACT %0d and RLAST %0d cycles after AR, %s",
               k, wait_act, probe.t_done - probe.t_addr, cap_note(t_cap, t_act));
      repeat (rand_range(50, 150)) @(posedge vif.clk);
    end

    pick_feed_on = 0;
    wait_idle();
    $display("MEASURE pick_wide_act_guard %0d probes, worst AR to 8-sector ACT %0d cycles (bound %0d), worst AR to RLAST %0d (bound %0d), %0d held past the cap",
             probes, worst_act, act_bound, worst, bound, held);
    $display("MEASURE pick_wide_act_guard longest ACT gap while held, ranks 1 to 3: %0d %0d %0d nCK (limit %0d)",
             worst_gap[1], worst_gap[2], worst_gap[3], tm.tfaw);
    if (held == 0) tb_fail("test", "no probe was held by a full window at its age cap, so the guard was not reached");
    settle(500);
  endtask

  // READ-MODIFY-WRITE UNDER A READ STREAM

  // Strobes of one line with at least one word written in part
  function pv_axi_txn partial_line_write(int port, bit [34:0] addr);
    pv_axi_txn txn = make_write(port, addr, 1, 5);
    bit [63:0] strobes = 0;
    bit partial = 0;
    while (!partial) begin
      for (int w = 0; w < 8; w++) begin
        int kind = rand_range(0, 2);
        bit [7:0] bytes = kind == 0 ? 8'h00 : kind == 1 ? 8'hFF : 8'(rand32());
        if (bytes != 8'h00 && bytes != 8'hFF) partial = 1;
        strobes[8*w+:8] = bytes;
      end
    end
    txn.wstrb[0] = strobes[31:0];
    txn.wstrb[1] = strobes[63:32];
    return txn;
  endfunction

  // Random reads, a third of them to lines that port 3 has written
  task read_stream(input int port, input int depth);
    int count = 0;
    while (pick_feed_on) begin
      if (reads_in_flight(port) < depth) begin
        pv_axi_txn txn;
        if (pick_written.size() > 0 && chance(33))
          txn = make_read(port, pick_written[rand_range(0, pick_written.size() - 1)], 1, 5, PV_BURST_INCR, 0, 8'(count % 8));
        else txn = rand_txn(port, 0);
        send(txn);
        count++;
      end
      @(posedge vif.clk);
    end
  endtask

  // Ports 0 to 2 keep four reads each in flight, so the read queue never empties and the writes
  // drain only by their age. Port 3 sends partial-word writes to lines of their own, each of which
  // needs an RMW read. Every write must reach the DFI within 4 x AGE_CAP cycles of its AW
  // handshake. That bound is ours. It gives the write one age cap in the queue, as the age rule
  // does for a read, and the rest for its RMW read, the fill and the turn with capped reads.
  task test_pick_rmw_under_reads();
    int writes = 48;
    int bound;
    int rmw_seen = 0;
    longint worst = 0;
    longint worst_b = 0;
    pv_axi_txn sent[$];
    tm.ref_en = 0;
    tm.age_cap = 128;
    bound = 4 * tm.age_cap;
    hang_limit = 5000;
    watchdog_limit = 300000;
    tb_start();
    set_ports(100, 100, 0);
    fixed_pct = 0;
    row_span = 8;
    col_span = 32;
    pick_written.delete();
    pick_feed_on = 1;
    fork
      read_stream(0, 4);
      read_stream(1, 4);
      read_stream(2, 4);
    join_none
    repeat (500) @(posedge vif.clk);

    for (int i = 0; i < writes; i++) begin
      bit [34:0] addr = addr_of(rand_range(0, 3), rand_range(0, 3), rand_range(0, 3), 600 + i, rand_range(0, 31));
      pv_axi_txn txn = partial_line_write(3, addr);
      send(txn);
      sent.push_back(txn);
      pick_written.push_back(addr);
      repeat (rand_range(10, 40)) @(posedge vif.clk);
    end
    foreach (sent[i]) wait_done(sent[i], 10 * bound);
    repeat (2 * bound) @(posedge vif.clk);
    pick_feed_on = 0;
    wait_idle();

    // Each line as DRAM and the write queue now hold it
    foreach (pick_written[i]) send(make_read(3, pick_written[i], 1, 5, PV_BURST_INCR, 0, 8'(i % 8)));
    wait_idle();

    foreach (sent[i]) begin
      longint wr = column_cycle_of(sent[i].addr, 0, sent[i].t_addr);
      longint rd = column_cycle_of(sent[i].addr, 1, sent[i].t_addr);
      if (sent[i].t_done - sent[i].t_addr > worst_b) worst_b = sent[i].t_done - sent[i].t_addr;
      if (wr < 0) begin
        tb_fail("test", $sformatf("write %0d to %09x never reached the DFI", i, sent[i].addr));
        continue;
      end
      if (rd >= 0 && rd < wr) rmw_seen++;
      if (wr - sent[i].t_addr > worst) worst = wr - sent[i].t_addr;
      if (wr - sent[i].t_addr > bound)
        tb_fail("test", $sformatf("write %0d to %09x reached the DFI %0d cycles after its AW, bound %0d",
                                  i, sent[i].addr, wr - sent[i].t_addr, bound));
    end
    $display("MEASURE pick_rmw_under_reads %0d partial-word writes, worst AW to WR %0d cycles (bound %0d), worst AW to B %0d, %0d with a RD of the line before the WR, %0d reads in all",
             writes, worst, bound, worst_b, rmw_seen, sb.read_bursts);
    settle(500);
  endtask
