rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/cls/gsb_cls_desc_queue.sv
dv/unit/cls_desc_queue/tb_cls_desc_queue.sv
