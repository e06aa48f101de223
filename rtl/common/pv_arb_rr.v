// Round-robin arbiter, one-hot grant, priority moves past the accepted winner
module pv_arb_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] arb_req,
    input  wire         arb_accept,  // the granted request was taken this cycle
    output wire [N-1:0] arb_grant
);

  reg  [N-1:0] arb_last_q;  // one-hot, last accepted requester
  wire [N-1:0] arb_after = ~((arb_last_q << 1) - 1'b1) & ~arb_last_q & {N{1'b1}};
  wire [N-1:0] arb_req_hi = arb_req & arb_after;

  // Lowest set bit of each half, the upper half first
  wire [N-1:0] arb_pick_hi = arb_req_hi & (~arb_req_hi + 1'b1);
  wire [N-1:0] arb_pick_lo = arb_req & (~arb_req + 1'b1);

  assign arb_grant = (arb_req_hi != {N{1'b0}}) ? arb_pick_hi : arb_pick_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q <= {1'b1, {(N - 1) {1'b0}}};
    end else if (arb_accept && (arb_req != {N{1'b0}})) begin
      arb_last_q <= arb_grant;
    end
  end

endmodule
