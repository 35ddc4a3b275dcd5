ldg_pkg.sv
ldg_formal_ram_1r1w.sv
ldg_lane_fifo_ptr.sv
ldg_lane_fifo.sv
ldg_lane_rx_queue.sv
ldg_lane_tags.sv
ldg_lane_result.sv
ldg_ctx_seq.sv
ldg_dispatch_quarters.sv
ldg_dispatch_fillq.sv
ldg_dispatch_admit.sv
ldg_dispatch.sv
ldg_reorder.sv
ldg_formal_lane.sv
ldg_formal_order.sv
