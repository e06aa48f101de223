  // Coverage is off in the tests below, so a change to them leaves the bench's coverage points as they are
  // verilator coverage_off

  // REGISTER STROBES AND MAP
  task strobe_access(input bit write, input bit [11:0] addr, input bit [31:0] value, input bit [3:0] strobes,
                     output bit [31:0] rdata, output bit err);
    bit lost;
    vif.apb_pstrb = strobes;
    apb_access(write, addr, value, rdata, err, lost);
    vif.apb_pstrb = 4'hF;
    if (lost) tb_fail("apb", $sformatf("access to %03x lost", addr));
  endtask

  task strobe_write(input bit [11:0] addr, input bit [31:0] value, input bit [3:0] strobes);
    bit [31:0] rdata;
    bit err;
    strobe_access(1, addr, value, strobes, rdata, err);
    if (err) tb_fail("apb", $sformatf("write of %08x to %03x with strobes %x: PSLVERR", value, addr, strobes));
  endtask

  task expect_refused(input bit write, input bit [11:0] addr, input bit [31:0] value, input bit [3:0] strobes);
    bit [31:0] rdata;
    bit err;
    strobe_access(write, addr, value, strobes, rdata, err);
    if (!err)
      tb_fail("test", $sformatf("%s of %03x with strobes %x completed without PSLVERR", write ? "write" : "read",
                                addr, strobes));
  endtask

  function bit [31:0] byte_bits(bit [3:0] strobes);
    bit [31:0] bits = 0;
    for (int b = 0; b < 4; b++) if (strobes[b]) bits[8*b+:8] = 8'hFF;
    return bits;
  endfunction

  // Every mapped offset, 0x000 to 0x010, 0x020 to 0x04C and 0x060 to 0x0A4
  function void mapped_offsets(output bit [11:0] offsets[$]);
    offsets.delete();
    for (int addr = 0; addr <= 12'h0A4; addr += 4)
      if (addr <= 12'h010 || (addr >= 12'h020 && addr <= 12'h04C) || addr >= 12'h060) offsets.push_back(12'(addr));
  endfunction

  function bit [31:0] reset_value(bit [11:0] addr);
    case (addr)
      PV_REG_ID:    return 32'h5056_0100;
      PV_REG_CTRL:  return 32'h0000_00F0;
      PV_REG_TIM0:  return 32'h4A34_1616;
      PV_REG_TIM1:  return 32'h0C22_0804;
      PV_REG_TIM2:  return 32'h0408_0418;
      PV_REG_TIM3:  return 32'h0802_040C;
      PV_REG_TIM4:  return 32'h1016_1016;
      PV_REG_TIM5:  return 32'h0240_0230;
      PV_REG_TIM6:  return 32'h0080_1860;
      PV_REG_TIM7:  return 32'h080A_0240;
      PV_REG_PWR:   return 32'h0000_0040;
      PV_REG_SCHED: return 32'h0100_0820;
      default:      return 32'h0;
    endcase
  endfunction

  function bit [31:0] writable_bits(bit [11:0] addr);
    case (addr)
      PV_REG_IRQ_EN: return 32'h0000_000F;
      PV_REG_TIM5:   return 32'h0FFF_0FFF;
      PV_REG_TIM6:   return 32'h0FFF_FFFF;
      PV_REG_TIM7:   return 32'hFFFF_0FFF;
      PV_REG_PWR:    return 32'h0000_FFFF;
      PV_REG_QOS:    return 32'h000F_FFFF;
      PV_REG_SCHED:  return 32'h03FF_3F3F;
      default:       return 32'hFFFF_FFFF;
    endcase
  endfunction

  task core_reset_only();
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.presetn = 0;
    repeat (8) @(negedge vif.clk);
    vif.rst_n = 1;
    vif.presetn = 1;
    repeat (16) @(posedge vif.pclk);
  endtask

  task test_reg_strobes();
    bit [11:0] rw_regs[13] = '{PV_REG_IRQ_EN, PV_REG_TIM0, PV_REG_TIM1, PV_REG_TIM2, PV_REG_TIM3, PV_REG_TIM4,
                               PV_REG_TIM5, PV_REG_TIM6, PV_REG_TIM7, PV_REG_PWR, PV_REG_MR, PV_REG_QOS,
                               PV_REG_SCHED};
    bit [3:0] strobe_set[7] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0101, 4'b1010, 4'b0000};
    bit [31:0] patterns[2] = '{32'h5AA5_C33C, 32'h0000_0000};
    bit [11:0] offsets[$];
    bit [34:0] ce_line = addr_of(2, 3, 1, 760, 17);
    bit [31:0] value, expected;
    longint rd_start, wr_start;
    tm.pred_en = 0;
    core_reset_only();

    // Reset values of the whole map
    mapped_offsets(offsets);
    foreach (offsets[i]) reg_expect(offsets[i], reset_value(offsets[i]));

    // Single bytes and pairs of bytes
    foreach (rw_regs[i]) begin
      expected = writable_bits(rw_regs[i]);
      reg_write(rw_regs[i], 32'hFFFF_FFFF);
      reg_expect(rw_regs[i], expected);
      foreach (patterns[p])
        foreach (strobe_set[s]) begin
          bit [31:0] lanes = byte_bits(strobe_set[s]);
          strobe_write(rw_regs[i], patterns[p], strobe_set[s]);
          expected = ((expected & ~lanes) | (patterns[p] & lanes)) & writable_bits(rw_regs[i]);
          reg_expect(rw_regs[i], expected);
        end
    end

    // INIT without its byte strobe is not a write of INIT
    strobe_write(PV_REG_CTRL, 32'h0000_000F, 4'b1110);
    reg_expect(PV_REG_CTRL, 32'h0000_00F0);
    strobe_write(PV_REG_CTRL, 32'hFFFF_FF0F, 4'b1110);
    reg_expect(PV_REG_CTRL, 32'h0000_00F0);
    repeat (2000) @(posedge vif.clk);
    reg_expect(PV_REG_STATUS, 32'h0);
    for (int r = 0; r < 4; r++)
      if (dev.init_done[r]) tb_fail("test", $sformatf("rank %0d got its ZQC after a CTRL write without byte 0", r));
    strobe_write(PV_REG_CTRL, 32'hFFFF_FF04, 4'b0001);
    reg_expect(PV_REG_CTRL, 32'h0000_0004);

    // Bring-up over the patterns
    program_registers();
    foreach (rw_regs[i])
      if (rw_regs[i] != PV_REG_IRQ_EN) reg_expect(rw_regs[i], tm.reg_value(rw_regs[i]));
    reg_expect(PV_REG_CTRL, tm.ctrl_value());
    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
    set_ports(100, 100, 0);

    // Events for the counters, the log and IRQ_STAT
    dev.inject(ce_line[34:6], 6, 72'h1 << 44);
    do_txn(make_write(1, addr_of(3, 0, 2, 761, 4), 1, 5));
    do_txn(make_read(0, ce_line, 1, 5));
    settle(1000);
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);
    reg_expect(PV_REG_CE_ADDR, {3'd0, ce_line[34:6]});

    // Accesses that must be refused and change nothing
    begin
      bit [31:0] snapshot[$];
      bit [11:0] holes[14] = '{12'h014, 12'h018, 12'h01C, 12'h050, 12'h054, 12'h058, 12'h05C, 12'h0A8, 12'h0AC,
                               12'h0C0, 12'h0FC, 12'h100, 12'h7F0, 12'hFFC};
      bit [11:0] read_only[6] = '{PV_REG_ID, PV_REG_STATUS, PV_REG_CE_ADDR, PV_REG_CE_INFO, PV_REG_UE_ADDR,
                                  PV_REG_UE_INFO};
      foreach (offsets[i]) begin
        reg_read(offsets[i], value);
        snapshot.push_back(value);
      end
      foreach (holes[i]) begin
        expect_refused(0, holes[i], 0, 4'hF);
        expect_refused(1, holes[i], 32'hFFFF_FFFF, 4'hF);
      end
      foreach (read_only[i]) begin
        expect_refused(1, read_only[i], 32'hFFFF_FFFF, 4'hF);
        expect_refused(1, read_only[i], 32'hFFFF_FFFF, 4'h0);
      end
      foreach (offsets[i])
        for (int low = 1; low < 4; low++) begin
          expect_refused(0, offsets[i] + 12'(low), 0, 4'hF);
          expect_refused(1, offsets[i] + 12'(low), 32'hFFFF_FFFF, 4'hF);
        end
      foreach (offsets[i]) begin
        reg_read(offsets[i], value);
        if (value != snapshot[i])
          tb_fail("test", $sformatf("register %03x reads %08x after refused accesses, %08x before", offsets[i],
                                    value, snapshot[i]));
      end
    end

    // IRQ_STAT clears only through byte 0
    strobe_write(PV_REG_IRQ_STAT, 32'h0000_000F, 4'b1110);
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);
    strobe_write(PV_REG_IRQ_STAT, 32'hFFFF_FFFF, 4'b0000);
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);
    if (!vif.irq) tb_fail("test", "irq low with CE pending and enabled");
    strobe_write(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 4'b0001);
    reg_expect(PV_REG_IRQ_STAT, 32'h0);
    repeat (8) @(posedge vif.clk);
    if (vif.irq) tb_fail("test", "irq high after IRQ_STAT was cleared");

    // Counters clear on any write, whatever its strobes
    begin
      bit [11:0] counters[4] = '{PV_REG_CE_CNT, PV_REG_RD_BEATS, PV_REG_WR_BEATS, PV_REG_ACT_CNT1 + 12'h1C};
      bit [3:0] clear_strobes[4] = '{4'b0000, 4'b0100, 4'b1000, 4'b0010};
      foreach (counters[i]) begin
        reg_read(counters[i], value);
        if (value == 0) tb_fail("test", $sformatf("counter %03x is zero before its clear", counters[i]));
        strobe_write(counters[i], 32'hFFFF_FFFF, clear_strobes[i]);
        reg_expect(counters[i], 32'h0);
      end
    end
    reg_expect(PV_REG_CE_ADDR, {3'd0, ce_line[34:6]});

    // Beat counters against the beats on the DFI, cleared and read with the bus idle
    reg_write(PV_REG_RD_BEATS, 32'h0);
    reg_write(PV_REG_WR_BEATS, 32'h0);
    rd_start = rd_beat_total;
    wr_start = wr_beat_total;
    rand_traffic(80, 40);
    wait_idle();
    settle();
    reg_expect(PV_REG_RD_BEATS, 32'(rd_beat_total - rd_start));
    reg_expect(PV_REG_WR_BEATS, 32'(wr_beat_total - wr_start));
  endtask

  // IDLE COUNTER SATURATION
  // With refresh and power-down off nothing restarts a rank's idle count, so every rank stays
  // idle past 65,535 cycles. Power-down with PD_IDLE 0xFFFF is then due at once on the ranks
  // that stayed idle, and one PD_IDLE after its last request on a rank that did not.
  task test_pwr_idle_sat();
    bit [34:0] lines[8];
    longint sent_cycle, done_cycle, pde_cycle;
    int waited;
    tm.ref_en = 0;
    watchdog_limit = 600000;
    tb_start();
    set_ports(100, 100, 0);
    foreach (lines[i]) lines[i] = addr_of(i % 4, i % 3, 2, 90 + i, 5 * i);
    foreach (lines[i]) send(make_write(i % 4, lines[i], 1, 5));
    wait_idle();
    foreach (lines[i]) send(make_read((i + 1) % 4, lines[i], 1, 5));
    wait_idle();

    // Idle with power-down off
    repeat (70000) @(posedge vif.clk);
    reg_expect(PV_REG_STATUS, 32'd1 << PV_STAT_INIT_DONE);
    for (int r = 0; r < 4; r++)
      if (dev.pde_count[r] != 0) tb_fail("test", $sformatf("rank %0d entered power-down with PD_EN clear", r));
    foreach (lines[i]) send(make_read(i % 4, lines[i], 1, 5));
    foreach (lines[i]) send(make_write((i + 2) % 4, lines[i], 1, 5, PV_BURST_INCR, 0, 1, 1));
    wait_idle();
    foreach (lines[i]) send(make_read((i + 3) % 4, lines[i], 1, 5));
    wait_idle();

    // Rank 0 busy again, the other ranks still idle
    settle(70000);
    sent_cycle = now_cycle;
    do_txn(make_read(0, lines[0], 1, 5));
    done_cycle = now_cycle;
    tm.pd_en = 1;
    tm.pd_idle = 16'hFFFF;
    reg_write(PV_REG_PWR, tm.reg_value(PV_REG_PWR));
    reg_write(PV_REG_CTRL, tm.ctrl_value());
    repeat (400) @(posedge vif.clk);
    reg_expect(PV_REG_STATUS, (32'd1 << PV_STAT_INIT_DONE) | (32'hE << PV_STAT_PD_LSB));
    for (int r = 1; r < 4; r++)
      if (!dev.power_down[r]) tb_fail("test", $sformatf("rank %0d not in power-down at the device", r));
    if (dev.pde_count[0] != 0) tb_fail("test", "rank 0 entered power-down within PD_IDLE of its read");

    // Rank 0 one PD_IDLE later
    waited = 0;
    while (!dev.power_down[0] && waited < 70000) begin
      @(posedge vif.clk);
      waited++;
    end
    pde_cycle = dev.t_pde[0] / 4;
    if (!dev.power_down[0]) tb_fail("test", "rank 0 never entered power-down");
    else if (pde_cycle < sent_cycle + 65535 || pde_cycle > done_cycle + 65535 + 200)
      tb_fail("test", $sformatf("rank 0 PDE in cycle %0d, its read ran from cycle %0d to %0d and PD_IDLE is 65535",
                                pde_cycle, sent_cycle, done_cycle));
    $display("NOTE  rank 0 PDE %0d cycles after its read completed", pde_cycle - done_cycle);

    // Every rank wakes for traffic
    foreach (lines[i]) send(make_read(i % 4, lines[i], 1, 5));
    wait_idle();
    settle(500);
  endtask

  // SCRUB DROPS
  // Full-line writes to new rows of one bank keep the write queue full while reads of rank 0
  // lines with a corrected word stream past. A dropped scrub leaves its error in the device,
  // so DROP_CNT must equal the number of lines whose stored word still has a nonzero syndrome.
  task test_scrub_storm();
    bit [34:0] lines[96];
    int words[96];
    bit dropped[96];
    int stale = 0;
    bit [31:0] drops, count;
    tm.wm_high = 48;
    tm.wm_low = 44;
    watchdog_limit = 600000;
    tb_start();
    set_ports(100, 100, 0);
    foreach (lines[i]) begin
      lines[i] = addr_of(0, i % 4, (i / 4) % 4, 800, i / 16);
      words[i] = i % 8;
      dev.inject(lines[i][34:6], words[i], 72'h1 << ((7 * i) % 64));
    end

    // Write queue full, then the reads
    for (int k = 0; k < 200; k++) send(make_write(k % 2, addr_of(1, 0, 0, 1000 + k, k % 128), 1, 5));
    repeat (400) @(posedge vif.clk);
    foreach (lines[i]) send(make_read(2 + i % 2, lines[i], 1, 5));
    wait_idle();
    settle(5000);

    // Drops against the device contents
    foreach (lines[i]) begin
      dropped[i] = stored_syndrome(lines[i][34:6], words[i]) != 0;
      stale += dropped[i];
    end
    reg_read(PV_REG_DROP_CNT, drops);
    $display("NOTE  DROP_CNT %0d, lines still in error %0d of %0d", drops, stale, $size(lines));
    if (drops != 32'(stale))
      tb_fail("test", $sformatf("DROP_CNT %0d, but %0d lines kept their corrected error", drops, stale));
    if (stale <= 7) tb_fail("test", $sformatf("only %0d scrubs dropped, the stimulus must drop more than seven", stale));
    reg_read(PV_REG_CE_CNT, count);
    if (count < $size(lines)) tb_fail("test", $sformatf("CE_CNT %0d after %0d corrected reads", count, $size(lines)));
    reg_expect(PV_REG_IRQ_STAT, (32'd1 << PV_IRQ_DROP) | (32'd1 << PV_IRQ_CE));
    if (!vif.irq) tb_fail("test", "irq low with DROP pending and enabled");
    reg_write(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_DROP);
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);

    // One read at a time scrubs every line that was left
    foreach (lines[i])
      if (dropped[i]) begin
        do_txn(make_read(i % 4, lines[i], 1, 5));
        repeat (200) @(posedge vif.clk);
      end
    settle();
    foreach (lines[i])
      if (stored_syndrome(lines[i][34:6], words[i]) != 0)
        tb_fail("test", $sformatf("line %09x word %0d still in error after a read with the write queue empty",
                                  lines[i], words[i]));
    reg_expect(PV_REG_DROP_CNT, drops);
    reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);
    reg_write(PV_REG_IRQ_STAT, 32'hF);
    settle(200);
  endtask

  // verilator coverage_on
