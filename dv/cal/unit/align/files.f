rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_lane_fifo.sv
rtl/cal/vmt_cal_align.sv
dv/checkers/vmt_cal_align_chk.sv
dv/checkers/vmt_cal_align_bind.sv
