rtl/vmt_reset_sync.sv
rtl/vmt_ram_sp.sv
rtl/pix/vmt_pix_pkg.sv
rtl/pix/vmt_pix_region.sv
rtl/pix/vmt_pix_core.sv
rtl/pix/vmt_pix_column_fifo.sv
rtl/pix/vmt_pix_column.sv
rtl/pix/vmt_pix_bx.sv
rtl/pix/vmt_pix_trigger_tags.sv
rtl/pix/vmt_pix_trigger.sv
rtl/pix/vmt_pix_builder.sv
rtl/pix/vmt_pix_regs_counter.sv
rtl/pix/vmt_pix_regs.sv
rtl/pix/vmt_pix_top.sv
