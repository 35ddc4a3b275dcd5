-f rtl/ldg.f
dv/recip/tb_ldg_recip.sv
--top tb_ldg_recip
--timescale 1ns/1ps
dv/cover/ldg_cover_recip.sv
