[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 6

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl rtl/blsu_pkg.sv rtl/blsu_popcount.sv rtl/blsu_find_first.sv rtl/blsu_age_matrix.sv rtl/blsu_pick_oldest.sv rtl/blsu_miss.sv common/blsu_formal_mode.sv miss/blsu_miss_formal.sv --top blsu_miss_formal
prep -top blsu_miss_formal

[files]
rtl/blsu_pkg.sv ../rtl/blsu_pkg.sv
rtl/blsu_assert.svh ../rtl/blsu_assert.svh
rtl/blsu_popcount.sv ../rtl/blsu_popcount.sv
rtl/blsu_find_first.sv ../rtl/blsu_find_first.sv
rtl/blsu_age_matrix.sv ../rtl/blsu_age_matrix.sv
rtl/blsu_pick_oldest.sv ../rtl/blsu_pick_oldest.sv
rtl/blsu_miss.sv ../rtl/blsu_miss.sv
miss/blsu_miss_formal.sv miss/blsu_miss_formal.sv
common/blsu_formal_mode.sv common/blsu_formal_mode.sv
