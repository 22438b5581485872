rtl/vmt_reset_sync.sv
rtl/vmt_ram_sp.sv
rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_lane_fifo.sv
rtl/cal/vmt_cal_align.sv
rtl/cal/vmt_cal_grid.sv
rtl/cal/vmt_cal_egamma.sv
rtl/cal/vmt_cal_jet.sv
rtl/cal/vmt_cal_sort_group.sv
rtl/cal/vmt_cal_sort_merge.sv
rtl/cal/vmt_cal_sort.sv
rtl/cal/vmt_cal_sums.sv
rtl/cal/vmt_cal_frame_fifo.sv
rtl/cal/vmt_cal_frame_queue.sv
rtl/cal/vmt_cal_frame.sv
rtl/cal/vmt_cal_regs_counter.sv
rtl/cal/vmt_cal_regs.sv
rtl/cal/vmt_cal_spy.sv
rtl/cal/vmt_cal_top.sv
