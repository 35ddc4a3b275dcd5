-f rtl/lane.f
dv/model/ldg_arith_pkg.sv
dv/lane/tb_ldg_lane.sv
--top tb_ldg_lane
--timescale 1ns/1ps
dv/cover/ldg_cover_recip.sv
