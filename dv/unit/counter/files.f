rtl/vmt_regs_counter.sv
-GCOUNT_W=9
