// Classifier
rtl/cls/gsb_cls_pkg.sv
rtl/cls/gsb_cls_parse.sv
rtl/cls/gsb_cls_match.sv
rtl/cls/gsb_cls_key.sv
rtl/cls/gsb_cls_regs.sv
rtl/cls/gsb_cls_verdict.sv
rtl/cls/gsb_cls_desc_queue.sv
rtl/cls/gsb_cls_exit.sv
rtl/cls/gsb_classifier.sv
