# ============================================================================
# C02_equiv.sby
# Equivalence of the sorter group rank mutant
# ============================================================================

[tasks]
prove
prove_jet : prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
! test "$(grep -c "if (j < i) begin" vmt_cal_sort_group.sv)" = 1 && sed -e "s/if (j < i) begin/if (j <= i) begin/" -e "s/^module vmt_cal_sort_group/module vmt_cal_sort_group_mutant/" vmt_cal_sort_group.sv > vmt_cal_sort_group_mutant.sv
! if diff vmt_cal_sort_group.sv vmt_cal_sort_group_mutant.sv; then exit 1; fi
prove_jet: read_slang --top C02_equiv -G KEY_W=15 -G POS_W=6 -G DATA_W=1 vmt_cal_pkg.sv vmt_cal_sort_group.sv vmt_cal_sort_group_mutant.sv C02_equiv.sv
~prove_jet: read_slang --top C02_equiv vmt_cal_pkg.sv vmt_cal_sort_group.sv vmt_cal_sort_group_mutant.sv C02_equiv.sv
prep -top C02_equiv

[files]
rtl/cal/vmt_cal_pkg.sv
rtl/cal/vmt_cal_sort_group.sv
formal/cal/mutants/C02_equiv.sv
