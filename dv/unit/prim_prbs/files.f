rtl/prim/gsb_prbs.sv
dv/unit/prim_prbs/tb_prim_prbs.sv
