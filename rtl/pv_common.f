+incdir+rtl/include
rtl/common/pv_arb_rr.v
rtl/common/pv_fifo.v
rtl/common/pv_ram_flops.v
rtl/common/pv_ram_1r1w.v
rtl/common/pv_rst_sync.v
rtl/common/pv_secded_dec.v
rtl/common/pv_secded_enc.v
rtl/common/pv_sync.v
