# ============================================================================
# M19_equiv.sby
# Equivalence of the last_s3 reset mutant
# ============================================================================

[tasks]
prove
prove_phase1 : prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
! test "$(grep -c "last_s3  <= 1'b0" vmt_track_engine.sv)" = 1 && sed -e "s/last_s3  <= 1'b0/last_s3  <= 1'b1/" -e "s/^module vmt_track_engine/module vmt_track_engine_mutant/" vmt_track_engine.sv > vmt_track_engine_mutant.sv
! if diff vmt_track_engine.sv vmt_track_engine_mutant.sv; then exit 1; fi
prove_phase1: read_slang --top M19_equiv -G LOOKUP_PHASE=1 vmt_pkg.sv vmt_track_m1_search.sv vmt_track_field.sv vmt_track_top_two.sv vmt_track_engine.sv vmt_track_engine_mutant.sv M19_equiv.sv
~prove_phase1: read_slang --top M19_equiv vmt_pkg.sv vmt_track_m1_search.sv vmt_track_field.sv vmt_track_top_two.sv vmt_track_engine.sv vmt_track_engine_mutant.sv M19_equiv.sv
prep -top M19_equiv

[files]
rtl/vmt_pkg.sv
rtl/vmt_track_m1_search.sv
rtl/vmt_track_field.sv
rtl/vmt_track_top_two.sv
rtl/vmt_track_engine.sv
formal/mutants/M19_equiv.sv
