rtl/common/rsp_pkg.sv
rtl/common/rsp_stream_if.sv
rtl/common/rsp_admit_if.sv
rtl/common/rsp_copy_if.sv
rtl/common/rsp_patch_if.sv
rtl/common/rsp_deq_if.sv
rtl/common/rsp_enq_if.sv
rtl/common/rsp_ram_sp.sv
rtl/common/rsp_ram_1r1w.sv
rtl/common/rsp_sync_fifo.sv
-f rtl/bufmgr/bufmgr.f
-f rtl/queue/queue.f
rtl/bufmgr/rsp_bufmgr_chk.sv
rtl/bufmgr/rsp_bufmgr_fifo_chk.sv
rtl/bufmgr/rsp_bufmgr_frame_fifo_chk.sv
rtl/queue/rsp_queue_chk.sv
dv/unit/bufq/bufq_ref_pkg.sv
dv/unit/bufq/tb.sv
