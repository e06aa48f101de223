class pv_tests;
  virtual pv_tb_if vif;
  pv_timing     tm;
  pv_phy_model  phy;
  pv_dev_model  dev;
  pv_scoreboard sb;
  pv_axi_master mst[4];
  string        test_name = "smoke";
  int           seed = 1;

  function new(virtual pv_tb_if bench, pv_timing timing, pv_phy_model phy_model, pv_dev_model device,
               pv_scoreboard scoreboard, pv_axi_master masters[4]);
    vif = bench;
    tm = timing;
    phy = phy_model;
    dev = device;
    sb = scoreboard;
    mst = masters;
  endfunction

  // APB ACCESS
  // The access is abandoned when vif.presetn falls under it; lost reports that.
  // With at_once set the setup phase starts on the current pclk cycle
  task apb_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                  output bit [31:0] rdata, output bit err, output bit lost, input bit at_once = 0);
    int waited = 0;
    lost = 0;
    rdata = 0;
    err = 0;
    if (!at_once) @(negedge vif.pclk);
    vif.apb_psel = 1;
    vif.apb_penable = 0;
    vif.apb_pwrite = write;
    vif.apb_paddr = addr;
    vif.apb_pwdata = wdata;
    @(negedge vif.pclk);
    vif.apb_penable = 1;
    forever begin
      @(posedge vif.pclk);
      if (!vif.presetn) begin
        lost = 1;
        break;
      end
      if (vif.apb_pready) begin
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

  task reg_write(input bit [11:0] addr, input bit [31:0] value);
    bit [31:0] rdata;
    bit err, lost;
    apb_access(1, addr, value, rdata, err, lost);
    if (err || lost) tb_fail("apb", $sformatf("write of %08x to %03x: PSLVERR %0d, lost %0d", value, addr, err, lost));
  endtask

  task reg_read(input bit [11:0] addr, output bit [31:0] value);
    bit err, lost;
    apb_access(0, addr, 0, value, err, lost);
    if (err || lost) tb_fail("apb", $sformatf("read of %03x: PSLVERR %0d, lost %0d", addr, err, lost));
  endtask

  task reg_expect(input bit [11:0] addr, input bit [31:0] want, input bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] value;
    reg_read(addr, value);
    if ((value & mask) != (want & mask))
      tb_fail("apb", $sformatf("register %03x reads %08x, expected %08x under mask %08x", addr, value, want, mask));
  endtask

  task reg_poll(input bit [11:0] addr, input int bit_index, input bit want, input int limit);
    bit [31:0] value;
    for (int i = 0; i < limit; i++) begin
      reg_read(addr, value);
      if (value[bit_index] == want) return;
      repeat (20) @(posedge vif.clk);
    end
    tb_fail("apb", $sformatf("register %03x bit %0d never reached %0d", addr, bit_index, want));
  endtask

  // BRING-UP
  task program_registers();
    bit [11:0] offsets[12] = '{PV_REG_TIM0, PV_REG_TIM1, PV_REG_TIM2, PV_REG_TIM3, PV_REG_TIM4,
                               PV_REG_TIM5, PV_REG_TIM6, PV_REG_TIM7, PV_REG_PWR, PV_REG_MR,
                               PV_REG_QOS, PV_REG_SCHED};
    foreach (offsets[i]) reg_write(offsets[i], tm.reg_value(offsets[i]));
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 200);
  endtask

  task run_init();
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_INIT));
    reg_poll(PV_REG_STATUS, PV_STAT_INIT_DONE, 1, 2000);
    for (int r = 0; r < 4; r++) begin
      if (!dev.init_done[r]) tb_fail("init", $sformatf("rank %0d got no ZQC", r));
      if (dev.mr[r][0] != 16'(tm.cl) || dev.mr[r][1] != 16'(tm.cwl) || dev.mr[r][2] != 16'(tm.mr2) || dev.mr[r][3] != 16'(tm.mr3))
        tb_fail("init", $sformatf("rank %0d mode registers %04x %04x %04x %04x", r, dev.mr[r][0], dev.mr[r][1], dev.mr[r][2], dev.mr[r][3]));
    end
  endtask

  task tb_start();
    phy.rd_delay = tm.phy_rd_delay;
    phy.wr_delay = tm.phy_wr_delay;
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.presetn = 0;
    repeat (8) @(negedge vif.clk);
    vif.rst_n = 1;
    vif.presetn = 1;
    // The APB side may still refuse accesses for two clk and five pclk cycles after the core reset ends
    repeat (16) @(posedge vif.pclk);
    program_registers();
    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
  endtask

  task wait_idle(input int limit = 100000);
    int waited = 0;
    while (waited < limit) begin
      bit busy = sb.outstanding() != 0;
      for (int p = 0; p < 4; p++) if (!mst[p].idle()) busy = 1;
      if (!busy) return;
      @(posedge vif.clk);
      waited++;
    end
    tb_fail("watchdog", $sformatf("traffic did not drain in %0d cycles, %0d bursts open", limit, sb.outstanding()));
  endtask

  // Long enough for the write queue to drain by age and for scrubs to finish
  task settle(input int cycles = 2000);
    wait_idle();
    repeat (cycles) @(posedge vif.clk);
  endtask

  task end_test();
    bit pass = tb_errors == 0 && (dev.violations == 0 || dev.collect);
    $display("STAT  reads %0d writes %0d read beats %0d slverr beats %0d bytes checked %0d ACT %0d RD %0d WR %0d",
             sb.read_bursts, sb.write_bursts, sb.read_beats, sb.slverr_beats, sb.checked_bytes,
             dev.act_count, dev.rd_count, dev.wr_count);
    if (pass) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d, %0d errors", test_name, seed, tb_errors + (dev.collect ? 0 : dev.violations));
    $finish;
  endtask

  // TRANSACTIONS
  function pv_axi_txn make_read(int port, bit [34:0] addr, int len = 1, int size = 5,
                                          bit [1:0] burst = PV_BURST_INCR, bit [23:0] user = 0, bit [7:0] id = 0);
    pv_axi_txn txn = new();
    txn.is_write = 0;
    txn.port = port;
    txn.addr = addr;
    txn.len = 8'(len);
    txn.size = 3'(size);
    txn.burst = burst;
    txn.user = user;
    txn.id = id;
    return txn;
  endfunction

  // Strobes cover the active bytes of each beat, or a random part of them when partial is set
  function pv_axi_txn make_write(int port, bit [34:0] addr, int len = 1, int size = 5,
                                           bit [1:0] burst = PV_BURST_INCR, bit [8:0] user = 0,
                                           bit [7:0] id = 0, bit partial = 0);
    pv_axi_txn txn = make_read(port, addr, len, size, burst, 24'(user), id);
    txn.is_write = 1;
    txn.compute();
    for (int i = 0; i <= len; i++) begin
      bit [255:0] data;
      bit [31:0] strb = 0;
      for (int w = 0; w < 8; w++) data[32*w+:32] = rand32();
      for (int lane = 0; lane < 32; lane++) begin
        int offset = int'(((txn.beat_addr[i] & ~35'd31) + 35'(lane)) % 64);
        if (offset >= txn.beat_lo[i] && offset <= txn.beat_hi[i]) strb[lane] = partial ? chance(50) : 1'b1;
      end
      txn.wdata.push_back(data);
      txn.wstrb.push_back(strb);
    end
    return txn;
  endfunction

  function void send(pv_axi_txn txn);
    mst[txn.port].push(txn);
  endfunction

  // RANDOM TRAFFIC
  // Addresses fall in a few rows of a few banks, so hits, misses and conflicts all occur.
  int rank_lo = 0, rank_hi = 3;
  int row_span = 4;
  int col_span = 16;
  int fixed_pct = 2;
  int wrap_pct = 25;
  int narrow_pct = 30;
  int partial_pct = 20;
  int filter_pct = 10;
  int poison_pct = 3;
  int mask_pct = 20;
  int lock_pct = 5;

  function bit [34:0] rand_addr();
    return addr_of(rand_range(rank_lo, rank_hi), rand_range(0, 3), rand_range(0, 3),
                   rand_range(0, row_span - 1), rand_range(0, col_span - 1), rand_range(0, 63));
  endfunction

  function pv_axi_txn rand_txn(int port, bit is_write);
    pv_axi_txn txn;
    bit [34:0] addr = rand_addr();
    int size = chance(narrow_pct) ? rand_range(0, 4) : 5;
    int nbytes = 1 << size;
    bit [1:0] burst = PV_BURST_INCR;
    int len;
    int pick = rand_range(0, 99);
    if (pick < fixed_pct) burst = PV_BURST_FIXED;
    else if (pick < fixed_pct + wrap_pct) burst = PV_BURST_WRAP;

    if (burst == PV_BURST_WRAP) begin
      int lens[4] = '{1, 3, 7, 15};
      len = lens[rand_range(0, 3)];
      addr = addr & ~35'(nbytes - 1);
    end else if (burst == PV_BURST_FIXED) begin
      len = rand_range(0, 3);
    end else begin
      // INCR stays inside its 4 KB page
      int room = (4096 - int'(addr[11:0] & ~12'(nbytes - 1))) / nbytes;
      len = rand_range(0, (room < 8 ? room : 8) - 1);
    end

    if (is_write) begin
      bit [8:0] user = 0;
      if (chance(filter_pct)) user[7:0] = 8'(rand32());
      if (chance(poison_pct)) user[8] = 1;
      txn = make_write(port, addr, len, size, burst, user, 8'(rand_range(0, 7)), chance(partial_pct));
    end else begin
      bit [23:0] user = {16'(rand32()), 8'h00};
      if (chance(mask_pct)) user[7:0] = 8'(rand32());
      txn = make_read(port, addr, len, size, burst, user, 8'(rand_range(0, 7)));
    end
    txn.qos = 4'(rand32());
    txn.lock = chance(lock_pct);
    return txn;
  endfunction

  // Keeps every port busy for the given number of bursts, with the given share of writes
  task rand_traffic(input int bursts, input int write_pct, input int backlog = 6);
    int sent = 0;
    while (sent < bursts) begin
      for (int p = 0; p < 4; p++)
        if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < backlog && sent < bursts) begin
          send(rand_txn(p, chance(write_pct)));
          sent++;
        end
      @(posedge vif.clk);
    end
  endtask

  task set_ports(input int rready_pct, input int bready_pct, input int gap);
    for (int p = 0; p < 4; p++) begin
      mst[p].rready_pct = rready_pct;
      mst[p].bready_pct = bready_pct;
      mst[p].ar_gap_max = gap;
      mst[p].aw_gap_max = gap;
      mst[p].w_gap_pct = gap ? 10 : 0;
    end
  endtask

  // Runs one burst alone and waits for its response
  task do_txn(input pv_axi_txn txn);
    send(txn);
    wait_idle();
  endtask

  // SELF-TESTS OF THE MODELS

  task test_selftest_ecc();
    bit [7:0] examples[5] = '{8'h07, 8'h0B, 8'hE0, 8'h1F, 8'h8F};
    int columns[5] = '{0, 1, 55, 56, 63};
    foreach (columns[i])
      if (ecc_column(columns[i]) != examples[i]) tb_fail("ecc", $sformatf("column %0d is %02x", columns[i], ecc_column(columns[i])));
    for (int j = 0; j < 64; j++)
      if (ecc_column(j) != PV_ECC_COLS[8*j+:8])
        tb_fail("ecc", $sformatf("column %0d is %02x here and %02x in the RTL table", j, ecc_column(j), PV_ECC_COLS[8*j+:8]));
    for (int i = 0; i < 200; i++) begin
      bit [63:0] data = {rand32(), rand32()};
      bit [63:0] fixed;
      bit [71:0] beat = ecc_encode(data);
      int b1 = rand_range(0, 71);
      int b2 = (b1 + rand_range(1, 71)) % 72;
      if (ecc_decode(beat, fixed) != 0 || fixed != data) tb_fail("ecc", "clean word not clean");
      beat[b1] = ~beat[b1];
      if (ecc_decode(beat, fixed) != 1 || fixed != data) tb_fail("ecc", $sformatf("bit %0d not corrected", b1));
      beat[b2] = ~beat[b2];
      if (ecc_decode(beat, fixed) != 2) tb_fail("ecc", $sformatf("bits %0d and %0d not detected", b1, b2));
      if (ecc_decode(ecc_encode(data, 1), fixed) != 2) tb_fail("ecc", "poison codeword decodes");
    end
  endtask

  // Hand-written command streams, each with the rules it must break
  function bit [23:0] cmd_word(bit [3:0] op, int bg = 0, int ba = 0, int field = 0, bit [7:0] mask = 0);
    bit [23:0] word = 0;
    word[3:0] = op;
    word[5:4] = bg[1:0];
    word[7:6] = ba[1:0];
    if (op == PV_OP_ACT) word[23:8] = field[15:0];
    if (op == PV_OP_PRE) word[15:8] = mask;
    if (op == PV_OP_RD || op == PV_OP_WR) begin
      word[14:8] = field[6:0];
      word[22:15] = mask;
    end
    return word;
  endfunction

  function void expect_rules(pv_dev_model model, string step, string want[$]);
    string got = "";
    string need = "";
    foreach (model.rules[i]) got = {got, " ", model.rules[i]};
    foreach (want[i]) need = {need, " ", want[i]};
    if (got != need) tb_fail("selftest", $sformatf("%s: device flagged [%s], expected [%s]", step, got, need));
    model.rules.delete();
  endfunction

  task test_selftest_dev();
    pv_timing    timing = new();
    pv_phy_model phy_local = new();
    pv_dev_model model = new(timing, phy_local);
    bit [575:0]  none = 0;
    longint      t;
    bit [575:0]  data;
    bit [7:0]    valid;
    bit [63:0]   word;
    model.collect = 1;
    model.check_refresh = 0;
    for (int r = 0; r < 4; r++) begin
      model.init_done[r] = 1;
      model.cke_rise[r] = -100000;
    end

    // Legal open, full read, data from the background
    model.command(1000, 0, cmd_word(PV_OP_ACT, 1, 2, 77));
    model.command(1000 + timing.trcd, 0, cmd_word(PV_OP_RD, 1, 2, 5, 8'hFF));
    expect_rules(model, "open and read", '{});
    t = 2 * (1000 + timing.trcd + timing.cl);
    for (int k = 0; k < 8; k++)
      if (phy_local.rd_beat[t + k] != ecc_encode(background_word(line_of(0, 1, 2, 77, 5), k)))
        tb_fail("selftest", $sformatf("read beat %0d is not the background word", k));
    phy_local.read_cycle(t / 8, data, valid);
    phy_local.read_cycle(t / 8 + 1, data, valid);

    // Open sectors 1 to 6, read sectors 0 and 7
    model.command(1200, 0, cmd_word(PV_OP_PRE, 1, 2, 0, 8'h7E));
    model.command(1200 + timing.trp, 0, cmd_word(PV_OP_ACT, 1, 2, 78));
    model.command(1200 + timing.trp + timing.trcd, 0, cmd_word(PV_OP_RD, 1, 2, 5, 8'h81));
    expect_rules(model, "sectors 0 and 7 closed", '{"SECTOR_CLOSED"});
    t = 2 * (1200 + timing.trp + timing.trcd + timing.cl);
    if (ecc_decode(phy_local.rd_beat[t], word) != 2) tb_fail("selftest", "closed sector did not return poison");
    phy_local.rd_beat.delete();

    // Mask widened before the activate
    model.command(1400, 0, cmd_word(PV_OP_PRE, 1, 2, 0, 8'h01));
    model.command(1402, 0, cmd_word(PV_OP_PRE, 1, 2, 0, 8'h81));
    model.command(1400 + timing.trp, 0, cmd_word(PV_OP_ACT, 1, 2, 79));
    model.command(1400 + timing.trp + timing.trcd, 0, cmd_word(PV_OP_RD, 1, 2, 6, 8'h81));
    expect_rules(model, "widened mask", '{});
    if (model.widen_count != 1 || model.act_log_sectors[$] != 8'h81) tb_fail("selftest", "widening not tracked");
    phy_local.rd_beat.delete();

    // Bank timing
    model.command(1450, 0, cmd_word(PV_OP_PRE, 1, 2, 0, 8'hFF));
    model.command(1451, 0, cmd_word(PV_OP_ACT, 1, 2, 80));
    expect_rules(model, "early PRE and ACT", '{"tRAS", "tRTP", "tRP", "tRC"});
    model.command(1452, 0, cmd_word(PV_OP_RD, 1, 2, 0, 8'h01));
    expect_rules(model, "early RD", '{"tRCD"});
    model.command(1700, 0, cmd_word(PV_OP_PRE, 1, 2, 0, 8'hFF));
    model.command(1700 + timing.trp, 0, cmd_word(PV_OP_ACT, 1, 2, 81));
    expect_rules(model, "legal PRE and ACT", '{});
    model.command(1730, 0, cmd_word(PV_OP_PRE, 1, 2, 0, 8'hFF));
    model.command(1760, 0, cmd_word(PV_OP_ACT, 1, 2, 82));
    expect_rules(model, "PRE inside tRAS, ACT inside tRC", '{"tRAS", "tRC"});
    phy_local.rd_beat.delete();

    // Rank timing: ACT spacing and the sector window
    timing.tfaw = 200;
    model.command(3000, 1, cmd_word(PV_OP_ACT, 0, 0, 1));
    model.command(3002, 1, cmd_word(PV_OP_ACT, 1, 0, 1));
    model.command(3009, 1, cmd_word(PV_OP_ACT, 1, 1, 1));
    expect_rules(model, "ACT spacing", '{"tRRD_S", "tRRD_L"});
    model.command(3020, 1, cmd_word(PV_OP_ACT, 2, 0, 1));
    model.command(3030, 1, cmd_word(PV_OP_ACT, 3, 0, 1));
    expect_rules(model, "fifth full-row ACT in tFAW", '{"tFAW"});
    timing.tfaw = 34;

    // Column timing and the data bus
    model.command(3200, 1, cmd_word(PV_OP_RD, 0, 0, 0, 8'h0F));
    model.command(3201, 1, cmd_word(PV_OP_RD, 1, 0, 0, 8'h0F));
    expect_rules(model, "RD spacing", '{"tCCD_S", "BUS_OVERLAP"});
    model.command(3300, 1, cmd_word(PV_OP_RD, 0, 0, 1, 8'h01));
    model.command(3304, 1, cmd_word(PV_OP_RD, 0, 0, 2, 8'h01));
    expect_rules(model, "tCCD_L", '{"tCCD_L"});
    phy_local.rd_beat.delete();

    // Write beats land where the write latency puts them, then read back
    model.command(3400, 1, cmd_word(PV_OP_WR, 2, 0, 9, 8'h05));
    t = 2 * (3400 + timing.cwl);
    data = 0;
    data[72*(t%8)+:72] = ecc_encode(64'h1111_2222_3333_4444);
    data[72*(t%8+1)+:72] = ecc_encode(64'h5555_6666_7777_8888);
    model.end_cycle(t / 8, 4'hF, 1, 8'h3 << (t % 8), data);
    model.command(3400 + 40, 1, cmd_word(PV_OP_RD, 2, 0, 9, 8'h04));
    expect_rules(model, "write then read", '{});
    t = 2 * (3440 + timing.cl);
    if (phy_local.rd_beat[t][63:0] != 64'h5555_6666_7777_8888) tb_fail("selftest", "write beat not stored");
    phy_local.rd_beat.delete();
    model.command(3500, 1, cmd_word(PV_OP_WR, 2, 0, 9, 8'h01));
    model.end_cycle((3500 + timing.cwl) / 2 + 8, 4'hF, 1, 0, none);
    expect_rules(model, "missing write beat", '{"WR_BEAT_MISSING"});
    model.command(3600, 1, cmd_word(PV_OP_RD, 2, 0, 9, 8'h01));
    model.command(3609, 1, cmd_word(PV_OP_WR, 3, 0, 9, 8'h01));
    expect_rules(model, "read then write on the bus", '{"tRTW"});
    model.wr_key.delete();
    phy_local.rd_beat.delete();

    // Refresh with a bank open, then commands inside tRFC, then the interval limit
    model.command(4000, 2, cmd_word(PV_OP_ACT, 0, 0, 3));
    model.command(4100, 2, cmd_word(PV_OP_REF));
    model.command(4101, 2, cmd_word(PV_OP_PRE, 0, 0, 0, 8'hFF));
    expect_rules(model, "REF to an open bank", '{"BANK_OPEN", "tRFC"});
    model.check_refresh = 1;
    timing.trefi = 100;
    model.command(5000, 2, cmd_word(PV_OP_REF));
    model.command(5000 + 9 * 100 + 1, 2, cmd_word(PV_OP_REF));
    expect_rules(model, "refresh gap", '{"tREFI_GAP"});
    model.command(6500, 2, cmd_word(PV_OP_REF));
    model.end_cycle((6500 + 9 * 100) / 4 + 2, 4'hF, 1, 0, none);
    expect_rules(model, "refresh gap while idle", '{"tREFI_GAP"});

    // Injected error reads back as one flipped bit
    model.inject(line_of(3, 0, 0, 5, 5), 3, 72'h1 << 10);
    model.command(8000, 3, cmd_word(PV_OP_ACT, 0, 0, 5));
    model.command(8000 + timing.trcd, 3, cmd_word(PV_OP_RD, 0, 0, 5, 8'h08));
    t = 2 * (8000 + timing.trcd + timing.cl);
    if (ecc_decode(phy_local.rd_beat[t], word) != 1) tb_fail("selftest", "injected bit not seen");
    expect_rules(model, "injected error", '{});

    // Power-down and self-refresh on a fresh device
    model = new(timing, phy_local);
    model.collect = 1;
    model.check_refresh = 0;
    for (int r = 0; r < 4; r++) begin
      model.init_done[r] = 1;
      model.cke_rise[r] = -100000;
    end
    phy_local.rd_beat.delete();
    model.command(1000, 0, cmd_word(PV_OP_ACT, 0, 0, 1));
    model.command(1100, 0, cmd_word(PV_OP_PDE));
    expect_rules(model, "PDE with a bank open", '{"BANK_OPEN"});
    model.command(1102, 0, cmd_word(PV_OP_PDX));
    expect_rules(model, "PDX inside tCKE", '{"tCKE"});
    model.command(1105, 0, cmd_word(PV_OP_PRE, 0, 0, 0, 8'hFF));
    expect_rules(model, "PRE inside tXP", '{"tXP"});
    model.command(1200, 0, cmd_word(PV_OP_PDE));
    model.command(1210, 0, cmd_word(PV_OP_ZQC));
    expect_rules(model, "command in power-down", '{"CKE_LOW"});
    model.end_cycle(1240 / 4, 4'hF, 1, 0, none);
    expect_rules(model, "CKE high in power-down", '{"CKE"});
    model.end_cycle(1244 / 4, 4'hE, 1, 0, none);
    model.command(1300, 0, cmd_word(PV_OP_PDX));
    expect_rules(model, "legal power-down", '{});
    model.command(1320, 0, cmd_word(PV_OP_PDX));
    expect_rules(model, "PDX out of power-down", '{"PDX"});
    model.command(1400, 0, cmd_word(PV_OP_SRE));
    model.command(1404, 0, cmd_word(PV_OP_SRX));
    expect_rules(model, "SRX inside tCKE", '{"tCKE"});
    model.command(1500, 0, cmd_word(PV_OP_ACT, 0, 0, 2));
    expect_rules(model, "ACT inside tXS", '{"tXS"});
    model.command(2100, 0, cmd_word(PV_OP_SRX));
    expect_rules(model, "SRX out of self-refresh", '{"SRX"});
    model.command(2800, 0, cmd_word(PV_OP_RD, 0, 0, 3, 8'h01));
    model.command(2802, 0, cmd_word(PV_OP_PRE, 0, 0, 0, 8'hFF));
    expect_rules(model, "PRE right after the read", '{"tRTP"});
    model.command(2804, 0, cmd_word(PV_OP_PDE));
    expect_rules(model, "PDE with a read burst pending", '{"tRP", "BURST_PENDING"});
    model.command(2900, 0, cmd_word(PV_OP_PDX));
    expect_rules(model, "PDX after the burst", '{});
    phy_local.rd_beat.delete();

    // Refresh interval across self-refresh
    model.check_refresh = 1;
    model.ref_armed[0] = 0;
    timing.trefi = 100;
    model.command(3000, 0, cmd_word(PV_OP_REF));
    model.command(3000 + 9 * 100 + 1, 0, cmd_word(PV_OP_SRE));
    expect_rules(model, "SRE past the refresh interval", '{"tREFI_GAP"});
    model.end_cycle((3901 + 3000) / 4, 4'hE, 1, 0, none);
    expect_rules(model, "long self-refresh", '{});
    model.command(7000, 0, cmd_word(PV_OP_SRX));
    model.end_cycle((7000 + 9 * 100) / 4 - 2, 4'hF, 1, 0, none);
    expect_rules(model, "interval restarts at SRX", '{});
    model.end_cycle((7000 + 9 * 100) / 4 + 2, 4'hF, 1, 0, none);
    expect_rules(model, "refresh gap after SRX", '{"tREFI_GAP"});

    // Refresh credit from the init ZQC
    model = new(timing, phy_local);
    model.collect = 1;
    for (int r = 0; r < 4; r++) begin
      model.init_done[r] = 1;
      model.cke_rise[r] = -100000;
    end
    timing.trefi = 1000;
    timing.trfc = 24;
    model.command(1000, 0, cmd_word(PV_OP_ZQC));
    model.command(1004, 1, cmd_word(PV_OP_ZQC));
    for (int k = 0; k < 9; k++) model.command(1000 + timing.tzq + k * timing.trfc, 0, cmd_word(PV_OP_REF));
    expect_rules(model, "nine refreshes pulled in", '{});
    model.command(1000 + timing.tzq + 9 * timing.trfc, 0, cmd_word(PV_OP_REF));
    expect_rules(model, "ten refreshes pulled in", '{"REF_PULL_IN"});
    model.command(9000, 0, cmd_word(PV_OP_REF));
    model.command(9004, 1, cmd_word(PV_OP_REF));
    model.end_cycle(11004 / 4, 4'hF, 1, 0, none);
    expect_rules(model, "nine refreshes owed", '{});
    model.end_cycle(12004 / 4, 4'hF, 1, 0, none);
    expect_rules(model, "ten refreshes owed", '{"REF_OWED"});
    timing.trfc = 560;
    timing.trefi = 6240;
  endtask

  // Reference model against worked cases
  function void expect_demand(pv_axi_txn txn, bit [7:0] want[$]);
    string text = "";
    txn.compute();
    foreach (txn.group_demand[g]) text = {text, $sformatf(" %02x", txn.group_demand[g])};
    if (txn.group_demand.size() != want.size()) tb_fail("selftest", $sformatf("%s: demand%s", txn.describe(), text));
    else foreach (want[g])
      if (txn.group_demand[g] != want[g]) tb_fail("selftest", $sformatf("%s: demand%s", txn.describe(), text));
  endfunction

  function void expect_values(pv_ref_model model, bit [31:0] key, int b, longint t_ar, longint t_now, bit [7:0] want[$]);
    bit [7:0] got[$];
    pv_wrec sources[$];
    model.byte_candidates(key, b, t_ar, t_now, got, sources);
    got.sort();
    want.sort();
    if (got != want) tb_fail("selftest", $sformatf("candidates %s, expected %s", sb.show(got), sb.show(want)));
  endfunction

  task test_selftest_ref();
    pv_ref_model model = new();
    bit [34:0] base = addr_of(0, 0, 0, 3, 4);
    bit [31:0] key = {base[34:6], 3'd0};
    bit [7:0] initial_byte = background_word(base[34:6], 0);
    pv_axi_txn w1, w2, w3, w4;
    pv_wrec r1, r2, r3, r4;

    // Demand masks, the worked examples first
    expect_demand(make_read(0, 35'h1020, 3, 5), '{8'hF0, 8'hFF, 8'h0F});
    expect_demand(make_read(0, 35'h1060, 7, 5, PV_BURST_WRAP), '{8'hF0, 8'hFF, 8'hFF, 8'hFF, 8'h0F});
    expect_demand(make_read(0, 35'h1005, 1, 3), '{8'h03});
    expect_demand(make_read(0, 35'h1038, 3, 2, PV_BURST_WRAP), '{8'hC0});
    expect_demand(make_read(0, base, 1, 5), '{8'hFF});
    expect_demand(make_read(0, base + 4, 3, 2), '{8'h07});
    expect_demand(make_read(0, base + 40, 1, 5), '{8'hE0, 8'h0F});
    expect_demand(make_read(0, base + 64 + 32, 3, 5, PV_BURST_WRAP), '{8'hF0, 8'hFF, 8'h0F});
    expect_demand(make_read(0, base + 40, 1, 5, PV_BURST_INCR, 24'h00_0081), '{8'h81, 8'h81});
    expect_demand(make_read(0, base + 13, 0, 3), '{8'h02});
    expect_demand(make_read(0, base + 6, 2, 1, PV_BURST_FIXED), '{8'h01});

    // Write enables with a word filter
    w1 = make_write(0, base, 1, 5, PV_BURST_INCR, 9'h003);
    r1 = model.write_accepted(w1, 10);
    if (r1.enables.size() != 2 || r1.enables[key] != 8'hFF) tb_fail("selftest", "word filter not applied");

    // Order: a write is certain once its B precedes the AR
    r1.t_b = 20;
    expect_values(model, key, 0, 30, 40, '{w1.wdata[0][7:0]});
    expect_values(model, key, 0, 5, 40, '{w1.wdata[0][7:0], initial_byte});
    w2 = make_write(1, base, 0, 5);
    r2 = model.write_accepted(w2, 25);
    expect_values(model, key, 0, 30, 40, '{w1.wdata[0][7:0], w2.wdata[0][7:0]});
    expect_values(model, key, 0, 30, 25, '{w1.wdata[0][7:0]});
    r2.t_b = 45;
    expect_values(model, key, 0, 50, 60, '{w2.wdata[0][7:0]});

    // One port's writes are ordered by AW before their B
    w3 = make_write(0, base, 0, 5);
    w4 = make_write(0, base, 0, 5);
    r3 = model.write_accepted(w3, 60);
    r4 = model.write_accepted(w4, 61);
    expect_values(model, key, 0, 62, 70, '{w2.wdata[0][7:0], w3.wdata[0][7:0], w4.wdata[0][7:0]});
    r4.t_b = 80;
    r3.t_b = 79;
    expect_values(model, key, 0, 90, 95, '{w4.wdata[0][7:0]});
    if (model.word_bad(key, 90, 95) != 0) tb_fail("selftest", "clean word reported bad");

    // Poison follows the merge rule
    w1 = make_write(0, base, 0, 5, PV_BURST_INCR, 9'h101);
    r1 = model.write_accepted(w1, 100);
    r1.t_b = 101;
    if (model.word_bad(key, 110, 111) != 1) tb_fail("selftest", "poisoned word reported good");
    w2 = make_write(0, base, 0, 2);
    r2 = model.write_accepted(w2, 120);
    r2.t_b = 121;
    if (model.word_bad(key, 130, 131) != 1) tb_fail("selftest", "partial clean write cleared poison");
    w3 = make_write(0, base, 0, 3);
    r3 = model.write_accepted(w3, 140);
    if (model.word_bad(key, 130, 150) != 2) tb_fail("selftest", "unsettled word reported settled");
    r3.t_b = 141;
    if (model.word_bad(key, 150, 151) != 0) tb_fail("selftest", "full clean write kept poison");

    // Injected double-bit fault
    model.inject_ue(base[34:6] + 1, 2, 64'h3, 200);
    key = {base[34:6] + 29'd1, 3'd2};
    if (model.word_bad(key, 210, 211) != 1) tb_fail("selftest", "injected fault not bad");
    expect_values(model, key, 0, 210, 211, '{8'(background_word(base[34:6] + 1, 2)) ^ 8'h3});
  endtask

  // BRING-UP

  task test_smoke();
    bit [34:0] a = addr_of(0, 1, 2, 10, 3);
    tb_start();
    reg_expect(PV_REG_ID, PV_ID_VALUE);
    do_txn(make_write(0, a, 1, 5));
    do_txn(make_read(1, a, 1, 5));
    do_txn(make_read(2, a + 8, 0, 3));
    do_txn(make_read(3, addr_of(1, 0, 0, 0, 0), 1, 5));
    rand_traffic(60, 40);
    settle();
  endtask

  task test_reg_access();
    bit [11:0] offsets[19] = '{PV_REG_ID, PV_REG_CTRL, PV_REG_STATUS, PV_REG_IRQ_STAT, PV_REG_IRQ_EN,
                               PV_REG_TIM0, PV_REG_TIM1, PV_REG_TIM2, PV_REG_TIM3, PV_REG_TIM4,
                               PV_REG_TIM5, PV_REG_TIM6, PV_REG_TIM7, PV_REG_PWR, PV_REG_MR,
                               PV_REG_QOS, PV_REG_SCHED, PV_REG_CE_CNT, PV_REG_RD_BEATS};
    bit [31:0] resets[19] = '{32'h5056_0100, 32'h0000_00F0, 32'h0, 32'h0, 32'h0,
                              32'h4A34_1616, 32'h0C22_0804, 32'h0408_0418, 32'h0802_040C, 32'h1016_1016,
                              32'h0240_0230, 32'h0080_1860, 32'h080A_0240, 32'h0000_0040, 32'h0,
                              32'h0, 32'h0100_0820, 32'h0, 32'h0};
    bit [31:0] value;
    bit err, lost;
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.presetn = 0;
    repeat (8) @(negedge vif.clk);
    vif.rst_n = 1;
    vif.presetn = 1;
    // The APB side may still refuse accesses for two clk and five pclk cycles after the core reset ends
    repeat (16) @(posedge vif.pclk);
    foreach (offsets[i]) reg_expect(offsets[i], resets[i]);

    // Unmapped, misaligned and read-only
    apb_access(0, 12'h0B0, 0, value, err, lost);
    if (!err) tb_fail("test", "read of 0x0B0 without PSLVERR");
    apb_access(0, PV_REG_CTRL + 1, 0, value, err, lost);
    if (!err) tb_fail("test", "misaligned read without PSLVERR");
    apb_access(1, PV_REG_ID, 32'h1, value, err, lost);
    if (!err) tb_fail("test", "write to ID without PSLVERR");
    reg_expect(PV_REG_ID, PV_ID_VALUE);

    // Shadowed timing, byte strobes are always full here
    reg_write(PV_REG_TIM1, 32'h0D23_0905);
    reg_expect(PV_REG_TIM1, 32'h0D23_0905);
    reg_write(PV_REG_TIM1, tm.reg_value(PV_REG_TIM1));
    reg_write(PV_REG_QOS, 32'h0000_4321);
    reg_expect(PV_REG_QOS, 32'h0000_4321);
    reg_write(PV_REG_QOS, 0);
    reg_write(PV_REG_SCHED, 32'hFFFF_FFFF);
    reg_expect(PV_REG_SCHED, 32'h03FF_3F3F);
    reg_write(PV_REG_SCHED, tm.reg_value(PV_REG_SCHED));

    // The rest of the bring-up, then counters and the interrupt
    program_registers();
    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
    do_txn(make_write(0, addr_of(0, 0, 0, 1, 0), 1, 5));
    settle(400);
    do_txn(make_read(0, addr_of(0, 0, 0, 1, 0), 1, 5));
    reg_read(PV_REG_RD_BEATS, value);
    if (value < 8) tb_fail("test", $sformatf("RD_BEATS %0d after a full line", value));
    reg_write(PV_REG_RD_BEATS, 32'h1234);
    reg_expect(PV_REG_RD_BEATS, 0);
    reg_read(PV_REG_WR_BEATS, value);
    if (value != 8) tb_fail("test", $sformatf("WR_BEATS %0d after one full line", value));
    if (vif.irq) tb_fail("test", "irq high with no event");
  endtask

  // REQUIREMENT CORNER CASES

  task test_corner_sector_0_7();
    bit [34:0] a = addr_of(0, 2, 1, 20, 7);
    bit seen_open = 0;
    // Refresh stays off because its PREA clears the latched masks, and the next ACT would open every sector.
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.ref_en = 0;
    tb_start();
    do_txn(make_read(0, addr_of(0, 2, 1, 19, 0), 1, 5));
    do_txn(make_read(0, a, 1, 5, PV_BURST_INCR, 24'h00_007E));
    foreach (dev.act_log_sectors[i])
      if (dev.act_log_bank[i] == bank_of_line(a[34:6]) && dev.act_log_sectors[i] == 8'h7E) seen_open = 1;
    if (!seen_open) tb_fail("test", "row never opened with sectors 1 to 6 alone");
    do_txn(make_read(1, a, 1, 5, PV_BURST_INCR, 24'h00_0081));
    do_txn(make_read(1, a + 64 * 4, 1, 5, PV_BURST_INCR, 24'h00_0081));
    do_txn(make_write(2, a + 56, 0, 3));
    do_txn(make_read(3, a, 1, 5));
    settle();
  endtask

  task test_corner_widen();
    int before_count;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tm.ref_en = 0;
    tb_start();
    before_count = dev.widen_count;
    for (int gap = 0; gap < 12; gap++) begin
      bit [34:0] open_row = addr_of(1, 1, 3, 2 * gap, 0);
      bit [34:0] next_row = addr_of(1, 1, 3, 2 * gap + 1, 0);
      do_txn(make_read(0, open_row, 1, 5));
      send(make_read(0, next_row, 0, 3));
      repeat (gap) @(posedge vif.clk);
      send(make_read(1, next_row + 64 * 4 + 56, 0, 3));
      wait_idle();
    end
    $display("NOTE  widening PREs seen: %0d", dev.widen_count - before_count);
    if (dev.widen_count == before_count) tb_fail("test", "no PRE widened a latched mask");
    settle();
  endtask

  task test_corner_partial_overlap();
    tb_start();
    for (int i = 0; i < 24; i++) begin
      bit [34:0] a = addr_of(2, i % 4, 0, 5, i);
      pv_axi_txn rd = make_read(i % 4, a + 26, 0, 1);
      pv_axi_txn wr = make_write((i + 1) % 4, a + 24, 0, 2, PV_BURST_INCR, 0, 0, 1);
      if (i % 3 == 0) do_txn(make_write(0, a, 1, 5));
      send(rd);
      repeat (i % 6) @(posedge vif.clk);
      send(wr);
      wait_idle();
      do_txn(make_read(2, a + 24, 0, 3));
    end
    settle();
  endtask

  task test_corner_ue_one_beat();
    bit [34:0] a = addr_of(3, 0, 2, 40, 9);
    bit [31:0] count;
    tm.pred_en = 0;
    tb_start();
    dev.inject(a[34:6], 2, 72'h0_0000_0000_0100_0010);
    sb.model.inject_ue(a[34:6], 2, 64'h0000_0100_0010, now_cycle);
    do_txn(make_read(0, a + 16, 0, 3));
    if (sb.slverr_beats != 1) tb_fail("test", $sformatf("%0d SLVERR beats, expected 1", sb.slverr_beats));
    reg_read(PV_REG_UE_CNT, count);
    if (count != 1) tb_fail("test", $sformatf("UE_CNT %0d, expected 1", count));
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_UE, 32'd1 << PV_IRQ_UE);
    if (!vif.irq) tb_fail("test", "irq low after an uncorrectable error");
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    do_txn(make_read(1, a, 0, 3));
    settle();
  endtask

  // ORDERING AND INTEGRITY

  task test_raw_forward();
    tb_start();
    for (int i = 0; i < 32; i++) begin
      bit [34:0] a = addr_of(0, i % 4, (i / 4) % 4, 7, i);
      do_txn(make_write(i % 4, a, 1, 5, PV_BURST_INCR, 0, 8'(i), i % 2));
      send(make_read((i + 1) % 4, a, 1, 5));
      send(make_read((i + 2) % 4, a + 8 * (i % 8), 0, 3));
    end
    wait_idle();
    settle();
  endtask

  task test_write_merge();
    tb_start();
    for (int i = 0; i < 16; i++) begin
      bit [34:0] a = addr_of(1, i % 4, 2, 9, i);
      for (int k = 0; k < 6; k++) send(make_write(i % 4, a + 8 * k, rand_range(0, 3), rand_range(0, 3), PV_BURST_INCR, 0, 8'(k), 1));
      wait_idle();
      send(make_read((i + 1) % 4, a, 1, 5));
    end
    wait_idle();
    for (int i = 0; i < 16; i++) begin
      bit [34:0] a = addr_of(1, i % 4, 2, 11, i);
      send(make_write(0, a, 1, 5, PV_BURST_INCR, 9'h00F));
      send(make_write(1, a, 1, 5, PV_BURST_INCR, 9'h0F0));
    end
    wait_idle();
    for (int i = 0; i < 16; i++) send(make_read(2, addr_of(1, i % 4, 2, 11, i), 1, 5));
    settle();
  endtask

  task test_war();
    tb_start();
    for (int i = 0; i < 40; i++) begin
      bit [34:0] a = addr_of(2, i % 4, 1, 3, i % 8);
      send(make_read(i % 4, a, 1, 5));
      repeat (i % 5) @(posedge vif.clk);
      send(make_write(i % 4, a, 1, 5, PV_BURST_INCR, 0, 0, i % 3 == 0));
      if (i % 8 == 7) wait_idle();
    end
    wait_idle();
    for (int i = 0; i < 8; i++) send(make_read(3, addr_of(2, i % 4, 1, 3, i), 1, 5));
    settle();
  endtask

  task test_rmw();
    tb_start();
    for (int i = 0; i < 24; i++) begin
      bit [34:0] a = addr_of(3, i % 4, 3, 12, i);
      if (i % 4 == 1) begin
        dev.inject(a[34:6], 1, 72'h1 << (i % 64));
      end
      send(make_write(i % 4, a + rand_range(0, 7), 0, 0));
      send(make_write(i % 4, a + 8 + 2, 0, 1, PV_BURST_INCR, 0, 1, 1));
      send(make_write((i + 1) % 4, a + 32, 3, 2, PV_BURST_INCR, 0, 2, 1));
    end
    wait_idle();
    for (int i = 0; i < 24; i++) send(make_read(i % 4, addr_of(3, i % 4, 3, 12, i), 1, 5));
    settle();
  endtask

  task test_fixed();
    bit [34:0] a = addr_of(0, 3, 3, 30, 30);
    tb_start();
    do_txn(make_write(0, a, 1, 5));
    do_txn(make_read(1, a, 3, 5, PV_BURST_FIXED, 0, 4));
    do_txn(make_write(2, a, 2, 3, PV_BURST_FIXED, 0, 5));
    send(make_read(3, a, 0, 5, PV_BURST_INCR, 0, 6));
    send(make_read(3, a, 1, 4, PV_BURST_FIXED, 0, 6));
    send(make_read(3, a + 32, 0, 5, PV_BURST_INCR, 0, 6));
    wait_idle();
    do_txn(make_read(0, a, 1, 5));
    settle();
  endtask

  task test_exclusive();
    bit [34:0] a = addr_of(1, 0, 1, 31, 2);
    pv_axi_txn txn;
    tb_start();
    for (int i = 0; i < 8; i++) begin
      txn = make_read(i % 4, a + 64 * i, 1, 5);
      txn.lock = 1;
      do_txn(txn);
      txn = make_write(i % 4, a + 64 * i, 0, 3);
      txn.lock = 1;
      do_txn(txn);
      do_txn(make_read((i + 1) % 4, a + 64 * i, 1, 5));
    end
    settle();
  endtask

  task test_poison_write();
    bit [34:0] a = addr_of(2, 2, 2, 33, 4);
    tb_start();
    do_txn(make_write(0, a, 1, 5, PV_BURST_INCR, 9'h100));
    do_txn(make_read(1, a, 1, 5));
    do_txn(make_write(0, a, 0, 2));
    do_txn(make_read(1, a, 0, 3));
    do_txn(make_write(0, a + 8, 0, 3));
    do_txn(make_read(1, a, 1, 5));
    do_txn(make_write(2, a + 64, 1, 5, PV_BURST_INCR, 9'h142));
    settle();
    do_txn(make_read(3, a + 64, 1, 5));
    do_txn(make_read(3, a + 64 + 8, 0, 3));
    do_txn(make_read(3, a + 64, 0, 3));
    settle();
  endtask

  task test_ecc_ce();
    bit [31:0] count;
    bit [63:0] word;
    bit [34:0] a = addr_of(1, 3, 0, 50, 6);
    tb_start();
    for (int i = 0; i < 4; i++) dev.inject(a[34:6] + 29'(4 * i), i, 72'h1 << (17 * i + 3));
    for (int i = 0; i < 4; i++) do_txn(make_read(i, a + 64 * 4 * i, 1, 5));
    reg_read(PV_REG_CE_CNT, count);
    if (count < 4) tb_fail("test", $sformatf("CE_CNT %0d, expected at least 4", count));
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
    settle();
    for (int i = 0; i < 4; i++)
      if (ecc_decode(dev.load({a[34:6] + 29'(4 * i), 3'(i)}), word) != 0)
        tb_fail("test", $sformatf("word %0d was not scrubbed", i));
    do_txn(make_read(0, a, 1, 5));
  endtask

  task test_ecc_ue();
    bit [31:0] count;
    bit [34:0] a = addr_of(0, 0, 3, 51, 8);
    tb_start();
    for (int i = 0; i < 4; i++) begin
      dev.inject(a[34:6] + 29'(4 * i), 2 * i, 72'h3 << (9 * i));
      sb.model.inject_ue(a[34:6] + 29'(4 * i), 2 * i, 64'h3 << (9 * i), now_cycle);
    end
    for (int i = 0; i < 4; i++) do_txn(make_read(i, a + 64 * 4 * i, 1, 5));
    reg_read(PV_REG_UE_CNT, count);
    if (count != 4) tb_fail("test", $sformatf("UE_CNT %0d, expected 4", count));
    do_txn(make_write(0, a + 8 * 0, 0, 3));
    do_txn(make_write(1, a + 256 + 8 * 2 + 1, 0, 0));
    settle();
    for (int i = 0; i < 4; i++) do_txn(make_read(i, a + 64 * 4 * i, 1, 5));
    settle();
  endtask

  task phy_fault(input int kind);
    bit [31:0] count;
    int errors_before;
    bit [34:0] a = addr_of(2, 1, 1, 60, 3);
    tb_start();
    do_txn(make_write(0, a, 1, 5));
    settle(500);
    case (kind)
      0: phy.drop_beats(1);
      1: phy.delay_beats(1);
      default: phy.add_beats(1);
    endcase
    sb.phy_fault_window(now_cycle, now_cycle + 400);
    do_txn(make_read(1, a, 1, 5));
    repeat (400) @(posedge vif.clk);
    reg_read(PV_REG_PHY_CNT, count);
    if (count == 0) tb_fail("test", "PHY_CNT did not count the fault");
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_PHY, 32'd1 << PV_IRQ_PHY);
    if (kind != 2 && sb.slverr_beats == 0) tb_fail("test", "read with a lost beat returned OKAY");
    sb.phy_fault_window(-1, -1);
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    errors_before = sb.slverr_beats;
    for (int i = 0; i < 4; i++) do_txn(make_read(i, a, 1, 5));
    if (sb.slverr_beats != errors_before) tb_fail("test", "reads after the fault still fail");
    settle();
  endtask

  task test_phy_drop();  phy_fault(0); endtask
  task test_phy_delay(); phy_fault(1); endtask
  task test_phy_add();   phy_fault(2); endtask

  task test_id_order();
    tb_start();
    set_ports(70, 90, 1);
    for (int i = 0; i < 200; i++) begin
      pv_axi_txn txn = make_read(i % 4, addr_of(i % 4, rand_range(0, 3), rand_range(0, 3), rand_range(0, 7), rand_range(0, 127)),
                                 rand_range(0, 3), 5, PV_BURST_INCR, 0, 8'(rand_range(0, 2)));
      send(txn);
      if (i % 40 == 39) wait_idle();
    end
    wait_idle();
    settle();
  endtask

  // FLOW CONTROL

  task test_full_queues();
    tb_start();
    set_ports(100, 100, 0);
    for (int i = 0; i < 240; i++)
      send(make_write(i % 4, addr_of(i % 4, i % 4, (i / 4) % 4, 100 + i / 16, i % 128), 1, 5));
    for (int i = 0; i < 320; i++)
      send(make_read(i % 4, addr_of((i + 1) % 4, i % 4, (i / 4) % 4, 200 + i / 16, i % 128), 1, 5, PV_BURST_INCR, 0, 8'(i % 16)));
    wait_idle(200000);
    settle();
  endtask

  task test_full_rdbuf();
    longint start;
    int others;
    tb_start();
    set_ports(100, 100, 0);
    for (int p = 0; p < 4; p++) mst[p].stall_r(3000);
    for (int i = 0; i < 400; i++)
      send(make_read(i % 4, addr_of(i % 4, i % 4, 0, 300, i % 128), 0, 5, PV_BURST_INCR, 0, 8'(i % 8)));
    repeat (3100) @(posedge vif.clk);
    wait_idle(100000);
    settle();
  endtask

  // One port stops taking R data for a long time, and the reads of the other three must all complete meanwhile.
  task test_port_stall();
    tb_start();
    set_ports(100, 100, 0);
    for (int p = 0; p < 4; p++) begin
      int waited = 0;
      int others;
      mst[p].stall_r(8000);
      for (int i = 0; i < 160; i++)
        send(make_read(i % 4, addr_of(i % 4, i % 4, 1, 400 + p, i % 128), 1, 5, PV_BURST_INCR, 0, 8'(i % 4)));
      do begin
        @(posedge vif.clk);
        others = 0;
        for (int q = 0; q < 4; q++)
          if (q != p) others += sb.open_reads_of(q) + mst[q].ar_queue.size();
        waited++;
      end while (others > 0 && waited < 7000);
      if (others > 0) tb_fail("test", $sformatf("%0d reads of other ports still open while port %0d stalled", others, p));
      wait_idle(100000);
    end
    settle();
  endtask

  // RANDOM TRAFFIC

  task test_rand_mix();
    tm.set_latency(seed % 3, seed % 2);
    tb_start();
    set_ports(80, 80, 2);
    rand_traffic(2000, 40);
    wait_idle(200000);
    settle();
  endtask

  task test_rand_fullrow();
    tm.fullrow = 1;
    tb_start();
    set_ports(90, 90, 1);
    rand_traffic(400, 40);
    wait_idle(200000);
    settle();
  endtask

  task test_rand_tmin();
    tm.set_minimum();
    tb_start();
    set_ports(90, 90, 0);
    rand_traffic(400, 50);
    wait_idle(200000);
    settle();
  endtask

  task test_rand_tmax();
    tm.set_maximum();
    watchdog_limit = 2000000;
    hang_limit = 200000;
    tb_start();
    set_ports(90, 90, 1);
    rand_traffic(120, 40);
    wait_idle(1000000);
    settle(5000);
  endtask

  // RESETS

  task test_reset_core();
    bit [31:0] value;
    bit err, lost;
    pv_axi_txn first;
    tb_start();
    set_ports(80, 80, 1);
    fork
      rand_traffic(200, 40);
    join_none
    repeat (1500) @(posedge vif.clk);
    disable fork;

    // Core reset under traffic; everything in flight is lost with the DRAM contents
    @(negedge vif.clk);
    vif.rst_n = 0;
    for (int r = 0; r < 4; r++) dev.ref_armed[r] = 0;
    repeat (4) @(posedge vif.clk);
    for (int p = 0; p < 4; p++) mst[p].reset();
    sb.flush();
    phy.reset();
    dev.wr_key.delete();
    rd_en_due.delete();
    wr_en_due.delete();
    apb_access(0, PV_REG_ID, 0, value, err, lost);
    if (!err) tb_fail("test", "APB access during core reset did not return PSLVERR");
    repeat (20) @(posedge vif.clk);

    // An access in the first cycle after release, answered after init
    first = make_read(0, addr_of(0, 0, 0, 1, 1), 1, 5);
    send(first);
    @(negedge vif.clk);
    vif.rst_n = 1;
    @(posedge vif.clk);
    @(negedge vif.clk);
    if (!vif.axi_arvalid[0]) tb_fail("test", "AR not offered in the first cycle after reset");
    repeat (16) @(posedge vif.pclk);
    program_registers();
    run_init();
    wait_idle();
    if (first.t_done < 0) tb_fail("test", "first read after core reset never completed");
    rand_traffic(100, 40);
    wait_idle();
    settle();
  endtask

  task test_reset_apb();
    bit [31:0] value;
    bit err, lost;
    tb_start();
    reg_write(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
    set_ports(80, 80, 1);
    fork
      rand_traffic(200, 40);
    join_none
    repeat (400) @(posedge vif.clk);
    fork
      apb_access(0, PV_REG_STATUS, 0, value, err, lost);
      begin
        @(posedge vif.pclk);
        @(posedge vif.pclk);
        @(negedge vif.pclk);
        vif.presetn = 0;
      end
    join
    if (!lost) tb_note("test", "the APB access finished before presetn fell");
    repeat (3) @(posedge vif.pclk);
    @(negedge vif.pclk);
    vif.presetn = 1;
    apb_access(0, PV_REG_ID, 0, value, err, lost, 1);
    if (err || lost || value != PV_ID_VALUE)
      tb_fail("test", $sformatf("first APB read after presetn: %08x, PSLVERR %0d", value, err));
    reg_expect(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
    wait fork;
    wait_idle();
    settle();
  endtask

  // LATENCY TARGETS

  task test_latency();
    pv_axi_txn txn;
    bit [34:0] a = addr_of(0, 1, 1, 70, 0);
    int cmd_latency;
    int rvalid_latency;
    tm.ref_en = 0;
    tm.pred_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    do_txn(make_read(0, a, 1, 5));
    repeat (300) @(posedge vif.clk);

    for (int k = 0; k < 2; k++) begin
      txn = k ? make_read(0, a + 64 * 4 * 3 + 24, 0, 3) : make_read(0, a + 64 * 4, 1, 5);
      first_rd_cmd_cycle = -1;
      first_rvalid_cycle[0] = -1;
      do_txn(txn);
      cmd_latency = int'(first_rd_cmd_cycle - txn.t_addr);
      rvalid_latency = int'(first_rvalid_cycle[0] - last_rd_beat_cycle);
      $display("MEASURE %s row-hit read: AR to DFI command %0d cycles (limit 6), last PHY beat to RVALID %0d cycles (limit 4)",
               k ? "one-beat" : "full-line", cmd_latency, rvalid_latency);
      if (first_rd_cmd_cycle < 0 || cmd_latency > 6) tb_fail("test", $sformatf("AR to RD command took %0d cycles", cmd_latency));
      if (rvalid_latency > 4) tb_fail("test", $sformatf("last PHY beat to RVALID took %0d cycles", rvalid_latency));
      repeat (300) @(posedge vif.clk);
    end
    settle(200);
  endtask

  // PERFORMANCE TARGETS

  task test_perf_seq();
    int beats;
    longint next_chunk = 0;
    real ratio;
    tm.ref_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    fork
      for (int c = 0; c < 6000; c++) begin
        for (int p = 0; p < 4; p++)
          if (mst[p].ar_queue.size() < 4) begin
            send(make_read(p, 35'(next_chunk * 512), 15, 5, PV_BURST_INCR, 0, 8'(next_chunk % 16)));
            next_chunk++;
          end
        @(posedge vif.clk);
      end
    join_none
    repeat (1000) @(posedge vif.clk);
    beats = sb.read_beats;
    repeat (4000) @(posedge vif.clk);
    ratio = real'(sb.read_beats - beats) * 32.0 / (4000.0 * 64.0);
    $display("MEASURE sequential full-mask reads, four ports, one rank: %0.1f%% of 25.6 GB/s (limit 90%%)", 100.0 * ratio);
    if (ratio < 0.9) tb_fail("test", $sformatf("sequential bandwidth %0.3f of peak", ratio));
    wait fork;
    wait_idle();
    settle(200);
  endtask

  task act_rate_phase(input int cycles, output real rate);
    int acts;
    int last_row[16];
    for (int b = 0; b < 16; b++) last_row[b] = -1;
    fork
      for (int c = 0; c < cycles + 1000; c++) begin
        for (int p = 0; p < 4; p++)
          if (mst[p].ar_queue.size() < 6) begin
            int bank = rand_range(0, 15);
            int row = rand_range(0, 4095);
            if (row == last_row[bank]) row++;
            last_row[bank] = row;
            send(make_read(p, addr_of(0, bank % 4, bank / 4, row, rand_range(0, 127), 8 * rand_range(0, 7)), 0, 3,
                           PV_BURST_INCR, 0, 8'(rand_range(0, 15))));
          end
        @(posedge vif.clk);
      end
    join_none
    repeat (1000) @(posedge vif.clk);
    acts = dev.act_count;
    repeat (cycles) @(posedge vif.clk);
    rate = real'(dev.act_count - acts) / real'(cycles);
    wait fork;
    wait_idle();
  endtask

  function longint sectors_activated();
    longint total = 0;
    for (int n = 1; n <= 8; n++) total += longint'(n) * dev.act_sectors[n];
    return total;
  endfunction

  task test_perf_act();
    real sectored, fullrow;
    real sectored_cost, fullrow_cost;
    longint sectors;
    int reads;
    tm.set_act_rate();
    tm.ref_en = 0;
    tm.pred_en = 0;
    tm.coal_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    sectors = sectors_activated();
    reads = sb.read_bursts;
    act_rate_phase(4000, sectored);
    sectored_cost = real'(sectors_activated() - sectors) / real'(sb.read_bursts - reads);
    settle(200);
    tm.fullrow = 1;
    reg_write(PV_REG_CTRL, tm.ctrl_value());
    sectors = sectors_activated();
    reads = sb.read_bursts;
    act_rate_phase(4000, fullrow);
    fullrow_cost = real'(sectors_activated() - sectors) / real'(sb.read_bursts - reads);
    $display("MEASURE random single-sector reads, 16 banks: %0.3f ACT per cycle sectored, %0.3f full-row, ratio %0.2f (limit 2)",
             sectored, fullrow, fullrow > 0 ? sectored / fullrow : 0.0);
    $display("MEASURE random single-sector reads, 16 banks: %0.3f sectors activated per request sectored, %0.3f full-row",
             sectored_cost, fullrow_cost);
    if (fullrow <= 0 || sectored < 2.0 * fullrow) tb_fail("test", "activation rate below twice full-row mode");
    settle(200);
  endtask

  // SECOND-REVIEW CASES

  // Idle long enough to pull in every refresh, then keep each rank busy; the device checks the gap.
  task test_rev2_refgap();
    tm.trefi = 200;
    tm.trfc = 40;
    tm.txs = 48;
    watchdog_limit = 600000;
    tb_start();
    repeat (12 * 200 / 4) @(posedge vif.clk);
    set_ports(100, 100, 0);
    for (int round = 0; round < 30; round++) begin
      for (int i = 0; i < 64; i++)
        send(make_read(i % 4, addr_of(i % 4, i % 4, (i / 4) % 4, rand_range(0, 63), rand_range(0, 127)), 1, 5,
                       PV_BURST_INCR, 0, 8'(i % 8)));
      wait_idle();
    end
    for (int r = 0; r < 4; r++) $display("NOTE  rank %0d refreshes: %0d", r, dev.ref_count[r]);
    settle();
  endtask

  // Reads of lines with queued writes while full-line writes drain every cycle
  task test_rev2_forward_port();
    tm.wm_high = 4;
    tm.wm_low = 1;
    tb_start();
    set_ports(100, 100, 0);
    fork
      for (int i = 0; i < 600; i++) begin
        send(make_write(i % 3, addr_of(1, i % 4, (i / 4) % 4, 500 + (i / 64) % 4, i % 64), 1, 5));
        if (mst[i % 3].aw_queue.size() > 4) @(posedge vif.clk);
      end
    join_none
    for (int i = 0; i < 60; i++) begin
      bit [34:0] a = addr_of(1, i % 4, 0, 600, i);
      do_txn(make_write(3, a, 1, 5, PV_BURST_INCR, 0, 0, i % 4 == 0));
      do_txn(make_read(3, a, 1, 5));
    end
    wait fork;
    wait_idle();
    settle();
  endtask

  task test_rev2_poison_merge();
    bit [34:0] a = addr_of(2, 0, 1, 700, 5);
    bit [34:0] c = addr_of(2, 1, 1, 700, 6);
    tb_start();
    // Poisoned word, then a clean write of half of it
    send(make_write(0, a, 0, 3, PV_BURST_INCR, 9'h100));
    send(make_write(0, a, 0, 2));
    wait_idle();
    do_txn(make_read(1, a, 0, 3));
    settle();
    do_txn(make_read(1, a, 0, 3));

    // Partial write over an uncorrectable word, then a full clean write before the fill
    dev.inject(c[34:6], 0, 72'h0_0000_0000_0000_0081);
    sb.model.inject_ue(c[34:6], 0, 64'h81, now_cycle);
    send(make_write(2, c + 2, 0, 1));
    send(make_write(2, c, 0, 3));
    wait_idle();
    do_txn(make_read(3, c, 0, 3));
    settle();
    do_txn(make_read(3, c, 0, 3));
  endtask

  task test_rev2_undemanded();
    bit [34:0] a = addr_of(3, 3, 2, 710, 1);
    tb_start();
    do_txn(make_write(0, a, 0, 5, PV_BURST_INCR, 9'h102));
    settle();
    for (int i = 0; i < 24; i++) begin
      send(make_read(0, a, 0, 5, PV_BURST_INCR, {16'(i), 8'h01}));
      repeat (i % 4) @(posedge vif.clk);
      send(make_read(1, a, 0, 5, PV_BURST_INCR, {16'(i), 8'h03}));
      wait_idle();
    end
    settle();
  endtask

  // Three high-priority ports flood reads and the low-priority port must still be served
  task test_rev2_qos_starve();
    int served = 0;
    tm.prio = '{15, 15, 15, 0};
    tb_start();
    set_ports(100, 100, 0);
    fork
      for (int c = 0; c < 12000; c++) begin
        for (int p = 0; p < 3; p++)
          if (mst[p].ar_queue.size() < 8) begin
            pv_axi_txn txn = make_read(p, addr_of(p, rand_range(0, 3), rand_range(0, 3), rand_range(0, 15), rand_range(0, 127)), 1, 5,
                                       PV_BURST_INCR, 0, 8'(rand_range(0, 15)));
            txn.qos = 15;
            send(txn);
          end
        @(posedge vif.clk);
      end
    join_none
    for (int i = 0; i < 20; i++) begin
      pv_axi_txn txn = make_read(3, addr_of(3, i % 4, 0, 720, i), 1, 5);
      longint start = now_cycle;
      send(txn);
      while (txn.t_done < 0 && now_cycle - start < 3000) @(posedge vif.clk);
      if (txn.t_done < 0) begin
        tb_fail("test", $sformatf("port 3 read waited %0d cycles under the flood", now_cycle - start));
        break;
      end
      served++;
    end
    $display("NOTE  port 3 reads served under the flood: %0d", served);
    wait fork;
    wait_idle();
    settle();
  endtask

  // A write merges into a scrub entry and the scrub read then loses a beat
  task test_rev2_scrub_phyerr();
    bit [34:0] a = addr_of(0, 2, 2, 730, 9);
    tb_start();
    for (int i = 0; i < 6; i++) begin
      bit [34:0] line = a + 64 * 4 * i;
      dev.inject(line[34:6], 2, 72'h1 << (5 + i));
      phy.drop_burst_after = 1;
      sb.phy_fault_window(now_cycle, now_cycle + 600);
      send(make_read(0, line, 1, 5));
      repeat (i) @(posedge vif.clk);
      send(make_write(1, line + 8 * 5 + (i % 2) * 3, 0, i % 2 ? 1 : 3));
      wait_idle();
      repeat (600) @(posedge vif.clk);
      sb.phy_fault_window(-1, -1);
      phy.drop_burst_after = -1;
      phy.drop_count = 0;
      do_txn(make_read(2, line, 1, 5));
      reg_write(PV_REG_IRQ_STAT, 32'hF);
    end
    settle();
  endtask

  // DIRECTED PATTERNS
  // Fill zero stands for the pattern P, byte value 0x10 plus the line offset
  localparam bit [7:0] FILL_P = 8'h00;
  localparam bit [7:0] FILL_D1 = 8'hD1;
  localparam bit [7:0] FILL_D2 = 8'hD2;
  localparam bit [7:0] FILL_DB = 8'hDB;
  localparam bit [63:0] ALL_BYTES = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam bit [63:0] WORD0 = 64'h0000_0000_0000_00FF;
  localparam bit [63:0] WORD1 = 64'h0000_0000_0000_FF00;
  localparam bit [63:0] WORD0_LOW = 64'h0000_0000_0000_000F;

  bit [34:0] line_a = 35'h0_0000_1000;
  bit [34:0] line_b = 35'h0_0000_2000;
  bit [34:0] line_c = 35'h0_0000_3000;

  function bit [7:0] fill_byte(bit [7:0] fill, int offset);
    return fill == FILL_P ? 8'(8'h10 + offset) : fill;
  endfunction

  // One write burst to a line, strobes given by line offset
  function pv_axi_txn line_write(int port, bit [34:0] line, bit [63:0] strobes, bit [7:0] fill,
                                 bit [8:0] user = 0, bit [7:0] id = 0);
    int len = strobes[63:32] != 0 ? 1 : 0;
    pv_axi_txn txn = make_write(port, line, len, 5, PV_BURST_INCR, user, id);
    for (int i = 0; i <= len; i++)
      for (int lane = 0; lane < 32; lane++) begin
        txn.wdata[i][8*lane+:8] = fill_byte(fill, 32 * i + lane);
        txn.wstrb[i][lane] = strobes[32*i+lane];
      end
    return txn;
  endfunction

  function pv_axi_txn word_read(int port, bit [34:0] line, bit [7:0] mask, bit [7:0] id = 0);
    return make_read(port, line, 1, 5, PV_BURST_INCR, {16'd0, mask}, id);
  endfunction

  // Another line of the same rank, bank and row
  function bit [34:0] same_row(bit [34:0] line, int column);
    bit [28:0] index = line[34:6];
    index[PV_LA_COL_LSB+:PV_COL_W] = 7'(column);
    return {index, 6'd0};
  endfunction

  function int column_of(bit [34:0] line);
    return int'(line[6+PV_LA_COL_LSB+:PV_COL_W]);
  endfunction

  task preload(input bit [34:0] line);
    do_txn(line_write(0, line, ALL_BYTES, FILL_P));
    do_txn(word_read(0, line, 8'h00));
  endtask

  task wait_done(input pv_axi_txn txn, input int limit = 20000);
    int waited = 0;
    while (txn.t_done < 0 && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (txn.t_done < 0) tb_fail("watchdog", $sformatf("no response in %0d cycles to %s", limit, txn.describe()));
  endtask

  task wait_accepted(input pv_axi_txn txn, input int limit = 20000);
    int waited = 0;
    while (txn.t_addr < 0 && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (txn.t_addr < 0) tb_fail("watchdog", $sformatf("no handshake in %0d cycles for %s", limit, txn.describe()));
  endtask

  // Byte of a completed read at a line offset, with its response
  function bit [7:0] read_byte(pv_axi_txn txn, int offset, output bit [1:0] resp);
    resp = PV_RESP_SLVERR;
    foreach (txn.beat_lo[i])
      if (offset >= txn.beat_lo[i] && offset <= txn.beat_hi[i] && i < txn.rdata.size()) begin
        resp = txn.rresp[i];
        return txn.rdata[i][8*(offset%32)+:8];
      end
    return 8'hXX;
  endfunction

  function void expect_bytes(pv_axi_txn txn, int first, int last, bit [7:0] fill, bit [1:0] want_resp, string what);
    for (int offset = first; offset <= last; offset++) begin
      bit [1:0] resp;
      bit [7:0] got = read_byte(txn, offset, resp);
      if (got !== fill_byte(fill, offset) || resp != want_resp) begin
        tb_fail("test", $sformatf("%s: byte %0d reads %02x resp %0d, expected %02x resp %0d",
                                  what, offset, got, resp, fill_byte(fill, offset), want_resp));
        return;
      end
    end
  endfunction

  // Bytes first to last hold one of the fills throughout; returns its index or -1
  function int which_fill(pv_axi_txn txn, int first, int last, bit [7:0] fills[$]);
    foreach (fills[f]) begin
      bit all = 1;
      for (int offset = first; offset <= last; offset++) begin
        bit [1:0] resp;
        if (read_byte(txn, offset, resp) !== fill_byte(fills[f], offset)) all = 0;
      end
      if (all) return f;
    end
    return -1;
  endfunction

  // Insertion cycle of a port's n-th line, counted from the last mark
  int read_mark[4];
  int write_mark[4];

  function void mark_inserts();
    for (int p = 0; p < 4; p++) begin
      read_mark[p] = read_inserts[p].size();
      write_mark[p] = write_inserts[p].size();
    end
  endfunction

  function longint read_insert(int port, int n = 0);
    if (read_inserts[port].size() <= read_mark[port] + n) begin
      tb_fail("test", $sformatf("no insertion report for read %0d of port %0d", n, port));
      return -1;
    end
    return read_inserts[port][read_mark[port] + n];
  endfunction

  function longint write_insert(int port, int n = 0);
    if (write_inserts[port].size() <= write_mark[port] + n) begin
      tb_fail("test", $sformatf("no insertion report for write %0d of port %0d", n, port));
      return -1;
    end
    return write_inserts[port][write_mark[port] + n];
  endfunction

  task model_start(input bit write_at_once = 0);
    tm.pred_en = 0;
    tm.coal_en = 1;
    if (write_at_once) begin
      tm.wm_high = 1;
      tm.wm_low = 0;
    end
    tb_start();
    set_ports(100, 100, 0);
  endtask

  task write_at_once();
    tm.wm_high = 1;
    tm.wm_low = 0;
    reg_write(PV_REG_SCHED, tm.reg_value(PV_REG_SCHED));
  endtask

  // MODEL COUNTEREXAMPLES
  // Sweeps run one point per seed, starting from seed 1

  task test_model_wbuf_read();
    int k = (seed - 1) % 13;
    pv_axi_txn write, read;
    int columns[$];
    tb_note("test", $sformatf("read %0d cycles after B", k));
    model_start();
    preload(line_a);
    columns = '{column_of(line_b), column_of(line_c)};
    for (int col = 0; columns.size() < 48; col++)
      if (col != column_of(line_a) && col != column_of(line_b) && col != column_of(line_c)) columns.push_back(col);
    foreach (columns[i]) send(line_write(1, same_row(line_a, columns[i]), ALL_BYTES, FILL_DB));
    repeat (40) @(posedge vif.clk);
    write = line_write(0, line_a, ALL_BYTES, FILL_D1);
    send(write);
    wait_done(write);
    repeat (k) @(posedge vif.clk);
    read = word_read(0, line_a, 8'hFF);
    send(read);
    wait_done(read);
    expect_bytes(read, 0, 63, FILL_D1, PV_RESP_OKAY, "read after B");
    if (read.ruser_seen.size() > 0 && read.ruser_seen[0] != 8'hFF)
      tb_fail("test", $sformatf("RUSER %02x, expected ff", read.ruser_seen[0]));
    wait_idle();
    settle();
  endtask

  task test_model_merge_picked();
    int k = (seed - 1) % 11;
    pv_axi_txn first, second, read;
    model_start(1);
    preload(line_a);
    first = line_write(0, line_a, WORD1, FILL_D1);
    second = line_write(1, line_a, WORD0_LOW, FILL_D2);
    send(first);
    wait_accepted(first);
    repeat (k) @(posedge vif.clk);
    send(second);
    wait_idle();
    read = word_read(2, line_a, 8'h03);
    do_txn(read);
    expect_bytes(read, 0, 3, FILL_D2, PV_RESP_OKAY, "word 0 low half");
    expect_bytes(read, 4, 7, FILL_P, PV_RESP_OKAY, "word 0 high half");
    expect_bytes(read, 8, 15, FILL_D1, PV_RESP_OKAY, "word 1");
    settle();
  endtask

  task test_model_fill_overwrite();
    int k = (seed - 1) % 41;
    pv_axi_txn first, second, read;
    model_start();
    preload(line_a);
    first = line_write(0, line_a, WORD0_LOW, FILL_D1);
    second = line_write(1, line_a, WORD0, FILL_D2);
    send(first);
    wait_done(first);
    repeat (k) @(posedge vif.clk);
    send(second);
    wait_idle();
    read = word_read(2, line_a, 8'h01);
    do_txn(read);
    expect_bytes(read, 0, 7, FILL_D2, PV_RESP_OKAY, "word 0");
    settle();
    read = word_read(3, line_a, 8'h01);
    do_txn(read);
    expect_bytes(read, 0, 7, FILL_D2, PV_RESP_OKAY, "word 0 from DRAM");
  endtask

  task test_model_war_alloc();
    pv_axi_txn partial, read, full, last;
    model_start();
    preload(line_a);
    partial = line_write(0, line_a, WORD0_LOW, FILL_D1);
    send(partial);
    wait_done(partial);
    repeat (2) @(posedge vif.clk);
    read = make_read(1, line_a + 8, 0, 3, PV_BURST_INCR, 24'h02);
    send(read);
    wait_accepted(read);
    repeat (10) @(posedge vif.clk);
    full = line_write(2, line_a, ALL_BYTES, FILL_D2);
    send(full);
    wait_done(full);
    write_at_once();
    wait_done(read);
    expect_bytes(read, 8, 15, FILL_P, PV_RESP_OKAY, "word 1 of the earlier read");
    wait_idle();
    last = word_read(3, line_a, 8'hFF);
    do_txn(last);
    expect_bytes(last, 0, 63, FILL_D2, PV_RESP_OKAY, "line after the full write");
    settle();
  endtask

  task test_model_poison_newest();
    bit in_dram = seed % 2 == 0;
    pv_axi_txn poisoned, clean, read;
    bit [31:0] ue_before, ue_after;
    bit [1:0] resp;
    model_start();
    poisoned = line_write(0, line_a, WORD0, FILL_D1, 9'h100);
    clean = line_write(0, line_a, WORD0_LOW, FILL_D2);
    send(poisoned);
    wait_done(poisoned);
    if (in_dram) begin
      settle();
      do_txn(word_read(1, line_a, 8'h01));
      settle();
    end
    send(clean);
    wait_done(clean);
    reg_read(PV_REG_UE_CNT, ue_before);
    read = word_read(2, line_a, 8'h01);
    do_txn(read);
    void'(read_byte(read, 0, resp));
    if (resp != PV_RESP_SLVERR) tb_fail("test", $sformatf("word 0 resp %0d, poison lost", resp));
    if (read.ruser_seen.size() > 0 && !read.ruser_seen[0][0]) tb_fail("test", "RUSER bit 0 clear on the poisoned word");
    expect_bytes(read, 0, 3, FILL_D2, PV_RESP_SLVERR, "raw bytes 0 to 3");
    repeat (50) @(posedge vif.clk);
    reg_read(PV_REG_UE_CNT, ue_after);
    // Poison forwarded from the write queue is not logged, so only the DRAM case must count. In the
    // other case the poisoned line may or may not reach DRAM before the clean write merges.
    if (in_dram && ue_after == ue_before) tb_fail("test", "UE_CNT did not count the poisoned read");
    settle();
  endtask

  task test_model_fill_poison();
    int k = (seed - 1) % 31;
    pv_axi_txn partial, clean, read;
    model_start();
    do_txn(line_write(0, line_a, WORD0, FILL_D1, 9'h100));
    settle();
    do_txn(word_read(0, line_a, 8'h01));
    settle();
    partial = line_write(0, line_a, WORD0_LOW, FILL_D2);
    clean = line_write(1, line_a, WORD0, FILL_DB);
    send(partial);
    wait_done(partial);
    repeat (k) @(posedge vif.clk);
    send(clean);
    wait_idle();
    read = word_read(2, line_a, 8'h01);
    do_txn(read);
    expect_bytes(read, 0, 7, FILL_DB, PV_RESP_OKAY, "word 0 after the clean full write");
    settle();
    read = word_read(3, line_a, 8'h01);
    do_txn(read);
    expect_bytes(read, 0, 7, FILL_DB, PV_RESP_OKAY, "word 0 from DRAM");
  endtask

  // Run 1 writes half of word 0, run 2 the whole of word 1
  task test_model_scrub_drop();
    bit whole_word = seed % 2 == 0;
    pv_axi_txn first, write, last;
    bit [31:0] count;
    bit [1:0] resp;
    model_start();
    preload(line_a);
    settle(500);
    dev.inject(line_a[34:6], 0, 72'h1 << 5);
    phy.drop_burst_after = 1;
    sb.phy_fault_window(now_cycle, now_cycle + 100000);
    first = word_read(1, line_a, 8'h01);
    write = line_write(0, line_a, whole_word ? WORD1 : WORD0_LOW, FILL_D1);
    send(first);
    wait_accepted(first);
    repeat (2) @(posedge vif.clk);
    send(write);
    wait_idle();
    expect_bytes(first, 0, 7, FILL_P, PV_RESP_OKAY, "first read");
    settle();
    reg_read(PV_REG_CE_CNT, count);
    if (count != 1) tb_fail("test", $sformatf("CE_CNT %0d, expected 1", count));
    reg_read(PV_REG_PHY_CNT, count);
    if (count != 1) tb_fail("test", $sformatf("PHY_CNT %0d, expected 1", count));
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_PHY, 32'd1 << PV_IRQ_PHY);
    if (!vif.irq) tb_fail("test", "irq low after the PHY error");
    phy.drop_burst_after = -1;
    phy.drop_count = 0;
    if (whole_word) sb.phy_fault_window(-1, -1);
    last = word_read(2, line_a, 8'h03);
    do_txn(last);
    if (whole_word) begin
      expect_bytes(last, 0, 7, FILL_P, PV_RESP_OKAY, "word 0");
      expect_bytes(last, 8, 15, FILL_D1, PV_RESP_OKAY, "word 1, merged write");
    end else begin
      void'(read_byte(last, 0, resp));
      if (resp != PV_RESP_SLVERR) tb_fail("test", "word 0 with lost old bytes returned OKAY");
      expect_bytes(last, 0, 3, FILL_D1, PV_RESP_SLVERR, "raw bytes 0 to 3");
    end
    sb.phy_fault_window(-1, -1);
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    settle();
  endtask

  task test_model_free_on_rmw();
    pv_axi_txn read;
    int columns[$];
    model_start(1);
    preload(line_a);
    for (int col = 0; columns.size() < 47; col++)
      if (col != column_of(line_a)) columns.push_back(col);
    send(line_write(0, line_a, WORD0_LOW, FILL_D1));
    send(line_write(0, line_a, WORD0, FILL_D2));
    foreach (columns[i]) send(line_write(1, same_row(line_a, columns[i]), ALL_BYTES, FILL_DB));
    wait_idle();
    read = word_read(2, line_a, 8'h01);
    do_txn(read);
    expect_bytes(read, 0, 7, FILL_D2, PV_RESP_OKAY, "word 0");
    foreach (columns[i]) begin
      pv_axi_txn other = word_read(2 + i % 2, same_row(line_a, columns[i]), 8'hFF);
      do_txn(other);
      expect_bytes(other, 0, 63, FILL_DB, PV_RESP_OKAY, $sformatf("line %0d", i));
    end
    settle();
  endtask

  task test_model_join_picked();
    int k = (seed - 1) % 6;
    pv_axi_txn first, second;
    // Refresh stays off, so the preloaded row is still open with every sector
    tm.ref_en = 0;
    model_start();
    preload(line_a);
    repeat (20) @(posedge vif.clk);
    first = word_read(0, line_a, 8'h01);
    second = make_read(1, line_a + 8, 0, 3, PV_BURST_INCR, 24'h02);
    send(first);
    repeat (k) @(posedge vif.clk);
    send(second);
    wait_idle();
    expect_bytes(first, 0, 7, FILL_P, PV_RESP_OKAY, "port 0 word 0");
    expect_bytes(second, 8, 15, FILL_P, PV_RESP_OKAY, "port 1 word 1");
    if (first.t_done - first.t_addr > 60 || second.t_done - second.t_addr > 60)
      tb_fail("test", $sformatf("reads took %0d and %0d cycles, limit 60",
                                first.t_done - first.t_addr, second.t_done - second.t_addr));
    settle();
  endtask

  task test_model_no_hold();
    int k = (seed - 1) % 5;
    pv_axi_txn first, second;
    bit [28:0] other_row = line_a[34:6];
    bit seen_widen = 0;
    // Refresh stays off because its PREA clears the latched masks
    tm.ref_en = 0;
    model_start();
    preload(line_a);
    other_row[PV_LA_ROW_LSB+:PV_ROW_W] = other_row[PV_LA_ROW_LSB+:PV_ROW_W] + 16'd1;
    do_txn(word_read(0, {other_row, 6'd0}, 8'h01));
    do_txn(make_read(0, line_a + 8, 0, 3, PV_BURST_INCR, 24'h02));
    first = make_read(0, line_a + 8, 0, 3, PV_BURST_INCR, 24'h02);
    second = word_read(1, line_a, 8'h01);
    send(first);
    repeat (k) @(posedge vif.clk);
    send(second);
    wait_idle();
    expect_bytes(first, 8, 15, FILL_P, PV_RESP_OKAY, "port 0 word 1");
    expect_bytes(second, 0, 7, FILL_P, PV_RESP_OKAY, "port 1 word 0");
    settle();
  endtask

  // Offsets -2 to +2 of the AW against the AR
  task test_model_war_same_cycle();
    int offset = (seed - 1) % 5 - 2;
    pv_axi_txn read, write;
    model_start(1);
    preload(line_a);
    read = word_read(0, line_a, 8'h01);
    write = line_write(1, line_a, WORD0, FILL_D2);
    mark_inserts();
    if (offset < 0) send(write);
    else send(read);
    repeat (offset < 0 ? -offset : offset) @(posedge vif.clk);
    if (offset < 0) send(read);
    else send(write);
    wait_idle();
    tb_note("test", $sformatf("read inserted at %0d, write line done at %0d", read_insert(0), write_insert(1)));
    // In one cycle the read goes first
    if (read_insert(0) <= write_insert(1)) expect_bytes(read, 0, 7, FILL_P, PV_RESP_OKAY, "read inserted first");
    else expect_bytes(read, 0, 7, FILL_D2, PV_RESP_OKAY, "read inserted after the write");
    settle();
  endtask

  task test_model_cam_ww();
    int gap = (seed - 1) % 4;
    pv_axi_txn first, second, read;
    model_start(1);
    preload(line_a);
    first = line_write(0, line_a, WORD0_LOW, FILL_D1);
    second = line_write(1, line_a, WORD0_LOW, FILL_D2);
    mark_inserts();
    send(first);
    repeat (gap) @(posedge vif.clk);
    send(second);
    wait_idle();
    read = word_read(2, line_a, 8'h01);
    do_txn(read);
    tb_note("test", $sformatf("write lines done at %0d and %0d", write_insert(0), write_insert(1)));
    if (write_insert(0) == write_insert(1)) begin
      if (which_fill(read, 0, 3, '{FILL_D1, FILL_D2}) < 0) tb_fail("test", "bytes 0 to 3 mix the two writes");
    end else
      expect_bytes(read, 0, 3, write_insert(0) > write_insert(1) ? FILL_D1 : FILL_D2, PV_RESP_OKAY, "bytes 0 to 3, later write");
    expect_bytes(read, 4, 7, FILL_P, PV_RESP_OKAY, "bytes 4 to 7");
    settle();
  endtask

  task test_model_cam_wr();
    int k = (seed - 1) % 4;
    pv_axi_txn write, read;
    model_start();
    preload(line_a);
    write = line_write(0, line_a, WORD0_LOW, FILL_D1);
    read = word_read(1, line_a, 8'h01);
    mark_inserts();
    send(write);
    wait_accepted(write);
    repeat (k) @(posedge vif.clk);
    send(read);
    wait_idle();
    tb_note("test", $sformatf("read inserted at %0d, write line done at %0d", read_insert(1), write_insert(0)));
    if (read_insert(1) <= write_insert(0)) expect_bytes(read, 0, 3, FILL_P, PV_RESP_OKAY, "read inserted first");
    else expect_bytes(read, 0, 3, FILL_D1, PV_RESP_OKAY, "read inserted after the write");
    expect_bytes(read, 4, 7, FILL_P, PV_RESP_OKAY, "bytes 4 to 7");
    settle();
  endtask

  task test_model_id_order();
    pv_axi_txn partial, first, second, later;
    model_start();
    preload(line_a);
    partial = line_write(0, line_a, WORD0_LOW, FILL_D1);
    first = word_read(1, line_a, 8'h01, 3);
    second = make_read(1, line_a + 8, 0, 3, PV_BURST_INCR, 24'h02, 3);
    later = line_write(2, line_a, WORD1, FILL_D2);
    mark_inserts();
    send(partial);
    wait_accepted(partial);
    send(first);
    send(second);
    wait_accepted(second);
    repeat (4) @(posedge vif.clk);
    send(later);
    wait_idle();
    if (first.t_done < 0 || second.t_done < 0 || first.t_done >= second.t_done)
      tb_fail("test", $sformatf("reads of ID 3 done at %0d and %0d", first.t_done, second.t_done));
    tb_note("test", $sformatf("reads inserted at %0d and %0d, write lines done at %0d and %0d",
                              read_insert(1, 0), read_insert(1, 1), write_insert(0), write_insert(2)));
    if (read_insert(1, 0) > read_insert(1, 1)) tb_fail("test", "port 1 reads inserted out of AR order");
    if (read_insert(1, 0) <= write_insert(0)) expect_bytes(first, 0, 3, FILL_P, PV_RESP_OKAY, "first read inserted before the write");
    else expect_bytes(first, 0, 3, FILL_D1, PV_RESP_OKAY, "first read bytes 0 to 3");
    expect_bytes(first, 4, 7, FILL_P, PV_RESP_OKAY, "first read bytes 4 to 7");
    if (read_insert(1, 1) <= write_insert(2)) expect_bytes(second, 8, 15, FILL_P, PV_RESP_OKAY, "second read inserted first");
    else expect_bytes(second, 8, 15, FILL_D2, PV_RESP_OKAY, "second read inserted after port 2");
    settle();
  endtask

  // POWER

  task pd_poll_all(input bit want);
    bit [31:0] value;
    for (int i = 0; i < 200; i++) begin
      reg_read(PV_REG_STATUS, value);
      if (value[PV_STAT_PD_LSB+:4] == (want ? 4'hF : 4'h0)) return;
      repeat (10) @(posedge vif.clk);
    end
    tb_fail("test", $sformatf("STATUS.PD is %x, expected every rank %0d", value[PV_STAT_PD_LSB+:4], want));
  endtask

  task test_pwr_pd_idle();
    bit [34:0] lines[16];
    tm.pd_en = 1;
    tm.pd_idle = 16;
    tb_start();
    set_ports(100, 100, 0);
    foreach (lines[i]) lines[i] = addr_of(i % 4, i % 3, 1, 40 + i, i);
    for (int round = 0; round < 6; round++) begin
      pd_poll_all(1);
      for (int r = 0; r < 4; r++)
        if (!dev.power_down[r]) tb_fail("test", $sformatf("rank %0d not in power-down at the device", r));
      foreach (lines[i])
        if (i % 4 == round % 4 || round >= 4) begin
          send(make_write(i % 4, lines[i], 1, 5, PV_BURST_INCR, 0, 0, round % 2));
          send(make_read((i + 1) % 4, lines[i], 1, 5));
        end
      wait_idle();
    end
    foreach (lines[i]) send(make_read(i % 4, lines[i], 1, 5));
    wait_idle();
    settle();
  endtask

  // Requests arrive at scattered times, so exits meet refreshes that fall due
  task test_pwr_pd_refresh();
    tm.pd_en = 1;
    tm.pd_idle = 8;
    tm.trefi = 200;
    tm.trfc = 40;
    tm.txs = 48;
    tm.txp = 12;
    watchdog_limit = 600000;
    tb_start();
    set_ports(100, 100, 0);
    for (int i = 0; i < 400; i++) begin
      int rank = rand_range(0, 3);
      send(make_read(i % 4, addr_of(rank, rand_range(0, 3), rand_range(0, 3), rand_range(0, 15), rand_range(0, 127)), 0, 5));
      repeat (rand_range(0, 160)) @(posedge vif.clk);
    end
    wait_idle();
    for (int r = 0; r < 4; r++) $display("NOTE  rank %0d refreshes: %0d", r, dev.ref_count[r]);
    settle();
  endtask

  task test_pwr_self_refresh();
    bit [31:0] value;
    pv_axi_txn queued[$];
    int waited;
    tm.trefi = 200;
    tm.trfc = 40;
    tm.txs = 48;
    tm.pd_en = seed % 2 == 0;
    tm.pd_idle = 16;
    watchdog_limit = 600000;
    tb_start();
    set_ports(100, 100, 0);
    for (int round = 0; round < 4; round++) begin
      fork
        rand_traffic(60, 40);
      join_none
      repeat (200 + 50 * round) @(posedge vif.clk);

      // Entry under traffic
      vif.pwr_sr_req = 1;
      waited = 0;
      while (!vif.pwr_sr_ack && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never rose");
      // The last SRE may share its cycle with the acknowledge, and the device model sees it a cycle later
      repeat (2) @(posedge vif.clk);
      for (int r = 0; r < 4; r++)
        if (!dev.self_refresh[r]) tb_fail("test", $sformatf("rank %0d not in self-refresh at the acknowledge", r));
      reg_expect(PV_REG_STATUS, 32'd1 << PV_STAT_SR, 32'd1 << PV_STAT_SR);
      wait fork;

      // Requests queued in self-refresh
      queued.delete();
      for (int i = 0; i < 12; i++) begin
        pv_axi_txn txn = i % 3 == 2 ? make_write(i % 4, addr_of(i % 4, i % 4, 2, 90, i), 1, 5)
                                    : make_read(i % 4, addr_of(i % 4, i % 4, 2, 90, i), 1, 5);
        queued.push_back(txn);
        send(txn);
      end
      repeat (3000) @(posedge vif.clk);
      // Writes may take their B from the queue, reads cannot finish
      foreach (queued[i])
        if (!queued[i].is_write && queued[i].t_done >= 0)
          tb_fail("test", $sformatf("%s completed in self-refresh", queued[i].describe()));
      for (int r = 0; r < 4; r++)
        if (!dev.self_refresh[r]) tb_fail("test", $sformatf("rank %0d left self-refresh with the request high", r));

      // Exit, then the queued requests
      vif.pwr_sr_req = 0;
      waited = 0;
      while (vif.pwr_sr_ack && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never fell");
      wait_idle();
      foreach (queued[i])
        if (queued[i].t_done < 0) tb_fail("test", $sformatf("%s never completed after the exit", queued[i].describe()));
      reg_expect(PV_REG_STATUS, 0, 32'd1 << PV_STAT_SR);
      foreach (queued[i])
        if (queued[i].is_write) send(make_read((i + 1) % 4, queued[i].addr, 1, 5));
      wait_idle();
    end
    settle();
  endtask

  // COALESCING

  task test_coal_demand();
    tm.pred_en = 0;
    tm.coal_en = 1;
    tb_start();
    set_ports(100, 100, 0);
    for (int i = 0; i < 32; i++) begin
      bit [34:0] a = addr_of(i % 4, (i / 4) % 4, 3, 50, i);
      bit [7:0] mask0 = 8'(rand32()) | 8'h01;
      bit [7:0] mask1 = 8'(rand32()) | 8'h80;
      pv_axi_txn first = make_read(i % 4, a, 1, 5, PV_BURST_INCR, {16'd0, mask0});
      pv_axi_txn second = make_read((i + 1) % 4, a, 1, 5, PV_BURST_INCR, {16'd0, mask1});
      do_txn(make_write(0, a, 1, 5, PV_BURST_INCR, 0, 0, i % 3 == 0));
      if (i % 2) repeat (300) @(posedge vif.clk);
      send(first);
      repeat (i % 4) @(posedge vif.clk);
      send(second);
      wait_idle();
    end
    settle();
  endtask

  // Port 0 holds RREADY low over lines port 1 also reads, and port 1 must finish meanwhile
  task test_coal_stall();
    int waited = 0;
    pv_axi_txn reads[$];
    tm.pred_en = 0;
    tm.coal_en = 1;
    tb_start();
    set_ports(100, 100, 0);
    for (int i = 0; i < 48; i++) do_txn(make_write(2, addr_of(i % 4, i % 4, 0, 60, i), 1, 5));
    settle(500);
    mst[0].stall_r(20000);
    for (int round = 0; round < 3; round++)
      for (int i = 0; i < 48; i++) begin
        pv_axi_txn held = make_read(0, addr_of(i % 4, i % 4, 0, 60, i), 1, 5, PV_BURST_INCR, 24'h0F, 8'(i % 4));
        pv_axi_txn other = make_read(1, addr_of(i % 4, i % 4, 0, 60, i), 1, 5, PV_BURST_INCR, 24'hF0, 8'(i % 4));
        send(held);
        send(other);
        reads.push_back(other);
      end
    do begin
      @(posedge vif.clk);
      waited++;
    end while ((sb.open_reads_of(1) > 0 || mst[1].ar_queue.size() > 0) && waited < 15000);
    if (sb.open_reads_of(1) > 0 || mst[1].ar_queue.size() > 0)
      tb_fail("test", $sformatf("port 1 has %0d reads open while port 0 stalls", sb.open_reads_of(1) + mst[1].ar_queue.size()));
    mst[0].stall_r(0);
    wait_idle(100000);
    settle();
  endtask

  // TIMING UPDATE

  task test_timing_update();
    pv_timing next = new();
    tm.set_latency(1, 1);
    tb_start();
    set_ports(90, 90, 1);
    rand_traffic(300, 40);

    // Tighter set with the latencies of a PHY without delay; CL and CWL stay as initialized
    next.copy(tm);
    next.trcd = 16; next.trp = 16; next.tras = 40; next.trc = 56;
    next.trrd_s = 2; next.trrd_l = 6; next.tfaw = 30; next.trtp = 8;
    next.twr = 18; next.tccd_l = 6; next.twtr_l = 8; next.trfc = 400; next.txs = 420;
    next.phy_rd_delay = 0;
    next.phy_wr_delay = 0;
    next.rdlat = next.cl;
    next.wrlat = next.cwl;
    upd_stage(next);
    fork
      rand_traffic(300, 40);
    join_none
    repeat (100) @(posedge vif.clk);
    timing_next = next;
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 400);
    if (timing_next != null) tb_fail("test", "the active set never took the update");
    else tb_note("test", $sformatf("new timing active from cycle %0d", timing_switch_cycle));
    wait fork;
    rand_traffic(300, 40);
    wait_idle(200000);
    settle();
  endtask

  // Full-row reads to rank 0 miss their rows, so 8-sector ACTs come as fast as tRRD allows under
  // tFAW 16. An update then raises tFAW to 200 with those ACTs still inside the new window. The
  // ACTs before the update leave it at their own tFAW, and a window that straddles the update
  // is checked with the smaller value.
  task test_timing_faw_raised();
    pv_timing next = new();
    int acts_before;
    tm.tfaw = 16;
    tm.fullrow = 1;
    tb_start();
    set_ports(100, 100, 0);
    rank_lo = 0;
    rank_hi = 0;
    row_span = 256;
    fork
      rand_traffic(800, 0, 12);
    join_none
    repeat (400) @(posedge vif.clk);
    next.copy(tm);
    next.tfaw = 200;
    reg_write(PV_REG_TIM1, next.reg_value(PV_REG_TIM1));
    acts_before = dev.act_count;
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 400);
    tm.tfaw = next.tfaw;
    tb_note("test", $sformatf("tFAW raised in cycle %0d after %0d ACTs", now_cycle, acts_before));
    wait fork;
    wait_idle(200000);
    if (dev.act_window_max[0] < PV_ACT_BUDGET)
      tb_fail("test", $sformatf("rank 0 never filled its window, at most %0d sectors", dev.act_window_max[0]));
    settle();
  endtask

  // RDLAT is programmed one cycle past the PHY delay, then the PHY is moved a cycle either side of it
  task test_timing_phy_offset();
    bit [31:0] count;
    bit [34:0] lines[8];
    int errors_before;
    tb_start();
    set_ports(100, 100, 0);
    foreach (lines[i]) begin
      lines[i] = addr_of(i % 4, 2, i % 4, 80, i);
      do_txn(make_write(i % 4, lines[i], 1, 5));
    end
    settle(500);
    tm.rdlat = tm.cl + 4;
    reg_write(PV_REG_TIM4, tm.reg_value(PV_REG_TIM4));
    reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
    reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 200);

    for (int late = 0; late < 2; late++) begin
      int okay_before = sb.read_beats - sb.slverr_beats;
      errors_before = sb.slverr_beats;
      phy.rd_delay = late ? 2 : 0;
      sb.phy_fault_window(now_cycle, now_cycle + 1000000);
      foreach (lines[i]) do_txn(make_read(i % 4, lines[i], 1, 5));
      if (sb.slverr_beats == errors_before) tb_fail("test", $sformatf("no error with beats a cycle %s", late ? "late" : "early"));
      $display("NOTE  beats a cycle %s: %0d SLVERR beats, %0d OKAY beats", late ? "late" : "early",
               sb.slverr_beats - errors_before, sb.read_beats - sb.slverr_beats - okay_before);
      repeat (200) @(posedge vif.clk);
    end
    reg_read(PV_REG_PHY_CNT, count);
    if (count == 0) tb_fail("test", "PHY_CNT did not count the offset beats");

    // Back in step
    phy.rd_delay = 1;
    repeat (200) @(posedge vif.clk);
    sb.phy_fault_window(-1, -1);
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    errors_before = sb.slverr_beats;
    foreach (lines[i]) do_txn(make_read(i % 4, lines[i], 1, 5));
    if (sb.slverr_beats != errors_before) tb_fail("test", "reads fail with the PHY back in step");
    settle();
  endtask

  // REGISTER REWRITES AND INTERRUPT CLEAR

  // Every RW register but CTRL is written with all ones and then with a pattern that clears bits.
  // This runs before init, so SCHED may briefly hold values that software must not use under traffic.
  task test_reg_rewrite();
    bit [11:0] offsets[13] = '{PV_REG_IRQ_EN, PV_REG_TIM0, PV_REG_TIM1, PV_REG_TIM2, PV_REG_TIM3, PV_REG_TIM4,
                               PV_REG_TIM5, PV_REG_TIM6, PV_REG_TIM7, PV_REG_PWR, PV_REG_MR, PV_REG_QOS,
                               PV_REG_SCHED};
    bit [31:0] fields[13] = '{32'h0000_000F, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                              32'h0FFF_0FFF, 32'h0FFF_FFFF, 32'hFFFF_0FFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h000F_FFFF,
                              32'h03FF_3F3F};
    bit [31:0] patterns[4] = '{32'hA5A5_5A5A, 32'h0001_2345, 32'h0000_0000, 32'h5A5A_A5A5};
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.presetn = 0;
    repeat (8) @(negedge vif.clk);
    vif.rst_n = 1;
    vif.presetn = 1;
    repeat (16) @(posedge vif.pclk);

    foreach (offsets[i]) begin
      reg_write(offsets[i], 32'hFFFF_FFFF);
      reg_expect(offsets[i], fields[i]);
      foreach (patterns[k]) begin
        reg_write(offsets[i], patterns[k]);
        reg_expect(offsets[i], patterns[k] & fields[i]);
      end
    end

    // QoS fields one by one, each cleared again by the next write
    for (int field = 0; field < 5; field++) begin
      reg_write(PV_REG_QOS, 32'hF << (4 * field));
      reg_expect(PV_REG_QOS, 32'hF << (4 * field));
    end
    reg_write(PV_REG_QOS, 0);
    reg_expect(PV_REG_QOS, 0);

    // Bring-up with the bench values written over the patterns, then traffic
    program_registers();
    foreach (offsets[i])
      if (offsets[i] != PV_REG_IRQ_EN) reg_expect(offsets[i], tm.reg_value(offsets[i]));
    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
    reg_expect(PV_REG_IRQ_EN, 32'hF);
    set_ports(90, 90, 1);
    rand_traffic(100, 40);
    wait_idle();
    settle();
  endtask

  task irq_expect(input bit [3:0] want, input string step);
    bit [31:0] value;
    reg_read(PV_REG_IRQ_STAT, value);
    if (value != 32'(want)) tb_fail("test", $sformatf("%s: IRQ_STAT %08x, expected %08x", step, value, want));
    repeat (8) @(posedge vif.clk);
    if (vif.irq != (want != 0)) tb_fail("test", $sformatf("%s: irq %0d with IRQ_STAT %x", step, vif.irq, want));
  endtask

  // Interrupt bits are cleared by a write of 1 to IRQ_STAT and by nothing else
  task test_reg_irq_clear();
    bit [34:0] ce_line = addr_of(1, 2, 3, 740, 4);
    bit [34:0] ue_line = addr_of(2, 1, 0, 741, 9);
    bit [11:0] others[8] = '{PV_REG_IRQ_EN, PV_REG_CTRL, PV_REG_QOS, PV_REG_PWR, PV_REG_MR, PV_REG_TIM0,
                             PV_REG_CE_CNT, PV_REG_DROP_CNT};
    tm.pred_en = 0;
    tb_start();
    irq_expect(4'h0, "after init");

    // One corrected error, cleared by its own bit
    dev.inject(ce_line[34:6], 3, 72'h1 << 20);
    do_txn(make_read(0, ce_line, 1, 5));
    settle(500);
    irq_expect(4'h1 << PV_IRQ_CE, "after the corrected error");
    reg_write(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_UE);
    irq_expect(4'h1 << PV_IRQ_CE, "after a write of the UE bit alone");
    reg_write(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);
    irq_expect(4'h0, "after the CE bit was cleared");

    // UE and CE pending, then the CE bit alone is cleared
    dev.inject(ue_line[34:6], 5, 72'h3 << 30);
    sb.model.inject_ue(ue_line[34:6], 5, 64'h3 << 30, now_cycle);
    dev.inject(ce_line[34:6] + 29'd4, 6, 72'h1 << 41);
    do_txn(make_read(1, ue_line, 1, 5));
    do_txn(make_read(2, ce_line + 64 * 4, 1, 5));
    settle(500);
    irq_expect((4'h1 << PV_IRQ_UE) | (4'h1 << PV_IRQ_CE), "after both errors");
    reg_write(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);
    irq_expect(4'h1 << PV_IRQ_UE, "after the CE bit was cleared under a pending UE");

    // Writes elsewhere leave the pending UE alone, whatever their data
    foreach (others[i]) begin
      bit [31:0] value = 32'hF;
      case (others[i])
        PV_REG_CTRL:   value = tm.ctrl_value();
        PV_REG_QOS, PV_REG_PWR, PV_REG_MR, PV_REG_TIM0: value = tm.reg_value(others[i]) | 32'hF;
        default:       value = 32'hF;
      endcase
      reg_write(others[i], value);
      irq_expect(4'h1 << PV_IRQ_UE, $sformatf("after a write to %03x", others[i]));
    end
    reg_write(PV_REG_QOS, tm.reg_value(PV_REG_QOS));
    reg_write(PV_REG_PWR, tm.reg_value(PV_REG_PWR));
    reg_write(PV_REG_MR, tm.reg_value(PV_REG_MR));
    reg_write(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
    reg_write(PV_REG_IRQ_STAT, 0);
    irq_expect(4'h1 << PV_IRQ_UE, "after a write of zero to IRQ_STAT");

    // A masked bit stays pending with irq low
    reg_write(PV_REG_IRQ_EN, 32'd1 << PV_IRQ_CE);
    repeat (8) @(posedge vif.clk);
    if (vif.irq) tb_fail("test", "irq high with the UE bit masked");
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_UE);
    reg_write(PV_REG_IRQ_EN, 32'hF);
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    irq_expect(4'h0, "after every bit was cleared");
    settle();
  endtask

  // READ QUEUE DEPTH
  // Reads queue before init until the read queue is full, and every entry can be taken
  task test_rq_fill_before_init();
    int inserted;
    bit [31:0] value;
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.presetn = 0;
    repeat (8) @(negedge vif.clk);
    vif.rst_n = 1;
    vif.presetn = 1;
    repeat (16) @(posedge vif.pclk);
    program_registers();
    set_ports(100, 100, 0);
    mark_inserts();

    // More reads than the queue holds, one line each, at most 16 IDs a port
    for (int i = 0; i < 24 * 4; i++) begin
      int p = i % 4;
      send(make_read(p, addr_of(p, (i / 4) % 4, (i / 16) % 4, 750 + i / 64, i % 64), 1, 5, PV_BURST_INCR, 0, 8'(i % 16)));
    end
    repeat (3000) @(posedge vif.clk);
    reg_read(PV_REG_STATUS, value);
    if (value[PV_STAT_INIT_DONE]) tb_fail("test", "STATUS.INIT_DONE set before init");
    inserted = 0;
    for (int p = 0; p < 4; p++) inserted += read_inserts[p].size() - read_mark[p];
    $display("NOTE  read lines queued before init: %0d of %0d sent, read queue %0d", inserted, 24 * 4, PV_RQ_DEPTH);
    if (inserted != PV_RQ_DEPTH) tb_fail("test", $sformatf("%0d read lines queued before init, the read queue holds %0d", inserted, PV_RQ_DEPTH));
    if (dev.rd_count != 0) tb_fail("test", "RD issued before init");

    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
    wait_idle();
    settle();
  endtask

  // READ IDS
  // Every port keeps more distinct IDs busy than it may have in flight, from the first read after reset
  task test_id_spread();
    bit [34:0] lines[32];
    tb_start();
    set_ports(60, 90, 0);
    foreach (lines[i]) begin
      lines[i] = addr_of(i % 4, (i / 4) % 4, i % 3, 770, i);
      send(make_write(i % 4, lines[i], 1, 5));
    end
    wait_idle();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 240; i++) begin
        int p = i % 4;
        bit [7:0] id = 8'(37 * rand_range(0, round == 1 ? 15 : 19) + p);
        bit [34:0] a = lines[rand_range(0, 31)] + 35'(rand_range(0, 1) * 32);
        int size = chance(30) ? rand_range(3, 4) : 5;
        int room = (4096 - int'(a[11:0])) >> size;
        int len = rand_range(0, room < 4 ? room - 1 : 3);
        send(make_read(p, a, len, size, PV_BURST_INCR, 0, id));
        if (chance(10)) send(make_write(p, lines[rand_range(0, 31)], 1, 5, PV_BURST_INCR, 0, id));
      end
      wait_idle();
    end
    settle();
  endtask

  // REFRESH ROTATION
  // Ranks 0 and 1 stay idle, so their refreshes need no PREA, while ranks 2 and 3 carry traffic
  task test_pwr_ref_rotation();
    tm.trfc = 8;
    tm.trefi = 146;                                  // below the lowest legal (246 nCK) for more load
    tm.txs = 16;
    watchdog_limit = 600000;
    tb_start();
    set_ports(100, 100, 0);
    for (int phase = 0; phase < 3; phase++) begin
      repeat (200) @(posedge vif.clk);
      for (int i = 0; i < 400; i++) begin
        int rank = phase == 2 ? rand_range(0, 3) : 2 + i % 2;
        send(make_read(i % 4, addr_of(rank, rand_range(0, 3), rand_range(0, 3), rand_range(0, 15), rand_range(0, 127)), 1, 5,
                       PV_BURST_INCR, 0, 8'(i % 8)));
        if (i % 4 == 3) repeat (rand_range(0, 6)) @(posedge vif.clk);
      end
      wait_idle();
    end
    repeat (2000) @(posedge vif.clk);
    for (int r = 0; r < 4; r++) $display("NOTE  rank %0d refreshes: %0d", r, dev.ref_count[r]);
    settle();
  endtask

  // Self-refresh on an idle controller: every rank must leave it and serve a read afterwards
  task test_pwr_sr_exit_all();
    int waited;
    tm.pd_en = 0;
    tb_start();
    set_ports(100, 100, 0);
    for (int round = 0; round < 3; round++) begin
      for (int r = 0; r < 4; r++) do_txn(make_write(r, addr_of(r, round, 1, 780, r), 1, 5));
      settle(200);
      vif.pwr_sr_req = 1;
      waited = 0;
      while (!vif.pwr_sr_ack && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never rose");
      repeat (2) @(posedge vif.clk);
      for (int r = 0; r < 4; r++)
        if (!dev.self_refresh[r]) tb_fail("test", $sformatf("rank %0d not in self-refresh at the acknowledge", r));
      repeat (100 * round) @(posedge vif.clk);

      vif.pwr_sr_req = 0;
      waited = 0;
      while (vif.pwr_sr_ack && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (vif.pwr_sr_ack) tb_fail("test", "pwr_sr_ack never fell");
      for (int r = 0; r < 4; r++)
        if (dev.self_refresh[r]) tb_fail("test", $sformatf("rank %0d still in self-refresh after the acknowledge fell", r));
      reg_expect(PV_REG_STATUS, 0, 32'd1 << PV_STAT_SR);
      for (int r = 0; r < 4; r++) send(make_read(r, addr_of(r, round, 1, 780, r), 1, 5));
      wait_idle();
    end
    settle();
  endtask

`include "pv_tb_tests_feat.svh"
`include "pv_tb_tests_cov.svh"
`include "pv_tb_tests_sched.svh"
`include "pv_tb_tests_gap.svh"
`include "pv_tb_tests_close.svh"
`include "pv_tb_tests_pick.svh"
`include "pv_tb_tests_phase.svh"
`include "pv_tb_tests_ret.svh"
`include "pv_tb_tests_hold.svh"
`include "pv_tb_tests_pwrgate.svh"
`include "pv_tb_tests_wkind.svh"
`include "pv_tb_tests_latch.svh"
`include "pv_tb_tests_bank.svh"
`include "pv_tb_tests_newrd.svh"
`include "pv_tb_tests_rstx.svh"
`include "pv_tb_tests_starve.svh"
`include "pv_tb_tests_lost.svh"
`include "pv_tb_tests_pwrfix.svh"
`include "pv_tb_tests_pwrreg.svh"
`include "pv_tb_tests_update.svh"
`include "pv_tb_tests_progress.svh"

  task run_test(input string name);
    case (name)
      "selftest_ecc":          test_selftest_ecc();
      "selftest_dev":          test_selftest_dev();
      "selftest_ref":          test_selftest_ref();
      "smoke":                 test_smoke();
      "reg_access":            test_reg_access();
      "corner_sector_0_7":     test_corner_sector_0_7();
      "corner_widen":          test_corner_widen();
      "corner_partial_overlap": test_corner_partial_overlap();
      "corner_ue_one_beat":    test_corner_ue_one_beat();
      "corner_ref_pd_exit":    test_corner_ref_pd_exit();
      "inv_beats":             test_inv_beats();
      "inv_act_budget":        test_inv_act_budget();
      "inv_newest":            test_inv_newest();
      "inv_ref_power":         test_inv_ref_power();
      "reset_core_offer":      test_reset_core_offer();
      "reset_core_idle":       test_reset_core_idle();
      "reset_apb_write":       test_reset_apb_write();
      "raw_forward":           test_raw_forward();
      "write_merge":           test_write_merge();
      "war":                   test_war();
      "rmw":                   test_rmw();
      "fixed":                 test_fixed();
      "exclusive":             test_exclusive();
      "poison_write":          test_poison_write();
      "ecc_ce":                test_ecc_ce();
      "ecc_ue":                test_ecc_ue();
      "phy_drop":              test_phy_drop();
      "phy_delay":             test_phy_delay();
      "phy_add":               test_phy_add();
      "id_order":              test_id_order();
      "full_queues":           test_full_queues();
      "full_rdbuf":            test_full_rdbuf();
      "port_stall":            test_port_stall();
      "rand_mix":              test_rand_mix();
      "rand_fullrow":          test_rand_fullrow();
      "rand_tmin":             test_rand_tmin();
      "rand_tmax":             test_rand_tmax();
      "reset_core":            test_reset_core();
      "reset_apb":             test_reset_apb();
      "reset_cross_core":      test_reset_cross_core();
      "reset_cross_apb":       test_reset_cross_apb();
      "reset_apb_short":       test_reset_apb_short();
      "latency":               test_latency();
      "perf_seq":              test_perf_seq();
      "perf_act":              test_perf_act();
      "rev2_refgap":           test_rev2_refgap();
      "rev2_forward_port":     test_rev2_forward_port();
      "rev2_poison_merge":     test_rev2_poison_merge();
      "rev2_undemanded":       test_rev2_undemanded();
      "rev2_qos_starve":       test_rev2_qos_starve();
      "rev2_scrub_phyerr":     test_rev2_scrub_phyerr();
      "model_wbuf_read":       test_model_wbuf_read();
      "model_merge_picked":    test_model_merge_picked();
      "model_fill_overwrite":  test_model_fill_overwrite();
      "model_war_alloc":       test_model_war_alloc();
      "model_poison_newest":   test_model_poison_newest();
      "model_fill_poison":     test_model_fill_poison();
      "model_scrub_drop":      test_model_scrub_drop();
      "model_free_on_rmw":     test_model_free_on_rmw();
      "model_join_picked":     test_model_join_picked();
      "model_no_hold":         test_model_no_hold();
      "model_war_same_cycle":  test_model_war_same_cycle();
      "model_cam_ww":          test_model_cam_ww();
      "model_cam_wr":          test_model_cam_wr();
      "model_id_order":        test_model_id_order();
      "pwr_pd_idle":           test_pwr_pd_idle();
      "pwr_pd_refresh":        test_pwr_pd_refresh();
      "pwr_self_refresh":      test_pwr_self_refresh();
      "coal_demand":           test_coal_demand();
      "coal_stall":            test_coal_stall();
      "timing_update":         test_timing_update();
      "timing_faw_raised":     test_timing_faw_raised();
      "timing_phy_offset":     test_timing_phy_offset();
      "pred_train":            test_pred_train();
      "pred_rand":             test_pred_rand();
      "pred_open_hit":         test_pred_open_hit();
      "pred_decay":            test_pred_decay();
      "pred_off":              test_pred_off();
      "pred_clear":            test_pred_clear();
      "pred_reset_empty":      test_pred_reset_empty();
      "qos_class":             test_qos_class();
      "perf_one_port":         test_perf_one_port();
      "latency_b2b":           test_latency_b2b();
      "reg_rewrite":           test_reg_rewrite();
      "reg_irq_clear":         test_reg_irq_clear();
      "rq_fill_before_init":   test_rq_fill_before_init();
      "id_spread":             test_id_spread();
      "pwr_ref_rotation":      test_pwr_ref_rotation();
      "pwr_sr_exit_all":       test_pwr_sr_exit_all();
      "mix_util":              test_mix_util();
      "port_rate_beat":        test_port_rate_beat();
      "port_rate_line":        test_port_rate_line();
      "port_rate_arrived":     test_port_rate_arrived();
      "act_once":              test_act_once();
      "ref_force_hit":         test_ref_force_hit();
      "sr_under_hits":         test_sr_under_hits();
      "pre_trade":             test_pre_trade();
      "pred_ue":               test_pred_ue();
      "coal_ue_partner":       test_coal_ue_partner();
      "coal_pred_join":        test_coal_pred_join();
      "race_ref_dense":        test_race_ref_dense();
      "race_sr_queued":        test_race_sr_queued();
      "reg_strobes":           test_reg_strobes();
      "pwr_idle_sat":          test_pwr_idle_sat();
      "scrub_storm":           test_scrub_storm();
      "pick_guard_write_mode": test_pick_guard_write_mode();
      "pick_capped_turns":     test_pick_capped_turns();
      "pick_wide_act_guard":   test_pick_wide_act_guard();
      "pick_rmw_under_reads":  test_pick_rmw_under_reads();
      "pick_rank_switch_phases": test_pick_rank_switch_phases();
      "pick_act_behind_col":   test_pick_act_behind_col();
      "pick_capped_rows_one_bank": test_pick_capped_rows_one_bank();
      "ret_min_spacing":       test_ret_min_spacing();
      "hold_join_widen":       test_hold_join_widen();
      "hold_merge_widen":      test_hold_merge_widen();
      "latency_same_line":     test_latency_same_line();
      "hold_write_stream":     test_hold_write_stream();
      "hold_poll_read":        test_hold_poll_read();
      "pwrgate_ref_dense":     test_pwrgate_ref_dense();
      "pwrgate_pd_bursts":     test_pwrgate_pd_bursts();
      "pwrgate_sr_traffic":    test_pwrgate_sr_traffic();
      "pwrgate_upd_stop":      test_pwrgate_upd_stop();
      "latch_pair_fit":        test_latch_pair_fit();
      "latch_pair_phase":      test_latch_pair_phase();
      "latch_own":             test_latch_own();
      "bank_timer_min":        test_bank_timer_min();
      "bank_timer_cross":      test_bank_timer_cross();
      "bank_timer_random":     test_bank_timer_random();
      "new_read_first_pick":   test_new_read_first_pick();
      "act_at_timer_edge":     test_act_at_timer_edge();
      "ref_en_clear_forced":   test_ref_en_clear_forced();
      "pd_queued":             test_pd_queued();
      "sr_exit_txs":           test_sr_exit_txs();
      "sr_exit_tcke":          test_sr_exit_tcke();
      "reset_offsets":         test_reset_offsets();
      "new_read_cost_random":  test_new_read_cost_random();
      "guard_release":         test_guard_release();
      "guard_release_seq":     test_guard_release_seq();
      "capped_row_keep":       test_capped_row_keep();
      "refresh_busy_low_trefi": test_refresh_busy_low_trefi();
      "refresh_busy_random":   test_refresh_busy_random();
      "pd_idle_raise":         test_pd_idle_raise();
      "refresh_progress":      test_refresh_progress();
      "reg_live_rand":         test_reg_live_rand();
      "wkind_slow_data", "wkind_merge_race", "wkind_partial_to_full", "wkind_scrub_partial",
      "wkind_random": run_wkind_test(name);
      "rmw_lost_merge", "rmw_lost_random", "scrub_reread_ue", "scrub_join_bad", "phy_cnt_flush":
        run_lost_test(name);
      "selftest_dev_update", "update_bank", "update_act", "update_column", "update_rank", "update_all",
      "update_init": run_update_test(name);
      default: run_cov_test(name);
    endcase
  endtask
endclass
