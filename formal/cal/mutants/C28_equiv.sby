# ============================================================================
# C28_equiv.sby
# Equivalence of the apb_write_q reset mutant
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
! test "$(grep -c "apb_write_q   <= 1'b0;" vmt_cal_regs.sv)" = 1 && sed -e "s/apb_write_q   <= 1'b0;/apb_write_q   <= 1'b1;/" -e "s/^module vmt_cal_regs/module vmt_cal_regs_mutant/" vmt_cal_regs.sv > vmt_cal_regs_mutant.sv
! if diff vmt_cal_regs.sv vmt_cal_regs_mutant.sv; then exit 1; fi
read_slang --top C28_equiv vmt_cal_pkg.sv vmt_cal_regs_counter.sv vmt_cal_regs.sv vmt_cal_regs_mutant.sv C28_equiv.sv
prep -top C28_equiv

[files]
rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_regs_counter.sv
rtl/cal/vmt_cal_regs.sv
formal/cal/mutants/C28_equiv.sv
