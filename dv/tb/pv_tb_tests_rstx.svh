  // RESET CROSSINGS

  // A core reset falls on an APB access in flight, at offsets that step across a pclk
  // period and include the time step of a pclk edge. The access ends with PSLVERR or,
  // when the core had answered it first, with its own result, and it leaves no trace
  // once the core is back. An access that starts in the reset gets PSLVERR.
  task test_reset_cross_core();
    bit [31:0] value;
    bit err, lost;
    int edges;
    int offset_ps;
    bit write;
    tb_start();

    for (int round = 0; round < 64; round++) begin
      write = round % 2;
      edges = 1 + (round / 2) % 4;
      offset_ps = (round * 397) % 6200;
      if (round % 8 == 0) offset_ps = 0;
      fork
        apb_access(write, write ? PV_REG_QOS : PV_REG_ID, 32'h0005_4321, value, err, lost);
        begin
          repeat (edges) @(posedge vif.pclk);
          /* verilator lint_off ZERODLY */
          if (offset_ps != 0) #(offset_ps * 1ps);
          /* verilator lint_on ZERODLY */
          vif.rst_n = 0;
        end
      join
      if (!write && !err && value != PV_ID_VALUE)
        tb_fail("test", $sformatf("round %0d: ID read %08x with OKAY across a core reset", round, value));
      for (int r = 0; r < 4; r++) dev.ref_armed[r] = 0;
      phy.reset();

      apb_access(1, PV_REG_QOS, 32'h0000_0777, value, err, lost);
      if (!err) tb_fail("test", $sformatf("round %0d: APB write in core reset without PSLVERR", round));
      repeat (6) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1;

      // Two clk cycles for the core's own synchronizer, then the APB side's limit
      repeat (2) @(posedge vif.clk);
      repeat (5) @(posedge vif.pclk);
      apb_access(0, PV_REG_QOS, 0, value, err, lost);
      if (err) tb_fail("test", $sformatf("round %0d: PSLVERR five pclk cycles after the core reset", round));
      else if (value != 32'h0)
        tb_fail("test", $sformatf("round %0d: QOS %08x after a core reset, a write reached it", round, value));
      reg_expect(PV_REG_IRQ_STAT, 32'h0);
    end

    program_registers();
    run_init();
    reg_write(PV_REG_IRQ_EN, 32'hF);
    set_ports(80, 80, 1);
    rand_traffic(80, 40);
    wait_idle();
    settle();
  endtask

  // An APB reset falls on a write in flight, at offsets that step across a clk period
  // and include the time step of a clk edge. The core must take the write once or not
  // at all, and keep every other register. A W1C of IRQ_STAT.CE lost this way must
  // not clear a corrected error that comes after it.
  task test_reset_cross_apb();
    bit [31:0] value;
    bit err, lost;
    int edges;
    int offset_ps;
    bit [34:0] a = addr_of(1, 2, 2, 33, 8);
    tb_start();

    for (int round = 0; round < 48; round++) begin
      bit [31:0] qos_old = 32'(round);
      bit [31:0] qos_new = 32'h100 + 32'(round);
      bit clear_irq = round % 2;
      edges = 1 + (round / 2) % 4;
      offset_ps = (round * 113) % 2500;
      if (round % 8 == 0) offset_ps = 0;

      reg_write(PV_REG_QOS, qos_old);
      if (clear_irq) begin
        dev.inject(a[34:6], 2, 72'h1 << 40);
        do_txn(make_read(0, a, 1, 5));
        reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
        settle(200);
      end
      fork
        if (clear_irq) apb_access(1, PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, value, err, lost);
        else apb_access(1, PV_REG_QOS, qos_new, value, err, lost);
        begin
          repeat (edges) @(posedge vif.pclk);
          @(posedge vif.clk);
          /* verilator lint_off ZERODLY */
          if (offset_ps != 0) #(offset_ps * 1ps);
          /* verilator lint_on ZERODLY */
          vif.presetn = 0;
        end
      join
      repeat (2) @(posedge vif.pclk);
      @(negedge vif.pclk);
      vif.presetn = 1;

      if (clear_irq) begin
        // A new event after the lost clear must stay set
        dev.inject(a[34:6], 2, 72'h1 << 40);
        do_txn(make_read(0, a, 1, 5));
        settle(200);
        reg_expect(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE, 32'd1 << PV_IRQ_CE);
        reg_write(PV_REG_IRQ_STAT, 32'd1 << PV_IRQ_CE);
        reg_expect(PV_REG_IRQ_STAT, 32'h0, 32'd1 << PV_IRQ_CE);
        reg_expect(PV_REG_QOS, qos_old);
      end else begin
        apb_access(0, PV_REG_QOS, 0, value, err, lost, 1);
        if (err || lost) tb_fail("test", $sformatf("round %0d: first APB read after presetn: PSLVERR %0d, lost %0d", round, err, lost));
        else if (value != qos_old && value != qos_new)
          tb_fail("test", $sformatf("round %0d: QOS %08x, expected %08x or %08x", round, value, qos_old, qos_new));
      end
      reg_expect(PV_REG_CTRL, tm.ctrl_value());
      reg_expect(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
      reg_expect(PV_REG_STATUS, 32'd1 << PV_STAT_INIT_DONE, 32'h7);
    end
    reg_write(PV_REG_QOS, tm.reg_value(PV_REG_QOS));
    settle();
  endtask

  // A presetn pulse shorter than a pclk period falls just after the clk side has taken a write
  // request into its synchronizer, and the master starts a read as soon as presetn is high. In
  // the aligned rounds the read's setup reaches pclk before the clk side takes the write, and
  // the write's address, data and strobes must still hold then (a_payload_held in pv_reg_chk).
  task test_reset_apb_short();
    bit [31:0] value;
    bit err, lost;
    int aligned = 0;
    realtime request_at, seen_at;
    tb_start();

    for (int round = 0; round < 40; round++) begin
      bit [31:0] qos_old = 32'(round);
      bit [31:0] qos_new = 32'h300 + 32'(round);
      reg_write(PV_REG_QOS, qos_old);
      repeat (4 + round % 7) @(posedge vif.pclk);

      // Write request, then the pulse right after the clk edge that takes it
      @(negedge vif.pclk);
      vif.apb_psel = 1;
      vif.apb_penable = 0;
      vif.apb_pwrite = 1;
      vif.apb_paddr = PV_REG_QOS;
      vif.apb_pwdata = qos_new;
      @(posedge vif.pclk);
      request_at = $realtime;
      @(posedge vif.clk);
      seen_at = $realtime;
      #(200ps);
      vif.presetn = 0;
      #(500ps);
      vif.presetn = 1;
      if (seen_at - request_at > 1.2 && seen_at - request_at < 2.4) aligned++;

      // The master gives up the write and starts its next access at once
      @(negedge vif.pclk);
      apb_access(0, PV_REG_QOS, 0, value, err, lost, 1);
      if (err || lost)
        tb_fail("test", $sformatf("round %0d: read after a short presetn: PSLVERR %0d, lost %0d", round, err, lost));
      else if (value != qos_old && value != qos_new)
        tb_fail("test", $sformatf("round %0d: QOS %08x, expected %08x or %08x", round, value, qos_old, qos_new));
      reg_expect(PV_REG_CTRL, tm.ctrl_value());
      reg_expect(PV_REG_TIM0, tm.reg_value(PV_REG_TIM0));
    end
    $display("MEASURE reset_apb_short 40 rounds, %0d with the read's setup ahead of the clk-side access", aligned);
    if (aligned == 0) tb_fail("test", "no round put the read's setup ahead of the clk-side access");
    reg_write(PV_REG_QOS, tm.reg_value(PV_REG_QOS));
    settle();
  endtask
