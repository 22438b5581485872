# ============================================================================
# M33_equiv.sby
# Equivalence of the release queue pop-level mutant
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
! test "$(grep -c "due_next = (level > LEVEL_W'(1)) ? due_after : due_push;" vmt_decision_queue.sv)" = 1 && sed -e "s/due_next = (level > LEVEL_W'(1)) ? due_after : due_push;/due_next = (level >= LEVEL_W'(1)) ? due_after : due_push;/" -e "s/^module vmt_decision_queue/module vmt_decision_queue_mutant/" vmt_decision_queue.sv > vmt_decision_queue_mutant.sv
! if diff vmt_decision_queue.sv vmt_decision_queue_mutant.sv; then exit 1; fi
read_slang --top M33_equiv vmt_pkg.sv vmt_decision_queue.sv vmt_decision_queue_mutant.sv M33_equiv.sv
prep -top M33_equiv

[files]
rtl/vmt_pkg.sv
rtl/vmt_decision_queue.sv
formal/mutants/M33_equiv.sv
