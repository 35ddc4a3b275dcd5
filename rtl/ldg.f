rtl/ldg_pkg.sv
rtl/ldg_recip_tables.sv
rtl/ldg_ram_1p.sv
rtl/ldg_ram_1r1w.sv
rtl/ldg_reset_sync.sv
rtl/ldg_recip.sv
