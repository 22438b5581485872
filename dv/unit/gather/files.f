rtl/vmt_pkg.sv
rtl/vmt_ram_sp.sv
rtl/vmt_gather_rx.sv
rtl/vmt_gather.sv
dv/checkers/vmt_gather_chk.sv
dv/checkers/vmt_gather_bind.sv
