rtl/prim/gsb_rr_arbiter.sv
dv/unit/prim_arbiter/tb_prim_arbiter.sv
