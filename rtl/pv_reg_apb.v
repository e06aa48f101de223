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
    reg_xerr,
    reg_xlink,
    reg_xlinked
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
  output reg reg_xlink;
  input wire reg_xlinked;  // reg_xlink as the clk side sees it

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_WAIT = 2'd1;
  localparam [STATE_W-1:0] ST_RESP = 2'd2;

  // CROSSING RESET
  // Either reset clears the request at once, so the clk side never takes a
  // request from before a reset.
  wire xfer_rst_n;

  pv_rst_sync u_xfer_rst_sync (
      .clk      (pclk),
      .rst_in_n (presetn & core_rst_n),
      .rst_out_n(xfer_rst_n)
  );

  // CORE STATE
  // Core reset alone decides the error response. The reset synchronizer holds a
  // short core reset long enough for the plain synchronizer behind it, and only
  // the latter reaches the state machine.
  wire core_hold_n;
  wire core_up;

  pv_rst_sync u_core_rst_sync (
      .clk      (pclk),
      .rst_in_n (core_rst_n),
      .rst_out_n(core_hold_n)
  );

  pv_sync #(
      .RESET_VALUE(1'b1)
  ) u_core_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .sync_in (core_hold_n),
      .sync_out(core_up)
  );

  // LINK
  // After an APB reset no request is raised until the clk side has seen the link
  // fall and rise again. It then holds no acknowledge and no older request,
  // whatever the clock ratio. A core reset drops the link from the clk side.
  wire linked;

  pv_sync #(
      .RESET_VALUE(1'b1)
  ) u_link_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .sync_in (reg_xlinked),
      .sync_out(linked)
  );

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      reg_xlink <= 1'b0;
    end else if (!linked) begin
      reg_xlink <= 1'b1;
    end
  end

  wire xfer_up = reg_xlink && linked;
  wire xack;

  pv_sync #(
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk     (pclk),
      .rst_n   (presetn),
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
  wire xfer_start = (state_q == ST_IDLE) && apb_psel && core_up && xfer_up && !xack;

  always @(posedge pclk or negedge xfer_rst_n) begin
    if (!xfer_rst_n) begin
      reg_xreq <= 1'b0;
    end else if (xfer_start) begin
      reg_xreq <= 1'b1;
    end else if (xack) begin
      reg_xreq <= 1'b0;
    end
  end

  // The payload loads only with a new request and holds until the next one. An APB reset
  // returns the state machine to idle while the clk side can still take the request in its
  // synchronizer, and the link keeps the next load back until that side has let it go.
  always @(posedge pclk) begin
    if (xfer_start) begin
      reg_xaddr  <= apb_paddr;
      reg_xwrite <= apb_pwrite;
      reg_xwdata <= apb_pwdata;
      reg_xstrb  <= apb_pstrb;
    end
  end

endmodule
