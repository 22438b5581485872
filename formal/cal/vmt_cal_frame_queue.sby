# ============================================================================
# vmt_cal_frame_queue.sby
# Release time and order proof of the frame queue
# ============================================================================

[tasks]
prove_depth2 prove
prove_depth4 prove
cover_depth4 cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove_depth2: read_slang --top vmt_cal_frame_queue_formal -G DEPTH=2 -G TS_W=4 vmt_cal_pkg.sv vmt_ram_sp.sv vmt_cal_frame_queue.sv vmt_cal_frame_queue_formal.sv
prove_depth4: read_slang --top vmt_cal_frame_queue_formal -G DEPTH=4 -G TS_W=5 vmt_cal_pkg.sv vmt_ram_sp.sv vmt_cal_frame_queue.sv vmt_cal_frame_queue_formal.sv
cover_depth4: read_slang --top vmt_cal_frame_queue_formal -G DEPTH=4 -G TS_W=5 vmt_cal_pkg.sv vmt_ram_sp.sv vmt_cal_frame_queue.sv vmt_cal_frame_queue_formal.sv
prep -top vmt_cal_frame_queue_formal

[files]
rtl/cal/vmt_cal_pkg.sv
rtl/vmt_ram_sp.sv
rtl/cal/vmt_cal_frame_queue.sv
formal/cal/vmt_cal_frame_queue_formal.sv
