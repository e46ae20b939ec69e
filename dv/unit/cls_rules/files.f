+define+CLS_FULL
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/prim/gsb_rr_arbiter.sv
-f rtl/cls/cls.f
dv/unit/cls_model/tb_cls_model_pkg.sv
dv/unit/cls_model/tb_cls_env.sv
dv/unit/cls_rules/tb_cls_rules.sv
