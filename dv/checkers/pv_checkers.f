+incdir+rtl/include
+incdir+dv/checkers
dv/checkers/pv_port_chk.sv
dv/checkers/pv_msk_chk.sv
dv/checkers/pv_pred_chk.sv
dv/checkers/pv_que_chk.sv
dv/checkers/pv_wdp_chk.sv
dv/checkers/pv_rdp_chk.sv
dv/checkers/pv_phy_chk.sv
dv/checkers/pv_pwr_chk.sv
dv/checkers/pv_reg_chk.sv
dv/checkers/pv_sch_chk.sv
dv/checkers/pv_bnk_chk.sv
dv/checkers/pv_act_chk.sv
dv/checkers/pv_bst_chk.sv
dv/checkers/pv_fifo_chk.sv
dv/checkers/pv_arb_chk.sv
dv/checkers/pv_secded_chk.sv
