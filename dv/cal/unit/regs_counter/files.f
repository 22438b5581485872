-GCOUNT_W=8
rtl/cal/vmt_cal_regs_counter.sv
