`timescale 1ns / 1ps

module pv_gls_xcheck_reg;

  localparam RESET_CYCLES = 8;
  localparam SETTLE_CYCLES = 4;
  localparam CHECK_CYCLES = 600;

  // CLOCKS AND INPUTS
  reg clk = 0;
  reg pclk = 0;
  reg rst_n = 0;
  reg presetn = 0;

  always #1.25 clk = ~clk;
  always #3.1 pclk = ~pclk;

  reg          apb_psel = 0;
  reg          apb_penable = 0;
  reg          apb_pwrite = 0;
  reg [11:0]   apb_paddr = 0;
  reg [31:0]   apb_pwdata = 0;
  reg          pwr_init_done = 0;

  // CONTROL OUTPUTS
  wire         apb_pready, apb_pslverr;
  wire [335:0] reg_cfg;
  wire         reg_init_start, reg_upd_stop, irq;

  // DATA OUTPUTS, NOT CHECKED
  wire [31:0]  apb_prdata;

  pv_reg u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (4'hF),
      .apb_pprot      (3'd0),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .reg_cfg        (reg_cfg),
      .reg_init_start (reg_init_start),
      .reg_upd_stop   (reg_upd_stop),
      .irq            (irq),
      .sch_quiet      (1'b1),
      .pwr_quiet      (1'b1),
      .phy_idle       (1'b1),
      .pwr_init_done  (pwr_init_done),
      .pwr_sr_active  (1'b0),
      .pwr_pd_rank    (4'd0),
      .rdp_ce_valid   (1'b0),
      .rdp_ce_line    (29'd0),
      .rdp_ce_info    (16'd0),
      .rdp_ue_valid   (1'b0),
      .rdp_ue_line    (29'd0),
      .rdp_ue_info    (16'd0),
      .phy_err_event  (1'b0),
      .que_scrub_drop (1'b0),
      .sch_act_valid  (1'b0),
      .sch_act_mask   (8'd0),
      .phy_rd_beat_cnt(4'd0),
      .phy_wr_beat_cnt(4'd0)
  );

  // INIT DONE
  reg [7:0] init_delay = 0;

  always @(posedge clk) begin
    init_delay <= {init_delay[6:0], reg_init_start === 1'b1};
    if (init_delay[7]) pwr_init_done <= 1;
  end

  // CHECK
  integer cycle = 0;
  integer checked = 0;
  integer failures = 0;

  task check(input [255:0] name, input [511:0] value);
    if (^value === 1'bx) begin
      failures = failures + 1;
      if (failures <= 20) $display("X on %0s at cycle %0d", name, cycle);
    end
  endtask

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n && cycle > RESET_CYCLES + SETTLE_CYCLES) begin
      checked = checked + 1;
      check("apb_pready", apb_pready);
      check("apb_pslverr", apb_pslverr);
      check("reg_cfg", reg_cfg);
      check("reg_init_start", reg_init_start);
      check("reg_upd_stop", reg_upd_stop);
      check("irq", irq);
    end
  end

  // An output stuck at X can hold an APB access open, so the run ends here at the latest
  always @(negedge clk)
    if (cycle > RESET_CYCLES + SETTLE_CYCLES + CHECK_CYCLES + 2000) begin
      $display("time-out at cycle %0d, %0d unknown control outputs", cycle, failures);
      $display("FAIL");
      $finish;
    end

  // APB
  task apb(input write, input [11:0] addr, input [31:0] data);
    begin
      @(posedge pclk);
      apb_psel <= 1;
      apb_pwrite <= write;
      apb_paddr <= addr;
      apb_pwdata <= data;
      @(posedge pclk);
      apb_penable <= 1;
      @(posedge pclk);
      while (apb_pready !== 1'b1) @(posedge pclk);
      $display("APB %0s 0x%03h: prdata %h pslverr %b", write ? "write" : "read", addr, apb_prdata, apb_pslverr);
      apb_psel <= 0;
      apb_penable <= 0;
    end
  endtask

  // SEQUENCE
  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1;
    presetn = 1;
    repeat (16) @(posedge pclk);
    apb(0, 12'h000, 0);
    apb(1, 12'h004, 32'h0000_00F1);
    while (cycle < RESET_CYCLES + SETTLE_CYCLES + CHECK_CYCLES) @(negedge clk);
    apb(0, 12'h008, 0);
    $display("%0d cycles checked, %0d unknown control outputs", checked, failures);
    if (failures == 0 && checked >= CHECK_CYCLES) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
