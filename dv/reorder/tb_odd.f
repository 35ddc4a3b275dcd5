rtl/ldg_pkg.sv
rtl/ldg_ram_1r1w.sv
rtl/ldg_reorder.sv
dv/reorder/tb_ldg_reorder.sv
+define+TB_ODD
--top tb_ldg_reorder
--timescale 1ns/1ps
-f rtl/macros.f
dv/cover/ldg_cover_reorder.sv
