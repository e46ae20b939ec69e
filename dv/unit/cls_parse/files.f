rtl/pkg/gsb_pkg.sv
rtl/cls/gsb_cls_pkg.sv
rtl/cls/gsb_cls_parse.sv
dv/unit/cls_model/tb_cls_model_pkg.sv
dv/unit/cls_parse/tb_cls_parse.sv
