rtl/vmt_pkg.sv
rtl/vmt_reset_sync.sv
rtl/vmt_ram_sp.sv
rtl/vmt_ram_1r1w.sv
rtl/vmt_lane_fifo.sv
rtl/vmt_align.sv
rtl/vmt_ident_eval.sv
rtl/vmt_ident_compact.sv
rtl/vmt_ident.sv
rtl/vmt_dispatch_req_fifo.sv
rtl/vmt_dispatch.sv
rtl/vmt_gather_rx.sv
rtl/vmt_gather.sv
rtl/vmt_pt_lut.sv
rtl/vmt_track_m1_search.sv
rtl/vmt_track_field.sv
rtl/vmt_track_top_two.sv
rtl/vmt_track_engine.sv
rtl/vmt_track_pool.sv
rtl/vmt_decision_queue.sv
rtl/vmt_decision.sv
rtl/vmt_regs_counter.sv
rtl/vmt_regs.sv
rtl/vmt_spy.sv
rtl/vmt_top.sv
