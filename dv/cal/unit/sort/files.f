rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_sort_group.sv
rtl/cal/vmt_cal_sort_merge.sv
rtl/cal/vmt_cal_sort.sv
dv/checkers/vmt_cal_sort_chk.sv
dv/checkers/vmt_cal_sort_bind.sv
