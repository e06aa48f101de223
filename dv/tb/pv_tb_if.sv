interface pv_tb_if (
    input logic clk,
    input logic pclk
);
`include "pv_cfg.vh"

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

  // BANK AND CANDIDATE STATUS
  logic [PV_BANKS-1:0]                            bnk_open;
  logic [PV_BANKS*PV_ROW_W-1:0]                   bnk_row;
  logic [PV_BANKS*PV_MASK_W-1:0]                  bnk_open_mask;
  logic [PV_RQ_DEPTH-1:0]                         que_rq_valid;
  logic [PV_WQ_DEPTH-1:0]                         que_wq_valid;
  logic [(PV_RQ_DEPTH+PV_WQ_DEPTH)*PV_BANK_W-1:0] cand_bank;
  logic [(PV_RQ_DEPTH+PV_WQ_DEPTH)*PV_ROW_W-1:0]  cand_row;
  logic [PV_RQ_DEPTH+PV_WQ_DEPTH-1:0]             st_open;
  logic [PV_RQ_DEPTH+PV_WQ_DEPTH-1:0]             st_row_open;
  logic [(PV_RQ_DEPTH+PV_WQ_DEPTH)*PV_MASK_W-1:0] st_open_mask;
endinterface
