  // ENTRY HOLD-OUT AROUND JOINS AND MERGES
  // Shared with the forked feeders
  bit        hold_feed_on;
  pv_axi_txn hold_writes[$];
  pv_axi_txn hold_reads[$];
  pv_axi_txn hold_loads[$];

  // Drops the write records of a line that every open and later read must see overwritten, which
  // are those older on their own port than a clean whole-word record whose B came before the
  // oldest open AR. The model's candidate search is quadratic in the records of a word, and the
  // stream tests write one word thousands of times, which without this takes about 12 minutes.
  function void prune_history(bit [28:0] line);
    longint oldest = now_cycle;
    for (int p = 0; p < 4; p++)
      foreach (sb.reads[p][id])
        foreach (sb.reads[p][id][i])
          if (sb.reads[p][id][i].t_addr < oldest) oldest = sb.reads[p][id][i].t_addr;
    for (int word = 0; word < 8; word++) begin
      bit [31:0] key = {line, 3'(word)};
      int cut[4] = '{-1, -1, -1, -1};
      pv_wrec kept[$];
      kept.delete();
      if (!sb.model.hist.exists(key)) continue;
      foreach (sb.model.hist[key].recs[i]) begin
        pv_wrec rec = sb.model.hist[key].recs[i];
        if (rec.port >= 0 && !rec.poison && rec.enables[key] == 8'hFF && rec.t_b < oldest && rec.seq > cut[rec.port])
          cut[rec.port] = rec.seq;
      end
      foreach (sb.model.hist[key].recs[i]) begin
        pv_wrec rec = sb.model.hist[key].recs[i];
        if (rec.port < 0 || rec.seq >= cut[rec.port]) kept.push_back(rec);
      end
      sb.model.hist[key].recs = kept;
    end
  endfunction

  task prune_loop(input bit [28:0] line);
    while (hold_feed_on) begin
      repeat (16) @(posedge vif.clk);
      prune_history(line);
    end
  endtask

  // Opens the bank of a line in its row with only the sectors of mask. A full-line read of another
  // row comes first, so the read of the line misses and its PRE latches the mask.
  task open_sectors(input bit [34:0] line, input bit [7:0] mask, input int other_row);
    bit [28:0] other = line[34:6];
    int bank = bank_of_line(line[34:6]);
    bit [15:0] row = line[6+PV_LA_ROW_LSB+:PV_ROW_W];
    other[PV_LA_ROW_LSB+:PV_ROW_W] = 16'(other_row);
    do_txn(word_read(3, {other, 6'd0}, 8'hFF));
    do_txn(word_read(3, same_row(line, (column_of(line) + 1) % 128), mask));
    if (!dev.bank_open[bank] || dev.bank_row[bank] != row || dev.bank_sectors[bank] != mask)
      tb_fail("test", $sformatf("%s open %0d in row %0d with sectors %02x, expected row %0d with sectors %02x",
                                dev.where(bank), dev.bank_open[bank], dev.bank_row[bank], dev.bank_sectors[bank], row, mask));
  endtask

  // Column commands of a line logged from index from on
  function int line_commands(bit [34:0] line, bit is_read, int from, output bit [7:0] masks[$]);
    masks.delete();
    for (int i = from; i < burst_log.size(); i++)
      if (burst_log[i].line == line[34:6] && burst_log[i].is_read == is_read) masks.push_back(burst_log[i].mask);
    return masks.size();
  endfunction

  function bit [7:0] partial_byte_mask();
    bit [7:0] bytes = 0;
    while (bytes == 8'h00 || bytes == 8'hFF) bytes = 8'(rand32());
    return bytes;
  endfunction

  // JOIN THAT WIDENS A HIT

  // Each round opens a row with one sector s and sends a read of word s of a line in it, a row hit.
  // Another port reads word t of the same line some cycles later, so it can join the first entry
  // and widen it past the open sectors. In the first 16 rounds the controller is idle and the
  // offset is 0 to 3 cycles. In the other 48 a read of word s of another line of the row goes one
  // cycle ahead, and tCCD_L of 48 nCK holds the first read for about 12 cycles after that RD, so
  // offsets of 0 to 15 cycles land the join before, at and after the cycle the first read becomes
  // legal. The device model fails any RD to a closed sector, and the scoreboard checks every
  // delivered word.
  task test_hold_join_widen();
    int rounds = 64;
    int joined = 0;
    int joined_at[16];
    int slverr_before;
    int poison_before;
    bit [34:0] lines[$];
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 1;
    tm.tccd_l = 48;
    foreach (joined_at[i]) joined_at[i] = 0;
    tb_start();
    set_ports(100, 100, 0);

    // Data for every line
    for (int k = 0; k < rounds; k++) begin
      lines.push_back(addr_of(k % 4, (k / 4) % 4, (k / 16) % 4, 200 + k, 10 + k));
      send(make_write(k % 3, lines[k], 1, 5));
    end
    wait_idle();
    settle(2000);
    slverr_before = sb.slverr_beats;
    poison_before = dev.poison_reads;

    for (int k = 0; k < rounds; k++) begin
      bit held = k >= 16;
      int offset = held ? k % 16 : k % 4;
      int open_word = (k / 4 + k + seed) % 8;
      int join_word = (open_word + rand_range(1, 7)) % 8;
      int first_port = rand_range(0, 2);
      int second_port = (first_port + rand_range(1, 2)) % 3;
      int from;
      int rds;
      bit [7:0] masks[$];
      pv_axi_txn first;
      pv_axi_txn second;
      open_sectors(lines[k], 8'(1 << open_word), 900 + k);
      from = burst_log.size();
      first = word_read(first_port, lines[k], 8'(1 << open_word), 8'(k));
      second = word_read(second_port, lines[k], 8'(1 << join_word), 8'(k));
      if (held) begin
        send(word_read(3, same_row(lines[k], (column_of(lines[k]) + 2) % 128), 8'(1 << open_word)));
        @(posedge vif.clk);
      end
      send(first);
      repeat (offset) @(posedge vif.clk);
      send(second);
      wait_idle();
      rds = line_commands(lines[k], 1, from, masks);
      if (rds == 1 && masks[0][open_word] && masks[0][join_word]) begin
        joined++;
        joined_at[offset]++;
      end
      tb_note("test", $sformatf("round %0d: sector %0d open, %s, word %0d read at %0d, word %0d at %0d, %0d RDs, first mask %02x, RUSER %02x and %02x",
                                k, open_word, held ? "held" : "idle", open_word, first.t_addr, join_word, second.t_addr, rds,
                                rds > 0 ? masks[0] : 8'h00, first.group_ruser[0], second.group_ruser[0]));
      if (worst_resp(first) != PV_RESP_OKAY || worst_resp(second) != PV_RESP_OKAY)
        tb_fail("test", $sformatf("round %0d: SLVERR on a read of the widened line", k));
      repeat (20) @(posedge vif.clk);
    end

    begin
      string spread = "";
      foreach (joined_at[i]) spread = {spread, $sformatf(" %0d", joined_at[i])};
      $display("MEASURE hold_join_widen %0d rounds, %0d served both reads with one widened RD, by offset 0 to 15:%s, %0d SLVERR beats, %0d RDs to closed sectors",
               rounds, joined, spread, sb.slverr_beats - slverr_before, dev.poison_reads - poison_before);
    end
    if (joined == 0) tb_fail("test", "no read joined and widened a hit, so the case was not reached");
    if (sb.slverr_beats != slverr_before) tb_fail("test", $sformatf("%0d SLVERR beats", sb.slverr_beats - slverr_before));
    if (dev.poison_reads != poison_before) tb_fail("test", "a RD reached a closed sector");
    settle(200);
  endtask

  // MERGE THAT WIDENS A PARTIAL WRITE

  // Waits until WRs logged from index from on have moved both words of a line
  task wait_written(input bit [34:0] line, input int from, input int first_word, input int second_word);
    bit [7:0] masks[$];
    bit [7:0] moved = 0;
    for (int waited = 0; waited < 2000; waited++) begin
      moved = 0;
      void'(line_commands(line, 0, from, masks));
      foreach (masks[i]) moved |= masks[i];
      if (moved[first_word] && moved[second_word]) break;
      @(posedge vif.clk);
    end
    if (!moved[first_word] || !moved[second_word])
      tb_fail("test", $sformatf("words %0d and %0d of line %09x not written to DRAM after 2000 cycles, WRs moved %02x",
                                first_word, second_word, line, moved));
    repeat (20) @(posedge vif.clk);
  endtask

  // Writes issue at once. Each round opens a row with one sector s and writes part of word s of a
  // line in it, which needs an RMW read that hits. Port 1 then writes word t of the line, whole
  // or in part, 0 to 23 cycles later, which spans the RMW read, its fill and the WR. In every
  // third round a second write to word t follows from port 1. Each merge widens the entry past
  // the open sectors. A read of the whole line must return the newest write in every byte, both
  // after the B responses and once the line has been written to DRAM.
  task test_hold_merge_widen();
    int rounds = 48;
    int merged = 0;
    int slverr_before;
    int poison_before;
    bit [34:0] lines[$];
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 1;
    tm.wm_high = 1;
    tm.wm_low = 0;
    tb_start();
    set_ports(100, 100, 0);

    for (int k = 0; k < rounds; k++) begin
      lines.push_back(addr_of(k % 4, (k / 4) % 4, (k / 16) % 4, 300 + k, 20 + k));
      send(line_write(k % 3, lines[k], ALL_BYTES, FILL_P));
    end
    wait_idle();
    settle(500);
    slverr_before = sb.slverr_beats;
    poison_before = dev.poison_reads;

    for (int k = 0; k < rounds; k++) begin
      int offset = k % 24;
      int open_word = (k / 24 + 3 * seed + k) % 8;
      int merge_word = (open_word + rand_range(1, 7)) % 8;
      bit [63:0] strobes[$];
      bit [7:0] fills[3] = '{FILL_D1, FILL_D2, FILL_DB};
      pv_axi_txn writes[$];
      pv_axi_txn read;
      bit [7:0] masks[$];
      int from;
      int wrs;
      open_sectors(lines[k], 8'(1 << open_word), 950 + k);
      strobes.push_back(64'(partial_byte_mask()) << (8 * open_word));
      strobes.push_back(64'(k % 2 ? partial_byte_mask() : 8'hFF) << (8 * merge_word));
      if (k % 3 == 2) strobes.push_back(64'(partial_byte_mask()) << (8 * merge_word));
      foreach (strobes[i]) writes.push_back(line_write(i ? 1 : 0, lines[k], strobes[i], fills[i], 0, 8'(k)));
      from = burst_log.size();
      send(writes[0]);
      repeat (offset) @(posedge vif.clk);
      for (int i = 1; i < writes.size(); i++) send(writes[i]);
      wait_idle();

      // Newest write of each byte, port 1 in AW order, once as queued and once from DRAM
      for (int pass = 0; pass < 2; pass++) begin
        read = word_read(2, lines[k], 8'hFF, 8'(k));
        do_txn(read);
        for (int offset_byte = 0; offset_byte < 64; offset_byte++) begin
          bit [7:0] want = FILL_P;
          bit [1:0] resp;
          bit [7:0] got = read_byte(read, offset_byte, resp);
          foreach (strobes[i]) if (strobes[i][offset_byte]) want = fills[i];
          if (got !== fill_byte(want, offset_byte) || resp != PV_RESP_OKAY) begin
            tb_fail("test", $sformatf("round %0d, %s: byte %0d reads %02x resp %0d, expected %02x",
                                      k, pass ? "from DRAM" : "after B", offset_byte, got, resp, fill_byte(want, offset_byte)));
            break;
          end
        end
        if (pass == 0) wait_written(lines[k], from, open_word, merge_word);
      end
      wrs = line_commands(lines[k], 0, from, masks);
      foreach (masks[i])
        if (masks[i][open_word] && masks[i][merge_word]) begin
          merged++;
          break;
        end
      tb_note("test", $sformatf("round %0d: sector %0d open, word %0d written in part at %0d, %0d writes to word %0d from %0d, %0d WRs, last mask %02x",
                                k, open_word, open_word, writes[0].t_addr, writes.size() - 1, merge_word, writes[1].t_addr,
                                wrs, wrs > 0 ? masks[wrs-1] : 8'h00));
      repeat (20) @(posedge vif.clk);
    end

    $display("MEASURE hold_merge_widen %0d rounds, %0d with one WR carrying both words, %0d SLVERR beats, %0d RDs to closed sectors",
             rounds, merged, sb.slverr_beats - slverr_before, dev.poison_reads - poison_before);
    if (merged == 0) tb_fail("test", "no write merged into a partial write before its WR, so the case was not reached");
    if (sb.slverr_beats != slverr_before) tb_fail("test", $sformatf("%0d SLVERR beats", sb.slverr_beats - slverr_before));
    if (dev.poison_reads != poison_before) tb_fail("test", "a RD reached a closed sector");
    settle(200);
  endtask

  // TWO READS OF ONE LINE, ONE CYCLE APART

  // First RD on the DFI that moves a read's demand word, in cycles from its AR handshake, or -1
  function int command_latency(pv_axi_txn txn, int from);
    for (int i = from; i < burst_log.size(); i++)
      if (burst_log[i].is_read && burst_log[i].line == txn.addr[34:6] && burst_log[i].cycle >= txn.t_addr &&
          (burst_log[i].mask & txn.group_demand[0]) == txn.group_demand[0])
        return int'(burst_log[i].cycle - txn.t_addr);
    return -1;
  endfunction

  task test_latency_same_line();
    int rounds = 8;
    int worst_first = -1;
    int worst_second = -1;
    bit [34:0] row_line = addr_of(0, 1, 1, 70, 0);
    tm.ref_en = 0;
    tm.pred_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    do_txn(make_read(0, row_line, 1, 5));
    repeat (300) @(posedge vif.clk);

    // A lone read of the row, measured the same way
    begin
      pv_axi_txn lone = make_read(0, same_row(row_line, 3) + 8, 0, 3);
      int from = burst_log.size();
      do_txn(lone);
      tb_note("test", $sformatf("lone read: AR to RD %0d cycles", command_latency(lone, from)));
      repeat (300) @(posedge vif.clk);
    end

    for (int k = 0; k < rounds; k++) begin
      bit [34:0] line = same_row(row_line, 4 + k);
      int first_word = k % 8;
      int second_word = (k + 3 + k / 4) % 8;
      pv_axi_txn first = make_read(k % 4, line + 8 * first_word, 0, 3);
      pv_axi_txn second = make_read((k + 1) % 4, line + 8 * second_word, 0, 3);
      int from = burst_log.size();
      int first_latency;
      int second_latency;
      send(first);
      @(posedge vif.clk);
      send(second);
      wait_idle();
      first_latency = command_latency(first, from);
      second_latency = command_latency(second, from);
      tb_note("test", $sformatf("round %0d: word %0d on port %0d and word %0d on port %0d, AR %0d cycles apart, AR to RD %0d and %0d cycles",
                                k, first_word, first.port, second_word, second.port, second.t_addr - first.t_addr,
                                first_latency, second_latency));
      if (second.t_addr - first.t_addr != 1)
        tb_fail("test", $sformatf("round %0d: the ARs were accepted %0d cycles apart, not 1", k, second.t_addr - first.t_addr));
      if (first_latency < 0 || second_latency < 0) tb_fail("test", $sformatf("round %0d: a read has no RD on the DFI", k));
      if (first_latency > worst_first) worst_first = first_latency;
      if (second_latency > worst_second) worst_second = second_latency;
      repeat (300) @(posedge vif.clk);
    end

    $display("MEASURE same-line row-hit reads one cycle apart: AR to DFI command %0d cycles for the first (limit 6), %0d for the second (limit 7), worst of %0d rounds",
             worst_first, worst_second, rounds);
    if (worst_first > 6) tb_fail("test", $sformatf("first read: AR to RD command took %0d cycles", worst_first));
    if (worst_second > 7) tb_fail("test", $sformatf("second read: AR to RD command took %0d cycles", worst_second));
    settle(200);
  endtask

  // STREAMS OF MERGES AND JOINS

  task word_writer(input int port, input bit [34:0] addr);
    while (hold_feed_on) begin
      if (mst[port].aw_queue.size() < 2) begin
        pv_axi_txn txn = make_write(port, addr, 0, 3, PV_BURST_INCR, 0, 8'(hold_writes.size() % 4));
        send(txn);
        hold_writes.push_back(txn);
      end
      @(posedge vif.clk);
    end
  endtask

  // One read outstanding, the next sent once RLAST is in
  task word_reader(input int port, input bit [34:0] addr);
    while (hold_feed_on) begin
      if (reads_in_flight(port) == 0) begin
        pv_axi_txn txn = make_read(port, addr, 0, 3);
        send(txn);
        hold_reads.push_back(txn);
      end
      @(posedge vif.clk);
    end
  endtask

  // Single-sector reads to new rows of every bank of a rank
  task window_feeder(input int port, input int rank, input int depth, input int row_base);
    int count = 0;
    while (hold_feed_on) begin
      if (reads_in_flight(port) < depth) begin
        int bank = count % 16;
        int word = rand_range(0, 7);
        pv_axi_txn txn = make_read(port, addr_of(rank, bank / 4, bank % 4, row_base + count, rand_range(0, 127), 8 * word),
                                   0, 3, PV_BURST_INCR, 0, 8'(count % 8));
        send(txn);
        hold_loads.push_back(txn);
        count++;
      end
      @(posedge vif.clk);
    end
  endtask

  // Handshake to response of a list, checked against a bound
  function longint worst_latency(pv_axi_txn txns[$], int bound, bit check, string what, output int late);
    longint worst = 0;
    late = 0;
    foreach (txns[i]) begin
      longint latency;
      if (txns[i].t_addr < 0) continue;
      if (txns[i].t_done < 0) begin
        tb_fail("test", $sformatf("%s %0d never completed, %s", what, i, txns[i].describe()));
        continue;
      end
      latency = txns[i].t_done - txns[i].t_addr;
      if (latency > worst) worst = latency;
      if (check && latency > bound) begin
        late++;
        if (late <= 5)
          tb_fail("test", $sformatf("%s %0d took %0d cycles from handshake to response at cycle %0d, bound %0d",
                                    what, i, latency, txns[i].t_done, bound));
      end
    end
    return worst;
  endfunction

  // Longest time between WRs of a line from cycle from to cycle to
  function longint write_gap(bit [34:0] line, longint from, longint to);
    longint last = from;
    longint gap = 0;
    foreach (burst_log[i])
      if (!burst_log[i].is_read && burst_log[i].line == line[34:6] && burst_log[i].cycle >= from && burst_log[i].cycle <= to) begin
        if (burst_log[i].cycle - last > gap) gap = burst_log[i].cycle - last;
        last = burst_log[i].cycle;
      end
    if (to - last > gap) gap = to - last;
    return gap;
  endfunction

  // Port 0 offers a one-word write to word w of one line in every cycle, port 1 keeps one read of
  // that word outstanding, and port 2 keeps 20 single-sector reads to new rows of the same rank
  // in flight under a tFAW of 160 nCK. Every B of port 0 and every RLAST of port 1 must arrive
  // within 4 x AGE_CAP cycles of the handshake. Port 2 keeps many reads outstanding, so the bound
  // of the specification does not cover it, and its figure is reported only.
  task test_hold_write_stream();
    int cycles = 4000;
    int bound;
    int rank = 1;
    int word;
    int late_writes;
    int late_reads;
    int late_loads;
    int wrs;
    longint t_start;
    longint t_stop;
    longint worst_b;
    longint worst_r;
    longint worst_load;
    bit [7:0] masks[$];
    bit [34:0] line = addr_of(1, 0, 0, 100, 5);
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 1;
    tm.tfaw = 160;
    tm.age_cap = 128;
    bound = 4 * tm.age_cap;
    hang_limit = 5000;
    watchdog_limit = 200000;
    tb_start();
    set_ports(100, 100, 0);
    word = rand_range(0, 7);
    do_txn(make_write(3, line, 1, 5));
    settle(500);
    do_txn(make_read(3, line, 1, 5));

    hold_writes.delete();
    hold_reads.delete();
    hold_loads.delete();
    hold_feed_on = 1;
    t_start = now_cycle;
    fork
      window_feeder(2, rank, 20, 3000);
      word_writer(0, line + 8 * word);
      word_reader(1, line + 8 * word);
      prune_loop(line[34:6]);
    join_none
    repeat (cycles) @(posedge vif.clk);
    hold_feed_on = 0;
    t_stop = now_cycle;
    wait_idle();

    worst_b = worst_latency(hold_writes, bound, 1, "write", late_writes);
    worst_r = worst_latency(hold_reads, bound, 1, "read", late_reads);
    worst_load = worst_latency(hold_loads, bound, 0, "load", late_loads);
    wrs = line_commands(line, 0, 0, masks);
    $display("MEASURE hold_write_stream %0d writes to word %0d, worst AW to B %0d cycles (bound %0d), %0d reads, worst AR to RLAST %0d cycles (bound %0d), %0d over",
             hold_writes.size(), word, worst_b, bound, hold_reads.size(), worst_r, bound, late_writes + late_reads);
    $display("MEASURE hold_write_stream %0d WRs of the line, longest gap between them %0d cycles, %0d window reads, worst AR to RLAST %0d cycles, rank %0d window peak %0d of %0d sectors",
             wrs, write_gap(line, t_start, t_stop), hold_loads.size(), worst_load, rank, dev.act_window_max[rank], PV_ACT_BUDGET);
    if (dev.act_window_max[rank] + 8 <= PV_ACT_BUDGET)
      tb_fail("test", $sformatf("rank %0d window peaked at %0d sectors, so it never came near its limit", rank, dev.act_window_max[rank]));
    if (wrs >= hold_writes.size()) tb_fail("test", "no write merged into another, so the case was not reached");
    settle(500);
  endtask

  task line_poller(input int port, input bit [34:0] line);
    while (hold_feed_on) begin
      if (mst[port].ar_queue.size() < 2) begin
        pv_axi_txn txn = make_read(port, line, 0, 5);
        send(txn);
        hold_reads.push_back(txn);
      end
      @(posedge vif.clk);
    end
  endtask

  task line_writer(input int port, input bit [34:0] line);
    while (hold_feed_on) begin
      int kind = rand_range(0, 3);
      pv_axi_txn txn;
      repeat (rand_range(10, 150)) @(posedge vif.clk);
      if (!hold_feed_on) break;
      if (kind == 0) txn = make_write(port, line, 1, 5, PV_BURST_INCR, 0, 8'(hold_writes.size() % 4), 1);
      else if (kind == 1) txn = make_write(port, line + 8 * rand_range(0, 3), 0, 3, PV_BURST_INCR, 0, 8'(hold_writes.size() % 4));
      else txn = make_write(port, line, 1, 5, PV_BURST_INCR, 0, 8'(hold_writes.size() % 4));
      send(txn);
      hold_writes.push_back(txn);
    end
  endtask

  // Port 0 reads one line in every cycle, one beat on one ID, and port 1 writes the line every 10
  // to 150 cycles, whole, in part or one word. Every read and write must complete within
  // 4 x AGE_CAP cycles of its handshake.
  task test_hold_poll_read();
    int cycles = 6000;
    int bound;
    int late_writes;
    int late_reads;
    int rds;
    longint worst_b;
    longint worst_r;
    bit [7:0] masks[$];
    bit [34:0] line = addr_of(2, 1, 2, 300, 9);
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 1;
    tm.age_cap = 128;
    bound = 4 * tm.age_cap;
    hang_limit = 5000;
    watchdog_limit = 200000;
    tb_start();
    set_ports(100, 100, 0);
    do_txn(make_write(1, line, 1, 5));
    settle(500);

    hold_writes.delete();
    hold_reads.delete();
    hold_feed_on = 1;
    fork
      line_poller(0, line);
      line_writer(1, line);
      prune_loop(line[34:6]);
    join_none
    repeat (cycles) @(posedge vif.clk);
    hold_feed_on = 0;
    wait_idle();

    worst_b = worst_latency(hold_writes, bound, 1, "write", late_writes);
    worst_r = worst_latency(hold_reads, bound, 1, "read", late_reads);
    rds = line_commands(line, 1, 0, masks);
    $display("MEASURE hold_poll_read %0d reads, worst AR to RLAST %0d cycles (bound %0d), %0d writes, worst AW to B %0d cycles (bound %0d), %0d over, %0d RDs of the line",
             hold_reads.size(), worst_r, bound, hold_writes.size(), worst_b, bound, late_reads + late_writes, rds);
    settle(500);
  endtask
