# ============================================================================
# vmt_cal_frame_fifo.sby
# Order and count proof of the frame FIFO
# ============================================================================

[tasks]
prove_depth2 prove
prove_depth3 prove
prove_depth4 prove
cover_depth4 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove_depth2: read_slang --top vmt_cal_frame_fifo_formal -G WIDTH=4 -G DEPTH=2 vmt_cal_frame_fifo.sv vmt_cal_frame_fifo_formal.sv
prove_depth3: read_slang --top vmt_cal_frame_fifo_formal -G WIDTH=4 -G DEPTH=3 vmt_cal_frame_fifo.sv vmt_cal_frame_fifo_formal.sv
prove_depth4: read_slang --top vmt_cal_frame_fifo_formal -G WIDTH=4 -G DEPTH=4 vmt_cal_frame_fifo.sv vmt_cal_frame_fifo_formal.sv
cover_depth4: read_slang --top vmt_cal_frame_fifo_formal -G WIDTH=4 -G DEPTH=4 vmt_cal_frame_fifo.sv vmt_cal_frame_fifo_formal.sv
prep -top vmt_cal_frame_fifo_formal

[files]
rtl/cal/vmt_cal_frame_fifo.sv
formal/cal/vmt_cal_frame_fifo_formal.sv
