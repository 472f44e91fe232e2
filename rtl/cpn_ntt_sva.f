-f rtl/cpn_ntt.f
+define+CPN_PORT_SVA
rtl/sva/cpn_agen_sva.sv
rtl/sva/cpn_axi_sva.sv
rtl/sva/cpn_cbuf_sva.sv
rtl/sva/cpn_cbuf_xr_sva.sv
rtl/sva/cpn_chk_sva.sv
rtl/sva/cpn_pe_sva.sv
rtl/sva/cpn_rd_order_sva.sv
rtl/sva/cpn_rd_sva.sv
rtl/sva/cpn_reg_sva.sv
rtl/sva/cpn_seq_pass_sva.sv
rtl/sva/cpn_seq_sva.sv
rtl/sva/cpn_tbuf_sva.sv
rtl/sva/cpn_tbuf_table_sva.sv
rtl/sva/cpn_wr_buf_sva.sv
rtl/sva/cpn_wr_gather_sva.sv
rtl/sva/cpn_wr_mul_sva.sv
rtl/sva/cpn_wr_send_sva.sv
rtl/sva/cpn_wr_slot_sva.sv
rtl/sva/cpn_wr_sva.sv
rtl/sva/cpn_ntt_sva.sv
rtl/sva/cpn_rb_sva.sv
rtl/sva/cpn_ls_sva.sv
rtl/sva/cpn_ls_addr_sva.sv
rtl/sva/cpn_ls_req_sva.sv
rtl/sva/cpn_ls_resync_sva.sv
rtl/sva/cpn_port_sva.sv
