  // SCHEDULER, REFRESH AND READ-RETURN HELPERS
  // Members rather than locals, because forked feeders read them while the test body changes them
  bit     feed_on;
  longint feed_next;

  // Data beats of the column commands whose cycle lies in [from, to), from the device's burst log
  function longint data_beats_between(longint from, longint to);
    longint beats = 0;
    foreach (burst_log[i])
      if (burst_log[i].cycle >= from && burst_log[i].cycle < to) beats += popcount8(burst_log[i].mask);
    return beats;
  endfunction

  function int column_commands_between(longint from, longint to);
    int count = 0;
    foreach (burst_log[i])
      if (burst_log[i].cycle >= from && burst_log[i].cycle < to) count++;
    return count;
  endfunction

  // RD commands in the log for one line, with the union of their masks
  function int reads_of_line(bit [34:0] line, output bit [7:0] masks);
    int count = 0;
    masks = 0;
    foreach (rd_cmd_log[i])
      if (rd_cmd_log[i].bank == bank_of_line(line[34:6]) && rd_cmd_log[i].col == line[6+PV_LA_COL_LSB+:PV_COL_W]) begin
        count++;
        masks |= rd_cmd_log[i].mask;
      end
    return count;
  endfunction

  function bit [1:0] worst_resp(pv_axi_txn txn);
    bit [1:0] resp = PV_RESP_OKAY;
    foreach (txn.rresp[i]) if (txn.rresp[i] != PV_RESP_OKAY) resp = txn.rresp[i];
    return resp;
  endfunction

  task sr_enter();
    int waited = 0;
    vif.pwr_sr_req = 1;
    while (!vif.pwr_sr_ack && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never rose");
    // The last SRE may share its cycle with the acknowledge, and the device model sees it a cycle later
    repeat (2) @(posedge vif.clk);
    for (int r = 0; r < 4; r++)
      if (!dev.self_refresh[r]) tb_fail("test", $sformatf("rank %0d not in self-refresh at the acknowledge", r));
  endtask

  task sr_exit();
    int waited = 0;
    vif.pwr_sr_req = 0;
    while (vif.pwr_sr_ack && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never fell");
    for (int r = 0; r < 4; r++)
      if (dev.self_refresh[r]) tb_fail("test", $sformatf("rank %0d still in self-refresh after the acknowledge fell", r));
  endtask

  // MIXED TRAFFIC AND CHANNEL UTILIZATION

  // Reads and writes of every size and mask over all ranks, with R and B backpressure
  task test_mix_util();
    longint t_start;
    longint t_stop;
    longint beats;
    int commands;
    int bursts = 2500;
    watchdog_limit = 1000000;
    tm.set_latency(seed % 2, 0);
    tb_start();
    set_ports(75, 80, 1);
    rank_lo = 0;
    rank_hi = 3;
    row_span = 6;
    col_span = 24;
    mask_pct = 40;
    t_start = now_cycle;
    rand_traffic(bursts, 35, 8);
    wait_idle(400000);
    t_stop = now_cycle;
    beats = data_beats_between(t_start, t_stop);
    commands = column_commands_between(t_start, t_stop);
    $display("MEASURE mix_util %0d bursts, %0d column commands, %0d data beats in %0d cycles: channel utilization %0.1f%%",
             bursts, commands, beats, t_stop - t_start, 100.0 * real'(beats) / (8.0 * real'(t_stop - t_start)));
    if (commands < 2000) tb_fail("test", $sformatf("only %0d column commands, the run is too short to judge", commands));
    settle();
  endtask

  // PER-PORT RATE

  // Port 0 alone streams single-ID reads of sequential lines with RREADY high. Each burst has len+1
  // beats of 32 bytes, and the port must return at least 0.9 R beats a cycle in the steady window.
  task port_rate(input int len, input string what);
    int window = 4000;
    int beats;
    real rate;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    feed_on = 1;
    feed_next = 0;
    fork
      while (feed_on) begin
        while (mst[0].ar_queue.size() < 4) begin
          send(make_read(0, 35'(feed_next * 64), len, 5, PV_BURST_INCR, 0, 8'h00));
          feed_next++;
        end
        @(posedge vif.clk);
      end
    join_none
    repeat (1000) @(posedge vif.clk);
    beats = sb.read_beats;
    repeat (window) @(posedge vif.clk);
    beats = sb.read_beats - beats;
    feed_on = 0;
    rate = real'(beats) / real'(window);
    $display("MEASURE %s: %0.3f R beats per cycle on port 0 (limit 0.9), %0.1f%% of 25.6 GB/s on the channel (limit 45%%)",
             what, rate, 50.0 * rate);
    if (rate < 0.9) tb_fail("test", $sformatf("%s: %0.3f R beats per cycle, below 0.9", what, rate));
    wait_idle();
    settle(200);
  endtask

  // Port 0 alone queues one-beat reads of sequential lines on one ID with RREADY low, and
  // releases RREADY once every line has been read from DRAM. The lines have all arrived, so
  // the port must send one R beat in every cycle from the first beat to the last.
  task test_port_rate_arrived();
    int lines = 32;
    int rd_before;
    int waited = 0;
    int beats_before;
    int beats_seen = 0;
    int beats_at_start;
    longint first_beat = -1;
    longint last_beat = -1;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    mst[0].stall_r(1000000);
    rd_before = dev.rd_count;
    beats_at_start = sb.read_beats;
    for (int i = 0; i < lines; i++) send(make_read(0, 35'(i * 64), 0, 5, PV_BURST_INCR, 0, 8'h00));
    while (dev.rd_count - rd_before < lines && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (dev.rd_count - rd_before < lines)
      tb_fail("test", $sformatf("only %0d of %0d lines read from DRAM with RREADY low", dev.rd_count - rd_before, lines));
    repeat (200) @(posedge vif.clk);
    if (sb.read_beats != beats_at_start)
      tb_fail("test", $sformatf("%0d R beats with RREADY low", sb.read_beats - beats_at_start));

    // Beats are counted after the bench's handshake sampling of the same edge
    beats_before = sb.read_beats;
    mst[0].stall_left = 0;
    for (int step = 0; step < 4 * lines && beats_seen < lines; step++) begin
      int now_seen;
      @(posedge vif.clk);
      #0.5;
      now_seen = sb.read_beats - beats_before;
      if (now_seen != beats_seen) begin
        if (first_beat < 0) first_beat = now_cycle;
        last_beat = now_cycle;
      end
      beats_seen = now_seen;
    end
    $display("MEASURE arrived lines: %0d R beats from cycle %0d to %0d", beats_seen, first_beat, last_beat);
    if (beats_seen != lines)
      tb_fail("test", $sformatf("%0d of %0d R beats after RREADY rose", beats_seen, lines));
    else if (last_beat - first_beat != lines - 1)
      tb_fail("test", $sformatf("%0d R beats took %0d cycles with every line arrived, expected %0d",
                                lines, last_beat - first_beat + 1, lines));
    wait_idle();
    settle(200);
  endtask

  task test_port_rate_beat(); port_rate(0, "one-beat reads, ARLEN 0 ARSIZE 5, one ID"); endtask
  task test_port_rate_line(); port_rate(1, "full-line reads, ARLEN 1 ARSIZE 5, one ID"); endtask

  // ACTIVATION PICKS

  // Single-sector reads to new rows of 16 banks at the activation-rate timing set. Every ACT must be
  // used by a column command before the next ACT to its bank, so no request is activated twice.
  task test_act_once();
    int acts;
    int repeats;
    int cycles = 6000;
    real rate;
    tm.set_act_rate();
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    acts = dev.act_count;
    repeats = dev.act_repeat_count;
    act_rate_phase(cycles, rate);
    acts = dev.act_count - acts;
    repeats = dev.act_repeat_count - repeats;
    $display("MEASURE act_once %0d ACTs, %0.3f ACT per cycle in the steady window, %0d ACTs to a bank whose last ACT had no column command (limit 0)",
             acts, rate, repeats);
    if (repeats != 0) tb_fail("test", $sformatf("%0d ACTs followed an ACT to the same bank that no column command used", repeats));
    for (int b = 0; b < 16; b++)
      if (dev.act_unused[b]) tb_fail("test", $sformatf("bank %0d of rank 0 was left activated with no column command", b));
    settle(200);
  endtask

  // REFRESH AND SELF-REFRESH UNDER ROW HITS

  // Full-line reads, a few with narrower masks, to lines of one row in the four bank groups of a rank
  task hit_stream(input int rank, input int row);
    while (feed_on) begin
      for (int p = 0; p < 4; p++)
        if (mst[p].ar_queue.size() < 4) begin
          bit [23:0] user = chance(15) ? {16'd0, 8'(rand32()) | 8'h01} : 24'd0;
          send(make_read(p, addr_of(rank, rand_range(0, 3), 0, row, rand_range(0, 15)), 1, 5, PV_BURST_INCR,
                         user, 8'(rand_range(0, 3))));
        end
      @(posedge vif.clk);
    end
  endtask

  task hit_preload(input int rank, input int row);
    for (int bg = 0; bg < 4; bg++)
      for (int col = 0; col < 16; col++) send(make_write((bg + col) % 4, addr_of(rank, bg, 0, row, col), 1, 5));
    wait_idle();
    settle(500);
  endtask

  // REF intervals of a rank with both ends in [from, to), in nCK, and how many reached 8 x tREFI
  function int ref_intervals(int rank, longint from, longint to, output int forced, output longint longest);
    int count = 0;
    forced = 0;
    longest = 0;
    for (int i = 1; i < dev.ref_times[rank].size(); i++)
      if (dev.ref_times[rank][i-1] >= 4 * from && dev.ref_times[rank][i] < 4 * to) begin
        longint gap = dev.ref_times[rank][i] - dev.ref_times[rank][i-1];
        count++;
        if (gap >= 8 * tm.trefi) forced++;
        if (gap > longest) longest = gap;
      end
    return count;
  endfunction

  // Refreshes owed by rank 0 just before nCK t, by the device model's credit count
  function int owed_before(longint t);
    int refs = 0;
    foreach (dev.ref_times[0][i])
      if (dev.ref_times[0][i] >= dev.credit_from[0] && dev.ref_times[0][i] < t) refs++;
    return int'((t - dev.credit_from[0]) / tm.trefi) - refs;
  endfunction

  // Most refreshes owed by rank 0 just before a REF in [from, to) or at to, in cycles
  function int owed_peak(longint from, longint to);
    int peak = owed_before(4 * to);
    foreach (dev.ref_times[0][i])
      if (dev.ref_times[0][i] >= 4 * from && dev.ref_times[0][i] < 4 * to && owed_before(dev.ref_times[0][i]) > peak)
        peak = owed_before(dev.ref_times[0][i]);
    return peak;
  endfunction

  // Row hits stream to rank 0 at a short tREFI, so the forced refresh lands among picked RDs
  task test_ref_force_hit();
    int slverr_before;
    int poison_before;
    int forced;
    int intervals;
    int rounds_forced = 0;
    int owed_start;
    int owed_max;
    longint longest;
    longint t_start;
    tm.trefi = 160;
    tm.trfc = 24;
    tm.txs = 32;
    tm.pred_en = 0;
    watchdog_limit = 800000;
    tb_start();
    set_ports(100, 100, 0);
    hit_preload(0, 300);
    slverr_before = sb.slverr_beats;
    poison_before = dev.poison_reads;

    // Idle then traffic
    // A round that starts with refreshes pulled in cannot owe 8 within 700 cycles, so we count a round as
    // forced when its traffic holds a REF after 8 x tREFI without one, or a REF with 8 or more owed.
    for (int round = 0; round < 12; round++) begin
      longint t_round;
      repeat (120 + 7 * round) @(posedge vif.clk);
      t_round = now_cycle;
      feed_on = 1;
      fork
        hit_stream(0, 300);
      join_none
      repeat (700) @(posedge vif.clk);
      feed_on = 0;
      wait_idle();
      foreach (dev.ref_times[0][i])
        if (i > 0 && dev.ref_times[0][i] >= 4 * t_round && dev.ref_times[0][i] < 4 * now_cycle &&
            (dev.ref_times[0][i] - dev.ref_times[0][i-1] >= 8 * tm.trefi || owed_before(dev.ref_times[0][i]) >= 8)) begin
          rounds_forced++;
          break;
        end
    end
    $display("MEASURE ref_force_hit idle then traffic: %0d of 12 rounds reached a forced refresh under row hits", rounds_forced);
    if (rounds_forced == 0) tb_fail("test", "no round reached a forced refresh, so the forced refresh under row hits was not exercised");

    // Idle to pay and pull in
    settle(20 * tm.trefi / 4);
    t_start = now_cycle;
    owed_start = owed_before(4 * t_start);

    // Continuous traffic
    feed_on = 1;
    fork
      hit_stream(0, 300);
    join_none
    repeat (12000) @(posedge vif.clk);
    feed_on = 0;
    intervals = ref_intervals(0, t_start, now_cycle, forced, longest);
    owed_max = owed_peak(t_start, now_cycle);
    wait_idle();
    $display("MEASURE ref_force_hit continuous row hits: %0d owed at the start, at most %0d owed (expected 8 or 9), %0d REF intervals, %0d of them at least 8 x tREFI, longest %0.2f x tREFI (limit 9), %0d SLVERR beats",
             owed_start, owed_max, intervals, forced, real'(longest) / real'(tm.trefi), sb.slverr_beats - slverr_before);
    if (owed_start > 1) tb_fail("test", $sformatf("rank 0 still owed %0d refreshes after %0d idle cycles", owed_start, 20 * tm.trefi / 4));
    if (intervals == 0) tb_fail("test", "no REF to rank 0 under continuous traffic");
    if (owed_max < 8 && forced == 0)
      tb_fail("test", $sformatf("rank 0 owed at most %0d refreshes under continuous traffic and no interval reached 8 x tREFI, so refreshes were not postponed",
                                owed_max));
    if (owed_max > 9) tb_fail("test", $sformatf("rank 0 owed %0d refreshes under continuous traffic (limit 8, one of slack)", owed_max));
    if (sb.slverr_beats != slverr_before) tb_fail("test", $sformatf("%0d SLVERR beats under row hits", sb.slverr_beats - slverr_before));
    if (dev.poison_reads != poison_before) tb_fail("test", "a RD reached a closed sector");
    settle();
  endtask

  // Self-refresh is requested in the middle of the row-hit stream, and the stream keeps arriving
  task test_sr_under_hits();
    int slverr_before;
    tm.trefi = 400;
    tm.trfc = 24;
    tm.txs = 32;
    tm.pred_en = 0;
    watchdog_limit = 800000;
    tb_start();
    set_ports(100, 100, 0);
    hit_preload(1, 310);
    slverr_before = sb.slverr_beats;
    for (int round = 0; round < 4; round++) begin
      feed_on = 1;
      fork
        hit_stream(1, 310);
      join_none
      repeat (300 + 97 * round) @(posedge vif.clk);
      sr_enter();
      repeat (100 + 200 * round) @(posedge vif.clk);
      sr_exit();
      repeat (400) @(posedge vif.clk);
      feed_on = 0;
      wait_idle();
    end
    if (sb.slverr_beats != slverr_before) tb_fail("test", $sformatf("%0d SLVERR beats around self-refresh", sb.slverr_beats - slverr_before));
    if (dev.poison_reads != 0) tb_fail("test", "a RD reached a closed sector");
    settle();
  endtask

  // PRECHARGE OWNERSHIP

  // Rows A and B of one bank both wait while the bank is closed in tRP for row A. Starting from row C
  // open, serving both needs exactly two PREs (C to A, then A to B), because a latch belongs to its
  // row and no PRE for row B may replace it while a read to row A is queued. The masks of each row
  // are equal, so no PRE is needed to widen a latch either.
  task test_pre_trade();
    tm.trp = 160;
    tm.trc = tm.tras + tm.trp;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tb_start();
    sb.exact_delivery = 1;
    set_ports(100, 100, 0);
    for (int round = 0; round < 8; round++) begin
      int rank = round % 4;
      int bg = (round / 2) % 4;
      int ba = round % 3;
      int bank = 16 * rank + 4 * bg + ba;
      int row_a = 500 + 3 * round;
      int row_b = row_a + 1;
      int pres;
      bit [7:0] mask_a = round % 2 ? 8'h01 : 8'hF0;
      bit [7:0] mask_b = round % 2 ? 8'h02 : 8'h0F;
      do_txn(make_read(0, addr_of(rank, bg, ba, 900, 0), 1, 5));
      repeat (50) @(posedge vif.clk);
      pres = dev.bank_pre_count[bank];
      for (int i = 0; i < 6; i++) begin
        bit to_a = (i % 2 == 0) ^ (round >= 4);
        send(make_read(i % 4, addr_of(rank, bg, ba, to_a ? row_a : row_b, 1 + i), 1, 5, PV_BURST_INCR,
                       {16'd0, to_a ? mask_a : mask_b}, 8'(i)));
        @(posedge vif.clk);
      end
      wait_idle();
      pres = dev.bank_pre_count[bank] - pres;
      $display("MEASURE pre_trade round %0d rank %0d bg %0d ba %0d: %0d PREs to serve rows %0d and %0d (limit 2)",
               round, rank, bg, ba, pres, row_a, row_b);
      if (pres > 2) tb_fail("test", $sformatf("round %0d: %0d PREs to the bank, the two rows need 2", round, pres));
      repeat (100) @(posedge vif.clk);
    end
    settle(200);
  endtask

  // UNDEMANDED BAD WORDS

  localparam bit [15:0] SIG_WORD3 = 16'h2468;

  // A read of word 0 whose signature predicts word 3, and word 3 of the line is uncorrectable in DRAM.
  // The response is OKAY, RUSER leaves word 3 out, and the burst is still logged as a UE.
  task test_pred_ue();
    bit [34:0] train_line = addr_of(0, 0, 0, 100, 0);
    bit [34:0] check_line = addr_of(0, 1, 0, 200, 3);
    bit [34:0] bad_line = addr_of(0, 2, 1, 210, 5);
    pv_axi_txn txn;
    bit [7:0] ruser;
    bit [7:0] masks;
    bit [31:0] count;
    pred_start(1);
    $display("NOTE  signature %04x uses entry %03x", SIG_WORD3, pred_index(SIG_WORD3));
    pred_step(sig_read(0, train_line, 8'h01, SIG_WORD3), ruser);
    pred_step(sig_read(1, train_line, 8'h08, SIG_WORD3), ruser);
    pred_step(sig_read(2, check_line, 8'h01, SIG_WORD3), ruser);
    if (!expect_ruser("trained signature on a clean line", ruser, 8'h09))
      tb_fail("test", "word 3 was not predicted, so the bad predicted word cannot be set up");

    do_txn(line_write(3, bad_line, ALL_BYTES, FILL_P));
    settle(2000);
    dev.inject(bad_line[34:6], 3, 72'h0_0000_0000_0001_0200);
    sb.model.inject_ue(bad_line[34:6], 3, 64'h0000_0001_0200, now_cycle);
    reg_write(PV_REG_UE_CNT, 0);
    log_reads = 1;
    rd_cmd_log.delete();
    txn = sig_read(0, bad_line, 8'h01, SIG_WORD3);
    pred_step(txn, ruser);
    log_reads = 0;
    void'(reads_of_line(bad_line, masks));
    if (!masks[3]) tb_fail("test", $sformatf("the RD moved words %02x without predicted word 3, so the case was not reached", masks));
    void'(expect_ruser("word 0 demanded, predicted word 3 uncorrectable", ruser, 8'h01));
    if (worst_resp(txn) != PV_RESP_OKAY) tb_fail("test", "SLVERR for an undemanded bad word");
    expect_bytes(txn, 0, 7, FILL_P, PV_RESP_OKAY, "demand word 0");
    reg_read(PV_REG_UE_CNT, count);
    if (masks[3] && count != 1) tb_fail("test", $sformatf("UE_CNT %0d after a burst with one bad word, expected 1", count));
    settle(500);
  endtask

  // Two ports read one line, A for word 0 and B for word 3, and word 3 is uncorrectable. When B joins
  // A's entry, A gets OKAY without word 3 in RUSER and B gets SLVERR on the beat holding word 3.
  // The bank is first opened in another row, so A waits for PRE and ACT and B can join it.
  int coal_joined;

  task test_coal_ue_partner();
    tm.pred_en = 0;
    tm.coal_en = 1;
    tm.ref_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    coal_joined = 0;
    for (int round = 0; round < 8; round++) begin
      bit [34:0] line = addr_of(round % 4, round % 3, 2, 220 + round, 7);
      pv_axi_txn first;
      pv_axi_txn partner;
      bit [7:0] masks;
      int rds;
      do_txn(line_write(0, line, ALL_BYTES, FILL_P));
      settle(2000);
      do_txn(make_read(1, addr_of(round % 4, round % 3, 2, 900, 0), 1, 5));
      dev.inject(line[34:6], 3, 72'h0_0000_0004_0000_0001);
      sb.model.inject_ue(line[34:6], 3, 64'h0004_0000_0001, now_cycle);
      log_reads = 1;
      rd_cmd_log.delete();
      first = make_read(2, line, 1, 5, PV_BURST_INCR, 24'h00_0001, 8'h05);
      partner = make_read(3, line, 1, 5, PV_BURST_INCR, 24'h00_0008, 8'h06);
      send(first);
      repeat (1 + round % 3) @(posedge vif.clk);
      send(partner);
      wait_idle();
      log_reads = 0;
      rds = reads_of_line(line, masks);
      if (rds == 1 && masks == 8'h09) coal_joined++;
      tb_note("test", $sformatf("round %0d: %0d RDs for the line, words %02x, RUSER %02x and %02x",
                                round, rds, masks, first.group_ruser[0], partner.group_ruser[0]));
      if (first.group_ruser[0] != 8'h01) tb_fail("test", $sformatf("round %0d: word 0 reader got RUSER %02x, expected 01", round, first.group_ruser[0]));
      if (worst_resp(first) != PV_RESP_OKAY) tb_fail("test", $sformatf("round %0d: word 0 reader got SLVERR", round));
      // Word 3 is in the first beat, which alone holds a bad demanded word
      if (partner.rresp.size() != 2 || partner.rresp[0] != PV_RESP_SLVERR || partner.rresp[1] != PV_RESP_OKAY)
        tb_fail("test", $sformatf("round %0d: word 3 reader responses are not SLVERR then OKAY", round));
      if ((partner.group_ruser[0] & 8'h08) == 0) tb_fail("test", $sformatf("round %0d: word 3 reader RUSER %02x lacks word 3", round, partner.group_ruser[0]));
      settle(500);
    end
    $display("MEASURE coal_ue_partner %0d of 8 rounds coalesced into one RD", coal_joined);
    if (coal_joined == 0) tb_fail("test", "no round coalesced, so the shared bad word was not exercised");
    settle(200);
  endtask

  // JOIN INTO A PREDICTED HIT

  // E1 demands word 0 with word 1 predicted and hits a row open in sector 0 only. R2 demands word 1
  // and joins E1 while a long tWTR after a write holds every read of the rank. R2 must get word 1.
  task test_coal_pred_join();
    bit [34:0] train_line = addr_of(0, 0, 0, 100, 0);
    bit [34:0] check_line = addr_of(0, 1, 0, 200, 0);
    bit [7:0] ruser;
    int joined = 0;
    tm.twtr_s = 100;
    tm.twtr_l = 100;
    tm.wm_high = 1;
    tm.wm_low = 0;
    pred_start(1);
    tm.coal_en = 1;
    reg_write(PV_REG_CTRL, tm.ctrl_value());
    pred_train_word1(train_line);
    pred_step(sig_read(1, check_line, 8'h01, SIG_TRAIN), ruser);
    if (!expect_ruser("trained signature on a new line", ruser, 8'h03))
      tb_fail("test", "word 1 was not trained, so the join cannot be set up");

    for (int round = 0; round < 3; round++) begin
      bit [34:0] other_row = addr_of(0, 2, 1, 400 + 2 * round, 0);
      bit [34:0] open_line = addr_of(0, 2, 1, 401 + 2 * round, 0);
      bit [34:0] hit_line = addr_of(0, 2, 1, 401 + 2 * round, 5 + round);
      int bank = bank_of_line(open_line[34:6]);
      int wr_before;
      int waited = 0;
      int rds;
      bit [7:0] masks;
      pv_axi_txn e1;
      pv_axi_txn r2;
      do_txn(line_write(0, hit_line, ALL_BYTES, FILL_P));
      settle(500);
      pred_step(sig_read(2, other_row, 8'hFF, SIG_QUIET), ruser);
      pred_step(sig_read(2, open_line, 8'h01, SIG_QUIET), ruser);
      if (!dev.bank_open[bank] || dev.bank_row[bank] != 16'(401 + 2 * round) || dev.bank_sectors[bank] != 8'h01)
        tb_fail("test", $sformatf("round %0d: bank open %0d in row %0d with sectors %02x, expected sector 0 alone",
                                  round, dev.bank_open[bank], dev.bank_row[bank], dev.bank_sectors[bank]));

      // The write to another bank of rank 0 starts the tWTR hold
      wr_before = dev.wr_count;
      send(make_write(1, addr_of(0, 3, 3, 450, round), 0, 3));
      while (dev.wr_count == wr_before && waited < 4000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (dev.wr_count == wr_before) tb_fail("test", "the write never reached the DFI");
      log_reads = 1;
      rd_cmd_log.delete();
      e1 = sig_read(3, hit_line, 8'h01, SIG_TRAIN);
      r2 = sig_read(0, hit_line, 8'h02, SIG_QUIET);
      send(e1);
      repeat (2 + round) @(posedge vif.clk);
      send(r2);
      wait_idle();
      log_reads = 0;
      rds = reads_of_line(hit_line, masks);
      if (rds == 1) joined++;
      tb_note("test", $sformatf("round %0d: %0d RDs for the line, words %02x, RUSER E1 %02x R2 %02x",
                                round, rds, masks, e1.group_ruser[0], r2.group_ruser[0]));
      if ((r2.group_ruser[0] & 8'h02) == 0 || worst_resp(r2) != PV_RESP_OKAY)
        tb_fail("test", $sformatf("round %0d: R2 got RUSER %02x resp %0d, expected word 1 with OKAY",
                                  round, r2.group_ruser[0], worst_resp(r2)));
      expect_bytes(r2, 8, 15, FILL_P, PV_RESP_OKAY, "R2 demand word 1");
      expect_bytes(e1, 0, 7, FILL_P, PV_RESP_OKAY, "E1 demand word 0");
      repeat (100) @(posedge vif.clk);
    end
    $display("MEASURE coal_pred_join %0d of 3 rounds served both reads with one RD", joined);
    if (joined == 0) tb_fail("test", "R2 never joined E1, so the join was not exercised");
    settle(200);
  endtask

  // RACES WITH REFRESH, POWER-DOWN AND SELF-REFRESH

  // Reads and writes to four banks of rank 0, with predictions, coalescing and masks that widen
  // latches, while REF, PREA, PDE and PDX come every few hundred cycles
  function pv_axi_txn dense_txn(int port);
    bit [15:0] sigs[3] = '{16'h1234, 16'h0A0B, 16'h0000};
    bit [34:0] a = addr_of(0, rand_range(0, 1), rand_range(0, 1), rand_range(0, 2), rand_range(0, 7), 8 * rand_range(0, 7));
    pv_axi_txn txn;
    if (chance(30)) begin
      txn = make_write(port, a & ~35'h3F, rand_range(0, 1), 5, PV_BURST_INCR, chance(15) ? 9'(rand32()) & 9'h0FF : 9'h0,
                       8'(rand_range(0, 3)), chance(20));
    end else if (chance(40)) begin
      txn = make_read(port, a, 0, 3, PV_BURST_INCR, {sigs[rand_range(0, 2)], 8'h00}, 8'(rand_range(0, 3)));
    end else begin
      bit [7:0] mask = 0;
      for (int i = rand_range(1, 3); i > 0; i--) mask[rand_range(0, 7)] = 1'b1;
      txn = make_read(port, a & ~35'h3F, 1, 5, PV_BURST_INCR, {sigs[rand_range(0, 2)], mask}, 8'(rand_range(0, 3)));
    end
    txn.qos = 4'(rand32());
    return txn;
  endfunction

  task dense_traffic(input int bursts, input int idle_pct);
    int sent = 0;
    while (sent < bursts) begin
      for (int p = 0; p < 4; p++)
        if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < 6 && sent < bursts) begin
          send(dense_txn(p));
          sent++;
        end
      @(posedge vif.clk);
      if (chance(idle_pct)) repeat (rand_range(10, 60)) @(posedge vif.clk);
    end
  endtask

  task test_race_ref_dense();
    tm.trefi = 160 + 40 * ((seed - 1) % 3);
    tm.trfc = 16;
    tm.txs = 24;
    tm.txp = 6;
    tm.pd_en = 1;
    tm.pd_idle = 6;
    tm.pred_en = 1;
    tm.coal_en = 1;
    watchdog_limit = 1000000;
    tb_start();
    set_ports(90, 90, 0);
    dense_traffic(3000, 2);
    wait_idle(200000);
    $display("MEASURE race_ref_dense rank 0: %0d REFs, longest interval %0.2f x tREFI, %0d widening PREs, %0d ACTs, %0d RDs, %0d WRs",
             dev.ref_count[0], real'(dev.ref_gap_max[0]) / real'(tm.trefi), dev.widen_count, dev.act_count, dev.rd_count, dev.wr_count);
    settle();
  endtask

  // Self-refresh is requested and released while the dense traffic keeps arriving, so requests are
  // queued across every entry and exit
  bit race_sr_on;

  task test_race_sr_queued();
    tm.trefi = 200;
    tm.trfc = 16;
    tm.txs = 24;
    tm.pred_en = 1;
    tm.coal_en = 1;
    tm.pd_en = seed % 2;
    tm.pd_idle = 6;
    watchdog_limit = 1000000;
    tb_start();
    set_ports(90, 90, 0);
    race_sr_on = 1;
    fork
      begin
        dense_traffic(2400, 1);
        race_sr_on = 0;
      end
    join_none
    for (int round = 0; round < 6 && race_sr_on; round++) begin
      repeat (rand_range(150, 600)) @(posedge vif.clk);
      sr_enter();
      reg_expect(PV_REG_STATUS, 32'd1 << PV_STAT_SR, 32'd1 << PV_STAT_SR);
      repeat (rand_range(20, 400)) @(posedge vif.clk);
      sr_exit();
    end
    wait fork;
    wait_idle(200000);
    reg_expect(PV_REG_STATUS, 0, 32'd1 << PV_STAT_SR);
    settle();
  endtask
