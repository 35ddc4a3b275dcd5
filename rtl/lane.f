rtl/ldg_pkg.sv
rtl/ldg_recip_tables.sv
rtl/ldg_recip.sv
rtl/ldg_ram_1r1w.sv
rtl/ldg_lane_delay.sv
rtl/ldg_lane_tags.sv
rtl/ldg_lane_fifo_ptr.sv
rtl/ldg_lane_fifo.sv
rtl/ldg_lane_rx_queue.sv
rtl/ldg_lane_tables.sv
rtl/ldg_lane_stores.sv
rtl/ldg_lane_dot.sv
rtl/ldg_lane_update.sv
rtl/ldg_lane_resid.sv
rtl/ldg_lane_post.sv
rtl/ldg_lane_result.sv
rtl/ldg_lane.sv
-f rtl/macros.f
rtl/ldg_cmul.sv
