rtl/ldg_pkg.sv
rtl/ldg_regs.sv
rtl/ldg_desc_fetch.sv
rtl/ldg_record_write.sv
rtl/ldg_job_engine.sv
dv/engine/tb_ldg_job_engine.sv
--top tb_ldg_job_engine
--timescale 1ns/1ps
