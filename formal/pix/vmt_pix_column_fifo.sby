# ============================================================================
# vmt_pix_column_fifo.sby
# Credit loop and order proof of the column FIFO
# ============================================================================

[tasks]
prove_depth2 prove
prove_depth4 prove
prove_depth16 prove
cover_depth4 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove_depth2: read_slang --top vmt_pix_column_fifo_formal -G DEPTH=2 vmt_pix_pkg.sv vmt_pix_column_fifo.sv vmt_pix_column_fifo_formal.sv
prove_depth4: read_slang --top vmt_pix_column_fifo_formal -G DEPTH=4 vmt_pix_pkg.sv vmt_pix_column_fifo.sv vmt_pix_column_fifo_formal.sv
prove_depth16: read_slang --top vmt_pix_column_fifo_formal -G DEPTH=16 vmt_pix_pkg.sv vmt_pix_column_fifo.sv vmt_pix_column_fifo_formal.sv
cover_depth4: read_slang --top vmt_pix_column_fifo_formal -G DEPTH=4 vmt_pix_pkg.sv vmt_pix_column_fifo.sv vmt_pix_column_fifo_formal.sv
prep -top vmt_pix_column_fifo_formal

[files]
rtl/pix/vmt_pix_pkg.sv
rtl/pix/vmt_pix_column_fifo.sv
formal/pix/vmt_pix_column_fifo_formal.sv
