[tasks]
prove
cover_open_40
cover_abort_64
cover_reuse_64
cover_word_68
cover_idle_68
cover_adjacent_84

[options]
prove: mode prove
prove: depth 2
cover_open_40: mode cover
cover_open_40: depth 41
cover_open_40: skip 40
cover_abort_64: mode cover
cover_reuse_64: mode cover
cover_abort_64: depth 65
cover_reuse_64: depth 65
cover_abort_64: skip 64
cover_reuse_64: skip 64
cover_word_68: mode cover
cover_idle_68: mode cover
cover_word_68: depth 69
cover_idle_68: depth 69
cover_word_68: skip 68
cover_idle_68: skip 68
cover_adjacent_84: mode cover
cover_adjacent_84: depth 85
cover_adjacent_84: skip 84

[engines]
smtbmc bitwuzla

[script]
read_slang --top vmt_decision_formal vmt_pkg.sv vmt_decision_queue.sv vmt_decision.sv vmt_decision_props.sv vmt_decision_formal.sv
prep -top vmt_decision_formal
cover_open_40: chformal -cover -remove c:u_props.cov_* c:u_props.cov_all_open %d
cover_abort_64: chformal -cover -remove c:u_props.cov_* c:u_props.cov_abort %d
cover_reuse_64: chformal -cover -remove c:u_props.cov_* c:u_props.cov_reuse %d
cover_word_68: chformal -cover -remove c:u_props.cov_* c:u_props.cov_word_complete %d
cover_idle_68: chformal -cover -remove c:u_props.cov_* c:u_props.cov_bank_idle %d
cover_adjacent_84: chformal -cover -remove c:u_props.cov_* c:u_props.cov_words_adjacent %d

[files]
rtl/vmt_pkg.sv
rtl/vmt_decision_queue.sv
rtl/vmt_decision.sv
formal/vmt_decision_props.sv
formal/vmt_decision_formal.sv
