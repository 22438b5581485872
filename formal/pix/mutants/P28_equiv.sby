# ============================================================================
# P28_equiv.sby
# Equivalence of the register file mask_wait_q reset mutant
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
! test "$(grep -c "mask_wait_q   <= 1'b0;" vmt_pix_regs.sv)" = 2 && test "$(sed -n "/mask_wait_q   <= 1'b0;/{n;p;q}" vmt_pix_regs.sv)" = "    end else begin" && sed -e "0,/mask_wait_q   <= 1'b0;/s//mask_wait_q   <= 1'b1;/" -e "s/^module vmt_pix_regs$/module vmt_pix_regs_mutant/" vmt_pix_regs.sv > vmt_pix_regs_mutant.sv
! if diff vmt_pix_regs.sv vmt_pix_regs_mutant.sv; then exit 1; fi
read_slang --top P28_equiv vmt_pix_pkg.sv vmt_pix_regs_counter.sv vmt_pix_regs.sv vmt_pix_regs_mutant.sv P28_equiv.sv
prep -top P28_equiv

[files]
rtl/pix/vmt_pix_pkg.sv
rtl/pix/vmt_pix_regs_counter.sv
rtl/pix/vmt_pix_regs.sv
formal/pix/mutants/P28_equiv.sv
