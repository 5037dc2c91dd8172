rtl/chf_pkg.sv
-f rtl/common.f
rtl/chf_epoch/chf_epoch.sv
rtl/chf_epoch/chf_epoch_table.sv
rtl/chf_epoch/chf_epoch_tables.sv
rtl/chf_regs/chf_regs.sv
rtl/chf_mem/chf_mem.sv
rtl/chf_mem/chf_mem_read.sv
rtl/chf_mem/chf_mem_read_arb.sv
rtl/chf_mem/chf_mem_write.sv
rtl/chf_rayq/chf_rayq.sv
rtl/chf_rayq/chf_rayq_admit.sv
rtl/chf_rayq/chf_rayq_jobs.sv
rtl/chf_rayq/chf_rayq_pick.sv
rtl/chf_rayq/chf_rayq_prefetch.sv
rtl/chf_rayq/chf_rayq_sched.sv
rtl/chf_box/chf_box.sv
rtl/chf_box/chf_box_lane.sv
rtl/chf_box/chf_box_pass_fifo.sv
rtl/chf_xform/chf_xform.sv
rtl/chf_xform/chf_xform_lane.sv
rtl/chf_bcache/chf_bcache_pkg.sv
rtl/chf_bcache/chf_bcache.sv
rtl/chf_bcache/chf_bcache_banks.sv
rtl/chf_bcache/chf_bcache_brick.sv
rtl/chf_bcache/chf_bcache_compare.sv
rtl/chf_bcache/chf_bcache_fill.sv
rtl/chf_bcache/chf_bcache_first.sv
rtl/chf_bcache/chf_bcache_ind.sv
rtl/chf_bcache/chf_bcache_lines.sv
rtl/chf_bcache/chf_bcache_miss.sv
rtl/chf_bcache/chf_bcache_mshr.sv
rtl/chf_bcache/chf_bcache_outcome.sv
rtl/chf_bcache/chf_bcache_records.sv
rtl/chf_bcache/chf_bcache_tags.sv
rtl/chf_bcache/chf_bcache_turn.sv
rtl/chf_bcache/chf_bcache_waiters.sv
rtl/chf_trilin/chf_trilin.sv
rtl/chf_trilin/chf_trilin_lane.sv
rtl/chf_fold/chf_fold.sv
rtl/chf_fold/chf_fold_blend.sv
rtl/chf_cone/chf_cone.sv
rtl/chf_result/chf_result.sv
rtl/chf_top.sv
