// APB4 front end on pclk with the request side of the register crossing
module pv_reg_apb (
    pclk,
    presetn,
    core_rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    reg_xreq,
    reg_xaddr,
    reg_xwrite,
    reg_xwdata,
    reg_xstrb,
    reg_xack,
    reg_xrdata,
    reg_xerr
);

  `include "pv_regs.vh"

  input wire pclk;
  input wire presetn;  // synchronized pclk reset
  input wire core_rst_n;  // synchronized clk reset
  input wire apb_psel;
  // The access starts in the setup phase, so PENABLE adds nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire apb_penable;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire apb_pwrite;
  input wire [PV_APB_ADDR_W-1:0] apb_paddr;
  input wire [PV_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  output reg apb_pready;
  output reg [PV_APB_DATA_W-1:0] apb_prdata;
  output reg apb_pslverr;
  output reg reg_xreq;
  output reg [PV_APB_ADDR_W-1:0] reg_xaddr;
  output reg reg_xwrite;
  output reg [PV_APB_DATA_W-1:0] reg_xwdata;
  output reg [3:0] reg_xstrb;
  input wire reg_xack;
  input wire [PV_APB_DATA_W-1:0] reg_xrdata;
  input wire reg_xerr;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_WAIT = 2'd1;
  localparam [STATE_W-1:0] ST_RESP = 2'd2;

  // CROSSING RESET
  // The request and acknowledge flops on both sides are reset while either
  // domain is in reset, so a stale acknowledge never completes a new access.
  wire xfer_rst_n;

  pv_rst_sync u_xfer_rst_sync (
      .clk      (pclk),
      .rst_in_n (presetn & core_rst_n),
      .rst_out_n(xfer_rst_n)
  );

  reg xfer_up;

  always @(posedge pclk or negedge xfer_rst_n) begin
    if (!xfer_rst_n) begin
      xfer_up <= 1'b0;
    end else begin
      xfer_up <= 1'b1;
    end
  end

  // Core reset alone decides the error response. An access that meets the
  // crossing still leaving an APB reset waits for it instead of failing.
  wire core_up;

  pv_rst_sync u_core_rst_sync (
      .clk      (pclk),
      .rst_in_n (core_rst_n),
      .rst_out_n(core_up)
  );

  wire xack;

  pv_sync #(
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk     (pclk),
      .rst_n   (xfer_rst_n),
      .sync_in (reg_xack),
      .sync_out(xack)
  );

  // ACCESS CONTROL
  reg [STATE_W-1:0] state_q;

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q     <= ST_IDLE;
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= {PV_APB_DATA_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (apb_psel && !core_up) begin
            apb_pready  <= 1'b1;
            apb_pslverr <= 1'b1;
            apb_prdata  <= {PV_APB_DATA_W{1'b0}};
            state_q     <= ST_RESP;
          end else if (apb_psel && xfer_up && !xack) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (!core_up) begin
            apb_pready  <= 1'b1;
            apb_pslverr <= 1'b1;
            apb_prdata  <= {PV_APB_DATA_W{1'b0}};
            state_q     <= ST_RESP;
          end else if (xack) begin
            apb_pready  <= 1'b1;
            apb_pslverr <= reg_xerr;
            apb_prdata  <= reg_xrdata;
            state_q     <= ST_RESP;
          end
        end

        default: begin
          apb_pready  <= 1'b0;
          apb_pslverr <= 1'b0;
          state_q     <= ST_IDLE;
        end
      endcase
    end
  end

  // REQUEST LEVEL
  always @(posedge pclk or negedge xfer_rst_n) begin
    if (!xfer_rst_n) begin
      reg_xreq <= 1'b0;
    end else if ((state_q == ST_IDLE) && apb_psel && core_up && xfer_up && !xack) begin
      reg_xreq <= 1'b1;
    end else if (xack) begin
      reg_xreq <= 1'b0;
    end
  end

  // Held from the request until the acknowledge, which the clk side samples late.
  always @(posedge pclk) begin
    if ((state_q == ST_IDLE) && apb_psel) begin
      reg_xaddr  <= apb_paddr;
      reg_xwrite <= apb_pwrite;
      reg_xwdata <= apb_pwdata;
      reg_xstrb  <= apb_pstrb;
    end
  end

endmodule
