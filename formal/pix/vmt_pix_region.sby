# ============================================================================
# vmt_pix_region.sby
# Slot allocation proof of the pixel region
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top vmt_pix_region_formal vmt_pix_pkg.sv vmt_pix_region.sv vmt_pix_region_formal.sv
prep -top vmt_pix_region_formal

[files]
rtl/pix/vmt_pix_pkg.sv
rtl/pix/vmt_pix_region.sv
formal/pix/vmt_pix_region_formal.sv
