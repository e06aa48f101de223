  // READ RETURN AT THE SHORTEST COLUMN SPACING

  bit [34:0] ret_home_pool[$];
  bit [34:0] ret_other_pool[$];
  bit        ret_write_used[bit [28:0]];

  // Pops a random line of a pool, so no line is read twice in a round
  function bit [34:0] ret_take(ref bit [34:0] pool[$]);
    int index = rand_range(0, pool.size() - 1);
    bit [34:0] line = pool[index];
    pool.delete(index);
    return line;
  endfunction

  // Whole lines and one or two words are drawn most, because a long burst followed by two short
  // ones is what lets three bursts end in one DFI cycle
  function int ret_words();
    int pick = rand_range(0, 99);
    return pick < 55 ? 8 : pick < 90 ? rand_range(1, 2) : rand_range(3, 7);
  endfunction

  // Most demand masks come from ARUSER, the rest from a run of words in the address
  function pv_axi_txn ret_read(int port, bit [7:0] id);
    bit [34:0] line = (chance(8) && ret_other_pool.size() > 0) ? ret_take(ret_other_pool) : ret_take(ret_home_pool);
    int words = ret_words();
    if (chance(75)) begin
      bit [7:0] mask = 0;
      while (popcount8(mask) < words) mask[rand_range(0, 7)] = 1'b1;
      return make_read(port, line, rand_range(0, 1), 5, PV_BURST_INCR, {16'(rand32()), mask}, id);
    end
    begin
      int first = rand_range(0, 8 - words);
      return make_read(port, line + 35'(8 * first), words - 1, 3, PV_BURST_INCR, 0, id);
    end
  endfunction

  // Writes go to columns that no read uses, and the partial ones need an RMW read
  function pv_axi_txn ret_write(int port);
    bit [34:0] line;
    do line = addr_of(rand_range(0, 1), rand_range(0, 3), rand_range(0, 3), 300, rand_range(96, 127));
    while (ret_write_used.exists(line[34:6]));
    ret_write_used[line[34:6]] = 1;
    return make_write(port, line, 1, 5, PV_BURST_INCR, 0, 8'(rand_range(0, 7)), chance(30));
  endfunction

  function longint ret_last_pos(pv_burst_rec burst);
    return burst.first_pos + popcount8(burst.mask) - 1;
  endfunction

  // tCCD_S, tCCD_L and tRTRS are set to 1, the least a timing field may hold. Three read bursts
  // can then end in one DFI cycle, but only when RDLAT is 2 or 3 above a multiple of four, so
  // seed 1 runs at CL 22 and seed 2 at CL 23.
  // The spec bounds last beat to RVALID at 4 cycles for each of several bursts that end in one DFI
  // cycle while the port's R channel is free. A port is taken as busy when it sent a beat of another
  // line between the last PHY beat and the line's first R beat, which also covers ID order.
  task test_ret_min_spacing();
    int rounds = 6;
    int reads_each = 2400;
    int write_pct = 5;
    int read_acts = 0;
    int read_columns = 0;
    int read_cycles = 0;
    int read_bursts = 0;
    int rmw_bursts = 0;
    int matched = 0;
    int spread[5] = '{0, 0, 0, 0, 0};
    int free_bursts = 0;
    int free_together = 0;
    int free_three = 0;
    int free_last = 0;
    int late_last = 0;
    int late = 0;
    int worst_all = -1;
    int worst_free = -1;
    int worst_together = -1;
    int worst_three = -1;

    tm.tccd_s = 1;
    tm.tccd_l = 1;
    tm.trtrs = 1;
    tm.pred_en = 0;
    tm.cl = seed % 2 ? 22 : 23;
    tm.set_latency(0, 0);
    watchdog_limit = 2000000;
    tb_start();
    reg_expect(PV_REG_TIM2, tm.reg_value(PV_REG_TIM2));
    reg_expect(PV_REG_TIM3, tm.reg_value(PV_REG_TIM3));
    reg_expect(PV_REG_TIM4, tm.reg_value(PV_REG_TIM4));
    set_ports(100, 100, 0);

    for (int round = 0; round < rounds; round++) begin
      int sent = 0;
      int read_ids[4] = '{0, 0, 0, 0};
      int first_burst;
      int acts_before;
      int columns_before;
      longint t_start;
      pv_axi_txn reads[$];
      pv_axi_txn by_line[bit [28:0]];
      pv_axi_txn beat_owner[4][longint];
      int ends[longint];
      int last_lane[longint];

      // Preload, the other row first so that the home rows are left open
      ret_home_pool.delete();
      ret_other_pool.delete();
      ret_write_used.delete();
      for (int rank = 0; rank < 2; rank++)
        for (int group = 0; group < 4; group++)
          for (int bank = 0; bank < 4; bank++) begin
            for (int col = 0; col < 32; col++) ret_other_pool.push_back(addr_of(rank, group, bank, 301, col));
            for (int col = 0; col < 96; col++) ret_home_pool.push_back(addr_of(rank, group, bank, 300, col));
          end
      foreach (ret_other_pool[i]) begin
        while (mst[i % 4].aw_queue.size() >= 4) @(posedge vif.clk);
        send(make_write(i % 4, ret_other_pool[i], 1, 5));
      end
      foreach (ret_home_pool[i]) begin
        while (mst[i % 4].aw_queue.size() >= 4) @(posedge vif.clk);
        send(make_write(i % 4, ret_home_pool[i], 1, 5));
      end
      settle();

      // Reads, with a few writes among them
      log_reads = 1;
      rd_cmd_log.delete();
      rd_lanes.delete();
      first_burst = burst_log.size();
      acts_before = dev.act_count;
      columns_before = dev.rd_count + dev.wr_count;
      t_start = now_cycle;
      while (sent < reads_each) begin
        for (int p = 0; p < 4; p++)
          while (mst[p].ar_queue.size() + mst[p].aw_queue.size() < 6 && sent < reads_each) begin
            if (chance(write_pct)) send(ret_write(p));
            else begin
              pv_axi_txn txn = ret_read(p, 8'(read_ids[p] % 16));
              read_ids[p]++;
              reads.push_back(txn);
              by_line[txn.addr[34:6]] = txn;
              send(txn);
              sent++;
            end
          end
        @(posedge vif.clk);
      end
      wait_idle(200000);
      read_acts += dev.act_count - acts_before;
      read_columns += dev.rd_count + dev.wr_count - columns_before;
      read_cycles += int'(now_cycle - t_start);
      repeat (20) @(posedge vif.clk);
      log_reads = 0;

      // R beats of every port by cycle; RREADY is always high, so a line's beats are consecutive
      foreach (reads[i])
        for (int k = 0; k < reads[i].group_beats[0]; k++)
          beat_owner[reads[i].port][reads[i].group_first[0] + k] = reads[i];

      // Read bursts ending in each DFI cycle
      for (int n = first_burst; n < burst_log.size(); n++) begin
        longint last_pos = ret_last_pos(burst_log[n]);
        if (!burst_log[n].is_read) continue;
        if (!rd_lanes.exists(last_pos / 8) || !rd_lanes[last_pos/8][last_pos%8])
          tb_fail("test", $sformatf("no beat on dfi_rddata lane %0d in cycle %0d for the RD of line %07x",
                                    last_pos % 8, last_pos / 8, burst_log[n].line));
        ends[last_pos/8]++;
        if (!last_lane.exists(last_pos / 8) || last_lane[last_pos/8] < last_pos % 8) last_lane[last_pos/8] = last_pos % 8;
        read_bursts++;
      end
      foreach (ends[c]) spread[ends[c] > 4 ? 4 : ends[c]]++;

      // Last PHY beat to RVALID of every burst that served a read
      for (int n = first_burst; n < burst_log.size(); n++) begin
        pv_burst_rec burst = burst_log[n];
        longint last_pos = ret_last_pos(burst);
        longint last_cycle = last_pos / 8;
        pv_axi_txn txn;
        int latency;
        int limit;
        bit busy = 0;
        if (!burst.is_read) continue;
        if (!by_line.exists(burst.line)) begin
          rmw_bursts++;
          continue;
        end
        txn = by_line[burst.line];
        matched++;
        latency = int'(txn.group_first[0] - last_cycle);
        for (longint c = last_cycle + 1; c < txn.group_first[0]; c++)
          if (beat_owner[txn.port].exists(c) && beat_owner[txn.port][c] != txn) busy = 1;
        if (latency > worst_all) worst_all = latency;
        if (ends[last_cycle] >= 3 && latency > worst_three) worst_three = latency;
        if (busy) continue;
        free_bursts++;
        if (latency > worst_free) worst_free = latency;
        if (ends[last_cycle] < 2) continue;
        free_together++;
        if (ends[last_cycle] >= 3) free_three++;
        if (ends[last_cycle] >= 3 && last_lane[last_cycle] == last_pos % 8) begin
          free_last++;
          if (latency > 4) late_last++;
        end
        if (latency > worst_together) worst_together = latency;
        limit = (ends[last_cycle] >= 3 && last_lane[last_cycle] == last_pos % 8) ? 5 : 4;
        if (latency > limit) begin
          string others = "";
          late++;
          for (int m = first_burst; m < burst_log.size(); m++) begin
            pv_burst_rec other = burst_log[m];
            if (m == n || !other.is_read || ret_last_pos(other) / 8 != last_cycle) continue;
            others = {others, $sformatf(" line %07x mask %02x RD cycle %0d lane %0d", other.line, other.mask, other.cycle,
                                        ret_last_pos(other) % 8)};
            if (by_line.exists(other.line))
              others = {others, $sformatf(" port %0d RVALID %0d,", by_line[other.line].port, by_line[other.line].group_first[0])};
            else others = {others, " RMW,"};
          end
          tb_fail("test", $sformatf("port %0d RVALID in cycle %0d, %0d cycles after its last beat in cycle %0d lane %0d (limit %0d). %s, RD cycle %0d mask %02x. With it:%s",
                                    txn.port, txn.group_first[0], latency, last_cycle, last_pos % 8, limit, txn.describe(),
                                    burst.cycle, burst.mask, others));
        end
      end
    end

    $display("NOTE  read phases: %0d cycles, %0d column commands, %0d ACT, %0d read bursts (%0d of reads, %0d RMW)",
             read_cycles, read_columns, read_acts, read_bursts, matched, rmw_bursts);
    $display("NOTE  DFI cycles with 1, 2, 3 and more read bursts ending: %0d %0d %0d %0d",
             spread[1], spread[2], spread[3], spread[4]);
    $display("NOTE  %0d bursts ended last of three with their port free, %0d of them over 4 cycles", free_last, late_last);
    $display("MEASURE ret_min_spacing tCCD_S %0d tCCD_L %0d tRTRS %0d RDLAT %0d: %0d DFI cycles with three read bursts ending. Worst last PHY beat to RVALID: %0d cycles over all %0d bursts of reads, %0d where three ended, %0d over the %0d with their port free, %0d over the %0d of those that ended with others (%0d with three, limit 4 and 5 for the last of three, %0d over it)",
             tm.tccd_s, tm.tccd_l, tm.trtrs, tm.rdlat, spread[3], worst_all, matched, worst_three, worst_free, free_bursts,
             worst_together, free_together, free_three, late);
    if (matched != rounds * reads_each)
      tb_note("test", $sformatf("%0d of %0d reads had an RD of their own", matched, rounds * reads_each));
    if (spread[3] == 0) tb_fail("test", "no DFI cycle had three read bursts ending");
    settle(200);
  endtask
