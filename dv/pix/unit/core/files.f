rtl/pix/vmt_pix_pkg.sv
rtl/pix/vmt_pix_region.sv
rtl/pix/vmt_pix_core.sv
dv/checkers/vmt_pix_region_chk.sv
dv/checkers/vmt_pix_core_chk.sv
