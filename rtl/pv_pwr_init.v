// Device init sequence after software sets CTRL.INIT
module pv_pwr_init (
    clk,
    rst_n,
    reg_cfg,
    reg_init_start,
    reg_upd_stop,
    phy_init_complete,
    pwr_init_cmd_valid,
    pwr_init_cmd_rank,
    pwr_init_cmd_addr,
    pwr_init_cmd_next,
    pwr_init_rank_last,
    pwr_init_done,
    pwr_init_start,
    pwr_dram_rst_n,
    pwr_init_cke
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  input wire clk;
  input wire rst_n;
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire reg_init_start;
  input wire reg_upd_stop;
  input wire phy_init_complete;
  output reg pwr_init_cmd_valid;
  output reg [PV_RANK_W-1:0] pwr_init_cmd_rank;
  output reg [PV_DFI_ADDR_W-1:0] pwr_init_cmd_addr;
  output reg pwr_init_cmd_next;  // pwr_init_cmd_valid of the next cycle
  output reg [PV_RANKS-1:0] pwr_init_rank_last;  // the rank's ZQC is issued this cycle
  output reg pwr_init_done;
  output reg pwr_init_start;
  output reg pwr_dram_rst_n;
  output reg pwr_init_cke;

  localparam WAIT_W = 14;
  localparam [WAIT_W-1:0] RESET_HOLD = 14'd64;  // 16 controller cycles in nCK

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_PHY = 3'd1;
  localparam [STATE_W-1:0] ST_RESET = 3'd2;
  localparam [STATE_W-1:0] ST_RELEASE = 3'd3;
  localparam [STATE_W-1:0] ST_MRW = 3'd4;
  localparam [STATE_W-1:0] ST_ZQC = 3'd5;
  localparam [STATE_W-1:0] ST_LAST = 3'd6;
  localparam [STATE_W-1:0] ST_DONE = 3'd7;

  // TIMING FIELDS
  wire [     WAIT_W-1:0] t_mrd = {6'd0, reg_cfg[PV_CFG_TMRD+:PV_T_W]};
  wire [     WAIT_W-1:0] t_zq = {2'd0, reg_cfg[PV_CFG_TZQ+:PV_T12_W]};
  wire [     WAIT_W-1:0] t_xpr = {2'd0, reg_cfg[PV_CFG_TXPR+:PV_T12_W]};

  // MODE REGISTER VALUES
  reg  [PV_DA_MRV_W-1:0] mr_value;
  reg  [    STATE_W-1:0] state_q;
  reg  [     WAIT_W-1:0] wait_q;
  reg  [  PV_RANK_W-1:0] rank_q;
  reg  [            1:0] mr_q;

  always @(*) begin
    case (mr_q)
      2'd0:    mr_value = {8'd0, reg_cfg[PV_CFG_CL+:PV_T_W]};
      2'd1:    mr_value = {8'd0, reg_cfg[PV_CFG_CWL+:PV_T_W]};
      2'd2:    mr_value = reg_cfg[PV_CFG_MR2+:PV_T16_W];
      default: mr_value = reg_cfg[PV_CFG_MR3+:PV_T16_W];
    endcase
  end

  // SEQUENCE
  // A command is decided in the cycle before its wait runs out and issued from
  // pwr_init_cmd_next, so pwr_init_cmd_valid keeps its cycle and pwr_init_cmd_next is a flop.
  wire wait_over = (wait_q == {WAIT_W{1'b0}});
  wire wait_ending = (wait_q <= 14'd4);
  wire issue_decide = wait_ending && !reg_upd_stop && !pwr_init_cmd_next &&
      ((state_q == ST_MRW) || (state_q == ST_ZQC));
  wire last_rank = (rank_q == {PV_RANK_W{1'b1}});
  wire [PV_RANKS-1:0] rank_onehot = {{(PV_RANKS - 1) {1'b0}}, 1'b1} << rank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= ST_IDLE;
      wait_q             <= {WAIT_W{1'b0}};
      rank_q             <= {PV_RANK_W{1'b0}};
      mr_q               <= 2'd0;
      pwr_init_cmd_next  <= 1'b0;
      pwr_init_cmd_valid <= 1'b0;
      pwr_init_cmd_rank  <= {PV_RANK_W{1'b0}};
      pwr_init_cmd_addr  <= {PV_DFI_ADDR_W{1'b0}};
      pwr_init_rank_last <= {PV_RANKS{1'b0}};
      pwr_init_done      <= 1'b0;
      pwr_init_start     <= 1'b0;
      pwr_dram_rst_n     <= 1'b0;
      pwr_init_cke       <= 1'b0;
    end else begin
      pwr_init_cmd_next  <= issue_decide;
      pwr_init_cmd_valid <= 1'b0;
      pwr_init_rank_last <= {PV_RANKS{1'b0}};
      if (!wait_over) begin
        wait_q <= (wait_q > 14'd4) ? wait_q - 14'd4 : {WAIT_W{1'b0}};
      end

      case (state_q)
        ST_IDLE: begin
          if (reg_init_start) begin
            pwr_init_start <= 1'b1;
            state_q        <= ST_PHY;
          end
        end

        ST_PHY: begin
          if (phy_init_complete) begin
            pwr_init_start <= 1'b0;
            wait_q         <= RESET_HOLD;
            state_q        <= ST_RESET;
          end
        end

        ST_RESET: begin
          if (wait_over) begin
            pwr_dram_rst_n <= 1'b1;
            wait_q         <= RESET_HOLD;
            state_q        <= ST_RELEASE;
          end
        end

        ST_RELEASE: begin
          if (wait_over) begin
            pwr_init_cke <= 1'b1;
            wait_q       <= t_xpr;
            state_q      <= ST_MRW;
          end
        end

        // MR0 to MR3 of a rank, then the next rank
        ST_MRW: begin
          if (pwr_init_cmd_next) begin
            pwr_init_cmd_valid <= 1'b1;
            pwr_init_cmd_rank  <= rank_q;
            pwr_init_cmd_addr  <= {mr_value, {2'b00, mr_q}, PV_OP_MRW};
            wait_q             <= t_mrd;
            mr_q               <= mr_q + 2'd1;
            if (mr_q == 2'd3) begin
              rank_q <= rank_q + 1'b1;
              if (last_rank) begin
                state_q <= ST_ZQC;
              end
            end
          end
        end

        ST_ZQC: begin
          if (pwr_init_cmd_next) begin
            pwr_init_cmd_valid <= 1'b1;
            pwr_init_cmd_rank  <= rank_q;
            pwr_init_cmd_addr  <= {{(PV_DFI_ADDR_W - PV_OP_W) {1'b0}}, PV_OP_ZQC};
            pwr_init_rank_last <= rank_onehot;
            wait_q             <= t_zq;
            rank_q             <= rank_q + 1'b1;
            if (last_rank) begin
              state_q <= ST_LAST;
            end
          end
        end

        ST_LAST: begin
          if (wait_over) begin
            pwr_init_done <= 1'b1;
            state_q       <= ST_DONE;
          end
        end

        default: begin
        end
      endcase
    end
  end

endmodule
