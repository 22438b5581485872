rtl/vmt_pkg.sv
rtl/vmt_ram_sp.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_2048x39.sv
rtl/vmt_pt_lut.sv
rtl/vmt_track_m1_search.sv
rtl/vmt_track_field.sv
rtl/vmt_track_top_two.sv
rtl/vmt_track_engine.sv
rtl/vmt_track_pool.sv
dv/checkers/vmt_track_pool_chk.sv
dv/checkers/vmt_track_pool_bind.sv
