// Two-flop synchronizer for single-bit level signals
module pv_sync #(
    parameter RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire sync_in,
    output wire sync_out
);

  reg [1:0] sync_stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stage_q <= {2{RESET_VALUE}};
    end else begin
      sync_stage_q <= {sync_stage_q[0], sync_in};
    end
  end

  assign sync_out = sync_stage_q[1];

endmodule
