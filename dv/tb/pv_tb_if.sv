interface pv_tb_if (
    input logic clk,
    input logic pclk
);
  logic        rst_n;
  logic        presetn;
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic        apb_pready;
  logic [31:0] apb_prdata;
  logic        apb_pslverr;
  logic        irq;
  logic [3:0]  axi_arvalid;
  logic        pwr_sr_req;
  logic        pwr_sr_ack;
endinterface
