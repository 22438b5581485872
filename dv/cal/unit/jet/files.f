rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_jet.sv
dv/checkers/vmt_cal_jet_chk.sv
dv/checkers/vmt_cal_jet_bind.sv
