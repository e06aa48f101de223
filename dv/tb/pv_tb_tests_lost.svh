  // LOST READS AND THE ENTRIES BEHIND THEM

  // Index of the first RD of a line in burst_log from first on, or -1 when none came in time
  task wait_line_read(input bit [34:0] line, input int first, output int index, input int limit = 2000);
    index = -1;
    for (int waited = 0; waited < limit && index < 0; waited++) begin
      for (int i = first; i < burst_log.size(); i++)
        if (burst_log[i].is_read && burst_log[i].line == line[34:6]) begin
          index = i;
          break;
        end
      if (index < 0) @(posedge vif.clk);
    end
  endtask

  function bit [63:0] pattern_word(int word);
    bit [63:0] data;
    for (int b = 0; b < 8; b++) data[8*b+:8] = fill_byte(FILL_P, 8 * word + b);
    return data;
  endfunction

  function int distinct_cycles(int first);
    bit cycles[longint];
    for (int i = first; i < phy_error_pos.size(); i++) cycles[phy_error_pos[i] / 8] = 1'b1;
    return cycles.size();
  endfunction

  // Lines of random data in DRAM, then junk in every write buffer line. A merged word that
  // misses its fill then shows stale bytes of another line instead of its own old bytes.
  task lost_preload(input bit [34:0] lines[$]);
    foreach (lines[i]) send(make_write(i % 4, lines[i], 1, 5));
    wait_idle();
    for (int i = 0; i < 48; i++) send(line_write(i % 4, addr_of(3, i % 4, 3, 900 + i / 4, i), ALL_BYTES, FILL_DB));
    wait_idle();
    settle(1500);
  endtask

  // One partial write to a drained line, whose RMW read loses one beat, and a partial write to
  // another word of the line sent delay cycles after that RD. Returns 1 when the merged word
  // reads back poisoned, 0 when it reads back filled.
  task lost_merge_round(input bit [34:0] line, input bit [63:0] first_bytes, input bit [63:0] merge_bytes,
                        input int lost_beat, input int delay, input int port, output bit poisoned);
    pv_axi_txn first, merge, read;
    bit [7:0] partial_words = 0;
    int merge_word = -1;
    int rd;
    int start = burst_log.size();
    int dropped = phy.dropped;
    bit [7:0] merge_fill = 8'hD2;
    bit [63:0] want;
    poisoned = 0;
    for (int word = 0; word < 8; word++) begin
      if (first_bytes[8*word+:8] != 0 && first_bytes[8*word+:8] != 8'hFF) partial_words[word] = 1'b1;
      if (merge_bytes[8*word+:8] != 0) merge_word = word;
    end
    want = sb.model.expect_settled_data({line[34:6], 3'(merge_word)});
    for (int b = 0; b < 8; b++) if (merge_bytes[8*merge_word+b]) want[8*b+:8] = merge_fill;

    phy.drop_beat(0, lost_beat);
    first = line_write(port, line, first_bytes, FILL_D1);
    merge = line_write((port + 1) % 4, line, merge_bytes, merge_fill);
    send(first);
    wait_line_read(line, start, rd);
    if (rd < 0) begin
      tb_fail("test", $sformatf("no RMW read of line %09x", line));
      return;
    end
    if (burst_log[rd].mask != partial_words)
      tb_fail("test", $sformatf("RMW read mask %02x, expected the partial words %02x", burst_log[rd].mask, partial_words));
    repeat (delay) @(posedge vif.clk);
    send(merge);
    wait_accepted(merge);
    if (merge.t_addr >= burst_log[rd].first_pos / 8)
      tb_fail("test", $sformatf("merge accepted in cycle %0d, after the lost fill was due in cycle %0d",
                                merge.t_addr, burst_log[rd].first_pos / 8));
    wait_idle();
    settle(1500);
    if (phy.dropped != dropped + 1) tb_fail("test", $sformatf("%0d beats dropped, expected 1", phy.dropped - dropped));

    // DRAM holds the merged word poisoned, or clean with the old bytes filled in
    begin
      bit [63:0] data;
      int kind = ecc_decode(dev.load({line[34:6], 3'(merge_word)}), data);
      if (kind == 0 && data != want)
        tb_fail("test", $sformatf("word %0d stored clean as %016x, expected %016x", merge_word, data, want));
      if (kind == 1) tb_fail("test", $sformatf("word %0d stored with a single-bit error", merge_word));
    end

    // Every word alone, against the reference model
    for (int word = 0; word < 8; word++) begin
      bit [1:0] resp;
      read = word_read((port + 2) % 4, line, 8'd1 << word);
      do_txn(read);
      void'(read_byte(read, 8 * word, resp));
      if (word == merge_word) poisoned = resp == PV_RESP_SLVERR;
    end
    tb_note("test", $sformatf("line %09x, partial words %02x, beat %0d lost, word %0d merged %0d cycles after the RD, %s",
                              line, partial_words, lost_beat, merge_word, delay, poisoned ? "poisoned" : "filled"));
  endtask

  // Lines drained, bytes 4 to 7 of word 1 written, RDLAT at CL + 32, the RMW read of word 1 loses
  // its only beat, and bytes 0 to 5 of word 5 merge while that read is in flight. The merge is
  // sent 0 to 9 cycles after the RD, one line each, because the entry's window moves with timing.
  task test_rmw_lost_merge();
    bit [34:0] lines[$];
    int poisoned_count = 0;
    tm.pred_en = 0;
    tm.set_latency(8, 0);
    tb_start();
    set_ports(100, 100, 0);
    for (int delay = 0; delay < 10; delay++) lines.push_back(addr_of(1, 2, 1, 90 + delay, 12));
    lost_preload(lines);

    foreach (lines[delay]) begin
      bit poisoned;
      lost_merge_round(lines[delay], 64'hF0 << 8, 64'h3F << 40, 0, delay, 0, poisoned);
      poisoned_count += poisoned;
      reg_write(PV_REG_IRQ_STAT, 32'hF);
    end
    $display("MEASURE rmw_lost_merge %0d rounds, %0d merged words poisoned", lines.size(), poisoned_count);
    settle(500);
  endtask

  // Rounds on lines of their own, each with one to three partial words in the first write, a
  // random lost beat of its RMW read and a random partial word merged 0 to 4 cycles after the RD
  task test_rmw_lost_random();
    int rounds = 12;
    int poisoned_count = 0;
    bit [34:0] lines[$];
    tm.pred_en = 0;
    tm.set_latency(rand_range(6, 8), 0);
    tb_start();
    set_ports(100, 100, 0);
    for (int k = 0; k < rounds; k++) lines.push_back(addr_of(k % 4, (k / 4) % 4, k % 3, 200 + k, 20 + k));
    lost_preload(lines);

    foreach (lines[k]) begin
      bit [63:0] first_bytes = 0;
      bit [63:0] merge_bytes = 0;
      bit [7:0] words = 0;
      int merge_word;
      bit poisoned;
      for (int n = rand_range(1, 3); n > 0; n--) words[rand_range(0, 7)] = 1'b1;
      for (int word = 0; word < 8; word++)
        if (words[word]) first_bytes[8*word+:8] = partial_byte_mask();
      do merge_word = rand_range(0, 7); while (words[merge_word]);
      merge_bytes[8*merge_word+:8] = partial_byte_mask();
      lost_merge_round(lines[k], first_bytes, merge_bytes, rand_range(0, popcount8(words) - 1), rand_range(0, 4),
                       k % 4, poisoned);
      poisoned_count += poisoned;
      reg_write(PV_REG_IRQ_STAT, 32'hF);
    end
    $display("MEASURE rmw_lost_random %0d rounds, %0d merged words poisoned, RDLAT %0d", rounds, poisoned_count, tm.rdlat);
    settle(500);
  endtask

  // Scrub whose re-read of the corrected word is uncorrectable while DRAM stays clean
  task test_scrub_reread_ue();
    bit [34:0] line = addr_of(1, 2, 1, 77, 9);
    int word = 3;
    bit [31:0] key = {line[34:6], 3'(word)};
    bit [31:0] count;
    bit [63:0] data;
    pv_axi_txn read;
    tm.pred_en = 0;
    tm.scrub_en = 1;
    tb_start();
    set_ports(100, 100, 0);
    do_txn(line_write(0, line, ALL_BYTES, FILL_P));
    settle(1500);
    if (ecc_decode(dev.load(key), data) != 0 || data != pattern_word(word))
      tb_fail("test", $sformatf("word %0d not in DRAM before the read, %018x", word, dev.load(key)));

    // Bit 13 on the AXI read, bits 3 and 40 on the re-read
    phy.flip_word(line[34:6], word, 0, 72'd1 << 13);
    phy.flip_word(line[34:6], word, 1, (72'd1 << 3) | (72'd1 << 40));
    reg_write(PV_REG_CE_CNT, 0);
    reg_write(PV_REG_UE_CNT, 0);
    read = word_read(1, line, 8'hFF);
    do_txn(read);
    expect_bytes(read, 0, 63, FILL_P, PV_RESP_OKAY, "read with a corrected beat");
    settle(2000);

    if (phy.flipped != 2) tb_fail("test", $sformatf("%0d beats flipped, expected 2, so word %0d was not re-read", phy.flipped, word));
    reg_read(PV_REG_CE_CNT, count);
    if (count != 1) tb_fail("test", $sformatf("CE_CNT %0d, expected 1", count));
    reg_read(PV_REG_UE_CNT, count);
    if (count != 1) tb_fail("test", $sformatf("UE_CNT %0d, expected 1 for the re-read", count));
    case (ecc_decode(dev.load(key), data))
      0: if (data != pattern_word(word)) tb_fail("test", $sformatf("word %0d stored as %016x", word, data));
      1: tb_fail("test", $sformatf("word %0d stored with a single-bit error", word));
      default: tb_fail("test", $sformatf("word %0d stored bad, %018x", word, dev.load(key)));
    endcase

    read = word_read(2, line, 8'hFF);
    do_txn(read);
    expect_bytes(read, 0, 63, FILL_P, PV_RESP_OKAY, "read after the scrub");
    settle(500);
  endtask

  // Index of the first RD of a line from first on that reads a word of words, or -1
  function int line_read_of(bit [34:0] line, bit [7:0] words, int first);
    for (int i = first; i < burst_log.size(); i++)
      if (burst_log[i].is_read && burst_log[i].line == line[34:6] && (burst_log[i].mask & words) != 0)
        return i;
    return -1;
  endfunction

  // SCRUB WORDS THAT JOIN A RE-READ IN FLIGHT
  // Word 5 of the line holds a single-bit error in DRAM, and an AXI read of it asks for a scrub
  // that joins the line's write entry. Kinds 0 and 1 open that entry with a scrub of word 3,
  // whose re-read comes back uncorrectable (0) or loses its beat (1). Kind 2 opens it with a
  // partial write of word 1, whose RMW read loses its beat. Word 5 keeps its error only when
  // the lost read carried it, and is written back clean otherwise.
  task scrub_join_round(input bit [34:0] line, input int kind, input int delay, output bit in_flight);
    bit [31:0] key3 = {line[34:6], 3'd3};
    bit [31:0] key5 = {line[34:6], 3'd5};
    bit [71:0] stored5;
    bit [63:0] data;
    int start = burst_log.size();
    int dropped = phy.dropped;
    int first_rd, join_rd, bad_rd;
    bit drop_set = 0;
    pv_axi_txn read, write;
    in_flight = 0;

    dev.inject(line[34:6], 5, 72'd1 << 20);
    stored5 = dev.load(key5);
    if (kind < 2) begin
      phy.flip_word(line[34:6], 3, 0, 72'd1 << 13);
      if (kind == 0) phy.flip_word(line[34:6], 3, 1, (72'd1 << 3) | (72'd1 << 40));
      send(word_read(1, line, 8'h08));
      wait_line_read(line, start, first_rd);
      if (first_rd < 0) begin
        tb_fail("test", $sformatf("no RD of word 3 of line %09x", line));
        return;
      end
      repeat (delay) @(posedge vif.clk);
      send(word_read(2, line, 8'h20));
    end else begin
      send(word_read(2, line, 8'h20));
    end

    // The read of word 5, then the loss armed for the line's next RD
    for (int waited = 0; waited < 2000; waited++) begin
      join_rd = line_read_of(line, 8'h20, start);
      if (join_rd >= 0) break;
      @(posedge vif.clk);
    end
    if (join_rd < 0) begin
      tb_fail("test", $sformatf("no RD of word 5 of line %09x", line));
      return;
    end
    if (kind > 0 && line_read_of(line, 8'hFF, join_rd + 1) < 0) begin
      phy.drop_beat(0, 0);
      drop_set = 1;
    end
    if (kind == 2) begin
      repeat (delay) @(posedge vif.clk);
      write = line_write(0, line, 64'hF0 << 8, FILL_D1);
      send(write);
    end
    wait_idle();
    settle(1500);

    // The read that came back bad: the second one of word 3, or the one that lost its beat
    if (kind == 0) bad_rd = line_read_of(line, 8'h08, first_rd + 1);
    else bad_rd = drop_set ? line_read_of(line, 8'hFF, join_rd + 1) : -1;
    if (drop_set && phy.dropped != dropped + 1)
      tb_fail("test", $sformatf("%0d beats dropped, expected 1", phy.dropped - dropped));
    if (!drop_set && kind > 0) tb_note("test", $sformatf("line %09x: the entry's read went out before word 5's", line));
    // An estimate: the scrub of word 5 reaches the write queue about seven cycles after its data,
    // and the bad read's fill about three cycles after its own
    if (bad_rd >= 0 && (burst_log[bad_rd].mask & 8'h20) == 0 &&
        burst_log[bad_rd].cycle >= burst_log[join_rd].cycle + 4 &&
        burst_log[bad_rd].cycle <= burst_log[join_rd].first_pos / 8 + 7)
      in_flight = 1;

    // DRAM after the round
    if (kind < 2 && (ecc_decode(dev.load(key3), data) != 0 || data != pattern_word(3)))
      tb_fail("test", $sformatf("line %09x: word 3 stored as %018x", line, dev.load(key3)));
    if (kind > 0 && bad_rd >= 0 && (burst_log[bad_rd].mask & 8'h20) != 0) begin
      if (dev.load(key5) != stored5)
        tb_fail("test", $sformatf("line %09x: word 5 written after its re-read was lost, %018x", line, dev.load(key5)));
    end else if (ecc_decode(dev.load(key5), data) != 0 || data != pattern_word(5)) begin
      tb_fail("test", $sformatf("line %09x kind %0d delay %0d: word 5 not written back, %018x", line, kind, delay,
                                dev.load(key5)));
    end

    // A read that still meets the error asks for a scrub, which must finish before the next round
    read = word_read(3, line, 8'hFF);
    do_txn(read);
    settle(500);
    tb_note("test", $sformatf("line %09x kind %0d delay %0d: RD of word 5 in cycle %0d, bad read %02x in cycle %0d, %s",
                              line, kind, delay, burst_log[join_rd].cycle, bad_rd >= 0 ? burst_log[bad_rd].mask : 8'h00,
                              bad_rd >= 0 ? burst_log[bad_rd].cycle : -1, in_flight ? "joined in flight" : "not in flight"));
    reg_write(PV_REG_IRQ_STAT, 32'hF);
  endtask

  // Every kind with the second request sent 0 to 22 cycles after the first one's RD, in steps of
  // two, each on a line of its own. RDLAT is CL + 32, which widens the flight window.
  task test_scrub_join_bad();
    bit [34:0] lines[$];
    int joined[3] = '{0, 0, 0};
    tm.pred_en = 0;
    tm.scrub_en = 1;
    tm.set_latency(8, 0);
    tb_start();
    set_ports(100, 100, 0);
    for (int k = 0; k < 36; k++) lines.push_back(addr_of(k % 4, (k / 4) % 4, k % 3, 300 + k, 40 + k));
    foreach (lines[k]) send(line_write(k % 4, lines[k], ALL_BYTES, FILL_P));
    wait_idle();
    settle(1500);

    foreach (lines[k]) begin
      bit in_flight;
      scrub_join_round(lines[k], k % 3, 2 * (k / 3), in_flight);
      joined[k % 3] += in_flight;
    end
    $display("MEASURE scrub_join_bad 36 rounds, word 5 joined in flight: %0d uncorrectable, %0d lost scrub, %0d lost RMW",
             joined[0], joined[1], joined[2]);
    if (joined[0] == 0 || joined[1] == 0 || joined[2] == 0)
      tb_fail("test", "a kind never had word 5 join while the entry's read was in flight");
    settle(500);
  endtask

  // Two full-line row hits of rank 2 in bank groups 0 and 1, in flight together. The first loses
  // beat 0, the second beat 7, and an unexpected beat follows in the cycle after the second's last.
  task test_phy_cnt_flush();
    bit [34:0] lines[2] = '{addr_of(2, 0, 1, 40, 5), addr_of(2, 1, 2, 41, 6)};
    pv_axi_txn reads[2];
    int start, errors_from, dropped, acts;
    int want;
    longint last_pos, extra_pos;
    bit [31:0] count;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    foreach (lines[i]) do_txn(line_write(i, lines[i], ALL_BYTES, FILL_P));
    settle(1500);
    foreach (lines[i]) do_txn(word_read(i, lines[i], 8'hFF));
    settle(200);

    reg_write(PV_REG_PHY_CNT, 0);
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    start = burst_log.size();
    errors_from = phy_error_pos.size();
    dropped = phy.dropped;
    acts = dev.act_count;
    phy.drop_beat(0, 0);
    phy.drop_beat(1, 7);
    sb.phy_fault_window(now_cycle, now_cycle + 400);
    foreach (lines[i]) begin
      reads[i] = word_read(i, lines[i], 8'hFF, 8'(i));
      send(reads[i]);
    end
    for (int waited = 0; waited < 2000 && burst_log.size() < start + 2; waited++) @(posedge vif.clk);
    if (burst_log.size() < start + 2) begin
      tb_fail("test", "the two reads were not issued");
      return;
    end

    // The extra beat goes in once the second RD is known, well ahead of its cycle
    last_pos = burst_log[start + 1].first_pos + 7;
    extra_pos = 8 * (last_pos / 8 + 1) + 3;
    if (extra_pos / 8 <= now_cycle + 1)
      tb_fail("test", $sformatf("cycle %0d of the unexpected beat already passed", extra_pos / 8));
    phy.extra_beat(extra_pos, ecc_encode(64'h0123_4567_89AB_CDEF));
    for (int i = 0; i < 2; i++)
      if (!burst_log[start + i].is_read || burst_log[start + i].mask != 8'hFF)
        tb_fail("test", $sformatf("command %0d after the reads is not a full-line RD", i));
    if (dev.act_count != acts) tb_fail("test", "the reads were not row hits");
    if (burst_log[start + 1].cycle > (burst_log[start].first_pos + 7) / 8)
      tb_fail("test", "the second RD came after the first one's last beat");
    wait_idle();
    repeat (400) @(posedge vif.clk);

    if (phy.dropped != dropped + 2) tb_fail("test", $sformatf("%0d beats dropped, expected 2", phy.dropped - dropped));
    want = distinct_cycles(errors_from);
    reg_read(PV_REG_PHY_CNT, count);
    if (count != want) tb_fail("test", $sformatf("PHY_CNT %0d, expected %0d", count, want));
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_PHY, 32'd1 << PV_IRQ_PHY);
    foreach (reads[i])
      foreach (reads[i].rresp[beat])
        if (reads[i].rresp[beat] != PV_RESP_SLVERR)
          tb_fail("test", $sformatf("read %0d beat %0d of a flushed burst returned OKAY", i, beat));
    $display("MEASURE phy_cnt_flush error cycles %0d, PHY_CNT %0d", want, count);

    sb.phy_fault_window(-1, -1);
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    foreach (lines[i]) begin
      pv_axi_txn again = word_read(i, lines[i], 8'hFF);
      do_txn(again);
      expect_bytes(again, 0, 63, FILL_P, PV_RESP_OKAY, "read after the flush");
    end
    settle(500);
  endtask

  task run_lost_test(input string name);
    case (name)
      "rmw_lost_merge":  test_rmw_lost_merge();
      "rmw_lost_random": test_rmw_lost_random();
      "scrub_reread_ue": test_scrub_reread_ue();
      "scrub_join_bad":  test_scrub_join_bad();
      "phy_cnt_flush":   test_phy_cnt_flush();
      default: tb_fail("test", $sformatf("no test named %s", name));
    endcase
  endtask
