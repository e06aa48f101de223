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

  reg  [  N-1:0] arb_last_q;  // one-hot, last accepted requester
  wire [2*N-1:0] arb_req_dbl = {arb_req, arb_req};
  wire [2*N-1:0] arb_mask_dbl = {{N{1'b0}}, ~((arb_last_q << 1) - 1'b1) & {N{1'b1}}} | {{N{1'b1}}, {N{1'b0}}};
  reg  [  N-1:0] arb_grant_c;
  integer idx;
  reg found;

  // Scan from the requester after the last winner, wrapping once
  always @(*) begin
    arb_grant_c = {N{1'b0}};
    found       = 1'b0;
    for (idx = 0; idx < 2 * N; idx = idx + 1) begin
      if (!found && arb_req_dbl[idx] && arb_mask_dbl[idx]) begin
        arb_grant_c[idx%N] = 1'b1;
        found              = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q <= {1'b1, {(N - 1) {1'b0}}};
    end else if (arb_accept && (arb_req != {N{1'b0}})) begin
      arb_last_q <= arb_grant_c;
    end
  end

  assign arb_grant = arb_grant_c;

endmodule
