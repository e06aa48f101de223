// Assertions on the APB front end and the register crossing
module pv_reg_chk (
    input wire pclk,
    input wire presetn,
    input wire clk,
    input wire rst_n,
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pready,
    input wire xreq,
    input wire [11:0] xaddr,
    input wire xwrite,
    input wire [31:0] xwdata,
    input wire xack,
    input wire [31:0] xrdata,
    input wire xerr,
    input wire reg_upd_stop,
    input wire reg_init_start
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic apb_reset_seen;

  initial apb_reset_seen = 1'b0;

  always @(posedge pclk) begin
    if (!presetn) begin
      apb_reset_seen <= 1'b1;
    end
  end

  // APB: PREADY only in an access phase
  a_ready_access :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_reset_seen) apb_pready |-> apb_psel && apb_penable);

  // Request payload holds while the request is up
  a_payload_stable :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_reset_seen)
      xreq && $past(xreq) |-> $stable(xaddr) && $stable(xwrite) && $stable(xwdata));

  // Acknowledge data holds while the acknowledge is up
  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      xack && $past(xack) |-> $stable(xrdata) && $stable(xerr));

  a_init_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reg_init_start |=> !reg_init_start);

  c_update : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(reg_upd_stop));

endmodule

bind pv_reg pv_reg_chk u_reg_chk (
    .pclk          (pclk),
    .presetn       (presetn),
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pready    (apb_pready),
    .xreq          (xreq),
    .xaddr         (xaddr),
    .xwrite        (xwrite),
    .xwdata        (xwdata),
    .xack          (xack),
    .xrdata        (xrdata),
    .xerr          (xerr),
    .reg_upd_stop  (reg_upd_stop),
    .reg_init_start(reg_init_start)
);
