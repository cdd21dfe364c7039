rtl/bufmgr/rsp_bufmgr_arb.sv
rtl/bufmgr/rsp_bufmgr_fifo.sv
rtl/bufmgr/rsp_bufmgr_frame_fifo.sv
rtl/bufmgr/rsp_bufmgr_ram.sv
rtl/bufmgr/rsp_bufmgr_free.sv
rtl/bufmgr/rsp_bufmgr_acct.sv
rtl/bufmgr/rsp_bufmgr_wr.sv
rtl/bufmgr/rsp_bufmgr_rd.sv
rtl/bufmgr/rsp_bufmgr.sv
