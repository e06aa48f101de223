  // COVERAGE CLOSURE
  // Every burst type, size and length class, written and then read back. INCR bursts start on a
  // 4 KB page so the longest legal length of each size fits, and narrow INCR bursts start unaligned.
  task test_cov_bursts();
    int incr_lens[6] = '{1, 3, 6, 12, 100, 256};
    int wrap_lens[4] = '{2, 4, 8, 16};
    int fixed_lens[2] = '{1, 6};
    pv_axi_txn bursts[$];
    int count = 0;
    tb_start();
    set_ports(100, 100, 0);
    for (int size = 0; size <= 5; size++) begin
      foreach (incr_lens[i]) begin
        int len = incr_lens[i] << size > 4096 ? 4096 >> size : incr_lens[i];
        bit [34:0] page = addr_of(count % 4, 0, (count / 4) % 4, 300 + count, 0);
        bursts.push_back(make_read(count % 4, page + (size > 0 ? (1 << size) - 1 : 0), len - 1, size));
        count++;
      end
      foreach (wrap_lens[i]) begin
        bit [34:0] page = addr_of(count % 4, 0, (count / 4) % 4, 300 + count, 0);
        bursts.push_back(make_read(count % 4, page + (1 << size), wrap_lens[i] - 1, size, PV_BURST_WRAP));
        count++;
      end
      foreach (fixed_lens[i]) begin
        bit [34:0] page = addr_of(count % 4, 0, (count / 4) % 4, 300 + count, 0);
        bursts.push_back(make_read(count % 4, page + 8, fixed_lens[i] - 1, size, PV_BURST_FIXED));
        count++;
      end
    end

    // Writes first, so every read returns written data
    foreach (bursts[i])
      send(make_write(bursts[i].port, bursts[i].addr, bursts[i].len, bursts[i].size, bursts[i].burst, 0,
                      8'(i % 8)));
    wait_idle();
    foreach (bursts[i]) send(bursts[i]);
    wait_idle();
    settle();
  endtask

  // Refresh credit at both ends. Idle ranks pull in, and one busy rank whose tRFC takes most of
  // tREFI postpones until the credit is spent and refreshes back to back at the limit.
  task test_cov_ref_credit();
    tm.trefi = 64;
    tm.trfc = 40;
    tm.txs = 48;
    watchdog_limit = 600000;
    tb_start();
    repeat (2000) @(posedge vif.clk);
    set_ports(100, 100, 0);
    rank_lo = 1;
    rank_hi = 1;
    row_span = 16;
    rand_traffic(1500, 30, 12);
    wait_idle();
    for (int r = 0; r < 4; r++) $display("NOTE  rank %0d refreshes: %0d", r, dev.ref_count[r]);
    settle();
  endtask

  // Power-down of idle ranks while another rank has requests queued
  task test_cov_pd_queued();
    tm.pd_en = 1;
    tm.pd_idle = 16;
    tb_start();
    set_ports(100, 100, 0);
    for (int round = 0; round < 4; round++) begin
      rank_lo = round;
      rank_hi = round;
      rand_traffic(200, 40, 12);
      wait_idle();
      repeat (300) @(posedge vif.clk);
    end
    settle();
  endtask

  // A corrected, an uncorrectable and a poisoned word on every beat of a full-line burst
  task test_cov_ecc_beats();
    bit [31:0] count;
    bit [34:0] poisoned = addr_of(2, 1, 3, 410, 40);
    tb_start();
    set_ports(100, 100, 0);
    for (int k = 0; k < 8; k++) begin
      bit [34:0] corrected = addr_of(2, 1, 3, 410, k);
      bit [34:0] bad = addr_of(2, 1, 3, 410, 16 + k);
      dev.inject(corrected[34:6], k, 72'h1 << (3 + 7 * k));
      dev.inject(bad[34:6], k, 72'h3 << (5 + 6 * k));
      sb.model.inject_ue(bad[34:6], k, 64'h3 << (5 + 6 * k), now_cycle);
      do_txn(make_read(k % 4, corrected, 1, 5));
      do_txn(make_read((k + 1) % 4, bad, 1, 5));
    end
    reg_read(PV_REG_CE_CNT, count);
    if (count < 8) tb_fail("test", $sformatf("CE_CNT %0d, expected at least 8", count));
    reg_read(PV_REG_UE_CNT, count);
    if (count != 8) tb_fail("test", $sformatf("UE_CNT %0d, expected 8", count));

    do_txn(make_write(0, poisoned, 1, 5, PV_BURST_INCR, 9'h100));
    settle();
    do_txn(make_read(1, poisoned, 1, 5));
    reg_read(PV_REG_UE_CNT, count);
    if (count != 9) tb_fail("test", $sformatf("UE_CNT %0d, expected 9", count));
    settle();
  endtask

  // Scrubs of corrected reads while full-line writes keep the write queue at its watermark
  task test_cov_scrub_drop();
    bit [31:0] count;
    tm.wm_high = 48;
    tm.wm_low = 44;
    tb_start();
    set_ports(100, 100, 0);
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 24; i++) begin
        bit [34:0] line = addr_of(0, i % 4, (i / 4) % 4, 500 + round, i);
        dev.inject(line[34:6], i % 8, 72'h1 << (i + 2 * round));
      end
      for (int i = 0; i < 96; i++)
        send(make_write(i % 2, addr_of(1 + i % 3, i % 4, (i / 4) % 4, 600 + round, i % 64), 1, 5));
      repeat (100) @(posedge vif.clk);
      for (int i = 0; i < 24; i++)
        send(make_read(2 + i % 2, addr_of(0, i % 4, (i / 4) % 4, 500 + round, i), 1, 5));
      wait_idle();
    end
    reg_read(PV_REG_DROP_CNT, count);
    $display("NOTE  DROP_CNT %0d", count);
    settle();
  endtask

  task run_cov_test(input string name);
    case (name)
      "cov_bursts":     test_cov_bursts();
      "cov_ref_credit": test_cov_ref_credit();
      "cov_pd_queued":  test_cov_pd_queued();
      "cov_ecc_beats":  test_cov_ecc_beats();
      "cov_scrub_drop": test_cov_scrub_drop();
      default: tb_fail("test", $sformatf("no test named %s", name));
    endcase
  endtask
