[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/blsu_pkg.sv rtl/blsu_find_first.sv rtl/blsu_popcount.sv rtl/blsu_alloc_queue.sv alloc/blsu_alloc_queue_sva.sv alloc/blsu_alloc_queue_formal.sv --top blsu_alloc_queue_formal
prep -top blsu_alloc_queue_formal

[files]
rtl/blsu_pkg.sv ../rtl/blsu_pkg.sv
rtl/blsu_assert.svh ../rtl/blsu_assert.svh
rtl/blsu_find_first.sv ../rtl/blsu_find_first.sv
rtl/blsu_popcount.sv ../rtl/blsu_popcount.sv
rtl/blsu_alloc_queue.sv ../rtl/blsu_alloc_queue.sv
alloc/blsu_alloc_queue_sva.sv alloc/blsu_alloc_queue_sva.sv
alloc/blsu_alloc_queue_formal.sv alloc/blsu_alloc_queue_formal.sv
