-f rtl/vx_engine.f
-f rtl/macros.f
dv/engine/tb_engine.sv
