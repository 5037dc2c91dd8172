rtl/chf_pkg.sv
-f rtl/common.f
rtl/chf_epoch/chf_epoch_table.sv
rtl/chf_regs/chf_regs.sv
rtl/chf_epoch/chf_epoch.sv
rtl/chf_mem/chf_mem.sv
rtl/chf_rayq/chf_rayq.sv
rtl/chf_box/chf_box.sv
rtl/chf_xform/chf_xform.sv
rtl/chf_bcache/chf_bcache.sv
rtl/chf_trilin/chf_trilin.sv
rtl/chf_fold/chf_fold.sv
rtl/chf_cone/chf_cone.sv
rtl/chf_result/chf_result.sv
rtl/chf_top.sv
