`timescale 1ns / 1ps

module pv_gls_xcheck_top;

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
  reg          dfi_init_complete = 0;

  // CONTROL OUTPUTS
  wire [3:0]   axi_awready, axi_wready, axi_bvalid, axi_arready, axi_rvalid;
  wire         apb_pready, apb_pslverr;
  wire         dfi_reset_n, dfi_init_start;
  wire [3:0]   dfi_cke;
  wire [15:0]  dfi_cs_n;
  wire [95:0]  dfi_address;
  wire [7:0]   dfi_wrdata_en, dfi_rddata_en;
  wire         pwr_sr_ack, irq;

  // DATA OUTPUTS, NOT CHECKED
  wire [31:0]   axi_bid, axi_rid, axi_ruser;
  wire [7:0]    axi_bresp, axi_rresp;
  wire [3:0]    axi_rlast;
  wire [1023:0] axi_rdata;
  wire [31:0]   apb_prdata;
  wire [575:0]  dfi_wrdata;

  pv_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_awvalid      (4'd0),
      .axi_awready      (axi_awready),
      .axi_awid         (32'd0),
      .axi_awaddr       (140'd0),
      .axi_awlen        (32'd0),
      .axi_awsize       (12'd0),
      .axi_awburst      (8'd0),
      .axi_awlock       (4'd0),
      .axi_awcache      (16'd0),
      .axi_awprot       (12'd0),
      .axi_awqos        (16'd0),
      .axi_awuser       (36'd0),
      .axi_wvalid       (4'd0),
      .axi_wready       (axi_wready),
      .axi_wdata        (1024'd0),
      .axi_wstrb        (128'd0),
      .axi_wlast        (4'd0),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       (4'hF),
      .axi_bid          (axi_bid),
      .axi_bresp        (axi_bresp),
      .axi_arvalid      (4'd0),
      .axi_arready      (axi_arready),
      .axi_arid         (32'd0),
      .axi_araddr       (140'd0),
      .axi_arlen        (32'd0),
      .axi_arsize       (12'd0),
      .axi_arburst      (8'd0),
      .axi_arlock       (4'd0),
      .axi_arcache      (16'd0),
      .axi_arprot       (12'd0),
      .axi_arqos        (16'd0),
      .axi_aruser       (96'd0),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       (4'hF),
      .axi_rid          (axi_rid),
      .axi_rdata        (axi_rdata),
      .axi_rresp        (axi_rresp),
      .axi_rlast        (axi_rlast),
      .axi_ruser        (axi_ruser),
      .pclk             (pclk),
      .presetn          (presetn),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (4'hF),
      .apb_pprot        (3'd0),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_cke          (dfi_cke),
      .dfi_cs_n         (dfi_cs_n),
      .dfi_address      (dfi_address),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_rddata_en    (dfi_rddata_en),
      .dfi_rddata       (576'd0),
      .dfi_rddata_valid (8'd0),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .pwr_sr_req       (1'b0),
      .pwr_sr_ack       (pwr_sr_ack),
      .irq              (irq)
  );

  // PHY INIT
  reg [3:0] init_delay = 0;
  reg       init_seen = 0;

  always @(posedge clk) begin
    init_delay <= {init_delay[2:0], dfi_init_start === 1'b1};
    dfi_init_complete <= init_delay[3];
    if (dfi_init_start === 1'b1) init_seen <= 1;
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
      check("axi_awready", axi_awready);
      check("axi_wready", axi_wready);
      check("axi_bvalid", axi_bvalid);
      check("axi_arready", axi_arready);
      check("axi_rvalid", axi_rvalid);
      check("apb_pready", apb_pready);
      check("apb_pslverr", apb_pslverr);
      check("dfi_reset_n", dfi_reset_n);
      check("dfi_cke", dfi_cke);
      check("dfi_cs_n", dfi_cs_n);
      check("dfi_address", dfi_address);
      check("dfi_wrdata_en", dfi_wrdata_en);
      check("dfi_rddata_en", dfi_rddata_en);
      check("dfi_init_start", dfi_init_start);
      check("pwr_sr_ack", pwr_sr_ack);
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
  // After reset the ID is read and the init sequence started, so the DFI outputs move as well.
  initial begin
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1;
    presetn = 1;
    repeat (16) @(posedge pclk);
    apb(0, 12'h000, 0);
    apb(1, 12'h004, 32'h0000_00F1);
    while (cycle < RESET_CYCLES + SETTLE_CYCLES + CHECK_CYCLES) @(negedge clk);
    apb(0, 12'h008, 0);
    if (!init_seen) $display("dfi_init_start never rose");
    $display("%0d cycles checked, %0d unknown control outputs", checked, failures);
    if (failures == 0 && checked >= CHECK_CYCLES) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
