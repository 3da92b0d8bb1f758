+incdir+rtl
rtl/blsu_pkg.sv
rtl/blsu_age_matrix.sv
rtl/blsu_pick_oldest.sv
rtl/blsu_find_first.sv
rtl/blsu_popcount.sv
rtl/blsu_alloc_queue.sv
rtl/blsu_alloc.sv
rtl/blsu_issue.sv
rtl/blsu_lq_wake.sv
rtl/blsu_lq_entry.sv
rtl/blsu_lq.sv
rtl/blsu_sq_entry.sv
rtl/blsu_sq_forward.sv
rtl/blsu_sq.sv
rtl/blsu_storeset.sv
rtl/blsu_load_pipe.sv
rtl/blsu_sta_pipe.sv
rtl/blsu_ownership.sv
rtl/blsu_csb.sv
rtl/blsu_atomic.sv
rtl/blsu_miss.sv
rtl/blsu_csr.sv
rtl/blsu_top.sv
