-GCOUNT_W=10
-GINCR_W=3
rtl/pix/vmt_pix_regs_counter.sv
