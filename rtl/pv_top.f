+incdir+rtl/include
rtl/common/pv_arb_rr.v
rtl/common/pv_fifo.v
rtl/common/pv_ram_flops.v
rtl/common/pv_ram_1r1w.v
rtl/common/pv_rst_sync.v
rtl/common/pv_secded_dec.v
rtl/common/pv_secded_enc.v
rtl/common/pv_sync.v
rtl/pv_act.v
rtl/pv_bnk.v
rtl/pv_bst.v
rtl/pv_msk.v
rtl/pv_msk_arb.v
rtl/pv_msk_hist.v
rtl/pv_msk_pred.v
rtl/pv_phy.v
rtl/pv_phy_rd.v
rtl/pv_phy_wr.v
rtl/pv_port.v
rtl/pv_port_rd.v
rtl/pv_port_wr.v
rtl/pv_pwr.v
rtl/pv_pwr_init.v
rtl/pv_pwr_ref.v
rtl/pv_que.v
rtl/pv_que_rins.v
rtl/pv_que_rq.v
rtl/pv_que_wins.v
rtl/pv_que_wq.v
rtl/pv_rdp.v
rtl/pv_rdp_buf.v
rtl/pv_rdp_cpy.v
rtl/pv_rdp_dec.v
rtl/pv_rdp_hot.v
rtl/pv_rdp_ret.v
rtl/pv_rdp_slot.v
rtl/pv_reg.v
rtl/pv_reg_apb.v
rtl/pv_reg_file.v
rtl/pv_sch.v
rtl/pv_sch_age.v
rtl/pv_sch_eff.v
rtl/pv_sch_out.v
rtl/pv_sch_pick.v
rtl/pv_sch_rdy.v
rtl/pv_sch_sel.v
rtl/pv_sch_st.v
rtl/pv_sch_win.v
rtl/pv_wdp.v
rtl/pv_top.v
