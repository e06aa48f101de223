// Assertions on init, refresh, power-down and self-refresh control
module pv_pwr_chk (
    input wire clk,
    input wire rst_n,
    input wire pwr_cmd_valid,
    input wire [1:0] pwr_cmd_rank,
    input wire [23:0] pwr_cmd_addr,
    input wire [3:0] pwr_rank_block,
    input wire [3:0] pwr_cke,
    input wire pwr_init_done,
    input wire pwr_sr_ack,
    input wire pwr_sr_active,
    input wire [3:0] pwr_pd_rank,
    input wire reg_upd_stop,
    input wire pwr_quiet,
    input wire init_cmd_valid,
    input wire ref_cmd_valid
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire [3:0] op = pwr_cmd_addr[3:0];

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(init_cmd_valid && ref_cmd_valid));

  // After init, every command goes to a blocked rank
  a_blocked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_cmd_valid && pwr_init_done |-> pwr_rank_block[pwr_cmd_rank]);

  // Only PDX or SRX reach a rank whose CKE is low
  a_cke_low :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pwr_cmd_valid && !pwr_cke[pwr_cmd_rank] |-> (op == 4'hA) || (op == 4'hC));

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pwr_quiet |-> !pwr_cmd_valid);

  a_pd_blocked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (pwr_pd_rank & ~pwr_rank_block) == 4'h0);

  a_sr_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pwr_sr_active |-> pwr_sr_ack && pwr_cke == 4'h0);

  c_sre : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) pwr_cmd_valid && op == 4'hB);
  c_pde : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) pwr_cmd_valid && op == 4'h9);

endmodule

bind pv_pwr pv_pwr_chk u_pwr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pwr_cmd_valid (pwr_cmd_valid),
    .pwr_cmd_rank  (pwr_cmd_rank),
    .pwr_cmd_addr  (pwr_cmd_addr),
    .pwr_rank_block(pwr_rank_block),
    .pwr_cke       (pwr_cke),
    .pwr_init_done (pwr_init_done),
    .pwr_sr_ack    (pwr_sr_ack),
    .pwr_sr_active (pwr_sr_active),
    .pwr_pd_rank   (pwr_pd_rank),
    .reg_upd_stop  (reg_upd_stop),
    .pwr_quiet     (pwr_quiet),
    .init_cmd_valid(init_cmd_valid),
    .ref_cmd_valid (ref_cmd_valid)
);
