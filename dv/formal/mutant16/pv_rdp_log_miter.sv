module pv_rdp_log_miter #(
    parameter WITH_VALID = 0  // line and info compared only with their valid, as pv_reg_file reads them
) (
    input logic clk,
    input logic rst_n,
    input logic ret_valid_s2,
    input logic ret_err_s2,
    input logic [28:0] ret_line_s2,
    input logic [7:0] ret_ce_s2,
    input logic [7:0] ret_ue_s2,
    input logic [7:0] ret_poison_s2,
    input logic [63:0] ret_syndrome_s2
);
  `include "pv_cfg.vh"

  logic                 gold_ce_valid, gate_ce_valid;
  logic [PV_LINE_W-1:0] gold_ce_line, gate_ce_line;
  logic [15:0]          gold_ce_info, gate_ce_info;
  logic                 gold_ue_valid, gate_ue_valid;
  logic [PV_LINE_W-1:0] gold_ue_line, gate_ue_line;
  logic [15:0]          gold_ue_info, gate_ue_info;

  pv_rdp_log_gold u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .ret_valid_s2   (ret_valid_s2),
      .ret_err_s2     (ret_err_s2),
      .ret_line_s2    (ret_line_s2),
      .ret_ce_s2      (ret_ce_s2),
      .ret_ue_s2      (ret_ue_s2),
      .ret_poison_s2  (ret_poison_s2),
      .ret_syndrome_s2(ret_syndrome_s2),
      .rdp_ce_valid   (gold_ce_valid),
      .rdp_ce_line    (gold_ce_line),
      .rdp_ce_info    (gold_ce_info),
      .rdp_ue_valid   (gold_ue_valid),
      .rdp_ue_line    (gold_ue_line),
      .rdp_ue_info    (gold_ue_info)
  );

  pv_rdp_log_gate u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .ret_valid_s2   (ret_valid_s2),
      .ret_err_s2     (ret_err_s2),
      .ret_line_s2    (ret_line_s2),
      .ret_ce_s2      (ret_ce_s2),
      .ret_ue_s2      (ret_ue_s2),
      .ret_poison_s2  (ret_poison_s2),
      .ret_syndrome_s2(ret_syndrome_s2),
      .rdp_ce_valid   (gate_ce_valid),
      .rdp_ce_line    (gate_ce_line),
      .rdp_ce_info    (gate_ce_info),
      .rdp_ue_valid   (gate_ue_valid),
      .rdp_ue_line    (gate_ue_line),
      .rdp_ue_info    (gate_ue_info)
  );

  // Both copies start in reset, then every input is free
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  always_comb begin
    assert (gold_ce_valid == gate_ce_valid);
    assert (gold_ue_valid == gate_ue_valid);
    if (!WITH_VALID || gold_ce_valid) begin
      assert (gold_ce_line == gate_ce_line);
      assert (gold_ce_info == gate_ce_info);
    end
    if (!WITH_VALID || gold_ue_valid) begin
      assert (gold_ue_line == gate_ue_line);
      assert (gold_ue_info == gate_ue_info);
    end
  end

  // The proof is not vacuous: a logged corrected error is reachable
  always_comb cover (started && rst_n && gold_ce_valid && gold_ce_info[10:8] == 3'd7);
  always_comb cover (started && rst_n && gold_ue_valid && gold_ue_line == {PV_LINE_W{1'b1}});
endmodule
