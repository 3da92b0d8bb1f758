[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/blsu_pkg.sv rtl/blsu_popcount.sv rtl/blsu_ownership.sv rtl/blsu_csb.sv csb/blsu_csb_sva.sv common/blsu_formal_mode.sv csb/blsu_csb_formal.sv --top blsu_csb_formal
prep -top blsu_csb_formal

[files]
rtl/blsu_pkg.sv ../rtl/blsu_pkg.sv
rtl/blsu_assert.svh ../rtl/blsu_assert.svh
rtl/blsu_popcount.sv ../rtl/blsu_popcount.sv
rtl/blsu_ownership.sv ../rtl/blsu_ownership.sv
rtl/blsu_csb.sv ../rtl/blsu_csb.sv
csb/blsu_csb_sva.sv csb/blsu_csb_sva.sv
csb/blsu_csb_formal.sv csb/blsu_csb_formal.sv
common/blsu_formal_mode.sv common/blsu_formal_mode.sv
