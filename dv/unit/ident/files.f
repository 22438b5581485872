rtl/vmt_pkg.sv
rtl/vmt_ram_sp.sv
rtl/vmt_ram_1r1w.sv
rtl/vmt_ident_eval.sv
rtl/vmt_ident_compact.sv
rtl/vmt_ident.sv
dv/checkers/vmt_ident_chk.sv
dv/checkers/vmt_ident_bind.sv
