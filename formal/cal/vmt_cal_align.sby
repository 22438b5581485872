# ============================================================================
# vmt_cal_align.sby
# Release rule proof of the alignment supervisor
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
prove: read_slang --top vmt_cal_align_formal vmt_cal_pkg.sv vmt_cal_lane_fifo.sv vmt_cal_align.sv vmt_cal_align_formal.sv
cover: read_slang --top vmt_cal_align_formal -G LANES_OFF=1 vmt_cal_pkg.sv vmt_cal_lane_fifo.sv vmt_cal_align.sv vmt_cal_align_formal.sv
prep -top vmt_cal_align_formal

[files]
rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_lane_fifo.sv
rtl/cal/vmt_cal_align.sv
formal/cal/vmt_cal_align_formal.sv
