# ============================================================================
# C26_equiv.sby
# Equivalence of the standby_empty_q reset mutant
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
! test "$(grep -c "standby_empty_q  <= 1'b1;" vmt_cal_regs.sv)" = 1 && sed -e "s/standby_empty_q  <= 1'b1;/standby_empty_q  <= 1'b0;/" -e "s/^module vmt_cal_regs/module vmt_cal_regs_mutant/" vmt_cal_regs.sv > vmt_cal_regs_mutant.sv
! if diff vmt_cal_regs.sv vmt_cal_regs_mutant.sv; then exit 1; fi
read_slang --top C26_equiv vmt_cal_pkg.sv vmt_cal_regs_counter.sv vmt_cal_regs.sv vmt_cal_regs_mutant.sv C26_equiv.sv
prep -top C26_equiv

[files]
rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_regs_counter.sv
rtl/cal/vmt_cal_regs.sv
formal/cal/mutants/C26_equiv.sv
