rtl/pix/vmt_pix_pkg.sv
rtl/pix/vmt_pix_builder.sv
dv/checkers/vmt_pix_builder_chk.sv
