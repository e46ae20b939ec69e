rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/prim/gsb_rr_arbiter.sv
-f rtl/cls/cls.f
dv/unit/cls_model/tb_cls_model_pkg.sv
dv/unit/cls_model/tb_cls_env.sv
dv/unit/cls_barrier/tb_cls_barrier.sv
dv/unit/cls_barrier_queue/tb_cls_barrier_queue.sv
dv/unit/cls_profile/tb_cls_profile.sv
dv/unit/cls_random/tb_cls_random.sv
dv/unit/cls_rate/tb_cls_rate.sv
dv/unit/cls_verdict/tb_cls_verdict.sv
dv/unit/cls_model/tb_cls_model.sv
