# ============================================================================
# C33_equiv.sby
# Equivalence of the phase_last_q reset mutant
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
! test "$(grep -c "phase_last_q  <= 1'b0;" vmt_cal_sums.sv)" = 1 && sed -e "s/phase_last_q  <= 1'b0;/phase_last_q  <= 1'b1;/" -e "s/^module vmt_cal_sums/module vmt_cal_sums_mutant/" vmt_cal_sums.sv > vmt_cal_sums_mutant.sv
! if diff vmt_cal_sums.sv vmt_cal_sums_mutant.sv; then exit 1; fi
read_slang --top C33_equiv vmt_cal_pkg.sv vmt_cal_sums.sv vmt_cal_sums_mutant.sv C33_equiv.sv
prep -top C33_equiv

[files]
rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_sums.sv
formal/cal/mutants/C33_equiv.sv
