[tasks]
kind
cover
bmc

[options]
kind: mode prove
kind: depth 8
cover: mode cover
bmc: mode bmc
bmc: depth 30
cover: depth 40

[engines]
kind: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS -f chan.f --top ldg_formal_chan
prep -top ldg_formal_chan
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
chan.f
../../rtl/ldg_pkg.sv
ldg_formal_ram_1p.sv
../../rtl/ldg_chan_state.sv
../../rtl/ldg_chan_buf.sv
ldg_formal_chan.sv

