# ============================================================================
# vmt_pix_trigger.sby
# Tag pointer proof of the trigger unit
# ============================================================================

[tasks]
prove_tags4 prove
prove_tags8 prove
cover_tags4 cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove_tags4: read_slang --top vmt_pix_trigger_formal -G TAG_W=2 -G DELAY=3 vmt_pix_trigger_tags.sv vmt_pix_trigger_formal.sv
prove_tags8: read_slang --top vmt_pix_trigger_formal -G TAG_W=3 -G DELAY=3 vmt_pix_trigger_tags.sv vmt_pix_trigger_formal.sv
cover_tags4: read_slang --top vmt_pix_trigger_formal -G TAG_W=2 -G DELAY=3 vmt_pix_trigger_tags.sv vmt_pix_trigger_formal.sv
prep -top vmt_pix_trigger_formal

[files]
rtl/pix/vmt_pix_trigger_tags.sv
formal/pix/vmt_pix_trigger_formal.sv
