rtl/ldg_pkg.sv
rtl/ldg_aborted_slots.sv
rtl/ldg_recip_tables.sv
rtl/ldg_ram_1p.sv
rtl/ldg_ram_1r1w.sv
rtl/ldg_reset_sync.sv
rtl/ldg_recip.sv
rtl/ldg_regs.sv
rtl/ldg_desc_fetch.sv
rtl/ldg_record_write.sv
rtl/ldg_job_engine.sv
rtl/ldg_ingress_align.sv
rtl/ldg_ingress_framer.sv
rtl/ldg_ingress.sv
rtl/ldg_chan_state.sv
rtl/ldg_chan_buf.sv
rtl/ldg_ctx_seq.sv
rtl/ldg_dispatch_admit.sv
rtl/ldg_dispatch_fillq.sv
rtl/ldg_dispatch_quarters.sv
rtl/ldg_dispatch.sv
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
rtl/ldg_reorder.sv
rtl/ldg_formatter_skid.sv
rtl/ldg_formatter_fifo.sv
rtl/ldg_formatter_pack.sv
rtl/ldg_formatter_output.sv
rtl/ldg_formatter_llr.sv
rtl/ldg_formatter_pre.sv
rtl/ldg_formatter.sv
rtl/ldg_slot_counter.sv
rtl/ldg_re_sat_count.sv
rtl/ldg_demap_layer.sv
rtl/ldg_demap.sv
rtl/ldg_precode_out.sv
rtl/ldg_out.sv
rtl/ldg_top.sv
-f rtl/macros.f
rtl/ldg_cmul.sv
