rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_egamma.sv
dv/checkers/vmt_cal_egamma_chk.sv
dv/checkers/vmt_cal_egamma_bind.sv
