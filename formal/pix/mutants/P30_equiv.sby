# ============================================================================
# P30_equiv.sby
# Equivalence of the counter high_full_q reset mutant
# ============================================================================

[tasks]
prove
prove_lost : prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
! test "$(grep -c "high_full_q <= 1'b0;" vmt_pix_regs_counter.sv)" = 1 && sed -e "s/high_full_q <= 1'b0;/high_full_q <= 1'b1;/" -e "s/^module vmt_pix_regs_counter/module vmt_pix_regs_counter_mutant/" vmt_pix_regs_counter.sv > vmt_pix_regs_counter_mutant.sv
! if diff vmt_pix_regs_counter.sv vmt_pix_regs_counter_mutant.sv; then exit 1; fi
prove_lost: read_slang --top P30_equiv -G INCR_W=11 vmt_pix_regs_counter.sv vmt_pix_regs_counter_mutant.sv P30_equiv.sv
~prove_lost: read_slang --top P30_equiv vmt_pix_regs_counter.sv vmt_pix_regs_counter_mutant.sv P30_equiv.sv
prep -top P30_equiv

[files]
rtl/pix/vmt_pix_regs_counter.sv
formal/pix/mutants/P30_equiv.sv
