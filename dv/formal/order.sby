[tasks]
kind
cover
bmc

[options]
kind: mode prove
kind: depth 2
cover: mode cover
bmc: mode bmc
bmc: depth 60
cover: depth 90

[engines]
kind: smtbmc bitwuzla
cover: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS -f order.f --top ldg_formal_order
prep -top ldg_formal_order
flatten
opt -full
memory_map
opt -full
simplemap t:$dff t:$dffe t:$adff t:$adffe t:$sdff t:$sdffe t:$sdffce
techmap t:$shiftx t:$shift t:$bmux t:$demux t:$bwmux
splitcells
opt -full
splitcells
opt -full

[files]
order.f
../../rtl/ldg_pkg.sv
ldg_formal_ram_1r1w.sv
../../rtl/ldg_lane_fifo_ptr.sv
../../rtl/ldg_lane_fifo.sv
../../rtl/ldg_lane_rx_queue.sv
../../rtl/ldg_lane_tags.sv
../../rtl/ldg_lane_result.sv
../../rtl/ldg_ctx_seq.sv
../../rtl/ldg_dispatch_quarters.sv
../../rtl/ldg_dispatch_fillq.sv
../../rtl/ldg_dispatch_admit.sv
../../rtl/ldg_dispatch.sv
../../rtl/ldg_reorder.sv
ldg_formal_lane.sv
ldg_formal_order.sv

